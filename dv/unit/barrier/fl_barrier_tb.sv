// Unit testbench of the barrier unit. We keep our own model of every barrier,
// written from the Interface Specification, and follow the unit only where the
// specification leaves a choice: when a timeout closes a generation. A request
// the unit sends back is issued again once the unit reports wake room, as its
// tracker would.
module fl_barrier_tb;
  import fl_pkg::*;

  // The model indexes its arrays with int variables, so most of their bits go unread
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int TICK = 1024;
  localparam int RSP_LATENCY = FP_WB_DEPTH - 1;
  localparam int CLEAR_CYCLES = NUM_BAR;
  localparam int RESET_CYCLES = 3;
  // A request is applied somewhere between its issue and its result
  localparam int APPLY_SLACK = RSP_LATENCY;
  // Pipeline and queue cycles between a close and its wake on the port
  localparam int WAKE_SLACK = 32;
  // A closing request's wake can leave before its result, so we look at each
  // wake only once every result that could precede it is in
  localparam int WAKE_DEFER = 2;
  localparam int RACE_BARRIERS = 8;

  typedef struct {
    bit init;
    int barrier;
    int rid;
    int participants;
    int timeout;
    bit explicit_gen;
    int generation;
    int due;
    bit race_first;
  } request_t;

  typedef struct {
    request_t req;
    int issue_cycle;
    int generation;
  } pending_t;

  typedef struct {
    int generation;
    bit timed_out;
    bit [NUM_REQ-1:0] targets;
  } wake_expect_t;

  typedef struct {
    wake_t wake;
    int cycle;
  } wake_seen_t;

  typedef struct {
    int cycles;
    int issue_pm;
    int quiet_pm;
    int phase_len;
    int init_pm;
    int stale_pm;
    int bars;
    int uninit_pm;
    int parts_max;
    int big_pm;
    int t_max;
    int t_zero_pm;
    int rids;
    int egr_low_pm;
    int egr_low_max;
    int egr_flicker_pm;
    bit race;
    int reset_at;
  } knobs_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic ready;
  logic room;
  logic valid;
  opcode_e opcode;
  logic [ARG_W-1:0] arg;
  req_id_t rid;
  logic rsp_valid;
  status_e rsp_status;
  bar_info_t rsp_info;
  logic rsp_rearm;
  logic wake_valid;
  wake_t wake;
  logic wake_ready;
  logic csr_wake;

  fl_barrier u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .bar_trk_ready_o     (ready),
      .bar_trk_room_o      (room),
      .trk_bar_valid_i     (valid),
      .trk_bar_opcode_i    (opcode),
      .trk_bar_arg_i       (arg),
      .trk_bar_rid_i       (rid),
      .bar_lb_rsp_valid_o  (rsp_valid),
      .bar_lb_rsp_status_o (rsp_status),
      .bar_lb_rsp_info_o   (rsp_info),
      .bar_lb_rsp_rearm_o  (rsp_rearm),
      .bar_egr_wake_valid_o(wake_valid),
      .bar_egr_wake_o      (wake),
      .egr_bar_wake_ready_i(wake_ready),
      .bar_csr_wake_o      (csr_wake)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Test state
  knobs_t knobs;
  bit failed;
  string fail_reason;
  int bar_ids[$];
  int uninit_ids[$];
  int rid_pool[$];
  request_t sched[$];
  request_t rearmed[$];
  pending_t pending[$];
  wake_seen_t wakes_seen[$];
  int egr_low_left;
  longint blocked;
  int release_cycle;
  bit ready_seen;

  // Barrier model
  bit m_init[NUM_BAR];
  int m_gen[NUM_BAR];
  bit m_last_timed_out[NUM_BAR];
  int m_parts[NUM_BAR];
  int m_timeout[NUM_BAR];
  int m_count[NUM_BAR];
  bit [NUM_REQ-1:0] m_mask[NUM_BAR];
  int m_first[NUM_BAR];
  longint m_blocked_first[NUM_BAR];
  wake_expect_t m_expect[NUM_BAR][$];

  // Race bookkeeping
  int race_step[NUM_BAR];

  // Statistics
  int n_issue;
  int n_ok;
  int n_stale;
  int n_stale_timed_out;
  int n_unsupported;
  int n_init_close;
  int n_wake_done;
  int n_wake_timed_out;
  int n_inferred;
  int n_late;
  int n_rearm;
  int max_index;

  `include "dv/unit/common/fl_unit_check.svh"

  function automatic knobs_t knobs_for(string name);
    knobs_t k;
    k = '{
        cycles: 60000,
        issue_pm: 700,
        quiet_pm: 20,
        phase_len: 1500,
        init_pm: 50,
        stale_pm: 100,
        bars: 8,
        uninit_pm: 30,
        parts_max: 6,
        big_pm: 0,
        t_max: 2,
        t_zero_pm: 300,
        rids: 8,
        egr_low_pm: 2,
        egr_low_max: 300,
        egr_flicker_pm: 100,
        race: 1'b0,
        reset_at: 0
    };
    case (name)
      "smoke": begin
        k.cycles = 2000;
      end
      "random": begin
        k.cycles = 150000;
      end
      "race": begin
        k.cycles = 250000;
        k.issue_pm = 0;
        k.quiet_pm = 0;
        k.egr_low_pm = 0;
        k.race = 1'b1;
      end
      "backpressure": begin
        k.cycles = 100000;
        k.egr_low_pm = 10;
        k.egr_low_max = 1500;
        k.egr_flicker_pm = 400;
      end
      "init_pending": begin
        k.cycles = 60000;
        k.init_pm = 300;
        k.parts_max = 12;
      end
      "big": begin
        k.cycles = 120000;
        k.bars = 2;
        k.big_pm = 1000;
        k.init_pm = 0;
        k.stale_pm = 20;
        k.t_zero_pm = 1000;
        k.rids = 3;
        k.uninit_pm = 0;
        k.quiet_pm = 700;
      end
      "wrap": begin
        // Past 8,192 sweeper passes, so the tick counter wraps, and past
        // 65,536 generations of each barrier
        k.cycles = 8600000;
        k.bars = 2;
        k.parts_max = 2;
        k.init_pm = 20;
        k.issue_pm = 1000;
        k.quiet_pm = 5;
        k.phase_len = 3000;
        k.uninit_pm = 5;
        k.egr_low_pm = 0;
      end
      "reset": begin
        k.cycles   = 60000;
        k.reset_at = 25000;
      end
      default: begin
      end
    endcase
    return k;
  endfunction

  // Model
  task automatic model_reset();
    for (int b = 0; b < NUM_BAR; b++) begin
      m_init[b] = 1'b0;
      m_gen[b] = 0;
      m_last_timed_out[b] = 1'b0;
      m_parts[b] = 1;
      m_timeout[b] = 0;
      m_count[b] = 0;
      m_mask[b] = '0;
      m_first[b] = 0;
      m_blocked_first[b] = 0;
      m_expect[b].delete();
    end
    pending.delete();
    sched.delete();
    rearmed.delete();
    wakes_seen.delete();
  endtask

  function automatic int latest_close(int b);
    return m_first[b] + APPLY_SLACK + (m_timeout[b] + 2) * TICK + WAKE_SLACK +
        4 * int'(blocked - m_blocked_first[b]);
  endfunction

  // Close the open generation as timed out, from evidence seen at cycle
  // seen. The close came before seen, so seen must be past the earliest time.
  task automatic timeout_close(int b, int seen, bit expect_wake);
    wake_expect_t w;
    if (m_timeout[b] == 0) begin
      fail($sformatf("barrier %0d generation %0d timed out with T 0", b, m_gen[b]));
    end else if (seen < m_first[b] + m_timeout[b] * TICK) begin
      fail($sformatf(
           "barrier %0d generation %0d timed out at %0d, first arrival issued at %0d, T %0d",
           b,
           m_gen[b],
           seen,
           m_first[b],
           m_timeout[b]
           ));
    end
    if (expect_wake) begin
      w = '{generation: m_gen[b], timed_out: 1'b1, targets: m_mask[b]};
      m_expect[b].push_back(w);
    end
    n_inferred += expect_wake ? 1 : 0;
    m_gen[b] = (m_gen[b] + 1) % 65536;
    m_last_timed_out[b] = 1'b1;
    m_count[b] = 0;
    m_mask[b] = '0;
  endtask

  task automatic check_rsp(pending_t p, status_e status, bar_info_t info, status_e want_status,
                           int want_gen, int want_arrival, bit want_timed_out);
    bar_info_t want;
    want = '0;
    want.generation = 16'(want_gen);
    want.arrival = 11'(want_arrival);
    want.timed_out = want_timed_out;
    if ((status != want_status) || (info != want)) begin
      fail($sformatf(
           "%s barrier %0d gen %0d rid %0d issued %0d: got %s gen %0d arrival %0d timed_out %0d, want %s gen %0d arrival %0d timed_out %0d",
           p.req.init ? "INIT" : "ARRIVE",
           p.req.barrier,
           p.generation,
           p.req.rid,
           p.issue_cycle,
           status.name(),
           info.generation,
           info.arrival,
           info.timed_out,
           want_status.name(),
           want_gen,
           want_arrival,
           want_timed_out
           ));
    end
  endtask

  // One result, in issue order
  task automatic model_response(pending_t p, status_e status, bar_info_t info);
    int b;
    int next_gen;
    int now;
    if ($test$plusargs("trace")) begin
      $display("%0d rsp %s b%0d g%0d rid %0d issued %0d: %s g%0d a%0d t%0d", cycle,
               p.req.init ? "INIT" : "ARRIVE", p.req.barrier, p.generation, p.req.rid,
               p.issue_cycle, status.name(), info.generation, info.arrival, info.timed_out);
    end
    b = p.req.barrier;
    now = p.issue_cycle;
    next_gen = (m_gen[b] + 1) % 65536;

    // A timeout the unit applied before this request
    if (m_init[b] && (m_count[b] > 0) && (info.generation == 16'(next_gen))) begin
      if (!p.req.init && (status inside {ST_OK, ST_BAR_STALE})) begin
        timeout_close(b, now + APPLY_SLACK, 1'b1);
      end else if (p.req.init && (status == ST_OK) && !info.timed_out) begin
        timeout_close(b, now + APPLY_SLACK, 1'b1);
      end
    end

    if (p.req.init) begin
      if (m_count[b] > 0) begin
        m_expect[b].push_back('{generation: m_gen[b], timed_out: 1'b1, targets: m_mask[b]});
        m_gen[b] = next_gen;
        m_last_timed_out[b] = 1'b1;
        m_count[b] = 0;
        m_mask[b] = '0;
        n_init_close++;
        check_rsp(p, status, info, ST_OK, m_gen[b], 0, 1'b1);
      end else begin
        check_rsp(p, status, info, ST_OK, m_gen[b], 0, 1'b0);
      end
      m_init[b] = 1'b1;
      m_parts[b] = p.req.participants;
      m_timeout[b] = p.req.timeout;
      n_ok++;
      return;
    end

    if (!m_init[b]) begin
      check_rsp(p, status, info, ST_ERR_UNSUPPORTED, 0, 0, 1'b0);
      n_unsupported++;
    end else if (p.generation != m_gen[b]) begin
      check_rsp(p, status, info, ST_BAR_STALE, m_gen[b], 0, m_last_timed_out[b]);
      n_stale++;
      n_stale_timed_out += m_last_timed_out[b] ? 1 : 0;
    end else begin
      // Still open when this arrival was applied
      if ((m_count[b] > 0) && (m_timeout[b] != 0) && (now > latest_close(b))) begin
        fail($sformatf(
             "barrier %0d generation %0d still open at %0d, first arrival at %0d, T %0d",
             b,
             m_gen[b],
             now,
             m_first[b],
             m_timeout[b]
             ));
      end
      check_rsp(p, status, info, ST_OK, m_gen[b], m_count[b], 1'b0);
      n_ok++;
      if (m_count[b] > max_index) begin
        max_index = m_count[b];
      end
      if (m_count[b] == 0) begin
        m_first[b] = now;
        m_blocked_first[b] = blocked;
      end
      m_mask[b][p.req.rid] = 1'b1;
      m_count[b]++;
      if (m_count[b] == m_parts[b]) begin
        m_expect[b].push_back('{generation: m_gen[b], timed_out: 1'b0, targets: m_mask[b]});
        m_gen[b] = next_gen;
        m_last_timed_out[b] = 1'b0;
        m_count[b] = 0;
        m_mask[b] = '0;
      end
    end
  endtask

  // A request sent back must be one that closes its generation, and it names
  // the same generation when it is issued again
  task automatic model_rearm(pending_t p);
    int b;
    bit closes;
    request_t r;
    b = p.req.barrier;
    if (p.req.init) begin
      closes = m_count[b] > 0;
    end else begin
      closes = m_init[b] && (p.generation == m_gen[b]) && (m_count[b] + 1 == m_parts[b]);
    end
    if (!closes) begin
      fail($sformatf(
           "%s barrier %0d gen %0d rid %0d issued %0d sent back without closing",
           p.req.init ? "INIT" : "ARRIVE",
           b,
           p.generation,
           p.req.rid,
           p.issue_cycle
           ));
    end
    r = p.req;
    r.explicit_gen = 1'b1;
    r.generation = p.generation;
    r.race_first = 1'b0;
    rearmed.push_back(r);
    n_rearm++;
  endtask

  // One wake handed to egress
  task automatic model_wake(wake_t w, int seen);
    int b;
    b = int'(w.barrier);
    if ((w.kind != WAKE_BARRIER) || (w.line != '0)) begin
      fail($sformatf("wake of kind %0d line %0h", w.kind, w.line));
      return;
    end
    if (m_expect[b].size() > 0) begin
      wake_expect_t e;
      e = m_expect[b].pop_front();
      if ((int'(w.generation) != e.generation) || (w.timed_out != e.timed_out) ||
          (w.targets != e.targets)) begin
        fail($sformatf(
             "barrier %0d wake gen %0d timed_out %0d targets %0h, want gen %0d timed_out %0d targets %0h",
             b,
             w.generation,
             w.timed_out,
             w.targets,
             e.generation,
             e.timed_out,
             e.targets
             ));
      end
    end else if (m_init[b] && (m_count[b] > 0) && w.timed_out &&
                 (int'(w.generation) == m_gen[b])) begin
      if (w.targets != m_mask[b]) begin
        fail($sformatf("barrier %0d timed-out wake targets %0h, want %0h", b, w.targets, m_mask[b]
             ));
      end
      timeout_close(b, seen, 1'b0);
    end else begin
      fail($sformatf(
           "unexpected wake: barrier %0d gen %0d timed_out %0d", b, w.generation, w.timed_out));
      return;
    end
    if (w.timed_out) begin
      n_wake_timed_out++;
    end else begin
      n_wake_done++;
    end
  endtask

  // Open generations must close within the window
  task automatic check_deadlines();
    for (int b = 0; b < NUM_BAR; b++) begin
      if (m_init[b] && (m_count[b] > 0) && (m_timeout[b] != 0) && (cycle > latest_close(b))) begin
        fail($sformatf(
             "barrier %0d generation %0d not timed out, first arrival at %0d, T %0d",
             b,
             m_gen[b],
             m_first[b],
             m_timeout[b]
             ));
      end
    end
  endtask

  // Stimulus
  function automatic int pick_rid();
    if (chance(20)) begin
      return $urandom_range(NUM_REQ - 1, 0);
    end
    return rid_pool[$urandom_range(rid_pool.size()-1, 0)];
  endfunction

  function automatic request_t init_request(int b);
    request_t r;
    r = '{default: 0};
    r.init = 1'b1;
    r.barrier = b;
    r.rid = pick_rid();
    if (chance(knobs.big_pm)) begin
      r.participants = (b == 0) ? MAX_PARTICIPANTS : $urandom_range(MAX_PARTICIPANTS - 1, 200);
    end else begin
      r.participants = $urandom_range(knobs.parts_max, 1);
    end
    r.timeout = chance(knobs.t_zero_pm) ? 0 : $urandom_range(knobs.t_max, 1);
    return r;
  endfunction

  function automatic request_t random_request();
    request_t r;
    int b;
    if ((uninit_ids.size() > 0) && chance(knobs.uninit_pm)) begin
      b = uninit_ids[$urandom_range(uninit_ids.size()-1, 0)];
    end else begin
      b = bar_ids[$urandom_range(bar_ids.size()-1, 0)];
      if (!m_init[b] || chance(knobs.init_pm)) begin
        return init_request(b);
      end
    end
    r = '{default: 0};
    r.barrier = b;
    r.rid = pick_rid();
    if (chance(knobs.stale_pm)) begin
      r.explicit_gen = 1'b1;
      case ($urandom_range(
          2, 0
      ))
        0: r.generation = (m_gen[b] + 65535) % 65536;
        1: r.generation = (m_gen[b] + 1) % 65536;
        default: r.generation = $urandom_range(65535, 0);
      endcase
    end
    return r;
  endfunction

  // Race: the second of two arrivals lands across the deadline, one step
  // further each round
  task automatic race_schedule();
    for (int i = 0; i < RACE_BARRIERS; i++) begin
      int b;
      bit waiting;
      b = bar_ids[i];
      waiting = 1'b0;
      foreach (pending[j]) begin
        waiting |= (pending[j].req.barrier == b);
      end
      foreach (sched[j]) begin
        waiting |= (sched[j].barrier == b);
      end
      foreach (rearmed[j]) begin
        waiting |= (rearmed[j].barrier == b);
      end
      if (!waiting && m_init[b] && (m_count[b] == 0)) begin
        request_t r;
        r = '{default: 0};
        r.barrier = b;
        r.rid = pick_rid();
        r.race_first = 1'b1;
        r.due = cycle + $urandom_range(40, 1);
        sched.push_back(r);
      end
    end
  endtask

  task automatic race_follow(request_t first, int gen, int at);
    request_t r;
    int b;
    int span;
    b = first.barrier;
    span = TICK + 160;
    r = '{default: 0};
    r.barrier = b;
    r.rid = pick_rid();
    r.explicit_gen = 1'b1;
    r.generation = gen;
    r.due = at + m_timeout[b] * TICK - 64 + (race_step[b] % span);
    race_step[b] += 3;
    sched.push_back(r);
  endtask

  function automatic int due_index();
    int best;
    best = -1;
    foreach (sched[i]) begin
      if ((sched[i].due <= cycle) && ((best < 0) || (sched[i].due < sched[best].due))) begin
        best = i;
      end
    end
    return best;
  endfunction

  task automatic drive_idle();
    valid = 1'b0;
    opcode = OP_BAR_ARRIVE;
    arg = '0;
    rid = '0;
  endtask

  task automatic issue_request(request_t r);
    pending_t p;
    bar_init_arg_t init_arg;
    bar_arrive_arg_t arrive_arg;
    p.req = r;
    p.issue_cycle = cycle;
    p.generation = r.explicit_gen ? r.generation : m_gen[r.barrier];
    valid = 1'b1;
    rid = req_id_t'(r.rid);
    if (r.init) begin
      opcode = OP_BAR_INIT;
      init_arg.barrier = BAR_W'(r.barrier);
      init_arg.participants = 11'(r.participants);
      init_arg.timeout = 13'(r.timeout);
      arg = ARG_W'(init_arg);
    end else begin
      opcode = OP_BAR_ARRIVE;
      arrive_arg.barrier = BAR_W'(r.barrier);
      arrive_arg.generation = 16'(p.generation);
      arrive_arg.reserved = chance(100) ? 8'($urandom) : 8'h00;
      arg = ARG_W'(arrive_arg);
    end
    pending.push_back(p);
    n_issue++;
    if (r.race_first) begin
      race_follow(r, p.generation, cycle);
    end
  endtask

  task automatic reset_dut();
    drive_idle();
    wake_ready = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    ready_seen = 1'b0;
    model_reset();
  endtask

  // One cycle at the falling edge: check outputs, then drive inputs
  task automatic step(bit traffic, int issue_pm);
    drive_idle();

    // Results
    if (rsp_valid) begin
      if ((pending.size() == 0) || (pending[0].issue_cycle + RSP_LATENCY != cycle)) begin
        fail("result without a request issued five cycles before");
      end else if (rsp_rearm) begin
        model_rearm(pending.pop_front());
      end else begin
        model_response(pending.pop_front(), rsp_status, rsp_info);
      end
    end else if ((pending.size() > 0) && (pending[0].issue_cycle + RSP_LATENCY <= cycle)) begin
      fail($sformatf("no result for the request issued at %0d", pending[0].issue_cycle));
      void'(pending.pop_front());
    end

    // Ready after the store clear
    if (ready && !ready_seen) begin
      ready_seen = 1'b1;
      if ((cycle - release_cycle < CLEAR_CYCLES) || (cycle - release_cycle > CLEAR_CYCLES + 8)) begin
        fail($sformatf("first ready %0d cycles after reset", cycle - release_cycle));
      end
    end

    // Egress
    if (egr_low_left > 0) begin
      egr_low_left--;
      wake_ready = 1'b0;
    end else if (traffic && chance(knobs.egr_low_pm)) begin
      egr_low_left = $urandom_range(knobs.egr_low_max, 1);
      wake_ready   = 1'b0;
    end else begin
      wake_ready = !(traffic && chance(knobs.egr_flicker_pm));
    end
    #1;
    if (wake_valid && wake_ready) begin
      if (!csr_wake) begin
        fail("wake handed over without a counter pulse");
      end
      wakes_seen.push_back('{wake: wake, cycle: cycle});
    end else if (csr_wake) begin
      fail("counter pulse without a wake");
    end
    if (wake_valid && !wake_ready) begin
      blocked++;
    end
    while ((wakes_seen.size() > 0) && (wakes_seen[0].cycle + WAKE_DEFER <= cycle)) begin
      model_wake(wakes_seen[0].wake, wakes_seen[0].cycle);
      void'(wakes_seen.pop_front());
    end

    // Requests
    if (traffic && knobs.race) begin
      race_schedule();
    end
    if (ready) begin
      int idx;
      idx = due_index();
      if ((rearmed.size() > 0) && room) begin
        issue_request(rearmed.pop_front());
      end else if (idx >= 0) begin
        issue_request(sched[idx]);
        sched.delete(idx);
      end else if (traffic && chance(issue_pm)) begin
        issue_request(random_request());
      end
    end

    if (u_dut.cmp_valid_q && u_dut.cmp_late_q) begin
      n_late++;
    end
    if ((cycle % 64) == 0) begin
      check_deadlines();
    end
  endtask

  // Directed opening: the rules of the specification one by one
  task automatic smoke_schedule();
    request_t r;
    int base;
    base = cycle + CLEAR_CYCLES + 16;
    r = '{default: 0};
    r.barrier = 3;
    r.rid = 9;
    r.due = base;
    sched.push_back(r);
    r.init = 1'b1;
    r.participants = 3;
    r.due = base + 1;
    sched.push_back(r);
    r = '{default: 0};
    r.barrier = 3;
    for (int i = 0; i < 3; i++) begin
      r.rid = (i == 1) ? 40 : 9;
      r.due = base + 10 + 4 * i;
      sched.push_back(r);
    end
    r.explicit_gen = 1'b1;
    r.generation = 0;
    r.due = base + 40;
    sched.push_back(r);
    r.generation = 1;
    r.rid = 200;
    r.due = base + 44;
    sched.push_back(r);
    r = '{default: 0};
    r.init = 1'b1;
    r.barrier = 3;
    r.participants = 1;
    r.timeout = 1;
    r.due = base + 48;
    sched.push_back(r);
    r = '{default: 0};
    r.barrier = 3;
    r.explicit_gen = 1'b1;
    r.generation = 1;
    r.due = base + 52;
    sched.push_back(r);
    r.generation = 2;
    r.rid = 255;
    r.due = base + 56;
    sched.push_back(r);
  endtask

  task automatic run_test(string name);
    int traffic_end;
    int phase_start;
    bit busy;
    knobs = knobs_for(name);
    failed = 1'b0;
    fail_reason = "";
    n_issue = 0;
    n_ok = 0;
    n_stale = 0;
    n_stale_timed_out = 0;
    n_unsupported = 0;
    n_init_close = 0;
    n_wake_done = 0;
    n_wake_timed_out = 0;
    n_inferred = 0;
    n_late = 0;
    n_rearm = 0;
    max_index = 0;
    blocked = 0;
    egr_low_left = 0;

    // Barriers and requesters in play
    bar_ids.delete();
    uninit_ids.delete();
    rid_pool.delete();
    if (knobs.race) begin
      for (int i = 0; i < RACE_BARRIERS; i++) begin
        bar_ids.push_back((i == 1) ? NUM_BAR - 1 : i * 35);
      end
    end else begin
      bar_ids.push_back(0);
      bar_ids.push_back(255);
      while (bar_ids.size() < knobs.bars) begin
        bar_ids.push_back($urandom_range(250, 1));
      end
    end
    uninit_ids.push_back(251);
    uninit_ids.push_back(252);
    for (int i = 0; i < knobs.rids; i++) begin
      rid_pool.push_back($urandom_range(NUM_REQ - 1, 0));
    end

    reset_dut();
    if (name == "smoke") begin
      smoke_schedule();
    end
    if (knobs.race) begin
      for (int i = 0; i < RACE_BARRIERS; i++) begin
        request_t r;
        r = '{default: 0};
        r.init = 1'b1;
        r.barrier = bar_ids[i];
        r.participants = 2;
        r.timeout = (i % 2) + 1;
        r.due = cycle + CLEAR_CYCLES + i;
        sched.push_back(r);
        race_step[bar_ids[i]] = i * 131;
      end
    end

    traffic_end = cycle + knobs.cycles;
    phase_start = cycle;
    busy = 1'b1;
    while (cycle < traffic_end) begin
      @(negedge clk);
      if (cycle - phase_start >= knobs.phase_len) begin
        phase_start = cycle;
        busy = !busy;
      end
      if ((knobs.reset_at > 0) && (cycle == traffic_end - knobs.cycles + knobs.reset_at)) begin
        reset_dut();
      end
      step(name != "smoke", busy ? knobs.issue_pm : knobs.quiet_pm);
      if (failed) begin
        break;
      end
    end

    // Drain: no new requests, egress open, every timeout allowed to expire
    sched.delete();
    egr_low_left = 0;
    repeat ((knobs.t_max + 3) * TICK + 200) begin
      @(negedge clk);
      step(1'b0, 0);
      if (failed) begin
        break;
      end
    end
    for (int b = 0; b < NUM_BAR; b++) begin
      if (m_expect[b].size() != 0) begin
        fail($sformatf(
             "barrier %0d: %0d wakes never sent, first gen %0d",
             b,
             m_expect[b].size(),
             m_expect[b][0].generation
             ));
      end
    end
    if ((pending.size() != 0) || (rearmed.size() != 0)) begin
      fail("results missing at the end");
    end
    if (wake_valid) begin
      fail("wake left in the queue at the end");
    end

    // Coverage of each test's purpose
    if (!failed) begin
      case (name)
        "smoke": begin
          if ((n_unsupported != 1) || (n_stale != 2) || (n_init_close != 1) ||
              (n_wake_done != 2) || (n_wake_timed_out != 1)) begin
            fail("smoke sequence did not give the expected mix");
          end
        end
        "random", "backpressure", "reset": begin
          if ((n_stale == 0) || (n_unsupported == 0) || (n_wake_timed_out == 0) ||
              (n_wake_done == 0) || (n_init_close == 0) || (n_late == 0)) begin
            fail("random mix missed a case");
          end
          if ((name == "backpressure") && (n_rearm == 0)) begin
            fail("no close was sent back");
          end
        end
        "race": begin
          if ((n_stale_timed_out < 20) || (n_wake_done < 20) || (n_wake_timed_out < 20)) begin
            fail("race did not land on both sides of the deadline");
          end
        end
        "init_pending": begin
          if (n_init_close < 20) begin
            fail("too few INITs with pending arrivals");
          end
        end
        "wrap": begin
          if ((n_wake_done < 2 * 65536) || (n_wake_timed_out == 0)) begin
            fail("generations or timeouts too few to wrap");
          end
        end
        "big": begin
          if (max_index < MAX_PARTICIPANTS - 1) begin
            fail($sformatf("largest arrival index %0d", max_index));
          end
        end
        default: begin
        end
      endcase
    end

    $display(
        "%s: %0d cycles, %0d requests, %0d ok, %0d stale (%0d timed out), %0d unsupported, %0d INIT closes, %0d wakes done, %0d timed out (%0d seen first in a result), %0d late reads, %0d sent back, index up to %0d, %0d blocked cycles",
        name, cycle, n_issue, n_ok, n_stale, n_stale_timed_out, n_unsupported, n_init_close,
        n_wake_done, n_wake_timed_out, n_inferred, n_late, n_rearm, max_index, blocked);
    report_result(name);
  endtask

  // Test selection
  `include "dv/unit/common/fl_unit_run.svh"

  initial begin
    string tests[$];

    tests = '{"smoke", "random", "race", "backpressure", "init_pending", "big", "reset", "wrap"};
    cycle = 0;
    rst_n = 1'b0;
    wake_ready = 1'b0;
    drive_idle();
    run_selected(tests);
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
