// Home node with snoop filter, LLC and memory, and the core traffic that causes recalls

// The models keep their own bookkeeping in variables updated with blocking assignments.
/* verilator lint_off BLKSEQ */
module fl_home_model
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,

  input  logic    a_valid_i,
  input  home_a_t a_i,
  output logic    a_ready_o,

  output logic    b_valid_o,
  output home_b_t b_o,
  input  logic    b_ready_i,

  input  logic    c_valid_i,
  input  home_c_t c_i,
  output logic    c_ready_o,

  output logic    d_valid_o,
  output home_d_t d_o,
  input  logic    d_ready_i,

  input  logic    e_valid_i,
  input  home_e_t e_i,
  output logic    e_ready_o
);

  typedef enum int {
    LS_NONE,
    LS_ACQUIRING,
    LS_OWNED
  } line_state_e;

  typedef enum int {
    RC_NONE,
    RC_QUEUED,
    RC_PRESENTED,
    RC_ACCEPTED
  } recall_state_e;

  typedef struct {
    bit         valid;
    bit         presented;
    line_addr_t line;
    longint     t_ready;
  } acquire_t;

  typedef struct {
    recall_state_e state;
    longint        t_valid;
    longint        excused;
    bit            ack_valid;
    bit            late;
    bit            write_after;
    bit            stalled;
  } recall_t;

  line_state_e line_state[line_addr_t];
  epoch_t line_epoch[line_addr_t];
  recall_t recalls[line_addr_t];
  acquire_t acquires[NUM_TRK];
  home_b_t b_queue[$];
  line_addr_t known[$];
  bit known_set[line_addr_t];
  longint since_reset;

  logic a_valid_q;
  logic a_ready_q;
  home_a_t a_q;
  logic c_valid_q;
  logic c_ready_q;
  home_c_t c_q;
  longint c_valid_since;
  bit c_held;
  longint c_held_since;

  // Age of the grant on D, and when each line and id was last granted
  int unsigned d_age;
  bit d_stalled;
  longint line_grant_time[line_addr_t];
  bit line_grant_stalled[line_addr_t];
  longint id_grant_time[NUM_TRK];
  bit id_grant_stalled[NUM_TRK];

  localparam longint QUICK_WINDOW = 60;

  // LLC: recently acquired lines hit in the lower quarter of the latency
  // range, others come from memory in the upper half
  localparam int unsigned LLC_LINES = 256;
  bit llc_set[line_addr_t];
  line_addr_t llc_order[$];

  function automatic int unsigned llc_latency(line_addr_t line);
    int unsigned span = env.home_latency_max - env.home_latency_min;
    int unsigned latency;
    if (llc_set.exists(line)) begin
      latency = $urandom_range(env.home_latency_min, env.home_latency_min + span / 4);
    end else begin
      latency = $urandom_range(env.home_latency_min + span / 2, env.home_latency_max);
      llc_set[line] = 1'b1;
      llc_order.push_back(line);
      if (llc_order.size() > LLC_LINES) llc_set.delete(llc_order.pop_front());
    end
    return latency;
  endfunction

  function automatic void touch(line_addr_t line);
    if (!env.mem_data.exists(line)) begin
      line_data_t d;
      for (int i = 0; i < LINE_W / 32; i++) d[i*32+:32] = $urandom();
      env.mem_data[line] = d;
      env.mem_poison[line] = '0;
    end
    if (!line_state.exists(line)) line_state[line] = LS_NONE;
    if (!known_set.exists(line)) begin
      known_set[line] = 1'b1;
      known.push_back(line);
    end
  endfunction

  function automatic bit recall_open(line_addr_t line);
    return recalls.exists(line) && recalls[line].state != RC_NONE;
  endfunction

  function automatic void queue_recall(line_addr_t line, bit write_after);
    recall_t rc;
    if (recall_open(line) || (line_state[line] != LS_OWNED && !env.stray_recalls)) return;
    rc.state = RC_QUEUED;
    rc.t_valid = 0;
    rc.excused = 0;
    rc.ack_valid = 1'b0;
    rc.late = 1'b0;
    rc.write_after = write_after;
    rc.stalled = 1'b0;
    recalls[line] = rc;
    b_queue.push_back('{kind: HB_RECALL, line: line});
  endfunction

  // A write by another agent, followed by its notice
  function automatic void core_write(line_addr_t line);
    line_data_t d = env.mem_data[line];
    int unsigned first = $urandom_range(0, 63);
    int unsigned count = $urandom_range(1, 16);
    for (int i = 0; i < count; i++) d[((first + i) % 64)*8+:8] = 8'($urandom());
    env.mem_data[line] = d;
    b_queue.push_back('{kind: HB_NOTICE, line: line});
  endfunction

  function automatic void release_line(home_c_t c);
    if (c.kind inside {HC_WB_DIRTY, HC_RACK_DATA}) begin
      env.mem_data[c.line] = c.data;
      env.mem_poison[c.line] = c.poison;
    end
    env.model.note_release(line_epoch[c.line], c.line, c.kind, c.data, c.poison, env.now);
    env.owned_lines.delete(c.line);
    if (line_grant_stalled.exists(c.line) && line_grant_stalled[c.line] &&
        env.now - line_grant_time[c.line] <= QUICK_WINDOW)
      env.cnt_quick_release++;
    line_state[c.line] = LS_NONE;
    for (int i = 0; i < NUM_TRK; i++)
      if (acquires[i].valid && acquires[i].line == c.line) line_state[c.line] = LS_ACQUIRING;
  endfunction

  function automatic void close_recall(line_addr_t line);
    bit write_after = recalls[line].write_after;
    recalls[line].state = RC_NONE;
    if (write_after && line_state[line] == LS_NONE && $urandom_range(0, 99) < env.core_write_pct)
      core_write(line);
  endfunction

  function automatic void take_c(home_c_t c);
    touch(c.line);
    env.c_log.push_back(c);
    env.c_log_time.push_back(env.now);
    env.c_log_valid_time.push_back(c_valid_since);
    unique case (c.kind)
      HC_WB_DIRTY, HC_EVICT_CLEAN: begin
        env.cnt_evict++;
        if (line_state[c.line] != LS_OWNED) begin
          env.error($sformatf("%s for line 0x%0h, which the unit does not hold", c.kind.name(),
                              c.line));
        end else begin
          release_line(c);
          if (recall_open(c.line) && recalls[c.line].state == RC_QUEUED)
            recalls[c.line].state = RC_NONE;
        end
      end
      HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD: begin
        if (!recall_open(c.line) || recalls[c.line].state != RC_ACCEPTED) begin
          env.error($sformatf("%s for line 0x%0h without an accepted recall", c.kind.name(),
                              c.line));
        end else if (c.kind == HC_RACK_NOTHELD) begin
          env.not_held_accepted.push_back(env.recall_taken[c.line]);
          env.not_held_taken.push_back(env.now);
          if (line_state[c.line] == LS_OWNED)
            env.error($sformatf("RACK_NOTHELD for line 0x%0h, which the unit holds", c.line));
          close_recall(c.line);
        end else begin
          if (line_state[c.line] != LS_OWNED) begin
            env.error($sformatf("%s for line 0x%0h, which the unit no longer holds",
                                c.kind.name(), c.line));
          end else begin
            release_line(c);
          end
          close_recall(c.line);
        end
      end
      default: env.error($sformatf("C message of unknown kind %0d", c.kind));
    endcase
  endfunction

  function automatic void take_a(home_a_t a);
    int unsigned latency;
    touch(a.line);
    env.cnt_acquire++;
    if (acquires[a.id].valid)
      env.error($sformatf("acquire id %0d reused while in flight", a.id));
    if (id_grant_stalled[a.id] && env.now - id_grant_time[a.id] <= QUICK_WINDOW) env.cnt_id_reuse++;
    // An acquire may follow a release that is valid on C but not yet taken
    if (line_state[a.line] == LS_OWNED) begin
      if (!(c_valid_i && c_i.line == a.line && c_i.kind != HC_RACK_NOTHELD))
        env.error($sformatf("acquire for line 0x%0h, which the unit owns and is not releasing",
                            a.line));
    end else if (line_state[a.line] == LS_ACQUIRING)
      env.error($sformatf("second acquire for line 0x%0h in flight", a.line));
    if (env.latency_of_line.exists(a.line)) latency = env.latency_of_line[a.line];
    else if (env.home_fixed_latency) latency = 100;
    else latency = llc_latency(a.line);
    acquires[a.id].valid = 1'b1;
    acquires[a.id].presented = 1'b0;
    acquires[a.id].line = a.line;
    acquires[a.id].t_ready = env.now + longint'(latency);
    if (line_state[a.line] == LS_NONE) line_state[a.line] = LS_ACQUIRING;
  endfunction

  // Oldest acquire whose latency has passed and whose line is free of recalls
  function automatic int pick_grant();
    int best = -1;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!acquires[i].valid || acquires[i].presented || acquires[i].t_ready > env.now) continue;
      if (recall_open(acquires[i].line) || line_state[acquires[i].line] != LS_ACQUIRING) continue;
      if (env.hold_line.exists(acquires[i].line) && env.hold_line[acquires[i].line]) continue;
      if (best < 0 || acquires[i].t_ready < acquires[best].t_ready) best = i;
    end
    return best;
  endfunction

  function automatic home_d_t make_grant(int id);
    home_d_t d;
    line_addr_t line = acquires[id].line;
    d = '0;
    d.id = trk_idx_t'(id);
    if (env.force_error.exists(line) && env.force_error[line] > 0) begin
      d.err = 1'b1;
      env.force_error[line]--;
    end else if (env.grant_error_pct > 0 && $urandom_range(0, 99) < env.grant_error_pct) begin
      d.err = 1'b1;
    end
    if (d.err) return d;
    if (env.force_poison.exists(line)) begin
      env.mem_poison[line] |= env.force_poison[line];
      env.force_poison.delete(line);
    end else if (env.grant_poison_pct > 0 && $urandom_range(0, 99) < env.grant_poison_pct) begin
      env.mem_poison[line][$urandom_range(0, LINE_POISON_W - 1)] = 1'b1;
    end
    d.data = env.mem_data[line];
    d.poison = env.mem_poison[line];
    return d;
  endfunction

  function automatic int unsigned count_owned();
    int unsigned n = 0;
    foreach (line_state[l]) if (line_state[l] == LS_OWNED) n++;
    return n;
  endfunction

  function automatic int unsigned count_busy();
    int unsigned n = b_queue.size();
    foreach (recalls[l]) if (recalls[l].state != RC_NONE) n++;
    for (int i = 0; i < NUM_TRK; i++) if (acquires[i].valid) n++;
    return n;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_ready_o <= 1'b0;
      b_valid_o <= 1'b0;
      b_o <= '0;
      c_ready_o <= 1'b0;
      d_valid_o <= 1'b0;
      d_o <= '0;
      e_ready_o <= 1'b0;
      a_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      a_ready_q <= 1'b0;
      c_ready_q <= 1'b0;
      c_valid_since = 0;
      c_held = 1'b0;
      c_held_since = 0;
      for (int i = 0; i < NUM_TRK; i++) begin
        acquires[i].valid = 1'b0;
        id_grant_stalled[i] = 1'b0;
        id_grant_time[i] = 0;
      end
      foreach (line_state[l]) line_state[l] = LS_NONE;
      env.owned_lines.delete();
      line_grant_stalled.delete();
      d_age = 0;
      d_stalled = 1'b0;
      // Recalls lost at a reset may have been waiting as not-held acknowledges
      foreach (recalls[l])
        if (recalls[l].state == RC_ACCEPTED) begin
          env.not_held_accepted.push_back(env.recall_taken[l]);
          env.not_held_taken.push_back(env.now);
        end
      recalls.delete();
      b_queue.delete();
      since_reset = 0;
    end else begin
      automatic bit e_ready;
      automatic bit d_next;
      since_reset++;

      // Stable payload while waiting
      if (a_valid_q && !a_ready_q && (!a_valid_i || a_i != a_q))
        env.error("A valid dropped or payload changed before ready");
      if (c_valid_q && !c_ready_q && (!c_valid_i || c_i != c_q))
        env.error("C valid dropped or payload changed before ready");
      if (c_valid_i && !(c_valid_q && !c_ready_q)) c_valid_since = env.now;
      a_valid_q <= a_valid_i;
      a_q <= a_i;
      a_ready_q <= a_ready_o;
      c_valid_q <= c_valid_i;
      c_q <= c_i;
      c_ready_q <= c_ready_o;

      // Stretches of at least RECALL_BOUND cycles with C ready low
      if (!c_ready_o && !c_held) begin
        c_held = 1'b1;
        c_held_since = env.now;
      end else if (c_ready_o && c_held) begin
        c_held = 1'b0;
        if (env.now - c_held_since >= longint'(RECALL_BOUND)) begin
          env.c_held_start.push_back(c_held_since);
          env.c_held_end.push_back(env.now - 1);
        end
      end

      // Recall bound bookkeeping
      foreach (recalls[l]) begin
        if (recalls[l].state inside {RC_PRESENTED, RC_ACCEPTED} && !recalls[l].ack_valid) begin
          if (c_valid_i && !c_ready_o) begin
            recalls[l].excused++;
            recalls[l].stalled = 1'b1;
          end
          if (c_valid_i && c_ready_o && c_i.line != l &&
              c_i.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
            recalls[l].excused++;
          if (c_valid_i && c_i.line == l &&
              c_i.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD}) begin
            automatic longint took = env.now - recalls[l].t_valid - recalls[l].excused;
            recalls[l].ack_valid = 1'b1;
            if (took > env.recall_worst) env.recall_worst = took;
            if (recalls[l].stalled) env.cnt_bound_stalled++;
            else env.cnt_bound_ready++;
          end else if (!recalls[l].late &&
                       env.now - recalls[l].t_valid - recalls[l].excused > longint'(RECALL_BOUND)) begin
            recalls[l].late = 1'b1;
            // The specification gives no bound while C is held, so such recalls are only counted
            if (env.recall_bound_c_ready_only && recalls[l].stalled) env.cnt_bound_unchecked++;
            else
              env.error($sformatf("recall of line 0x%0h not acknowledged within %0d cycles", l,
                                  RECALL_BOUND));
          end
        end
      end

      // C before A, so a release and a new acquire in one cycle are seen in order
      if (env.trace && c_valid_i && c_ready_o)
        $display("[%0d] C %s line 0x%0h", env.now, c_i.kind.name(), c_i.line);
      if (env.trace && a_valid_i && a_ready_o)
        $display("[%0d] A line 0x%0h id %0d", env.now, a_i.line, a_i.id);
      if (env.trace && d_valid_o && d_ready_i)
        $display("[%0d] D id %0d err %0d poison 0x%0h", env.now, d_o.id, d_o.err, d_o.poison);
      if (env.trace && b_valid_o && b_ready_i)
        $display("[%0d] B %s line 0x%0h", env.now, b_o.kind.name(), b_o.line);
      if (c_valid_i && c_ready_o) take_c(c_i);
      if (a_valid_i && a_ready_o) take_a(a_i);

      // D with its E in the same cycle
      if (d_valid_o && d_ready_i) begin
        automatic line_addr_t line = acquires[d_o.id].line;
        if (!e_ready_o) env.error("D accepted while E was not ready");
        if (!e_valid_i || e_i.id != d_o.id)
          env.error($sformatf("grant id %0d accepted without its E in the same cycle", d_o.id));
        acquires[d_o.id].valid = 1'b0;
        id_grant_time[d_o.id] = env.now;
        id_grant_stalled[d_o.id] = d_stalled;
        if (d_o.err) begin
          line_state[line] = LS_NONE;
          env.cnt_grant_error++;
          env.model.note_grant_error(line, env.now);
        end else begin
          // The epoch skips 0 when it wraps
          env.epoch_count++;
          if (env.epoch_count == '0) env.epoch_count++;
          env.cnt_grant++;
          line_state[line] = LS_OWNED;
          line_epoch[line] = env.epoch_count;
          env.owned_lines[line] = 1'b1;
          line_grant_time[line] = env.now;
          line_grant_stalled[line] = d_stalled;
          env.model.note_grant(env.epoch_count, line, d_o.data, d_o.poison, env.now);
          if (env.recall_after_grant_pct > 0 &&
              $urandom_range(0, 99) < env.recall_after_grant_pct)
            queue_recall(line, 1'b0);
        end
      end else if (e_valid_i) begin
        env.error($sformatf("E for id %0d without a grant accepted", e_i.id));
      end

      // B
      if (b_valid_o && b_ready_i) begin
        if (b_o.kind == HB_RECALL) begin
          recalls[b_o.line].state = RC_ACCEPTED;
          env.recall_taken[b_o.line] = env.now;
          env.cnt_recall++;
          env.recall_log.push_back(b_o.line);
          env.recall_log_time.push_back(env.now);
          env.recall_log_owned.push_back(line_state[b_o.line] == LS_OWNED);
        end else begin
          env.cnt_notice++;
          env.model.sync.on_notice(b_o.line, env.now);
        end
      end else if (b_valid_o && b_o.kind == HB_NOTICE && since_reset > 3) begin
        env.error($sformatf("home-write notice for line 0x%0h held on B", b_o.line));
      end else if (b_valid_o && since_reset > 3) begin
        env.b_held_time.push_back(env.now);
      end

      // Other agents
      foreach (env.recall_request[l]) begin
        touch(l);
        if (line_state[l] == LS_OWNED) queue_recall(l, 1'b0);
      end
      env.recall_request.delete();
      foreach (env.stray_recall[l]) begin
        touch(l);
        if (line_state[l] == LS_NONE) begin
          env.stray_recalls = 1'b1;
          queue_recall(l, 1'b0);
          env.stray_recalls = 1'b0;
        end
      end
      env.stray_recall.delete();
      while (env.notice_request.size() > 0) begin
        automatic line_addr_t l = env.notice_request.pop_front();
        touch(l);
        b_queue.push_back('{kind: HB_NOTICE, line: l});
      end
      if (env.notice_flood_pct > 0 && env.notice_lines.size() > 0 && !env.home_quiet &&
          $urandom_range(0, 99) < env.notice_flood_pct) begin
        automatic line_addr_t l = env.notice_lines[$urandom_range(0, env.notice_lines.size() - 1)];
        touch(l);
        b_queue.push_back('{kind: HB_NOTICE, line: l});
      end
      if (env.recall_all_request) begin
        foreach (line_state[l]) if (line_state[l] == LS_OWNED) queue_recall(l, 1'b0);
        env.recall_all_request = 1'b0;
      end
      if (!env.home_quiet && known.size() > 0 &&
          $urandom_range(0, 999) < env.core_rate_permille) begin
        automatic line_addr_t l = known[$urandom_range(0, known.size() - 1)];
        if (line_state[l] == LS_OWNED) queue_recall(l, 1'b1);
        else if (line_state[l] == LS_NONE && !recall_open(l) &&
                 $urandom_range(0, 99) < env.core_write_pct)
          core_write(l);
      end

      // Next cycle
      if (d_valid_o && !e_ready_o) begin
        env.cnt_e_stall++;
        d_stalled = 1'b1;
      end
      a_ready_o <= $urandom_range(0, 99) < env.home_a_ready_pct;
      c_ready_o <= $urandom_range(0, 99) < env.home_c_ready_pct;
      e_ready = $urandom_range(0, 99) < env.home_e_ready_pct;

      if (!d_valid_o || d_ready_i) begin
        automatic int id = pick_grant();
        d_valid_o <= 1'b0;
        d_next = 1'b0;
        if (id >= 0) begin
          acquires[id].presented = 1'b1;
          d_valid_o <= 1'b1;
          d_o <= make_grant(id);
          d_next = 1'b1;
          d_age = 0;
          d_stalled = 1'b0;
        end
      end else begin
        d_next = 1'b1;
        d_age++;
      end

      // E stays low for the first cycles of each grant when asked to
      if (env.e_stall_cycles > 0 && d_next && d_age < env.e_stall_cycles) e_ready = 1'b0;
      e_ready_o <= e_ready;

      if (!b_valid_o || b_ready_i) begin
        b_valid_o <= 1'b0;
        while (b_queue.size() > 0) begin
          automatic home_b_t b = b_queue.pop_front();
          if (b.kind == HB_RECALL) begin
            if (!recall_open(b.line) || recalls[b.line].state != RC_QUEUED) continue;
            recalls[b.line].state = RC_PRESENTED;
            recalls[b.line].t_valid = env.now + 1;
          end
          b_valid_o <= 1'b1;
          b_o <= b;
          break;
        end
      end

      env.c_valid_line = c_valid_i ? c_i.line : '0;
      env.c_valid_release = c_valid_i && c_i.kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN};
      env.home_owned = count_owned();
      env.home_busy = count_busy();
    end
  end

endmodule
