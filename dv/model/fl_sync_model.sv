// Reference model of barriers and monitors
package fl_sync_pkg;
  import fl_pkg::*;

  // One barrier or monitor request, or an atomic that may wake a monitor
  class fl_sync_req;
    req_flit_t flit = '0;
    longint t_hdr = 0;
    longint t_rsp = 0;
    longint bound = 0;
    int unsigned seq = 0;
    rsp_flit_t rsp = '0;
    bar_info_t info = '0;
    longint gen = 0;
  endclass

  class fl_sync_wake;
    snp_flit_t flit = '0;
    longint t = 0;
    longint gen = 0;
  endclass

  // Everything seen of one barrier generation
  class fl_bar_gen;
    longint gen = 0;
    fl_sync_req arrivals[$];
    fl_sync_req inits[$];
    fl_sync_req stales[$];
    fl_sync_wake wakes[$];
  endclass

  // One barrier over the current era
  class fl_bar_state;
    fl_bar_gen gens[longint];
    longint base = 0;
    fl_sync_req inits[$];
    fl_sync_req refused[$];
    fl_sync_req ordered[$];
  endclass

  // A line event that must wake every requester armed on the line
  class fl_mon_trigger;
    line_addr_t line = '0;
    int unsigned rid = 0;
    bit ordered = 0;
    bit notice = 0;
    bit advisory = 0;
    int unsigned seq = 0;
    longint t = 0;
    longint t_done = 0;
  endclass

  class fl_sync_model;
    localparam longint TIMEOUT_UNIT = 1024;
    localparam longint CLEAR_CYCLES = 256;

    int unsigned errors = 0;
    int unsigned max_messages = 40;
    string first_error = "";

    // Build and checking knobs, set by the tests
    bit bar_present = 0;
    bit mon_present = 0;
    longint wake_slack = 256;
    longint cut_margin = 4000;
    bit check_reset_wait = 1;
    // Cycles from header to answer for barrier requests that close nothing, taken by each
    // request when its header is sent, 0 for no limit. Only the close of a generation may wait
    // for wake room, so a test sets it where nothing else holds the request (ordering, RSP
    // credits, full trackers or a queue of requests at the barrier unit).
    longint answer_bound = 0;

    // Current cycle, kept by the testbench
    longint now = 0;

    // Current era, cleared at every reset
    int unsigned era = 0;
    longint t_out_of_reset = 0;
    bit reset_seen = 0;
    int unsigned next_seq = 0;
    bit arm_sent = 0;
    fl_sync_req sent[int];
    fl_bar_state bars[int];
    fl_sync_req arms[longint][$];
    fl_sync_req disarms[longint][$];
    fl_mon_trigger triggers[line_addr_t][$];
    fl_sync_wake mon_wakes[line_addr_t][$];
    fl_sync_wake broadcasts[$];

    // Counts of this era, for the status counters
    int unsigned bar_wakes = 0;
    int unsigned mon_wake_count = 0;
    int unsigned broadcast_count = 0;

    // Counts over the whole test
    int unsigned total_bar_wakes = 0;
    int unsigned total_mon_wakes = 0;
    int unsigned total_broadcasts = 0;
    int unsigned spurious = 0;
    int unsigned obligations = 0;
    int unsigned bar_completed = 0;
    int unsigned bar_timed_out = 0;
    int unsigned bar_stale = 0;
    int unsigned bar_refusals = 0;
    int unsigned arm_count = 0;

    function void error(string msg);
      errors++;
      if (first_error == "") first_error = msg;
      if (errors <= max_messages) $display("ERROR sync: %s", msg);
    endfunction

    static function int key(int unsigned rid, int unsigned txn);
      return int'(rid) * 1024 + int'(txn);
    endfunction

    static function longint watch_key(int unsigned rid, line_addr_t line);
      return (longint'(rid) << LINE_ADDR_W) | longint'(line);
    endfunction

    static function string name_of(fl_sync_req r);
      return $sformatf("rid %0d txn %0d %s arg 0x%08h line 0x%0h (header %0d, answer %0d)",
                       r.flit.rid, r.flit.txn, r.flit.opcode.name(), r.flit.arg,
                       r.flit.addr[47:6], r.t_hdr, r.t_rsp);
    endfunction

    // Generations come as 16 bits and are kept unwrapped per barrier
    function fl_bar_state bar(int b);
      if (!bars.exists(b)) bars[b] = new();
      return bars[b];
    endfunction

    function longint unwrap(int b, logic [15:0] g);
      fl_bar_state s = bar(b);
      longint step = longint'($signed(16'(g - 16'(s.base))));
      longint u = s.base + step;
      if (u > s.base) s.base = u;
      return u;
    endfunction

    function fl_bar_gen gen_of(int b, longint g);
      fl_bar_state s = bar(b);
      if (!s.gens.exists(g)) begin
        fl_bar_gen e = new();
        e.gen = g;
        s.gens[g] = e;
      end
      return s.gens[g];
    endfunction

    static function bit is_line_atomic(opcode_e op);
      return is_int_op(op) || is_fp_op(op);
    endfunction

    // Request header sent on REQ, any opcode
    function void on_request(req_flit_t flit, longint t);
      fl_sync_req r = new();
      r.flit = flit;
      r.t_hdr = t;
      r.bound = answer_bound;
      r.seq = next_seq++;
      sent[key(flit.rid, flit.txn)] = r;
      if (flit.opcode == OP_MON_ARM) arm_sent = 1'b1;
    endfunction

    // Final COMP of a request, any opcode
    function void on_response(req_flit_t flit, rsp_flit_t rsp, longint t);
      fl_sync_req r;
      int k = key(flit.rid, flit.txn);
      if (!sent.exists(k)) begin
        if (is_sync_op(flit.opcode))
          error($sformatf("answer to rid %0d txn %0d %s without its header", flit.rid, flit.txn,
                          flit.opcode.name()));
        return;
      end
      r = sent[k];
      sent.delete(k);
      r.rsp = rsp;
      r.t_rsp = t;
      r.info = bar_info_t'(rsp.sync_info);

      if (flit.opcode inside {OP_BAR_INIT, OP_BAR_ARRIVE}) take_barrier(r);
      else if (flit.opcode inside {OP_MON_ARM, OP_MON_DISARM}) take_monitor(r);
      else if (rsp.status inside {ST_OK, ST_CAS_FAIL} && rsp.epoch != '0 && arm_sent) begin
        // READ and DRAIN may look the line up too, but no wake is owed for them
        fl_mon_trigger x = new();
        x.advisory = !is_line_atomic(flit.opcode);
        x.line = flit.addr[47:6];
        x.rid = flit.rid;
        x.ordered = flit.ordered;
        x.seq = r.seq;
        x.t = r.t_hdr;
        x.t_done = t;
        triggers[x.line].push_back(x);
      end
    endfunction

    // Barrier responses

    function void take_barrier(fl_sync_req r);
      int b = int'(r.flit.arg[7:0]);
      bar_init_arg_t init = r.flit.arg;
      bar_arrive_arg_t arrive = r.flit.arg;
      string name = name_of(r);

      if (!bar_present) return;
      if (r.flit.opcode == OP_BAR_INIT &&
          (init.participants == '0 || init.participants > 11'(MAX_PARTICIPANTS))) begin
        if (r.rsp.status != ST_ERR_UNSUPPORTED || r.rsp.sync_info != '0)
          error($sformatf("%s: participant count %0d answered %s info 0x%08h", name,
                          init.participants, r.rsp.status.name(), r.rsp.sync_info));
        return;
      end

      // Requests wait while the store is cleared after reset
      if (check_reset_wait && reset_seen && r.t_rsp < t_out_of_reset + CLEAR_CYCLES)
        error($sformatf("%s: answered %0d cycles after reset, inside the %0d-cycle clear", name,
                        r.t_rsp - t_out_of_reset, CLEAR_CYCLES));

      if (r.rsp.status == ST_ERR_UNSUPPORTED) begin
        if (r.flit.opcode == OP_BAR_INIT) error($sformatf("%s: a valid INIT was refused", name));
        if (r.rsp.sync_info != '0) error($sformatf("%s: refusal carries info 0x%08h", name,
                                                   r.rsp.sync_info));
        if (!r.flit.credit) bar(b).refused.push_back(r);
        bar_refusals++;
        return;
      end
      if (r.info.reserved != '0)
        error($sformatf("%s: reserved bits of sync_info are 0x%0h", name, r.info.reserved));

      if (r.flit.opcode == OP_BAR_INIT) begin
        if (r.rsp.status != ST_OK) begin
          error($sformatf("%s: INIT answered %s", name, r.rsp.status.name()));
          return;
        end
        if (r.info.arrival != '0)
          error($sformatf("%s: INIT answer has arrival %0d", name, r.info.arrival));
        r.gen = unwrap(b, r.info.generation);
        gen_of(b, r.gen).inits.push_back(r);
        bar(b).inits.push_back(r);
      end else if (r.rsp.status == ST_OK) begin
        r.gen = unwrap(b, r.info.generation);
        if (r.info.generation != arrive.generation)
          error($sformatf("%s: accepted with generation %0d, named %0d", name, r.info.generation,
                          arrive.generation));
        if (r.info.timed_out) error($sformatf("%s: accepted arrival has timed_out set", name));
        gen_of(b, r.gen).arrivals.push_back(r);
      end else if (r.rsp.status == ST_BAR_STALE) begin
        r.gen = unwrap(b, r.info.generation);
        if (r.info.generation == arrive.generation)
          error($sformatf("%s: STALE although it named the current generation %0d", name,
                          arrive.generation));
        if (r.info.arrival != '0)
          error($sformatf("%s: STALE answer has arrival %0d", name, r.info.arrival));
        gen_of(b, r.gen).stales.push_back(r);
        bar_stale++;
      end else begin
        error($sformatf("%s: barrier answered %s", name, r.rsp.status.name()));
        return;
      end
      if (r.flit.ordered) bar(b).ordered.push_back(r);
    endfunction

    // Monitor responses

    function void take_monitor(fl_sync_req r);
      longint k = watch_key(r.flit.rid, r.flit.addr[47:6]);
      if (!mon_present) return;
      if (r.rsp.status != ST_OK) begin
        error($sformatf("%s: monitor request answered %s", name_of(r), r.rsp.status.name()));
        return;
      end
      if (r.flit.opcode == OP_MON_ARM) begin
        arms[k].push_back(r);
        arm_count++;
      end else begin
        disarms[k].push_back(r);
      end
    endfunction

    // SNP flit seen at the fabric
    function void on_wake(snp_flit_t flit, longint t);
      fl_sync_wake w = new();
      w.flit = flit;
      w.t = t;
      unique case (flit.kind)
        WAKE_BARRIER: begin
          int b = int'(flit.barrier);
          if (flit.line != '0 || flit.targets == '0)
            error($sformatf("barrier wake for %0d: line 0x%0h targets %0h", b, flit.line,
                            flit.targets));
          w.gen = unwrap(b, flit.generation);
          gen_of(b, w.gen).wakes.push_back(w);
          bar_wakes++;
          total_bar_wakes++;
        end
        WAKE_MONITOR: begin
          if (flit.barrier != '0 || flit.generation != '0 || flit.timed_out || flit.targets == '0)
            error($sformatf("monitor wake for line 0x%0h: barrier %0d generation %0d timed_out %0d targets %0h",
                            flit.line, flit.barrier, flit.generation, flit.timed_out,
                            flit.targets));
          mon_wakes[flit.line].push_back(w);
          mon_wake_count++;
          total_mon_wakes++;
          check_targets(w);
        end
        WAKE_BROADCAST: begin
          if (flit.barrier != '0 || flit.generation != '0 || flit.timed_out || flit.targets != '1)
            error($sformatf("broadcast wake for line 0x%0h: barrier %0d generation %0d timed_out %0d targets %0h",
                            flit.line, flit.barrier, flit.generation, flit.timed_out,
                            flit.targets));
          broadcasts.push_back(w);
          broadcast_count++;
          total_broadcasts++;
        end
        default: error($sformatf("wake of unknown kind %0d", flit.kind));
      endcase
    endfunction

    // Every requester of a monitor wake armed the line before it, and a target with no line
    // event since its latest ARM is counted as spurious
    function void check_targets(fl_sync_wake w);
      line_addr_t line = w.flit.line;
      fl_mon_trigger events[$];
      if (triggers.exists(line)) events = triggers[line];
      for (int rid = 0; rid < NUM_REQ; rid++) begin
        fl_sync_req list[$];
        fl_sync_req latest = null;
        bit cause = 1'b0;
        if (!w.flit.targets[rid]) continue;
        if (arms.exists(watch_key(rid, line))) list = arms[watch_key(rid, line)];
        foreach (list[i]) if (list[i].t_hdr < w.t) latest = list[i];
        if (latest == null) begin
          if (sent_arm_before(rid, line, w.t)) continue;
          error($sformatf("monitor wake at %0d for line 0x%0h targets rid %0d, which never armed it",
                          w.t, line, rid));
          continue;
        end
        foreach (events[i]) if (events[i].t_done > latest.t_hdr && events[i].t < w.t) cause = 1'b1;
        if (!cause) spurious++;
      end
    endfunction

    // An ARM whose answer is still on its way also explains a wake
    function bit sent_arm_before(int rid, line_addr_t line, longint t);
      foreach (sent[k])
        if (sent[k].flit.rid == req_id_t'(rid) && sent[k].flit.opcode == OP_MON_ARM &&
            sent[k].flit.addr[47:6] == line && sent[k].t_hdr < t)
          return 1'b1;
      return 1'b0;
    endfunction

    // Home-write notice transferred on B
    function void on_notice(line_addr_t line, longint t);
      fl_mon_trigger x;
      if (!arm_sent) return;
      x = new();
      x.line = line;
      x.notice = 1'b1;
      x.t = t;
      x.t_done = t;
      triggers[line].push_back(x);
    endfunction

    // Drain of an accumulate line that no response answers. Its lookup can free an entry
    // but owes no wake, and the ports place it only within a window.
    function void note_drain(line_addr_t line, longint t_first, longint t_last);
      fl_mon_trigger x;
      if (!arm_sent) return;
      x = new();
      x.line = line;
      x.advisory = 1'b1;
      x.t = t_first;
      x.t_done = t_last;
      triggers[line].push_back(x);
    endfunction

    // First cycle after reset, when the barrier store starts its clear
    function void note_out_of_reset(longint t);
      t_out_of_reset = t;
      reset_seen = 1'b1;
    endfunction

    // Unit reset
    function void on_reset(longint t);
      check_era(1'b1, t);
      era++;
      sent.delete();
      arm_sent = 1'b0;
      bars.delete();
      arms.delete();
      disarms.delete();
      triggers.delete();
      mon_wakes.delete();
      broadcasts.delete();
      bar_wakes = 0;
      mon_wake_count = 0;
      broadcast_count = 0;
      reset_seen = 1'b0;
    endfunction

    // End of test, after the unit is idle
    function void check_all();
      check_era(1'b0, 0);
      $display("fl_tb: sync: %0d barrier wakes (%0d completed, %0d timed out), %0d stale, %0d refused, %0d monitor wakes, %0d broadcasts, %0d ARMs, %0d certain wakes, %0d spurious targets",
               total_bar_wakes, bar_completed, bar_timed_out, bar_stale, bar_refusals,
               total_mon_wakes, total_broadcasts, arm_count, obligations, spurious);
    endfunction

    function void check_era(bit cut, longint t_cut);
      foreach (bars[b]) begin
        check_barrier(b, bars[b], cut, t_cut);
        check_answer_times(b, bars[b], cut);
        check_refusals(b, bars[b]);
        check_ordered(b, bars[b]);
      end
      check_monitors(cut, t_cut);
    endfunction

    // Barriers

    static function bit contains(int list[$], int value);
      foreach (list[i]) if (list[i] == value) return 1'b1;
      return 1'b0;
    endfunction

    static function int smallest(int list[$]);
      int m = 1 << 30;
      foreach (list[i]) if (list[i] < m) m = list[i];
      return m;
    endfunction

    // Participant counts and timeouts that can apply to a generation: those of the INITs
    // answered with it, or else those of the generation before
    function void config_of(fl_bar_state s, longint g, output int participants[$],
                            output int timeouts[$]);
      longint k = g;
      participants.delete();
      timeouts.delete();
      while (s.gens.exists(k)) begin
        fl_bar_gen e = s.gens[k];
        if (e.inits.size() > 0) begin
          foreach (e.inits[i]) begin
            bar_init_arg_t a = e.inits[i].flit.arg;
            participants.push_back(int'(a.participants));
            timeouts.push_back(int'(a.timeout));
          end
          return;
        end
        k--;
      end
    endfunction

    function void check_barrier(int b, fl_bar_state s, bit cut, longint t_cut);
      int carried_participants[$];
      int carried_timeouts[$];
      longint carried_gen = 0;
      bit carried = 1'b0;
      foreach (s.gens[g]) begin
        fl_bar_gen e = s.gens[g];
        fl_bar_gen previous = s.gens.exists(g - 1) ? s.gens[g-1] : null;
        fl_bar_gen next = s.gens.exists(g + 1) ? s.gens[g+1] : null;
        int participants[$];
        int timeouts[$];
        fl_sync_req by_index[int];
        fl_sync_req first = null;
        bit init_closed = 1'b0;
        bit lost_init = 1'b0;
        bit targets_ok;
        logic [NUM_REQ-1:0] targets = '0;
        string where = $sformatf("barrier %0d generation %0d", b, g & 64'hFFFF);
        int n = e.arrivals.size();

        // Generations are visited in ascending order, so the configuration is carried along
        if (e.inits.size() > 0 || !carried || carried_gen != g - 1) begin
          config_of(s, g, participants, timeouts);
        end else begin
          participants = carried_participants;
          timeouts = carried_timeouts;
        end
        carried_participants = participants;
        carried_timeouts = timeouts;
        carried_gen = g;
        carried = 1'b1;
        if (n > 0 && participants.size() == 0 && !cut)
          error($sformatf("%s: %0d arrivals accepted before any INIT", where, n));

        // Arrival indices
        foreach (e.arrivals[i]) begin
          int idx = int'(e.arrivals[i].info.arrival);
          targets[e.arrivals[i].flit.rid] = 1'b1;
          if (by_index.exists(idx))
            error($sformatf("%s: arrival index %0d given twice (%s and %s)", where, idx,
                            name_of(by_index[idx]), name_of(e.arrivals[i])));
          by_index[idx] = e.arrivals[i];
        end
        if (!cut)
          for (int i = 0; i < n; i++)
            if (!by_index.exists(i)) begin
              error($sformatf("%s: %0d arrivals but index %0d missing", where, n, i));
              break;
            end
        if (by_index.exists(0)) first = by_index[0];
        if (next != null) foreach (next.inits[i]) if (next.inits[i].info.timed_out) init_closed = 1'b1;

        // An INIT still unanswered at a reset may have been applied and lost only its
        // answer. If its header came before this generation's wake, it can have closed the
        // generation as timed out or given it a timeout, so such a wake is allowed at any time.
        if (cut && e.wakes.size() > 0)
          foreach (sent[k]) begin
            bar_init_arg_t a = sent[k].flit.arg;
            if (sent[k].flit.opcode == OP_BAR_INIT && int'(sent[k].flit.arg[7:0]) == b &&
                a.participants != '0 && a.participants <= 11'(MAX_PARTICIPANTS) &&
                sent[k].t_hdr < e.wakes[0].t)
              lost_init = 1'b1;
          end

        // INIT answers naming this generation
        foreach (e.inits[i]) begin
          fl_sync_req r = e.inits[i];
          if (r.info.timed_out && (previous == null || previous.arrivals.size() == 0) && !cut)
            error($sformatf("%s: %s reports it closed a generation, which had no arrivals",
                            where, name_of(r)));
          if (!r.info.timed_out)
            foreach (e.arrivals[j])
              if (e.arrivals[j].t_rsp < r.t_hdr)
                error($sformatf("%s: %s found no arrivals although %s was answered before it",
                                where, name_of(r), name_of(e.arrivals[j])));
        end

        // Stale answers name this generation as the current one
        foreach (e.stales[i]) begin
          fl_sync_req r = e.stales[i];
          if (previous != null && previous.wakes.size() > 0) begin
            if (r.info.timed_out != previous.wakes[0].flit.timed_out)
              error($sformatf("%s: %s says the generation before ended with timed_out %0d, its wake said %0d",
                              where, name_of(r), r.info.timed_out,
                              previous.wakes[0].flit.timed_out));
          end else if (e.inits.size() == 0 && !cut) begin
            error($sformatf("%s: %s names a generation never reached", where, name_of(r)));
          end
          if (e.wakes.size() > 0 && e.wakes[0].t <= r.t_hdr)
            error($sformatf("%s: %s was applied after the generation closed at %0d", where,
                            name_of(r), e.wakes[0].t));
        end

        if (e.wakes.size() > 1)
          error($sformatf("%s: %0d wakes, at %0d and %0d", where, e.wakes.size(), e.wakes[0].t,
                          e.wakes[1].t));

        if (e.wakes.size() > 0) begin
          fl_sync_wake w = e.wakes[0];
          if (w.flit.timed_out) bar_timed_out++;
          else bar_completed++;
          if (n == 0 && !cut) begin
            error($sformatf("%s: wake at %0d for a generation without arrivals", where, w.t));
            continue;
          end
          targets_ok = cut ? (w.flit.targets & targets) == targets : w.flit.targets == targets;
          if (!targets_ok)
            error($sformatf("%s: wake targets %0h, arrivals came from %0h", where, w.flit.targets,
                            targets));
          foreach (e.arrivals[i])
            if (e.arrivals[i].t_hdr >= w.t)
              error($sformatf("%s: %s arrived after the wake at %0d", where,
                              name_of(e.arrivals[i]), w.t));

          if (!w.flit.timed_out) begin
            if (!cut && !contains(participants, n))
              error($sformatf("%s: completed with %0d arrivals, participants %p", where, n,
                              participants));
            if (init_closed)
              error($sformatf("%s: INIT closed it, but the wake says completed", where));
          end else begin
            bit in_window = 1'b0;
            if (!cut && participants.size() > 0 && n >= smallest(participants) &&
                participants.size() == 1)
              error($sformatf("%s: timed out with %0d arrivals, participants %p", where, n,
                              participants));
            if (first != null)
              foreach (timeouts[i]) begin
                longint low = first.t_hdr + longint'(timeouts[i]) * TIMEOUT_UNIT;
                longint high = first.t_rsp + longint'(timeouts[i] + 2) * TIMEOUT_UNIT + wake_slack;
                if (timeouts[i] != 0 && w.t >= low && w.t <= high) in_window = 1'b1;
              end
            if (!in_window && !init_closed && !lost_init && !(cut && first == null))
              error($sformatf("%s: timed out at %0d, first arrival header %0d answer %0d, timeouts %p x 1024",
                              where, w.t, first == null ? 0 : first.t_hdr,
                              first == null ? 0 : first.t_rsp, timeouts));
          end
        end else if (n > 0 && !cut) begin
          // Still open at the end of the test
          if (next != null)
            error($sformatf("%s: generation %0d was reached without a wake for this one", where,
                            (g + 1) & 64'hFFFF));
          else if (participants.size() == 1 && n >= participants[0])
            error($sformatf("%s: %0d of %0d arrivals and no wake", where, n, participants[0]));
          else if (first != null && timeouts.size() == 1 && timeouts[0] != 0 &&
                   now > first.t_rsp + longint'(timeouts[0] + 2) * TIMEOUT_UNIT + wake_slack)
            error($sformatf("%s: timeout of %0d x 1024 from %0d never fired (now %0d)", where,
                            timeouts[0], first.t_rsp, now));
        end else if (n > 0 && cut && first != null && next == null && timeouts.size() == 1 &&
                     timeouts[0] != 0 &&
                     t_cut > first.t_rsp + longint'(timeouts[0] + 2) * TIMEOUT_UNIT + wake_slack)
        begin
          error($sformatf("%s: timeout of %0d x 1024 from %0d never fired before the reset",
                          where, timeouts[0], first.t_rsp));
        end
      end
    endfunction

    // Requests that close nothing are answered without waiting for wake room. A last arrival
    // cut off by a reset before its wake left may have closed its generation.
    function void check_answer_times(int b, fl_bar_state s, bit cut);
      fl_sync_req closes_nothing[$];
      foreach (s.gens[g]) begin
        fl_bar_gen e = s.gens[g];
        foreach (e.arrivals[i]) begin
          bit last = int'(e.arrivals[i].info.arrival) == e.arrivals.size() - 1;
          if (!closed_by(s, e.arrivals[i]) && !(cut && last && e.wakes.size() == 0))
            closes_nothing.push_back(e.arrivals[i]);
        end
        foreach (e.inits[i]) if (!e.inits[i].info.timed_out) closes_nothing.push_back(e.inits[i]);
        foreach (e.stales[i]) closes_nothing.push_back(e.stales[i]);
      end
      foreach (s.refused[i]) closes_nothing.push_back(s.refused[i]);
      foreach (closes_nothing[i]) begin
        fl_sync_req r = closes_nothing[i];
        if (r.bound > 0 && r.t_rsp - r.t_hdr > r.bound)
          error($sformatf("barrier %0d: %s closes nothing but was answered %0d cycles after its header, against %0d",
                          b, name_of(r), r.t_rsp - r.t_hdr, r.bound));
      end
    endfunction

    // Refusals as uninitialized, against the INITs answered around them
    function void check_refusals(int b, fl_bar_state s);
      foreach (s.refused[i]) begin
        fl_sync_req r = s.refused[i];
        if (r.flit.opcode != OP_BAR_ARRIVE) continue;
        foreach (s.inits[j])
          if (s.inits[j].t_rsp < r.t_hdr) begin
            error($sformatf("barrier %0d: %s refused as uninitialized after %s", b, name_of(r),
                            name_of(s.inits[j])));
            break;
          end
      end
      foreach (s.gens[g]) begin
        fl_sync_req seen[$];
        foreach (s.gens[g].arrivals[i]) seen.push_back(s.gens[g].arrivals[i]);
        foreach (s.gens[g].stales[i]) seen.push_back(s.gens[g].stales[i]);
        foreach (seen[i]) begin
          bit inited = 1'b0;
          foreach (s.inits[j]) if (s.inits[j].t_hdr < seen[i].t_rsp) inited = 1'b1;
          if (!inited)
            error($sformatf("barrier %0d: %s answered %s before any INIT", b, name_of(seen[i]),
                            seen[i].rsp.status.name()));
        end
      end
    endfunction

    // Ordered requests of one requester see each other in stream order
    function void check_ordered(int b, fl_bar_state s);
      fl_sync_req list[$];
      for (int rid = 0; rid < NUM_REQ; rid++) begin
        list = s.ordered.find(x) with (x.flit.rid == req_id_t'(rid));
        list.sort(x) with (x.seq);
        for (int i = 1; i < list.size(); i++) begin
          fl_sync_req p = list[i-1];
          fl_sync_req q = list[i];
          longint after_p = p.gen;
          longint at_q = q.gen;
          if (p.flit.opcode == OP_BAR_ARRIVE && p.rsp.status == ST_OK && closed_by(s, p))
            after_p = p.gen + 1;
          if (q.flit.opcode == OP_BAR_INIT && q.info.timed_out) at_q = q.gen - 1;
          if (at_q < after_p ||
              (p.gen == q.gen && p.flit.opcode == OP_BAR_ARRIVE && q.flit.opcode == OP_BAR_ARRIVE &&
               p.rsp.status == ST_OK && q.rsp.status == ST_OK && q.info.arrival <= p.info.arrival))
            error($sformatf("barrier %0d: ordered %s saw the barrier before %s, which came first",
                            b, name_of(q), name_of(p)));
        end
      end
    endfunction

    // The arrival completed its generation
    function bit closed_by(fl_bar_state s, fl_sync_req r);
      fl_bar_gen e = s.gens[r.gen];
      return e.wakes.size() > 0 && !e.wakes[0].flit.timed_out &&
             int'(r.info.arrival) == e.arrivals.size() - 1;
    endfunction

    // Monitors

    // A wake frees the entry of an ARM only when a lookup of its line can have come after the
    // ARM entered the queue, that is when some event of the line was answered after the ARM's
    // header arrived
    function bit ends_watch(fl_sync_wake w, fl_sync_req a, int unsigned rid, line_addr_t line);
      fl_mon_trigger events[$];
      bit match;
      if (w.t <= a.t_hdr) return 1'b0;
      if (w.flit.kind == WAKE_MONITOR) match = w.flit.line == line && w.flit.targets[rid];
      else match = w.flit.kind == WAKE_BROADCAST && w.flit.line != '0 &&
                   monitor_set(w.flit.line) == monitor_set(line);
      if (!match) return 1'b0;
      if (triggers.exists(w.flit.line)) events = triggers[w.flit.line];
      foreach (events[i]) if (events[i].t_done >= a.t_hdr && events[i].t < w.t) return 1'b1;
      return 1'b0;
    endfunction

    // A DISARM sent before the ARM but still unanswered when the ARM's header arrived can be
    // applied after it, unless both belong to the ordered stream with the DISARM first
    static function bit may_follow(fl_sync_req disarm, fl_sync_req arm);
      if (disarm.t_hdr >= arm.t_hdr || disarm.t_rsp <= arm.t_hdr) return 1'b0;
      return !(disarm.flit.ordered && arm.flit.ordered && disarm.seq < arm.seq);
    endfunction

    // Every ARM must see a wake for a line event it certainly preceded. A wake that frees
    // the entry (a monitor wake, or an overflow broadcast of the set) covers all later events
    // of that ARM, because the requester has to arm again. The pending broadcast (line 0)
    // frees nothing and covers only the events before it.
    function void check_monitors(bit cut, longint t_cut);
      foreach (arms[k]) begin
        int unsigned rid = int'(k >> LINE_ADDR_W);
        line_addr_t line = line_addr_t'(k);
        fl_sync_req list[$] = arms[k];
        fl_sync_req off[$];
        fl_mon_trigger events[$];
        fl_sync_wake wakes[$];
        if (!triggers.exists(line)) continue;
        events = triggers[line];
        if (disarms.exists(k)) off = disarms[k];
        if (mon_wakes.exists(line)) wakes = mon_wakes[line];
        foreach (broadcasts[j]) wakes.push_back(broadcasts[j]);

        foreach (list[i]) begin
          fl_sync_req a = list[i];
          bit freed = 1'b0;
          fl_mon_trigger worst = null;
          foreach (wakes[j]) if (ends_watch(wakes[j], a, rid, line)) freed = 1'b1;

          foreach (events[j]) begin
            fl_mon_trigger x = events[j];
            bit certain = x.t > a.t_rsp ||
                          (!x.notice && x.ordered && a.flit.ordered && x.rid == rid && x.seq > a.seq);
            bit covered = 1'b0;
            if (x.advisory) continue;
            foreach (off[d]) if (off[d].t_hdr > a.t_hdr && off[d].t_hdr <= x.t_done) certain = 1'b0;
            foreach (off[d]) if (may_follow(off[d], a)) certain = 1'b0;
            if (!certain) continue;
            if (cut && x.t_done + cut_margin > t_cut) continue;
            obligations++;
            if (freed) continue;
            foreach (broadcasts[m]) if (broadcasts[m].t > x.t) covered = 1'b1;
            if (!covered && (worst == null || x.t < worst.t)) worst = x;
          end
          if (worst != null)
            error($sformatf("missed wake: %s, then %s on line 0x%0h at %0d (answered %0d), and no wake for rid %0d",
                            name_of(a), worst.notice ? "a notice" :
                            $sformatf("an atomic of rid %0d", worst.rid), line, worst.t,
                            worst.t_done, rid));
        end
      end
    endfunction
  endclass

endpackage
