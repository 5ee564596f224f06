// Unit testbench of the monitor table. We keep every ARM as a record with the
// cycle it entered the queue and check that each one whose line sees a commit
// or notice afterwards gets a wake that covers it. Spurious wakes are counted.
module fl_monitor_tb;
  import fl_pkg::*;

  // The models index their arrays with int variables, so most of their bits go unread
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int RESET_CYCLES = 3;
  localparam int SETTLE_CYCLES = 200;

  typedef struct {
    int         rid;
    line_addr_t line;
    longint     armed;
    bit         obliged;
    longint     event_cycle;
  } record_t;

  // Inputs of one cycle
  typedef struct {
    bit         request;
    bit         disarm;
    line_addr_t request_line;
    int         rid;
    bit         fill;
    int         fill_slot;
    line_addr_t fill_line;
    bit         release_slot;
    int         released;
    bit         commit;
    int         commit_slot;
    bit         notice;
    line_addr_t notice_line;
    bit         egress_ready;
  } stimulus_t;

  typedef struct {
    int cycles;
    int settle_every;
    int requesters;
    int sets;
    int lines_per_set;
    int arm_pm;
    int disarm_pm;
    int commit_pm;
    int notice_pm;
    int fill_pm;
    int release_pm;
    int max_owned;
    int stall_start_pm;
    int stall_min;
    int stall_max;
    int egress_pm;
  } knobs_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic ready;
  logic request_valid;
  opcode_e request_opcode;
  line_addr_t request_line;
  req_id_t request_rid;
  logic fill_valid;
  slot_idx_t fill_slot;
  line_addr_t fill_line;
  line_addr_t [NUM_SLOT-1:0] slot_line;
  logic [NUM_SLOT-1:0] slot_owned;
  logic commit_valid;
  slot_idx_t commit_slot;
  line_addr_t commit_line;
  logic notice_valid;
  line_addr_t notice_line;
  logic wake_valid;
  wake_t wake;
  logic wake_ready;
  logic csr_wake;
  logic csr_broadcast;

  fl_monitor u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .mon_trk_ready_o       (ready),
      .trk_mon_valid_i       (request_valid),
      .trk_mon_opcode_i      (request_opcode),
      .trk_mon_line_i        (request_line),
      .trk_mon_rid_i         (request_rid),
      .hif_mon_fill_valid_i  (fill_valid),
      .hif_mon_fill_slot_i   (fill_slot),
      .hif_mon_fill_line_i   (fill_line),
      .hif_mon_slot_line_i   (slot_line),
      .hif_mon_slot_owned_i  (slot_owned),
      .lb_mon_commit_valid_i (commit_valid),
      .lb_mon_commit_slot_i  (commit_slot),
      .lb_mon_commit_line_i  (commit_line),
      .hif_mon_notice_valid_i(notice_valid),
      .hif_mon_notice_line_i (notice_line),
      .mon_egr_wake_valid_o  (wake_valid),
      .mon_egr_wake_o        (wake),
      .egr_mon_wake_ready_i  (wake_ready),
      .mon_csr_wake_o        (csr_wake),
      .mon_csr_broadcast_o   (csr_broadcast)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test state
  knobs_t knobs;
  longint cycle;
  bit failed;
  string fail_reason;

  // Model of the table
  record_t records[$];
  longint last_event[line_addr_t];
  line_addr_t slot_line_m[NUM_SLOT];
  bit slot_owned_m[NUM_SLOT];
  line_addr_t pool[$];
  int stall_left;

  // Statistics
  int n_arm;
  int n_disarm;
  int n_commit;
  int n_notice;
  int n_fill;
  int n_monitor_wake;
  int n_set_broadcast;
  int n_queue_broadcast;
  int n_covered;
  int n_spurious;
  int n_csr_wake;
  int n_csr_broadcast;
  int max_obliged_wait;
  int n_case_reached;

  `include "dv/unit/common/fl_unit_check.svh"

  // Lines that collide in a few sets
  function automatic line_addr_t line_in_set(int set);
    line_addr_t line;
    line = LINE_ADDR_W'({$urandom(), $urandom()});
    line[7:0] = 8'h00;
    line[7:0] = 8'(set) ^ monitor_set(line);
    return line;
  endfunction

  function automatic longint event_of(line_addr_t line);
    return last_event.exists(line) ? last_event[line] : -1;
  endfunction

  function automatic bit line_owned(line_addr_t line);
    foreach (slot_owned_m[s]) begin
      if (slot_owned_m[s] && (slot_line_m[s] == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Wake handed to egress in this cycle. An obliged record is covered by a
  // wake for its line or a broadcast after its event. A record not yet
  // obliged is covered only when the design may have freed its entry, which
  // needs a lookup of a line of its set that entered the queue after the ARM.
  task automatic on_wake();
    record_t kept[$];
    bit matched[NUM_REQ];
    bit is_broadcast;

    if ((wake.barrier != '0) || (wake.generation != '0) || wake.timed_out) begin
      fail("monitor wake carries barrier fields");
    end
    if (wake.kind == WAKE_MONITOR) begin
      n_monitor_wake++;
      is_broadcast = 1'b0;
      if (wake.targets == '0) begin
        fail("monitor wake without targets");
      end
      if (!csr_wake || csr_broadcast) begin
        fail("monitor wake not counted as one");
      end
    end else if (wake.kind == WAKE_BROADCAST) begin
      is_broadcast = 1'b1;
      if (wake.line == '0) begin
        n_queue_broadcast++;
      end else begin
        n_set_broadcast++;
      end
      if (wake.targets != '1) begin
        fail("broadcast wake misses requesters");
      end
      if (csr_wake || !csr_broadcast) begin
        fail("broadcast wake not counted as one");
      end
    end else begin
      fail($sformatf("wake of kind %0d", wake.kind));
      return;
    end

    foreach (records[i]) begin
      record_t r;
      bit covered;
      r = records[i];
      covered = 1'b0;
      if (is_broadcast) begin
        if (r.obliged && (r.event_cycle < cycle)) begin
          covered = 1'b1;
        end else if (!r.obliged && (wake.line != '0) && (monitor_set(
                wake.line
            ) == monitor_set(
                r.line
            )) && (event_of(
                wake.line
            ) >= r.armed)) begin
          covered = 1'b1;
        end
      end else if ((wake.line == r.line) && wake.targets[r.rid]) begin
        matched[r.rid] = 1'b1;
        if (r.obliged && (r.event_cycle < cycle)) begin
          covered = 1'b1;
        end else if (!r.obliged && (event_of(r.line) >= r.armed)) begin
          covered = 1'b1;
        end
      end
      if (covered) begin
        n_covered++;
        if (r.obliged && (int'(cycle - r.event_cycle) > max_obliged_wait)) begin
          max_obliged_wait = int'(cycle - r.event_cycle);
        end
      end else begin
        kept.push_back(r);
      end
    end
    records = kept;
    if (!is_broadcast) begin
      for (int rid = 0; rid < NUM_REQ; rid++) begin
        if (wake.targets[rid] && !matched[rid]) begin
          n_spurious++;
        end
      end
    end
  endtask

  // A commit or notice on a line obliges every record armed before it
  task automatic on_event(line_addr_t line);
    foreach (records[i]) begin
      if (!records[i].obliged && (records[i].line == line) && (records[i].armed < cycle)) begin
        records[i].obliged = 1'b1;
        records[i].event_cycle = cycle;
      end
    end
    last_event[line] = cycle;
  endtask

  // DISARM removes the records with no event yet. Later lookups cannot see
  // the entry, but lookups queued before the DISARM still wake it.
  task automatic on_disarm(int rid, line_addr_t line);
    record_t kept[$];
    foreach (records[i]) begin
      if ((records[i].rid != rid) || (records[i].line != line) || records[i].obliged) begin
        kept.push_back(records[i]);
      end
    end
    records = kept;
  endtask

  task automatic drive_idle();
    request_valid = 1'b0;
    request_opcode = OP_MON_ARM;
    request_line = '0;
    request_rid = '0;
    fill_valid = 1'b0;
    fill_slot = '0;
    fill_line = '0;
    commit_valid = 1'b0;
    commit_slot = '0;
    commit_line = '0;
    notice_valid = 1'b0;
    notice_line = '0;
    wake_ready = 1'b1;
  endtask

  function automatic stimulus_t idle_stimulus();
    stimulus_t stim;
    stim = '{default: 0};
    stim.egress_ready = 1'b1;
    return stim;
  endfunction

  // One cycle: drive, update the model, then take the clock edge
  task automatic step(stimulus_t stim);
    drive_idle();
    for (int s = 0; s < NUM_SLOT; s++) begin
      slot_line[s]  = slot_line_m[s];
      slot_owned[s] = slot_owned_m[s];
    end
    if (stim.request && !ready) begin
      fail("request driven while not ready");
    end
    request_valid = stim.request;
    request_opcode = stim.disarm ? OP_MON_DISARM : OP_MON_ARM;
    request_line = stim.request_line;
    request_rid = req_id_t'(stim.rid);
    fill_valid = stim.fill;
    fill_slot = slot_idx_t'(stim.fill_slot);
    fill_line = stim.fill_line;
    commit_valid = stim.commit;
    commit_slot = slot_idx_t'(stim.commit_slot);
    commit_line = slot_line_m[stim.commit_slot];
    notice_valid = stim.notice;
    notice_line = stim.notice_line;
    wake_ready = stim.egress_ready;
    #1;

    if (wake_valid && wake_ready) begin
      n_csr_wake += int'(csr_wake);
      n_csr_broadcast += int'(csr_broadcast);
      on_wake();
    end else if (csr_wake || csr_broadcast) begin
      fail("counter event without a wake handed over");
    end
    if (stim.request) begin
      if (stim.disarm) begin
        n_disarm++;
        on_disarm(stim.rid, stim.request_line);
      end else begin
        n_arm++;
        records.push_back('{rid: stim.rid, line: stim.request_line, armed: cycle, obliged: 1'b0,
                          event_cycle: 0});
      end
    end
    if (stim.commit) begin
      if (!slot_owned_m[stim.commit_slot]) begin
        fail("testbench committed on a slot it does not own");
      end
      n_commit++;
      on_event(slot_line_m[stim.commit_slot]);
    end
    if (stim.notice) begin
      n_notice++;
      on_event(stim.notice_line);
    end

    // Ownership changes show on the slot ports one cycle later, as in the home interface
    if (stim.release_slot) begin
      slot_owned_m[stim.released] = 1'b0;
    end
    if (stim.fill) begin
      n_fill++;
      slot_line_m[stim.fill_slot]  = stim.fill_line;
      slot_owned_m[stim.fill_slot] = 1'b1;
    end

    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(idle_stimulus());
  endtask

  // Every obliged record must have been covered by now
  task automatic check_covered();
    foreach (records[i]) begin
      if (records[i].obliged) begin
        fail($sformatf(
             "missed wake: requester %0d armed line %h at %0d, event at %0d",
             records[i].rid,
             records[i].line,
             records[i].armed,
             records[i].event_cycle
             ));
        break;
      end
    end
  endtask

  // Quiet period, then the check above, with the unit idle and ready
  task automatic settle_and_check();
    idle(SETTLE_CYCLES);
    check_covered();
    if (!ready) begin
      fail("not ready after a quiet period");
    end
    if (wake_valid) begin
      fail("wake still waiting after a quiet period");
    end
  endtask

  // Directed helpers
  task automatic wait_ready();
    while (!ready) begin
      step(idle_stimulus());
    end
  endtask

  task automatic arm(int rid, line_addr_t line, bit egress_ready = 1'b1);
    stimulus_t stim;
    wait_ready();
    stim = idle_stimulus();
    stim.request = 1'b1;
    stim.rid = rid;
    stim.request_line = line;
    stim.egress_ready = egress_ready;
    step(stim);
  endtask

  task automatic notice(line_addr_t line, bit egress_ready = 1'b1);
    stimulus_t stim;
    stim = idle_stimulus();
    stim.notice = 1'b1;
    stim.notice_line = line;
    stim.egress_ready = egress_ready;
    step(stim);
  endtask

  task automatic commit(int slot, bit egress_ready = 1'b1);
    stimulus_t stim;
    stim = idle_stimulus();
    stim.commit = 1'b1;
    stim.commit_slot = slot;
    stim.egress_ready = egress_ready;
    step(stim);
  endtask

  task automatic fill(int slot, line_addr_t line, bit egress_ready = 1'b1);
    stimulus_t stim;
    stim = idle_stimulus();
    stim.fill = 1'b1;
    stim.fill_slot = slot;
    stim.fill_line = line;
    stim.egress_ready = egress_ready;
    step(stim);
  endtask

  task automatic release_slot(int slot);
    stimulus_t stim;
    stim = idle_stimulus();
    stim.release_slot = 1'b1;
    stim.released = slot;
    step(stim);
  endtask

  // Random traffic
  function automatic stimulus_t random_stimulus(bit allow_request);
    stimulus_t stim;
    int owned[$];
    int free[$];

    stim = idle_stimulus();
    foreach (slot_owned_m[s]) begin
      if (slot_owned_m[s]) begin
        owned.push_back(s);
      end else begin
        free.push_back(s);
      end
    end

    if (allow_request && ready && ($urandom_range(999) < knobs.arm_pm + knobs.disarm_pm)) begin
      stim.request = 1'b1;
      stim.disarm = ($urandom_range(knobs.arm_pm + knobs.disarm_pm - 1) >= knobs.arm_pm);
      stim.rid = $urandom_range(knobs.requesters - 1);
      stim.request_line = pool[$urandom_range(pool.size()-1)];
    end

    if ((owned.size() > 0) && ($urandom_range(999) < knobs.commit_pm)) begin
      stim.commit = 1'b1;
      stim.commit_slot = owned[$urandom_range(owned.size()-1)];
    end
    if ($urandom_range(999) < knobs.notice_pm) begin
      stim.notice = 1'b1;
      stim.notice_line = pool[$urandom_range(pool.size()-1)];
    end

    // Fill a line nobody owns into a free slot
    if ((owned.size() < knobs.max_owned) && ($urandom_range(999) < knobs.fill_pm)) begin
      line_addr_t line;
      line = pool[$urandom_range(pool.size()-1)];
      if (!line_owned(line)) begin
        stim.fill = 1'b1;
        stim.fill_slot = free[$urandom_range(free.size()-1)];
        stim.fill_line = line;
      end
    end
    if ((owned.size() > 0) && ($urandom_range(999) < knobs.release_pm)) begin
      stim.release_slot = 1'b1;
      stim.released = owned[$urandom_range(owned.size()-1)];
    end

    // Egress ready, with long stretches held low
    if (stall_left > 0) begin
      stall_left--;
      stim.egress_ready = 1'b0;
    end else if ($urandom_range(999) < knobs.stall_start_pm) begin
      stall_left = $urandom_range(knobs.stall_max, knobs.stall_min);
      stim.egress_ready = 1'b0;
    end else begin
      stim.egress_ready = ($urandom_range(999) < knobs.egress_pm);
    end
    return stim;
  endfunction

  task automatic run_random();
    int elapsed;
    elapsed = 0;
    for (int c = 0; c < knobs.cycles; c++) begin
      step(random_stimulus(1'b1));
      elapsed++;
      if (elapsed >= knobs.settle_every) begin
        stall_left = 0;
        settle_and_check();
        elapsed = 0;
      end
      if (failed) begin
        break;
      end
    end
  endtask

  // Directed: ARM in the same cycle as its line's fill, in the same cycle
  // as a commit on its slot, and a few cycles either side, each into an
  // empty set and followed by a commit that must wake it
  task automatic run_same_cycle();
    for (int iteration = 0; iteration < 120; iteration++) begin
      line_addr_t line;
      int slot;
      int offset;
      int rid;
      stimulus_t stim;

      line = line_in_set($urandom_range(MON_SETS - 1));
      slot = iteration % NUM_SLOT;
      rid = $urandom_range(NUM_REQ - 1);
      offset = (iteration % 7) - 3;

      // ARM against the fill
      for (int c = -3; c <= 3; c++) begin
        stim = idle_stimulus();
        if (c == 0) begin
          stim.fill = 1'b1;
          stim.fill_slot = slot;
          stim.fill_line = line;
        end
        if (c == offset) begin
          wait_ready();
          stim.request = 1'b1;
          stim.rid = rid;
          stim.request_line = line;
        end
        step(stim);
      end
      idle(4);
      commit(slot);
      idle(20);
      check_covered();

      // ARM against a commit on the slot, which is watched by another requester
      arm((rid + 1) % NUM_REQ, line);
      idle(6);
      wait_ready();
      stim = idle_stimulus();
      stim.commit = 1'b1;
      stim.commit_slot = slot;
      stim.request = 1'b1;
      stim.rid = rid;
      stim.request_line = line;
      step(stim);
      idle($urandom_range(8));
      commit(slot);
      idle(12);
      release_slot(slot);
      if (failed) begin
        break;
      end
    end
    settle_and_check();
  endtask

  // Directed: an overflowed set is cleared by a lookup while an ARM for it
  // still waits in the queue, and its line is filled before the ARM lands.
  // Egress is held so that the ARM waits behind lookups whose wakes cannot
  // leave, and the set's broadcast leaves before the commit that follows.
  task automatic run_overflow_clear();
    for (int iteration = 0; iteration < 20; iteration++) begin
      int set;
      line_addr_t lines[6];
      line_addr_t wake_lines[12];
      int slot;

      set = $urandom_range(MON_SETS - 1);
      foreach (lines[i]) begin
        lines[i] = line_in_set(set);
      end
      foreach (wake_lines[i]) begin
        wake_lines[i] = line_in_set((set + 1 + i / MON_WAYS) % MON_SETS);
      end
      slot = iteration % NUM_SLOT;

      // Five waiters overflow the set, twelve more watch lines of other sets
      for (int i = 0; i < 5; i++) begin
        arm(10 + i, lines[i]);
      end
      foreach (wake_lines[i]) begin
        arm(40 + i, wake_lines[i]);
      end
      idle(10);

      // Egress stops and four monitor wakes fill the wake queue
      for (int i = 0; i < MON_WAYS; i++) begin
        notice(wake_lines[i], 1'b0);
      end
      idle_held(10);

      // The clearing lookup, eight lookups with wakes, then the ARM
      notice(lines[0], 1'b0);
      for (int i = MON_WAYS; i < 12; i++) begin
        notice(wake_lines[i], 1'b0);
      end
      wait_ready_held();
      arm(30, lines[5], 1'b0);
      idle_held(5);

      // Five wakes leave: the four waiting ones and the set's broadcast
      idle(5);
      idle_held(10);
      if ((u_dut.arm_count_q[set] != '0) && !u_dut.set_stored[set]) begin
        n_case_reached++;
      end

      // The line of the queued ARM is written by the home, or granted and
      // written here, while the ARM waits
      if (iteration % 2 == 1) begin
        notice(lines[5], 1'b0);
      end else begin
        fill(slot, lines[5], 1'b0);
        idle_held(3);
        commit(slot, 1'b0);
      end
      idle_held(20);

      settle_and_check();
      release_slot(slot);
      if (failed) begin
        break;
      end
    end
  endtask

  task automatic idle_held(int cycles);
    stimulus_t stim;
    stim = idle_stimulus();
    stim.egress_ready = 1'b0;
    repeat (cycles) step(stim);
  endtask

  task automatic wait_ready_held();
    stimulus_t stim;
    stim = idle_stimulus();
    stim.egress_ready = 1'b0;
    while (!ready) begin
      step(stim);
    end
  endtask

  // Directed: egress stops while commits and notices keep coming, so the
  // queue fills and lookups turn into the pending broadcast
  task automatic run_queue_full();
    for (int iteration = 0; iteration < 10; iteration++) begin
      for (int c = 0; c < 400; c++) begin
        stimulus_t stim;
        stim = random_stimulus(1'b1);
        stim.egress_ready = 1'b0;
        step(stim);
      end
      for (int c = 0; c < 300; c++) begin
        step(random_stimulus(1'b1));
      end
      stall_left = 0;
      settle_and_check();
      if (failed) begin
        break;
      end
    end
  endtask

  task automatic default_knobs();
    knobs.cycles = 20000;
    knobs.settle_every = 2500;
    knobs.requesters = 12;
    knobs.sets = 3;
    knobs.lines_per_set = 6;
    knobs.arm_pm = 150;
    knobs.disarm_pm = 40;
    knobs.commit_pm = 250;
    knobs.notice_pm = 100;
    knobs.fill_pm = 40;
    knobs.release_pm = 25;
    knobs.max_owned = 12;
    knobs.stall_start_pm = 2;
    knobs.stall_min = 50;
    knobs.stall_max = 1500;
    knobs.egress_pm = 800;
  endtask

  task automatic reset_dut();
    drive_idle();
    foreach (slot_owned_m[s]) begin
      slot_owned_m[s] = 1'b0;
      slot_line_m[s]  = '0;
      slot_owned[s]   = 1'b0;
      slot_line[s]    = '0;
    end
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
  endtask

  task automatic run_test(string name);
    failed = 1'b0;
    fail_reason = "";
    cycle = 0;
    records.delete();
    last_event.delete();
    pool.delete();
    stall_left = 0;
    n_arm = 0;
    n_disarm = 0;
    n_commit = 0;
    n_notice = 0;
    n_fill = 0;
    n_monitor_wake = 0;
    n_set_broadcast = 0;
    n_queue_broadcast = 0;
    n_covered = 0;
    n_spurious = 0;
    n_csr_wake = 0;
    n_csr_broadcast = 0;
    max_obliged_wait = 0;
    n_case_reached = 0;
    default_knobs();

    case (name)
      "random": ;
      "overflow": begin
        knobs.requesters = 32;
        knobs.sets = 1;
        knobs.lines_per_set = 8;
        knobs.arm_pm = 300;
        knobs.disarm_pm = 20;
        knobs.commit_pm = 120;
        knobs.notice_pm = 40;
      end
      "egress_stall": begin
        knobs.stall_start_pm = 10;
        knobs.stall_min = 200;
        knobs.stall_max = 2000;
        knobs.commit_pm = 500;
        knobs.notice_pm = 400;
        knobs.settle_every = 4000;
      end
      "queue_full": begin
        knobs.commit_pm = 600;
        knobs.notice_pm = 500;
        knobs.stall_start_pm = 0;
      end
      default:  ;
    endcase

    for (int s = 0; s < knobs.sets; s++) begin
      int set;
      set = $urandom_range(MON_SETS - 1);
      for (int i = 0; i < knobs.lines_per_set; i++) begin
        pool.push_back(line_in_set(set));
      end
    end

    reset_dut();
    case (name)
      "random", "overflow", "egress_stall": run_random();
      "queue_full": run_queue_full();
      "same_cycle": run_same_cycle();
      "overflow_clear": run_overflow_clear();
      default: fail("unknown test");
    endcase
    if (!failed) begin
      settle_and_check();
    end

    // Each test must reach the case it is named for
    if (!failed && (n_csr_wake != n_monitor_wake)) begin
      fail("monitor wake counter events differ from wakes");
    end
    if (!failed && (n_csr_broadcast != n_set_broadcast + n_queue_broadcast)) begin
      fail("broadcast counter events differ from broadcasts");
    end
    if (!failed && (n_monitor_wake == 0)) begin
      fail("no monitor wake was sent");
    end
    if (!failed && ((name == "overflow") || (name == "overflow_clear")) && (n_set_broadcast == 0)) begin
      fail("no set overflowed");
    end
    if (!failed && ((name == "queue_full") || (name == "egress_stall")) && (n_queue_broadcast == 0)) begin
      fail("the queue never overflowed into a broadcast");
    end
    if (!failed && (name == "overflow_clear") && (n_case_reached == 0)) begin
      fail("no ARM was still queued when its set was cleared");
    end

    $display(
        "%s: %0d cycles, %0d ARM, %0d DISARM, %0d commits, %0d notices, %0d fills, %0d monitor wakes, %0d set broadcasts, %0d queue broadcasts, %0d covered, %0d spurious targets, longest wait %0d",
        name, cycle, n_arm, n_disarm, n_commit, n_notice, n_fill, n_monitor_wake, n_set_broadcast,
        n_queue_broadcast, n_covered, n_spurious, max_obliged_wait);
    report_result(name);
  endtask

  // Test selection
  `include "dv/unit/common/fl_unit_run.svh"

  initial begin
    string tests[$];

    tests = '{"random", "overflow", "egress_stall", "queue_full", "same_cycle", "overflow_clear"};
    rst_n = 1'b0;
    drive_idle();
    run_selected(tests);
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
