// Top-level barrier and monitor tests
package fl_sync_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_sync_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;

  class fl_sync_tests extends fl_top_tests;
    localparam logic [11:0] BAR_WAKE_COUNTER = 12'h09C;
    localparam logic [11:0] MON_WAKE_COUNTER = 12'h0A0;
    localparam logic [11:0] BROADCAST_COUNTER = 12'h0A4;

    // Answer bound of a barrier request that closes nothing. Alone it needs about 18 cycles
    // from its header in the worst barrier frame (acceptance, issue, the wait for phase 0, a
    // frame given to the sweeper, the result and egress). The unit takes one barrier request
    // every four cycles, so two more requests sent with it add a frame each, and one frame is
    // spare.
    localparam longint BAR_ANSWER_BOUND = 32;

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Common steps

    function fl_sync_model sync();
      return env.model.sync;
    endfunction

    // Reads FEATURES and fails the test at once when a unit it needs is missing
    task sync_start(bit need_barriers, bit need_monitors);
      start_test();
      note_features();
      if ((need_barriers && !features[2]) || (need_monitors && !features[3])) begin
        env.error($sformatf("FEATURES reads 0x%0h: the barriers or monitors this test needs are missing",
                            features));
        finish_test();
      end
    endtask

    function void note_features();
      env.model.bar_present = features[2];
      env.model.mon_present = features[3];
      sync().bar_present = features[2];
      sync().mon_present = features[3];
    endfunction

    function fl_req bar_init(int unsigned rid, int unsigned barrier, int unsigned participants,
                             int unsigned timeout, bit ordered = 1'b0);
      fl_req r = make_req(rid, OP_BAR_INIT, 1'($urandom_range(0, 1)), SZ_1,
                          {16'($urandom()), $urandom()}, ordered);
      r.flit.arg = {13'(timeout), 11'(participants), 8'(barrier)};
      return r;
    endfunction

    function fl_req bar_arrive(int unsigned rid, int unsigned barrier, logic [15:0] generation,
                               bit ordered = 1'b0);
      fl_req r = make_req(rid, OP_BAR_ARRIVE, 1'($urandom_range(0, 1)), SZ_1,
                          {16'($urandom()), $urandom()}, ordered);
      r.flit.arg = {8'h00, generation, 8'(barrier)};
      return r;
    endfunction

    function fl_req mon_req(int unsigned rid, opcode_e op, line_addr_t line, bit ordered = 1'b0);
      fl_req r = make_req(rid, op, 1'($urandom_range(0, 1)), size_e'($urandom_range(0, 6)),
                          {line, 6'($urandom())}, ordered);
      r.flit.arg = $urandom();
      return r;
    endfunction

    function fl_req add_to(int unsigned rid, line_addr_t line, bit ordered = 1'b0);
      return make_scalar(rid, OP_ADD, 1'b1, SZ_8, {line, 6'd8}, 128'h1, '0, ordered);
    endfunction

    function bar_info_t info_of(fl_req r);
      return bar_info_t'(r.rsp.sync_info);
    endfunction

    task run_and_wait(fl_req r);
      void'(submit(r));
      wait_done(r);
    endtask

    // A negative arrival or timed_out is not checked
    // Waits without failing, for requests that may legitimately be held
    task wait_for(fl_req r, longint limit);
      longint start = env.now;
      while (!r.done && !r.lost && env.now - start < limit) @(posedge vif.clk);
    endtask

    task expect_info(fl_req r, status_e status, logic [15:0] generation, int arrival,
                     int timed_out);
      bar_info_t info = info_of(r);
      if (!r.done) return;
      if (r.rsp.status != status || (status != ST_ERR_UNSUPPORTED &&
          (info.generation != generation || (arrival >= 0 && info.arrival != 11'(arrival)) ||
           (timed_out >= 0 && info.timed_out != 1'(timed_out)))))
        env.error($sformatf("%s: answered %s generation %0d arrival %0d timed_out %0d, expected %s generation %0d arrival %0d timed_out %0d",
                            fl_ref_model::req_name(r), r.rsp.status.name(), info.generation,
                            info.arrival, info.timed_out, status.name(), generation, arrival,
                            timed_out));
    endtask

    static function int unsigned count_done(fl_req set[$]);
      int unsigned n = 0;
      foreach (set[i]) if (set[i].done) n++;
      return n;
    endfunction

    static function int unsigned count_sent(fl_req set[$]);
      int unsigned n = 0;
      foreach (set[i]) if (set[i].sends > 0) n++;
      return n;
    endfunction

    // Sends requests that close nothing and requires each answered within the bound of its
    // header, without a RETRY
    task expect_prompt_answers(fl_req set[$], longint bound);
      longint last_sent = 0;
      longint start = env.now;
      sync().answer_bound = bound;
      foreach (set[i]) void'(submit(set[i]));
      foreach (set[i]) while (set[i].sends == 0 && env.now - start < 1000) @(posedge vif.clk);
      sync().answer_bound = 0;
      foreach (set[i]) if (set[i].t_sent > last_sent) last_sent = set[i].t_sent;
      while (env.now <= last_sent + bound && count_done(set) < set.size()) @(posedge vif.clk);

      foreach (set[i]) begin
        string name = fl_ref_model::req_name(set[i]);
        if (set[i].sends == 0) env.error($sformatf("%s was never sent", name));
        else if (set[i].retries > 0) env.error($sformatf("%s got RETRY", name));
        else if (!set[i].done)
          env.error($sformatf("%s closes nothing and got no answer within %0d cycles of its header",
                              name, bound));
        else if (set[i].t_done - set[i].t_sent > bound)
          env.error($sformatf("%s closes nothing and was answered %0d cycles after its header, against %0d",
                              name, set[i].t_done - set[i].t_sent, bound));
        else
          $display("fl_tb: %s answered %0d cycles after its header", name,
                   set[i].t_done - set[i].t_sent);
      end
    endtask

    // Wakes seen on SNP, searched from a position of the log

    function int find_bar_wake(int unsigned barrier, logic [15:0] generation, int from);
      for (int i = from; i < env.snp_log.size(); i++)
        if (env.snp_log[i].kind == WAKE_BARRIER && env.snp_log[i].barrier == 8'(barrier) &&
            env.snp_log[i].generation == generation)
          return i;
      return -1;
    endfunction

    function int find_mon_wake(line_addr_t line, int unsigned rid, int from);
      for (int i = from; i < env.snp_log.size(); i++)
        if ((env.snp_log[i].kind == WAKE_MONITOR && env.snp_log[i].line == line &&
             env.snp_log[i].targets[rid]) || env.snp_log[i].kind == WAKE_BROADCAST)
          return i;
      return -1;
    endfunction

    function int find_broadcast(line_addr_t line, int from);
      for (int i = from; i < env.snp_log.size(); i++)
        if (env.snp_log[i].kind == WAKE_BROADCAST && env.snp_log[i].line == line) return i;
      return -1;
    endfunction

    task wait_bar_wake(int unsigned barrier, logic [15:0] generation, longint limit,
                       output int found);
      longint start = env.now;
      found = find_bar_wake(barrier, generation, 0);
      while (found < 0 && env.now - start < limit) begin
        @(posedge vif.clk);
        found = find_bar_wake(barrier, generation, 0);
      end
      if (found < 0)
        env.error($sformatf("no wake for barrier %0d generation %0d within %0d cycles", barrier,
                            generation, limit));
    endtask

    task wait_mon_wake(line_addr_t line, int unsigned rid, int from, longint limit,
                       output int found);
      longint start = env.now;
      found = find_mon_wake(line, rid, from);
      while (found < 0 && env.now - start < limit) begin
        @(posedge vif.clk);
        found = find_mon_wake(line, rid, from);
      end
      if (found < 0)
        env.error($sformatf("no wake for rid %0d on line 0x%0h within %0d cycles", rid, line,
                            limit));
    endtask

    // Lines of one monitor set, with the set of the base line
    function line_addr_t set_mate(line_addr_t base, int unsigned k);
      return base ^ line_addr_t'({8'(k), 8'(k)});
    endfunction

    // A line whose set no earlier call of this test returned
    bit used_set[int];

    function line_addr_t fresh_line(ref int unsigned n);
      line_addr_t line;
      do begin
        line = line_at(n++);
      end while (used_set.exists(int'(monitor_set(line))));
      used_set[int'(monitor_set(line))] = 1'b1;
      return line;
    endfunction

    function longint grant_time(line_addr_t line);
      longint t = -1;
      foreach (env.model.epochs[k])
        if (env.model.epochs[k].era == env.model.era && env.model.epochs[k].line == line &&
            env.model.epochs[k].t_grant > t)
          t = env.model.epochs[k].t_grant;
      return t;
    endfunction

    // Status counters against the wakes seen since the last reset
    task check_counters();
      int unsigned expected[3] = '{sync().bar_wakes, sync().mon_wake_count, sync().broadcast_count};
      foreach (expected[i]) expect_counter(FIRST_WAKE_COUNTER + i, expected[i]);
    endtask

    // Lets every wake out and checks the counters before the usual end of test
    task sync_finish(bit counters = 1'b1);
      env.snp_credit_pct = 100;
      env.snp_credit_cap = 63;
      env.notice_flood_pct = 0;
      wait_idle();
      cycles(200);
      if (counters) check_counters();
      finish_test();
    endtask

    // Barriers

    task test_bar_stale_uninit();
      fl_req r;
      fl_req first;
      fl_req stale[$];
      logic [15:0] g;
      int found;
      sync_start(1'b1, 1'b0);

      // Not initialized, and bad participant counts leave it so
      r = bar_arrive(1, 3, 0);
      run_and_wait(r);
      expect_status(r, ST_ERR_UNSUPPORTED);
      r = bar_init(1, 3, 0, 0);
      run_and_wait(r);
      expect_status(r, ST_ERR_UNSUPPORTED);
      r = bar_init(1, 3, 1025, 1);
      run_and_wait(r);
      expect_status(r, ST_ERR_UNSUPPORTED);
      r = bar_init(1, 3, 2047, 0);
      run_and_wait(r);
      expect_status(r, ST_ERR_UNSUPPORTED);
      r = bar_arrive(2, 3, 0);
      run_and_wait(r);
      expect_status(r, ST_ERR_UNSUPPORTED);

      // Generation 0 after reset
      r = bar_init(1, 3, 2, 0);
      run_and_wait(r);
      expect_info(r, ST_OK, 16'd0, 0, 1'b0);
      g = info_of(r).generation;
      first = bar_arrive(1, 3, g);
      run_and_wait(first);
      expect_info(first, ST_OK, g, 0, 1'b0);

      // Other generations are stale, and the reserved byte is ignored
      stale.push_back(bar_arrive(2, 3, g + 16'd1));
      stale.push_back(bar_arrive(2, 3, g - 16'd1));
      stale.push_back(bar_arrive(2, 3, g ^ 16'h8000));
      foreach (stale[i]) run_and_wait(stale[i]);
      foreach (stale[i]) expect_info(stale[i], ST_BAR_STALE, g, 0, -1);
      r = bar_arrive(2, 3, g);
      r.flit.arg[31:24] = 8'hA5;
      run_and_wait(r);
      expect_info(r, ST_OK, g, 1, 1'b0);
      wait_bar_wake(3, g, 500, found);
      if (found >= 0 && (env.snp_log[found].timed_out || env.snp_log[found].targets != 256'h6))
        env.error($sformatf("barrier 3 wake: timed_out %0d targets %0h", env.snp_log[found].timed_out,
                            env.snp_log[found].targets));

      // Completed, then a timeout
      r = bar_arrive(4, 3, g);
      run_and_wait(r);
      expect_info(r, ST_BAR_STALE, g + 16'd1, 0, 1'b0);
      r = bar_init(1, 3, 3, 1);
      run_and_wait(r);
      expect_info(r, ST_OK, g + 16'd1, 0, 1'b0);
      r = bar_arrive(5, 3, g + 16'd1);
      run_and_wait(r);
      expect_info(r, ST_OK, g + 16'd1, 0, 1'b0);
      wait_bar_wake(3, g + 16'd1, 4000, found);
      if (found >= 0 && (!env.snp_log[found].timed_out || env.snp_log[found].targets != 256'h20))
        env.error("barrier 3 timeout wake has the wrong fields");
      r = bar_arrive(6, 3, g + 16'd1);
      run_and_wait(r);
      expect_info(r, ST_BAR_STALE, g + 16'd2, 0, 1'b1);

      // The ends of the barrier range
      for (int unsigned b = 0; b < 256; b += 255) begin
        r = bar_init(7, b, 1, 0);
        run_and_wait(r);
        r = bar_arrive(8, b, info_of(r).generation);
        run_and_wait(r);
        expect_info(r, ST_OK, 16'd0, 0, 1'b0);
        wait_bar_wake(b, 16'd0, 500, found);
      end
      sync_finish();
    endtask

    task test_bar_init_pending();
      fl_req r;
      fl_req a[$];
      logic [15:0] g;
      int found;
      sync_start(1'b1, 1'b0);

      r = bar_init(1, 20, 4, 0);
      run_and_wait(r);
      g = info_of(r).generation;
      a.push_back(bar_arrive(1, 20, g));
      a.push_back(bar_arrive(2, 20, g));
      foreach (a[i]) run_and_wait(a[i]);

      // INIT closes the generation with its two arrivals
      r = bar_init(3, 20, 3, 0);
      run_and_wait(r);
      expect_info(r, ST_OK, g + 16'd1, 0, 1'b1);
      wait_bar_wake(20, g, 500, found);
      if (found >= 0 && (!env.snp_log[found].timed_out || env.snp_log[found].targets != 256'h6))
        env.error("wake of the generation closed by INIT has the wrong fields");
      r = bar_init(3, 20, 3, 0);
      run_and_wait(r);
      expect_info(r, ST_OK, g + 16'd1, 0, 1'b0);
      r = bar_arrive(4, 20, g);
      run_and_wait(r);
      expect_info(r, ST_BAR_STALE, g + 16'd1, 0, 1'b1);

      a.delete();
      for (int rid = 1; rid <= 3; rid++) a.push_back(submit(bar_arrive(rid, 20, g + 16'd1)));
      foreach (a[i]) wait_done(a[i]);
      wait_bar_wake(20, g + 16'd1, 500, found);
      if (found >= 0 && env.snp_log[found].timed_out)
        env.error("three of three arrivals timed out");

      // INIT stops a running timeout
      r = bar_init(1, 20, 5, 2);
      run_and_wait(r);
      g = info_of(r).generation;
      r = bar_arrive(1, 20, g);
      run_and_wait(r);
      cycles(300);
      r = bar_init(1, 20, 2, 0);
      run_and_wait(r);
      expect_info(r, ST_OK, g + 16'd1, 0, 1'b1);
      cycles(5 * 1024);
      if (find_bar_wake(20, g + 16'd1, 0) >= 0)
        env.error("a generation without arrivals was woken after INIT stopped the timeout");
      a.delete();
      for (int rid = 5; rid <= 6; rid++) a.push_back(submit(bar_arrive(rid, 20, g + 16'd1)));
      foreach (a[i]) wait_done(a[i]);
      wait_bar_wake(20, g + 16'd1, 500, found);
      sync_finish();
    endtask

    // 256 requesters arrive four times each at a barrier of 1,024
    task test_bar_many_participants();
      fl_req r;
      logic [15:0] g;
      int found;
      sync_start(1'b1, 1'b0);
      r = bar_init(0, 77, 1024, 0);
      run_and_wait(r);
      g = info_of(r).generation;
      for (int round = 0; round < 4; round++)
        for (int rid = 0; rid < 256; rid++) void'(submit(bar_arrive(rid, 77, g, rid % 3 == 0)));
      wait_idle();
      wait_bar_wake(77, g, 2000, found);
      if (found >= 0 && (env.snp_log[found].targets != '1 || env.snp_log[found].timed_out))
        env.error($sformatf("barrier 77 wake targets %0h timed_out %0d",
                            env.snp_log[found].targets, env.snp_log[found].timed_out));

      // 1,023 arrivals in random order, then INIT closes the generation
      for (int i = 0; i < 1023; i++)
        void'(submit(bar_arrive($urandom_range(0, 255), 77, g + 16'd1, $urandom_range(0, 1))));
      wait_idle();
      r = bar_init(0, 77, 1024, 0);
      run_and_wait(r);
      expect_info(r, ST_OK, g + 16'd2, 0, 1'b1);
      wait_bar_wake(77, g + 16'd1, 2000, found);
      sync_finish();
    endtask

    // The last arrival is moved across the timeout deadline one cycle at a time
    task sweep_last_arrival(int unsigned barrier, int unsigned timeout, int unsigned first_rid,
                            int unsigned last_rid, int low, int high);
      localparam longint PERIOD = 1024;
      int unsigned B = barrier;
      fl_req r;
      fl_req first;
      fl_req last;
      logic [15:0] g;
      longint phase0;
      longint deadline;
      int found;
      int won[longint];
      int lost[longint];
      longint max_won = -100000;
      longint min_lost = 100000;

      r = bar_init(first_rid, B, 2, timeout);
      run_and_wait(r);
      g = info_of(r).generation;

      // The deadline of a lone arrival, seen from its header
      first = bar_arrive(first_rid, B, g);
      run_and_wait(first);
      phase0 = first.t_sent;
      wait_bar_wake(B, g, (timeout + 3) * PERIOD, found);
      if (found < 0) return;
      deadline = env.snp_log_time[found] - first.t_sent;
      $display("fl_tb: barrier %0d, T %0d: lone arrival times out %0d cycles after its header",
               B, timeout, deadline);
      g++;

      for (int delta = low; delta <= high; delta++) begin
        longint start;
        longint rel;
        int from = env.snp_log.size();

        // Same phase against the 1,024-cycle timeout period for every trial
        start = env.now + 16;
        start += (PERIOD - ((start - phase0) % PERIOD)) % PERIOD;
        wait_until(start - 1);
        first = submit(bar_arrive(first_rid, B, g));
        wait_sent(first, start);
        wait_until(first.t_sent + deadline + delta - 1);
        last = submit(bar_arrive(last_rid, B, g));
        wait_done(first);
        wait_done(last);
        found = -1;
        while (found < 0 && env.now < first.t_sent + (timeout + 3) * PERIOD) begin
          found = find_bar_wake(B, g, from);
          @(posedge vif.clk);
        end
        if (found < 0) begin
          env.error($sformatf("no wake for generation %0d", g));
          break;
        end
        rel = last.t_sent - first.t_sent - deadline;
        if (last.rsp.status == ST_OK) begin
          won[rel]++;
          if (rel > max_won) max_won = rel;
          if (env.snp_log[found].timed_out)
            env.error($sformatf("generation %0d: last arrival accepted but the wake says timed out", g));
        end else begin
          lost[rel]++;
          if (rel < min_lost) min_lost = rel;
          expect_info(last, ST_BAR_STALE, g + 16'd1, 0, 1'b1);
          if (!env.snp_log[found].timed_out)
            env.error($sformatf("generation %0d: last arrival stale but the wake says completed", g));
          deadline = env.snp_log_time[found] - first.t_sent;
        end
        g++;
      end

      $display("fl_tb: last arrival accepted up to %0d cycles and stale from %0d cycles after the lone-arrival deadline",
               max_won, min_lost);
      foreach (won[k]) $display("fl_tb:   offset %0d accepted %0d", k, won[k]);
      foreach (lost[k]) $display("fl_tb:   offset %0d stale %0d", k, lost[k]);
      if (won.size() == 0 || lost.size() == 0)
        env.error("the sweep did not see both outcomes of the race");
      for (longint k = min_lost - 4; k <= max_won + 4; k++)
        if (!won.exists(k) && !lost.exists(k))
          env.error($sformatf("the sweep never placed the last arrival at offset %0d", k));
    endtask

    task test_bar_timeout_race();
      sync_start(1'b1, 1'b0);
      sweep_last_arrival(41, 1, 1, 2, -48, 16);
      sync_finish();
    endtask

    // The same sweep on other barriers, timeouts and requesters, so that the last arrival
    // meets the sweeper's visit in every phase of the barrier frame
    task test_bar_timeout_frame_sweep();
      sync_start(1'b1, 1'b0);
      sweep_last_arrival(0, 1, 3, 4, -24, 12);
      sweep_last_arrival(200, 2, 5, 6, -24, 12);
      sweep_last_arrival(NUM_BAR - 1, 1, 7, 1, -24, 12);
      sweep_last_arrival(94, 3, 2, 8, -24, 12);
      sync_finish();
    endtask

    // Barrier requests sent as reset ends wait for the clear and are then answered
    task test_bar_after_reset();
      fl_req early[$];
      fl_req r;
      fl_req ordered_init;
      fl_req ordered_arrive;
      sync().bar_present = 1'b1;
      env.model.bar_present = 1'b1;
      early.push_back(submit(bar_init(1, 9, 2, 0, 1'b1)));
      early.push_back(submit(bar_arrive(1, 9, 0, 1'b1)));
      early.push_back(submit(bar_arrive(2, 9, 0)));
      early.push_back(submit(bar_init(3, 10, 1, 0)));
      early.push_back(submit(bar_arrive(4, 11, 0)));
      start_test();
      note_features();
      if (!features[2]) begin
        env.error("FEATURES says there are no barriers");
        finish_test();
      end
      foreach (early[i]) wait_done(early[i], 2000);
      expect_info(early[0], ST_OK, 16'd0, 0, 1'b0);
      expect_info(early[1], ST_OK, 16'd0, -1, 1'b0);
      expect_status(early[4], ST_ERR_UNSUPPORTED);
      $display("fl_tb: first barrier answer %0d cycles after the first REQ credit",
               early[0].t_done - env.req_first_credit);

      // A reset with barrier requests in flight
      for (int i = 0; i < 40; i++) void'(submit(bar_arrive($urandom_range(1, 8), 9, 16'($urandom_range(0, 3)))));
      void'(submit(bar_init(5, 12, 3, 1)));
      cycles(12);
      reset_unit();

      // Initialized before the reset, not after it
      r = submit(bar_arrive(6, 9, 0));
      ordered_init = submit(bar_init(7, 13, 1, 0, 1'b1));
      ordered_arrive = submit(bar_arrive(7, 13, 0, 1'b1));
      wait_done(r, 2000);
      wait_done(ordered_arrive, 2000);
      expect_status(r, ST_ERR_UNSUPPORTED);
      expect_info(ordered_init, ST_OK, 16'd0, 0, 1'b0);
      expect_info(ordered_arrive, ST_OK, 16'd0, 0, 1'b0);
      sync_finish();
    endtask

    // Many generations of one barrier, past the 16-bit wrap
    task test_bar_generation_wrap();
      fl_req r;
      int unsigned count = 65536 + 64;
      void'($value$plusargs("arrivals=%d", count));
      sync_start(1'b1, 1'b0);
      r = bar_init(1, 200, 1, 0);
      run_and_wait(r);
      for (int unsigned i = 0; i < count; i++) begin
        void'(submit(bar_arrive(1, 200, 16'(i), 1'b1)));
        if (i % 256 == 255) while (env.busy() > 512) @(posedge vif.clk);
      end
      wait_idle(2000000);
      r = bar_arrive(2, 200, 16'(count));
      run_and_wait(r);
      expect_info(r, ST_OK, 16'(count), 0, 1'b0);
      sync_finish();
    endtask

    // One-participant barriers closed while SNP credits are withheld run out of wake room.
    // Requests to other barriers that close nothing must still be answered at once.
    task test_bar_close_waits_alone();
      localparam int unsigned CLOSERS = 96;
      localparam int unsigned OPEN_BARRIER = 120;
      localparam int unsigned FRESH_BARRIER = 121;
      fl_req inits[$];
      fl_req closers[$];
      fl_req probes[$];
      fl_req closing_init;
      int unsigned answered = 0;
      int unsigned sent = 0;
      int found;
      longint quiet_since;
      sync_start(1'b1, 1'b0);

      for (int b = 0; b < CLOSERS; b++) inits.push_back(submit(bar_init(1, b, 1, 0)));
      inits.push_back(submit(bar_init(1, OPEN_BARRIER, 5, 0)));
      wait_idle();
      foreach (inits[i]) expect_info(inits[i], ST_OK, 16'd0, 0, 0);

      // Closing arrivals until they stop being answered
      env.snp_credit_pct = 0;
      cycles(20);
      for (int b = 0; b < CLOSERS; b++) closers.push_back(submit(bar_arrive(2, b, 16'd0)));
      quiet_since = env.now;
      while (env.now - quiet_since < 200) begin
        int unsigned done_now = count_done(closers);
        int unsigned sent_now = count_sent(closers);
        @(posedge vif.clk);
        if (done_now != answered || sent_now != sent) quiet_since = env.now;
        answered = done_now;
        sent = sent_now;
      end
      $display("fl_tb: %0d of %0d closing arrivals sent and %0d answered while SNP credits were withheld",
               sent, CLOSERS, answered);
      if (answered == CLOSERS)
        env.error("every closing arrival was answered, so the wake queue never ran out of room");

      // First arrival, stale arrival and INIT without arrivals
      probes.push_back(bar_arrive(3, OPEN_BARRIER, 16'd0));
      probes.push_back(bar_arrive(3, OPEN_BARRIER, 16'd7));
      probes.push_back(bar_init(3, FRESH_BARRIER, 2, 0));
      expect_prompt_answers(probes, BAR_ANSWER_BOUND);
      expect_info(probes[0], ST_OK, 16'd0, 0, 0);
      expect_info(probes[1], ST_BAR_STALE, 16'd0, 0, -1);
      expect_info(probes[2], ST_OK, 16'd0, 0, 0);

      // An INIT that closes a generation may wait like a closing arrival
      closing_init = submit(bar_init(3, OPEN_BARRIER, 5, 0));
      cycles(100);

      // Every close completes once wakes flow
      env.snp_credit_pct = 100;
      wait_idle();
      cycles(200);
      foreach (closers[i]) expect_info(closers[i], ST_OK, 16'd0, 0, 0);
      expect_info(closing_init, ST_OK, 16'd1, 0, 1);
      for (int b = 0; b < CLOSERS; b++) begin
        int unsigned wakes = 0;
        foreach (env.snp_log[i])
          if (env.snp_log[i].kind == WAKE_BARRIER && env.snp_log[i].barrier == 8'(b)) begin
            wakes++;
            if (env.snp_log[i].generation != 16'd0 || env.snp_log[i].timed_out ||
                env.snp_log[i].targets != 256'h4)
              env.error($sformatf("barrier %0d wake: generation %0d timed_out %0d targets %0h", b,
                                  env.snp_log[i].generation, env.snp_log[i].timed_out,
                                  env.snp_log[i].targets));
          end
        if (wakes != 1) env.error($sformatf("barrier %0d: %0d wakes, expected one", b, wakes));
      end
      found = find_bar_wake(OPEN_BARRIER, 16'd0, 0);
      if (found < 0 || !env.snp_log[found].timed_out || env.snp_log[found].targets != 256'h8)
        env.error($sformatf("barrier %0d: no timed-out wake to requester 3 after the closing INIT",
                            OPEN_BARRIER));
      sync_finish();
    endtask

    // Monitors

    task test_mon_wake_basic();
      fl_req arms[$];
      fl_req r;
      line_addr_t line = line_at(3000);
      line_addr_t other = line_at(3001);
      line_addr_t remote = line_at(3002);
      int from;
      int found;
      sync_start(1'b0, 1'b1);

      // Four requesters armed, then one atomic
      for (int rid = 1; rid <= 4; rid++) arms.push_back(submit(mon_req(rid, OP_MON_ARM, line)));
      foreach (arms[i]) wait_done(arms[i]);
      foreach (arms[i]) expect_status(arms[i], ST_OK);
      from = env.snp_log.size();
      run_and_wait(add_to(9, line));
      wait_mon_wake(line, 1, from, 500, found);
      if (found >= 0 && env.snp_log[found].targets != 256'h1E)
        env.error($sformatf("wake for line 0x%0h targets %0h, four requesters armed", line,
                            env.snp_log[found].targets));
      cycles(50);
      for (int i = from; i < env.snp_log.size(); i++)
        if (i != found && env.snp_log[i].kind == WAKE_MONITOR)
          env.error("a second monitor wake for one atomic");

      // DISARM, then a home-write notice
      arms.delete();
      for (int rid = 1; rid <= 3; rid++) arms.push_back(submit(mon_req(rid, OP_MON_ARM, line)));
      foreach (arms[i]) wait_done(arms[i]);
      run_and_wait(mon_req(3, OP_MON_DISARM, line));
      run_and_wait(mon_req(4, OP_MON_DISARM, line));
      from = env.snp_log.size();
      env.notice_request.push_back(line);
      wait_mon_wake(line, 1, from, 500, found);
      if (found >= 0 && env.snp_log[found].targets != 256'h6)
        $display("fl_tb: notice wake targets %0h after rid 3 disarmed", env.snp_log[found].targets);

      // Entries of one requester on two lines
      run_and_wait(mon_req(1, OP_MON_ARM, line));
      run_and_wait(mon_req(1, OP_MON_ARM, other));
      run_and_wait(mon_req(1, OP_MON_ARM, other));
      from = env.snp_log.size();
      run_and_wait(make_scalar(10, OP_CAS, 1'b0, SZ_4, {other, 6'd0}, 128'h1234_5678,
                               128'h1));
      wait_mon_wake(other, 1, from, 500, found);
      from = env.snp_log.size();
      run_and_wait(make_vec(11, OP_XOR, 1'b0, SZ_4, line, 64'hF0, '1));
      wait_mon_wake(line, 1, from, 500, found);

      // A notice for a line the unit never held
      run_and_wait(mon_req(5, OP_MON_ARM, remote));
      from = env.snp_log.size();
      env.notice_request.push_back(remote);
      wait_mon_wake(remote, 5, from, 500, found);

      // Ordered ARM then an atomic of the same stream
      r = submit(mon_req(6, OP_MON_ARM, line, 1'b1));
      from = env.snp_log.size();
      void'(submit(add_to(6, line, 1'b1)));
      wait_idle();
      wait_mon_wake(line, 6, from, 500, found);
      sync_finish();
    endtask

    task test_mon_overflow();
      fl_req arms[$];
      line_addr_t base = line_at(3100);
      int from;
      int found;
      sync_start(1'b0, 1'b1);

      // Four ways taken, the fifth ARM overflows the set
      for (int k = 0; k < 5; k++) arms.push_back(submit(mon_req(1 + k, OP_MON_ARM, set_mate(base, k))));
      foreach (arms[i]) wait_done(arms[i]);
      from = env.snp_log.size();
      run_and_wait(add_to(20, set_mate(base, 1)));
      cycles(100);
      if (find_broadcast(set_mate(base, 1), from) < 0)
        env.error($sformatf("no broadcast for line 0x%0h of an overflowed set", set_mate(base, 1)));

      // The set is empty again
      run_and_wait(mon_req(6, OP_MON_ARM, set_mate(base, 5)));
      from = env.snp_log.size();
      run_and_wait(add_to(20, set_mate(base, 5)));
      wait_mon_wake(set_mate(base, 5), 6, from, 500, found);
      if (found >= 0 && env.snp_log[found].kind != WAKE_MONITOR)
        env.error("wake after the overflow was cleared is not a monitor wake");

      // One requester overflows a set on its own
      arms.delete();
      for (int k = 8; k < 14; k++) arms.push_back(submit(mon_req(7, OP_MON_ARM, set_mate(base, k))));
      foreach (arms[i]) wait_done(arms[i]);
      from = env.snp_log.size();
      env.notice_request.push_back(set_mate(base, 13));
      cycles(100);
      if (find_broadcast(set_mate(base, 13), from) < 0)
        env.error("no broadcast after one requester overflowed a set");
      sync_finish();
    endtask

    // An ARM of an overflowed set waits in the queue behind the lookup that clears the set
    task test_mon_overflow_queued_arm();
      int unsigned n = 3300;
      int unsigned held = 0;
      env.snp_credit_cap = 1;
      sync_start(1'b0, 1'b1);
      for (int stuck = 0; stuck <= 6; stuck++) begin
        line_addr_t base = fresh_line(n);
        line_addr_t blockers[$];
        fl_req arms[$];
        fl_req x;
        fl_req late_arm;
        fl_req y = null;
        for (int k = 0; k < stuck + 1; k++) blockers.push_back(fresh_line(n));

        // Own the lines first, so grants play no part
        for (int k = 0; k <= 5; k++) void'(submit(add_to(30, set_mate(base, k))));
        foreach (blockers[k]) void'(submit(add_to(30, blockers[k])));
        wait_idle();
        for (int k = 0; k < 5; k++) arms.push_back(submit(mon_req(1 + k, OP_MON_ARM, set_mate(base, k))));
        foreach (blockers[k]) arms.push_back(submit(mon_req(10 + k, OP_MON_ARM, blockers[k])));
        foreach (arms[i]) wait_done(arms[i]);

        // Wakes that cannot leave hold the lookups behind them
        env.snp_credit_pct = 0;
        cycles(10);
        foreach (blockers[k]) void'(submit(add_to(31, blockers[k])));
        wait_idle();
        x = submit(add_to(32, set_mate(base, 1)));
        wait_done(x);
        late_arm = submit(mon_req(6, OP_MON_ARM, set_mate(base, 5)));

        // A full queue holds the ARM at the tracker instead, which is not the case sought
        wait_for(late_arm, 300);
        if (late_arm.done) begin
          held++;
          y = submit(add_to(33, set_mate(base, 5)));
          wait_done(y);
        end
        cycles(20);
        env.snp_credit_pct = 100;
        wait_done(late_arm);
        if (!late_arm.done || y == null) run_and_wait(add_to(33, set_mate(base, 5)));
        cycles(300);
      end
      $display("fl_tb: %0d of 7 late ARMs answered while the clearing lookup was held", held);
      if (held == 0) env.error("no late ARM was answered while the lookup ahead of it was held");
      sync_finish();
    endtask

    // SNP credits withheld while atomics hit watched lines and notices flood
    task test_mon_full_queue();
      line_addr_t lines[$];
      int unsigned pending_broadcasts = 0;
      env.snp_credit_cap = 2;
      sync_start(1'b0, 1'b1);
      for (int i = 0; i < 24; i++) lines.push_back(line_at(3600 + i));
      env.notice_lines = lines;
      env.core_rate_permille = 20;
      for (int round = 0; round < 6; round++) begin
        for (int rid = 1; rid <= 40; rid++)
          void'(submit(mon_req(rid, OP_MON_ARM, lines[$urandom_range(0, lines.size() - 1)])));
        wait_idle();
        env.snp_credit_pct = 0;
        env.notice_flood_pct = 60;
        for (int i = 0; i < 300; i++)
          void'(submit(random_int_op(41 + i % 8, lines[$urandom_range(0, lines.size() - 1)],
                                     $urandom_range(0, 3) == 0)));
        cycles(1500);
        env.notice_flood_pct = 0;
        wait_idle();
        env.snp_credit_pct = round % 2 == 0 ? 100 : 10;
        cycles(1500);
      end
      foreach (env.snp_log[i])
        if (env.snp_log[i].kind == WAKE_BROADCAST && env.snp_log[i].line == '0)
          pending_broadcasts++;
      $display("fl_tb: %0d pending broadcasts", pending_broadcasts);
      if (pending_broadcasts == 0) env.error("the monitor queue never filled");
      sync_finish();
    endtask

    // ARM header moved across the grant of its line, with the set empty
    task test_mon_arm_grant_same_cycle();
      int unsigned n = 3800;
      int offsets[int];
      sync_start(1'b0, 1'b1);
      for (int delta = -16; delta <= 8; delta++) begin
        line_addr_t line = fresh_line(n);
        fl_req first;
        fl_req arm;
        int unsigned acquires = env.cnt_acquire;
        longint t_release;
        longint t_grant;
        env.hold_line[line] = 1'b1;
        env.latency_of_line[line] = 20;
        first = submit(add_to(20, line));
        while (env.cnt_acquire == acquires) @(posedge vif.clk);
        cycles(30);
        t_release = env.now + 20;
        if (delta < 0) begin
          wait_until(t_release + delta - 1);
          arm = submit(mon_req(21, OP_MON_ARM, line));
          wait_until(t_release);
          env.hold_line.delete(line);
        end else begin
          wait_until(t_release);
          env.hold_line.delete(line);
          wait_until(t_release + delta - 1);
          arm = submit(mon_req(21, OP_MON_ARM, line));
        end
        wait_done(first);
        wait_done(arm);
        t_grant = grant_time(line);
        offsets[int'(arm.t_sent - t_grant)]++;
        run_and_wait(add_to(22, line));
        cycles(40);
      end
      foreach (offsets[k]) $display("fl_tb: ARM header %0d cycles after the grant: %0d trials", k,
                                    offsets[k]);
      sync_finish();
    endtask

    // ARM held in the queue by wakes that cannot leave while its line is granted
    task test_mon_arm_queued_grant();
      int unsigned n = 4000;
      int unsigned queued = 0;
      env.snp_credit_cap = 1;
      sync_start(1'b0, 1'b1);
      for (int stuck = 1; stuck <= 8; stuck *= 2)
        for (int wait_cycles = 0; wait_cycles <= 12; wait_cycles += 4) begin
          line_addr_t line = fresh_line(n);
          line_addr_t blockers[$];
          fl_req arms[$];
          fl_req first;
          fl_req arm;
          int unsigned acquires = env.cnt_acquire;
          for (int k = 0; k < stuck; k++) blockers.push_back(fresh_line(n));
          foreach (blockers[k]) void'(submit(add_to(30, blockers[k])));
          wait_idle();
          foreach (blockers[k]) arms.push_back(submit(mon_req(40 + k, OP_MON_ARM, blockers[k])));
          foreach (arms[i]) wait_done(arms[i]);

          env.hold_line[line] = 1'b1;
          env.latency_of_line[line] = 20;
          first = submit(add_to(20, line));
          while (env.cnt_acquire == acquires) @(posedge vif.clk);
          cycles(30);
          env.snp_credit_pct = 0;
          cycles(10);
          foreach (blockers[k]) void'(submit(add_to(31, blockers[k])));
          cycles(30);
          arm = submit(mon_req(21, OP_MON_ARM, line));
          cycles(wait_cycles);
          env.hold_line.delete(line);
          wait_done(first);
          wait_for(arm, 300);
          if (arm.done) begin
            queued++;
            run_and_wait(add_to(22, line));
          end
          cycles(20);
          env.snp_credit_pct = 100;
          wait_done(arm);
          run_and_wait(add_to(23, line));
          cycles(200);
        end
      $display("fl_tb: %0d of 16 ARMs answered while wakes were held and their line was granted",
               queued);
      if (queued == 0) env.error("no ARM was answered while the monitor queue was held");
      sync_finish();
    endtask

    // ARM meeting a stream of commits on its line, which another requester watches
    task test_mon_arm_commit_same_cycle();
      line_addr_t line = line_at(4200);
      sync_start(1'b0, 1'b1);
      run_and_wait(add_to(30, line));
      for (int position = 0; position < 16; position++) begin
        fl_req arm;
        run_and_wait(mon_req(1, OP_MON_ARM, line));
        for (int i = 0; i < 16; i++) begin
          if (i == position) arm = submit(mon_req(2, OP_MON_ARM, line));
          void'(submit(add_to(40 + i % 4, line)));
        end
        wait_done(arm);
        wait_idle();
        run_and_wait(add_to(50, line));
        cycles(40);
      end
      sync_finish();
    endtask

    // Wakes queued while SNP credits are withheld all leave once they return
    task test_mon_snp_credit_return();
      int unsigned seen_before;
      fl_req arms[$];
      env.snp_credit_cap = 1;
      sync_start(1'b0, 1'b1);
      for (int round = 0; round < 3; round++) begin
        arms.delete();
        for (int rid = 1; rid <= 8; rid++) arms.push_back(submit(mon_req(rid, OP_MON_ARM, line_at(4300 + rid))));
        foreach (arms[i]) wait_done(arms[i]);
        env.snp_credit_pct = 0;
        cycles(20);
        seen_before = env.snp_log.size();
        for (int rid = 1; rid <= 8; rid++) void'(submit(add_to(20, line_at(4300 + rid))));
        wait_idle();
        cycles(500);
        if (env.snp_log.size() > seen_before + 1)
          env.error($sformatf("%0d wakes left while SNP credits were withheld",
                              env.snp_log.size() - seen_before));
        env.snp_credit_pct = round == 1 ? 3 : 100;
        cycles(round == 1 ? 1500 : 200);
        if (env.snp_log.size() < seen_before + 8)
          env.error($sformatf("only %0d of 8 wakes left after credits returned",
                              env.snp_log.size() - seen_before));
      end
      sync_finish();
    endtask

    // Ordered streams mixing atomics, barrier arrivals and monitor requests
    task test_sync_ordered_mix();
      line_addr_t lines[6];
      fl_req r;
      logic [15:0] gens[int];
      sync_start(1'b1, 1'b1);
      foreach (lines[i]) lines[i] = line_at(4400 + i);
      for (int rid = 1; rid <= 4; rid++) begin
        r = bar_init(rid, 100 + rid, 1, 0);
        run_and_wait(r);
        gens[rid] = info_of(r).generation;
      end
      r = bar_init(9, 110, 4, 0);
      run_and_wait(r);
      for (int i = 0; i < 60; i++)
        for (int rid = 1; rid <= 4; rid++) begin
          line_addr_t line = lines[$urandom_range(0, 5)];
          int unsigned pick = $urandom_range(0, 99);
          if (pick < 45) r = random_int_op(rid, line, 1'b1, 15, 0);
          else if (pick < 55) r = make_req(rid, OP_READ, 1'b1, SZ_8, {line, 6'd0}, 1'b1);
          else if (pick < 70) r = mon_req(rid, OP_MON_ARM, line, 1'b1);
          else if (pick < 75) r = mon_req(rid, OP_MON_DISARM, line, 1'b1);
          else r = bar_arrive(rid, 100 + rid, gens[rid]++, 1'b1);
          void'(submit(r));
        end
      for (int rid = 1; rid <= 4; rid++) void'(submit(bar_arrive(rid, 110, 16'd0, 1'b1)));
      wait_idle();
      sync_finish();
    endtask

    // Barriers, monitors and atomics at random, with resets in mid-traffic
    task test_sync_rand();
      line_addr_t lines[$];
      int unsigned participants[8];
      logic [15:0] believed[8];
      int resets = $urandom_range(1, 2);
      int reset_round[int];
      fl_req bar_reqs[$];
      sync_start(1'b1, 1'b1);
      for (int i = 0; i < 12; i++) lines.push_back(line_at(4500 + i));
      env.notice_lines = lines;
      random_knobs();
      env.grant_error_pct = 0;
      env.notice_flood_pct = 3;
      for (int i = 0; i < resets; i++) reset_round[$urandom_range(5, 35)] = 1;

      for (int round = 0; round < 40; round++) begin
        if (round == 0 || reset_round.exists(round)) begin
          if (round != 0) begin
            reset_unit($urandom_range(1, 6));
            believed = '{default: 16'd0};
          end
          for (int b = 0; b < 8; b++) begin
            participants[b] = $urandom_range(1, 6);
            void'(submit(bar_init(60, b, participants[b], $urandom_range(0, 2))));
          end
        end

        // What the requesters know of each barrier
        foreach (bar_reqs[i])
          if (bar_reqs[i].done && !bar_reqs[i].lost && bar_reqs[i].era == env.model.era &&
              bar_reqs[i].rsp.status inside {ST_OK, ST_BAR_STALE})
            believed[bar_reqs[i].flit.arg[7:0]] = info_of(bar_reqs[i]).generation;
        bar_reqs = bar_reqs.find(x) with (!x.done && !x.lost);

        for (int i = 0; i < 30; i++) begin
          int unsigned rid = $urandom_range(1, 16);
          line_addr_t line = lines[$urandom_range(0, lines.size() - 1)];
          int unsigned pick = $urandom_range(0, 99);
          fl_req r;
          if (pick < 45) r = random_int_op(rid, line, $urandom_range(0, 3) == 0);
          else if (pick < 60) r = mon_req(rid, OP_MON_ARM, line, $urandom_range(0, 3) == 0);
          else if (pick < 65) r = mon_req(rid, OP_MON_DISARM, line);
          else if (pick < 95) begin
            int unsigned b = $urandom_range(0, 7);
            r = bar_arrive(rid, b, believed[b] + 16'($urandom_range(0, 5) == 0),
                           $urandom_range(0, 3) == 0);
            bar_reqs.push_back(r);
          end else begin
            int unsigned b = $urandom_range(0, 7);
            r = bar_init(rid, b, $urandom_range(1, 6), $urandom_range(0, 2));
            bar_reqs.push_back(r);
          end
          void'(submit(r));
        end
        cycles($urandom_range(100, 400));
      end
      env.core_rate_permille = 0;
      wait_idle();
      cycles(5 * 1024);
      sync_finish();
    endtask

    // Status counters of wakes, and their clear at reset
    task test_sync_counters();
      fl_req r;
      fl_req a[$];
      logic [31:0] value;
      logic [15:0] g;
      line_addr_t base = line_at(4700);
      int found;
      sync_start(1'b1, 1'b1);

      r = bar_init(1, 30, 2, 1);
      run_and_wait(r);
      g = info_of(r).generation;
      for (int i = 0; i < 3; i++) begin
        a.delete();
        a.push_back(submit(bar_arrive(1, 30, g)));
        a.push_back(submit(bar_arrive(2, 30, g)));
        foreach (a[j]) wait_done(a[j]);
        g++;
      end
      run_and_wait(bar_arrive(3, 30, g));
      wait_bar_wake(30, g, 4 * 1024, found);
      g++;
      run_and_wait(bar_arrive(3, 30, g));
      run_and_wait(bar_init(1, 30, 4, 0));

      for (int rid = 1; rid <= 3; rid++) run_and_wait(mon_req(rid, OP_MON_ARM, set_mate(base, rid)));
      for (int rid = 1; rid <= 3; rid++) run_and_wait(add_to(20, set_mate(base, rid)));
      for (int k = 0; k < 5; k++) run_and_wait(mon_req(4, OP_MON_ARM, set_mate(base, 10 + k)));
      env.notice_request.push_back(set_mate(base, 12));
      wait_idle();
      cycles(200);
      check_counters();

      reset_unit();
      cycles(300);
      for (int i = 0; i < 3; i++) begin
        logic [11:0] addr = i == 0 ? BAR_WAKE_COUNTER : i == 1 ? MON_WAKE_COUNTER : BROADCAST_COUNTER;
        read_reg(addr, value);
        if (value != 0) env.error($sformatf("counter at 0x%03h reads %0d after reset", addr, value));
      end
      run_and_wait(mon_req(1, OP_MON_ARM, base));
      run_and_wait(add_to(20, base));
      sync_finish();
    endtask


    // The sync model against scripted histories, good and bad

    int unsigned next_txn = 0;

    function req_flit_t script_req(fl_sync_model m, int unsigned rid, opcode_e op,
                                   logic [31:0] arg, line_addr_t line, longint t,
                                   bit ordered = 1'b0);
      req_flit_t f = '0;
      f.opcode = op;
      f.ordered = ordered;
      f.rid = req_id_t'(rid);
      f.txn = txn_id_t'(next_txn++);
      f.arg = arg;
      f.addr = {line, 6'd0};
      f.size = SZ_8;
      m.on_request(f, t);
      return f;
    endfunction

    function void script_rsp(fl_sync_model m, req_flit_t f, status_e status, longint t,
                             logic [15:0] generation = 0, int unsigned arrival = 0,
                             bit timed_out = 0);
      rsp_flit_t r = '0;
      bar_info_t info = '0;
      r.kind = RSP_COMP;
      r.rid = f.rid;
      r.txn = f.txn;
      r.status = status;
      if (is_int_op(f.opcode)) r.epoch = 24'd1;
      if (f.opcode inside {OP_BAR_INIT, OP_BAR_ARRIVE} && status != ST_ERR_UNSUPPORTED) begin
        info.generation = generation;
        info.arrival = 11'(arrival);
        info.timed_out = timed_out;
        r.sync_info = info;
      end
      m.on_response(f, r, t);
    endfunction

    function void script_wake(fl_sync_model m, wake_kind_e kind, int unsigned barrier,
                              logic [15:0] generation, bit timed_out, line_addr_t line,
                              logic [NUM_REQ-1:0] targets, longint t);
      snp_flit_t w = '0;
      w.kind = kind;
      w.barrier = 8'(barrier);
      w.generation = generation;
      w.timed_out = timed_out;
      w.line = line;
      w.targets = targets;
      m.on_wake(w, t);
    endfunction

    function fl_sync_model fresh_model();
      fl_sync_model m = new();
      m.bar_present = 1'b1;
      m.mon_present = 1'b1;
      m.max_messages = 0;
      return m;
    endfunction

    function void script_expect(fl_sync_model m, string name, bit bad);
      m.check_all();
      if (bad && m.errors == 0) env.error($sformatf("sync model accepts a bad history: %s", name));
      if (!bad && m.errors != 0)
        env.error($sformatf("sync model rejects a good history: %s (%s)", name, m.first_error));
    endfunction

    function void script_barrier(string name, int unsigned variant, bit bad);
      fl_sync_model m = fresh_model();
      req_flit_t i = script_req(m, 1, OP_BAR_INIT, {13'(variant >= 4), 11'd2, 8'd5}, '0, 100);
      req_flit_t a;
      req_flit_t b;
      script_rsp(m, i, ST_OK, 120, 16'hFFFF);
      a = script_req(m, 1, OP_BAR_ARRIVE, {8'd0, 16'hFFFF, 8'd5}, '0, 200);
      script_rsp(m, a, ST_OK, 210, 16'hFFFF, 0);
      b = script_req(m, 2, OP_BAR_ARRIVE, {8'd0, 16'hFFFF, 8'd5}, '0, 300);
      unique case (variant)
        0: begin
          script_rsp(m, b, ST_OK, 310, 16'hFFFF, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 0, '0, 256'h6, 305);
        end
        1: begin
          script_rsp(m, b, ST_OK, 310, 16'hFFFF, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 0, '0, 256'h6, 305);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 1, '0, 256'h6, 400);
        end
        2: begin
          script_rsp(m, b, ST_OK, 310, 16'hFFFF, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 0, '0, 256'h2, 305);
        end
        3: script_rsp(m, b, ST_OK, 310, 16'hFFFF, 0);
        4: begin
          script_rsp(m, b, ST_BAR_STALE, 1600, 16'h0000, 0, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 1, '0, 256'h2, 1500);
        end
        5: begin
          script_rsp(m, b, ST_OK, 310, 16'hFFFF, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 1, '0, 256'h6, 1500);
        end
        6: begin
          script_rsp(m, b, ST_BAR_STALE, 1000, 16'h0000, 0, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 1, '0, 256'h2, 900);
        end
        7: begin
          script_rsp(m, b, ST_BAR_STALE, 4000, 16'h0000, 0, 1);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 1, '0, 256'h2, 210 + 3 * 1024 + 400);
        end
        8: begin
          script_rsp(m, b, ST_BAR_STALE, 1600, 16'h0000, 0, 0);
          script_wake(m, WAKE_BARRIER, 5, 16'hFFFF, 1, '0, 256'h2, 1500);
        end
        default: ;
      endcase
      m.now = 20000;
      script_expect(m, name, bad);
    endfunction

    function void script_monitor(string name, int unsigned variant, bit bad);
      fl_sync_model m = fresh_model();
      line_addr_t line = 42'h123_4567;
      req_flit_t arm = script_req(m, 1, OP_MON_ARM, '0, line, 10);
      req_flit_t x;
      script_rsp(m, arm, ST_OK, 20);
      unique case (variant)
        0: begin
          x = script_req(m, 2, OP_ADD, '0, line, 30);
          script_rsp(m, x, ST_OK, 40);
          script_wake(m, WAKE_MONITOR, 0, 0, 0, line, 256'h2, 45);
        end
        1: begin
          x = script_req(m, 2, OP_ADD, '0, line, 30);
          script_rsp(m, x, ST_OK, 40);
        end
        2: begin
          x = script_req(m, 1, OP_MON_DISARM, '0, line, 25);
          script_rsp(m, x, ST_OK, 30);
          x = script_req(m, 2, OP_ADD, '0, line, 35);
          script_rsp(m, x, ST_OK, 45);
        end
        3: begin
          x = script_req(m, 2, OP_ADD, '0, line, 30);
          script_rsp(m, x, ST_OK, 40);
          script_wake(m, WAKE_BROADCAST, 0, 0, 0, '0, '1, 60);
        end
        4: begin
          script_wake(m, WAKE_BROADCAST, 0, 0, 0, '0, '1, 25);
          x = script_req(m, 2, OP_ADD, '0, line, 30);
          script_rsp(m, x, ST_OK, 40);
        end
        5: m.on_notice(line, 30);
        6: script_wake(m, WAKE_MONITOR, 0, 0, 0, line, 256'h6, 45);
        7: begin
          x = script_req(m, 2, OP_ADD, '0, line, 15);
          script_rsp(m, x, ST_OK, 25);
        end
        8: begin
          x = script_req(m, 2, OP_ADD, '0, line ^ 42'h101, 5);
          script_rsp(m, x, ST_OK, 8);
          script_wake(m, WAKE_BROADCAST, 0, 0, 0, line ^ 42'h101, '1, 25);
          x = script_req(m, 2, OP_ADD, '0, line, 30);
          script_rsp(m, x, ST_OK, 40);
        end
        9: begin
          m.note_drain(line, 5, 40);
          script_wake(m, WAKE_MONITOR, 0, 0, 0, line, 256'h2, 38);
          m.on_notice(line, 39);
        end
        10: begin
          m.note_drain(line, 2, 8);
          script_wake(m, WAKE_MONITOR, 0, 0, 0, line, 256'h2, 38);
          m.on_notice(line, 39);
        end
        default: ;
      endcase
      script_expect(m, name, bad);
    endfunction

    // A DISARM of rid 1 sent before its ARM and answered after the ARM's header, then an
    // atomic after both answers with no wake
    function void script_disarm(string name, int unsigned variant, bit bad);
      fl_sync_model m = fresh_model();
      line_addr_t line = 42'h123_4567;
      req_flit_t disarm = script_req(m, 1, OP_MON_DISARM, '0, line, 10, variant != 0);
      req_flit_t arm;
      req_flit_t x;
      if (variant == 2) script_rsp(m, disarm, ST_OK, 15);
      arm = script_req(m, 1, OP_MON_ARM, '0, line, 20, variant == 1);
      if (variant == 1) script_rsp(m, disarm, ST_OK, 25);
      script_rsp(m, arm, ST_OK, 30);
      if (variant == 0) script_rsp(m, disarm, ST_OK, 35);
      x = script_req(m, 2, OP_ADD, '0, line, 40);
      script_rsp(m, x, ST_OK, 50);
      script_expect(m, name, bad);
    endfunction

    task test_sync_model_selftest();
      script_barrier("completion across the generation wrap", 0, 0);
      script_barrier("two wakes for one generation", 1, 1);
      script_barrier("wake missing a target", 2, 1);
      script_barrier("complete generation never woken", 3, 1);
      script_barrier("timeout beating the last arrival", 4, 0);
      script_barrier("timed-out wake with every arrival in", 5, 1);
      script_barrier("timeout before T x 1024 cycles", 6, 1);
      script_barrier("timeout after (T + 2) x 1024 cycles", 7, 1);
      script_barrier("stale answer with the wrong timed_out", 8, 1);
      script_monitor("wake after an atomic", 0, 0);
      script_monitor("missed wake after an atomic", 1, 1);
      script_monitor("atomic after DISARM", 2, 0);
      script_monitor("pending broadcast after the atomic", 3, 0);
      script_monitor("pending broadcast before the atomic", 4, 1);
      script_monitor("missed wake after a notice", 5, 1);
      script_monitor("wake to a requester that never armed", 6, 1);
      script_monitor("atomic racing the ARM", 7, 0);
      script_monitor("overflow broadcast looked up before the ARM", 8, 1);
      script_monitor("drain lookup frees the entry before a notice", 9, 0);
      script_monitor("wake from a drain before the ARM, then a notice", 10, 1);
      script_disarm("unordered ARM passing a held DISARM", 0, 0);
      script_disarm("ordered ARM behind its DISARM", 1, 1);
      script_disarm("ARM after the DISARM was answered", 2, 1);
      $display("TEST %s %s", test_name, env.total_errors() == 0 ? "PASS" : "FAIL");
      if (env.total_errors() != 0) $fatal(1, "test failed");
      $finish;
    endtask

    // Watched lines leave the buffer, by eviction under a walk of other lines and by recall,
    // and then see notices and atomics. Every event after an ARM was answered must wake.
    task test_mon_evicted_line();
      int unsigned n = 4600;
      int unsigned walk = 5000;
      int unsigned evicted = 0;
      env.snp_credit_cap = 2;
      sync_start(1'b0, 1'b1);
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 4; round++) begin
        line_addr_t watched[$];
        fl_req arms[$];
        int unsigned first_log = env.c_log.size();
        int unsigned first_event;
        int from;
        int found;
        for (int k = 0; k < 8; k++) watched.push_back(fresh_line(n));

        // Own and watch every line, then walk 40 others through the 32 slots. Notices and
        // atomics on the watched lines land late in the walk, while their evictions run.
        foreach (watched[k]) void'(submit(add_to(30, watched[k])));
        wait_idle();
        foreach (watched[k]) arms.push_back(submit(mon_req(1 + k, OP_MON_ARM, watched[k], round % 2 == 1)));
        foreach (arms[i]) wait_done(arms[i]);
        from = env.snp_log.size();

        // Rounds 2 and 3 hold the wakes back until the walk ends, so lookups wait in the
        // monitor queue while the lines leave
        if (round == 2) env.snp_credit_pct = 5;
        if (round == 3) env.snp_credit_pct = 0;
        first_event = $urandom_range(16, 28);
        for (int i = 0; i < first_event + 12; i++) begin
          void'(submit(make_scalar(31, OP_ADD, 1'b0, SZ_8, {line_at(walk++), 6'd0}, 128'h1)));
          if (i >= first_event && i < first_event + 8) begin
            if (i % 2 == 0) env.notice_request.push_back(watched[i-first_event]);
            else void'(submit(add_to(32, watched[i-first_event])));
          end
          cycles($urandom_range(1, 3));
        end
        wait_idle();
        env.snp_credit_pct = 100;
        foreach (watched[k]) wait_mon_wake(watched[k], 1 + k, from, 500, found);

        // Arm again, let the lines go once more, then take them back with atomics
        arms.delete();
        foreach (watched[k]) arms.push_back(submit(mon_req(1 + k, OP_MON_ARM, watched[k])));
        foreach (arms[i]) wait_done(arms[i]);
        from = env.snp_log.size();
        for (int i = 0; i < 40; i++)
          void'(submit(make_scalar(31, OP_ADD, 1'b0, SZ_8, {line_at(walk++), 6'd0}, 128'h1)));
        wait_idle();
        for (int i = first_log; i < env.c_log.size(); i++)
          if (env.c_log[i].kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN})
            foreach (watched[k]) if (env.c_log[i].line == watched[k]) evicted++;
        foreach (watched[k]) void'(submit(add_to(33, watched[k], round % 2 == 1)));
        wait_idle();
        foreach (watched[k]) wait_mon_wake(watched[k], 1 + k, from, 500, found);

        // Recall half of them, then notices for all while the unit holds only the other half
        arms.delete();
        foreach (watched[k]) arms.push_back(submit(mon_req(1 + k, OP_MON_ARM, watched[k])));
        foreach (arms[i]) wait_done(arms[i]);
        from = env.snp_log.size();
        foreach (watched[k]) if (k % 2 == 0) recall_line(watched[k]);
        wait_home_quiet();
        foreach (watched[k]) env.notice_request.push_back(watched[k]);
        foreach (watched[k]) wait_mon_wake(watched[k], 1 + k, from, 500, found);
      end
      $display("fl_tb: %0d evictions of watched lines", evicted);
      if (evicted < 24) env.error($sformatf("cover: only %0d evictions of watched lines", evicted));
      sync_finish();
    endtask

    // Ordered streams with monitor and barrier requests, retried while every tracker is
    // pinned and resent with granted credits. The stream must answer in its own order and
    // its ARMs must see the atomics behind them.
    function fl_req store_add(int unsigned rid, line_addr_t line, bit ordered);
      return make_scalar(rid, OP_ADD, 1'b0, SZ_8, {line, 6'd16}, 128'h1, '0, ordered);
    endfunction

    task test_sync_ordered_retry();
      line_addr_t lines[4];
      logic [15:0] generation;
      int unsigned retried = 0;
      int unsigned total = 0;
      fl_req r;
      fl_requester q;
      sync_start(1'b1, 1'b1);
      foreach (lines[i]) lines[i] = line_at(4700 + 3 * i);
      r = bar_init(2, 120, 1, 0);
      run_and_wait(r);
      generation = info_of(r).generation;
      foreach (lines[i]) void'(submit(add_to(5, lines[i])));
      wait_idle();
      write_reg(REG_CTRL, 8);
      q = env.requester(2);
      for (int round = 0; round < 3; round++) begin
        fl_req pinned[$];
        fl_req stream[$];
        int from;
        int found;
        pin_trackers(1, 1'b0, pinned, 4800 + 64 * round);
        if (round == 1) q.hold_resend = 1'b1;
        from = env.snp_log.size();

        // Store forms only, so each answer is complete when its RSP flit arrives
        stream.push_back(submit(mon_req(2, OP_MON_ARM, lines[0], 1'b1)));
        stream.push_back(submit(store_add(2, lines[0], 1'b1)));
        for (int i = 0; i < 8; i++) begin
          int unsigned pick = $urandom_range(0, 99);
          line_addr_t line = lines[$urandom_range(0, 2)];
          if (pick < 25) r = mon_req(2, OP_MON_ARM, line, 1'b1);
          else if (pick < 60) r = store_add(2, line, 1'b1);
          else if (pick < 85) r = bar_arrive(2, 120, generation++, 1'b1);
          else r = mon_req(2, OP_MON_DISARM, line, 1'b1);
          stream.push_back(submit(r));
        end
        void'(submit(add_to(3, lines[0])));
        void'(submit(add_to(3, lines[1])));
        void'(submit(mon_req(3, OP_MON_ARM, lines[2])));
        cycles(150);

        // Round 1 frees two trackers while rid 2 holds its resends back, then sends more of
        // the stream, which must not pass the retried part
        if (round == 1) begin
          env.hold_line[line_at(4800 + 64 * round)] = 1'b0;
          env.hold_line[line_at(4801 + 64 * round)] = 1'b0;
          while (q.grants == 0 && env.now < max_cycles) @(posedge vif.clk);
          stream.push_back(submit(mon_req(2, OP_MON_ARM, lines[3], 1'b1)));
          stream.push_back(submit(store_add(2, lines[3], 1'b1)));
          stream.push_back(submit(bar_arrive(2, 120, generation++, 1'b1)));
          cycles(100);
          q.hold_resend = 1'b0;
        end
        if (round == 2) env.rsp_credit_pct = 20;
        release_holds();
        wait_idle();
        env.rsp_credit_pct = 100;

        foreach (stream[i]) begin
          total++;
          if (stream[i].retries > 0) retried++;
          if (i > 0 && stream[i].done && stream[i-1].done && stream[i].t_done <= stream[i-1].t_done)
            env.error($sformatf("round %0d: ordered %s answered at %0d, not after %s at %0d",
                                round, fl_ref_model::req_name(stream[i]), stream[i].t_done,
                                fl_ref_model::req_name(stream[i-1]), stream[i-1].t_done));
        end
        foreach (stream[i]) expect_status(stream[i], ST_OK);
        wait_mon_wake(lines[0], 2, from, 500, found);
        if (round == 1) wait_mon_wake(lines[3], 2, from, 500, found);
      end
      $display("fl_tb: %0d of %0d stream requests retried", retried, total);
      if (retried < total - 3) env.error($sformatf("cover: only %0d of %0d stream requests retried",
                                                   retried, total));
      sync_finish();
    endtask

    // A repeated ARM of a watched line takes no second way, so four requesters still fit in
    // one set and an atomic brings a monitor wake, not an overflow broadcast. One DISARM then
    // removes the entry. Round 0 sends the repeats back to back, round 1 spaced out with a
    // DISARM, and round 2 in an ordered stream. None of these requests may send an acquire.
    task test_mon_arm_repeat();
      int unsigned n = 3600;
      sync_start(1'b0, 1'b1);
      for (int round = 0; round < 3; round++) begin
        line_addr_t base = fresh_line(n);
        line_addr_t watched[int];
        int unsigned acquires = env.cnt_acquire;
        fl_req arms[$];
        int from;
        int found;

        // Rid 1 on the base line, the others on lines of the same set
        unique case (round)
          0: begin
            for (int i = 0; i < 4; i++) arms.push_back(submit(mon_req(1, OP_MON_ARM, base)));
            for (int k = 1; k <= 3; k++)
              arms.push_back(submit(mon_req(1 + k, OP_MON_ARM, set_mate(base, k))));
            foreach (arms[i]) wait_done(arms[i]);
            watched[1] = base;
          end
          1: begin
            for (int i = 0; i < 3; i++) run_and_wait(mon_req(1, OP_MON_ARM, base));
            run_and_wait(mon_req(1, OP_MON_DISARM, base));
            for (int k = 1; k <= 4; k++) run_and_wait(mon_req(1 + k, OP_MON_ARM, set_mate(base, k)));
          end
          default: begin
            for (int i = 0; i < 3; i++) begin
              arms.push_back(submit(mon_req(1, OP_MON_ARM, base, 1'b1)));
              arms.push_back(submit(mon_req(1 + i + 1, OP_MON_ARM, set_mate(base, i + 1), 1'b1)));
            end
            arms.push_back(submit(mon_req(1, OP_MON_ARM, base, 1'b1)));
            foreach (arms[i]) wait_done(arms[i]);
            watched[1] = base;
          end
        endcase
        for (int k = 1; k <= (round == 1 ? 4 : 3); k++) watched[1 + k] = set_mate(base, k);
        foreach (arms[i]) expect_status(arms[i], ST_OK);
        if (env.cnt_acquire != acquires)
          env.error($sformatf("round %0d: %0d acquires sent for monitor requests alone", round,
                              env.cnt_acquire - acquires));

        // One atomic per watched line, each waking its own requester by a monitor wake
        from = env.snp_log.size();
        if (round == 1) run_and_wait(add_to(9, base));
        foreach (watched[rid]) begin
          run_and_wait(add_to(9, watched[rid]));
          wait_mon_wake(watched[rid], rid, from, 500, found);
        end
        cycles(100);
        for (int i = from; i < env.snp_log.size(); i++)
          if (env.snp_log[i].kind == WAKE_BROADCAST) begin
            env.error($sformatf("round %0d: broadcast wake for line 0x%0h, but the set held %0d requesters on distinct lines",
                                round, env.snp_log[i].line, watched.size()));
            break;
          end
      end
      sync_finish();
    endtask

    // BAR_ARRIVE with its reserved argument bits set, and no acquire for barrier requests
    task test_bar_arrive_reserved();
      fl_req r;
      logic [15:0] g;
      int found;
      int unsigned acquires;
      sync_start(1'b1, 1'b0);
      acquires = env.cnt_acquire;

      r = bar_arrive(3, 200, 16'd0);
      r.flit.arg[31:24] = 8'hA5;
      run_and_wait(r);
      expect_status(r, ST_ERR_UNSUPPORTED);

      for (int b = 0; b < 6; b++) begin
        int unsigned barrier = 10 + 37 * b;
        int unsigned participants = 2 + 3 * b;
        logic [255:0] arrived = '0;
        r = bar_init(0, barrier, participants, 2 * (b % 2));
        run_and_wait(r);
        expect_info(r, ST_OK, info_of(r).generation, 0, -1);
        g = info_of(r).generation;

        for (int i = 0; i < participants; i++) begin
          int unsigned rid = $urandom_range(0, 255);
          fl_req a = bar_arrive(rid, barrier, g, 1'($urandom_range(0, 1)));
          a.flit.arg[31:24] = i == 0 ? 8'hFF : 8'($urandom_range(1, 255));
          run_and_wait(a);
          expect_info(a, ST_OK, g, i, 0);
          arrived[rid] = 1'b1;

          // A stale generation stays stale whatever the reserved bits hold
          if (i == 0) begin
            fl_req stale = bar_arrive(rid, barrier, g - 16'd1);
            stale.flit.arg[31:24] = 8'($urandom_range(1, 255));
            run_and_wait(stale);
            expect_info(stale, ST_BAR_STALE, g, 0, -1);
          end
        end

        wait_bar_wake(barrier, g, 2000, found);
        if (found >= 0 && (env.snp_log[found].targets != arrived || env.snp_log[found].timed_out))
          env.error($sformatf("barrier %0d wake targets %0h timed_out %0d, expected %0h", barrier,
                              env.snp_log[found].targets, env.snp_log[found].timed_out, arrived));
      end

      wait_idle();
      if (env.cnt_acquire != acquires)
        env.error($sformatf("barrier requests sent %0d acquires", env.cnt_acquire - acquires));
      expect_counter(2, 0);
      sync_finish();
    endtask

    // An ordered DISARM held behind an atomic on a line whose grant is held, and a later
    // unordered ARM of the same requester and line. The ARM is applied and answered first,
    // then the DISARM removes its entry, so the atomic or notice after both owes rid 1 no
    // wake (rounds 0 and 1). With both requests in the stream the ARM stands (round 2), and
    // an atomic while the DISARM is still held must wake rid 1 (round 3).
    task test_mon_arm_passes_disarm();
      int unsigned n = 3700;
      sync_start(1'b0, 1'b1);
      for (int round = 0; round < 4; round++) begin
        line_addr_t line = fresh_line(n);
        line_addr_t held = fresh_line(n);
        bit both_ordered = round == 2;
        fl_req first;
        fl_req disarm;
        fl_req arm;
        int from;
        int found;

        env.hold_line[held] = 1'b1;
        first = submit(add_to(1, held, 1'b1));
        disarm = submit(mon_req(1, OP_MON_DISARM, line, 1'b1));
        cycles(20);
        arm = submit(mon_req(1, OP_MON_ARM, line, both_ordered));
        wait_for(arm, 200);
        if (both_ordered && arm.done)
          env.error($sformatf("round %0d: %s answered before the DISARM ahead of it in its stream",
                              round, fl_ref_model::req_name(arm)));
        if (!both_ordered && (!arm.done || disarm.done))
          env.error($sformatf("round %0d: the unordered ARM was not answered while the DISARM was held",
                              round));
        from = env.snp_log.size();

        // Round 3 looks the line up while the DISARM still waits for its stream
        if (round == 3) begin
          run_and_wait(add_to(2, line));
          wait_mon_wake(line, 1, from, 500, found);
        end
        env.hold_line.delete(held);
        wait_done(first);
        wait_done(disarm);
        wait_done(arm);
        from = env.snp_log.size();
        if (round == 1) env.notice_request.push_back(line);
        else run_and_wait(add_to(2, line));
        if (both_ordered) begin
          wait_mon_wake(line, 1, from, 500, found);
        end else begin
          cycles(100);
          $display("fl_tb: round %0d: %s for rid 1 after its DISARM was applied", round,
                   find_mon_wake(line, 1, from) < 0 ? "no wake" : "a wake");
        end
        cycles(40);
      end
      sync_finish();
    endtask

    virtual task run_test(string name);
      case (name)
        "bar_stale_uninit": test_bar_stale_uninit();
        "bar_init_pending": test_bar_init_pending();
        "bar_many_participants": test_bar_many_participants();
        "bar_timeout_race": test_bar_timeout_race();
        "bar_timeout_frame_sweep": test_bar_timeout_frame_sweep();
        "bar_after_reset": test_bar_after_reset();
        "bar_generation_wrap": test_bar_generation_wrap();
        "bar_close_waits_alone": test_bar_close_waits_alone();
        "mon_wake_basic": test_mon_wake_basic();
        "mon_overflow": test_mon_overflow();
        "mon_overflow_queued_arm": test_mon_overflow_queued_arm();
        "mon_full_queue": test_mon_full_queue();
        "mon_arm_grant_same_cycle": test_mon_arm_grant_same_cycle();
        "mon_arm_queued_grant": test_mon_arm_queued_grant();
        "mon_arm_commit_same_cycle": test_mon_arm_commit_same_cycle();
        "mon_snp_credit_return": test_mon_snp_credit_return();
        "sync_ordered_mix": test_sync_ordered_mix();
        "sync_rand": test_sync_rand();
        "sync_counters": test_sync_counters();
        "sync_model_selftest": test_sync_model_selftest();
        "mon_evicted_line": test_mon_evicted_line();
        "sync_ordered_retry": test_sync_ordered_retry();
        "mon_arm_repeat": test_mon_arm_repeat();
        "bar_arrive_reserved": test_bar_arrive_reserved();
        "mon_arm_passes_disarm": test_mon_arm_passes_disarm();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
