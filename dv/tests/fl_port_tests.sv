// Top-level tests of single port rules: output credits across reset, full-width line
// addresses, monitor sets, per-line response order, the hold window, requester ids and
// fields that DRAIN, barrier and monitor requests ignore
package fl_port_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_sync_tests_pkg::*;

  // Monitor set of a line, written from the Interface Specification (Monitors)
  function automatic logic [7:0] spec_set(line_addr_t line);
    return line[7:0] ^ line[15:8] ^ line[23:16] ^ line[31:24] ^ line[39:32] ^
           {6'b0, line[41:40]};
  endfunction

  // Bits of the line address that line_at never sets
  localparam int unsigned NUM_HIGH = 6;
  localparam line_addr_t HIGH_BITS[NUM_HIGH] = '{
    42'h000_0000_0000,
    42'h200_0000_0000,
    42'h001_0000_0000,
    42'h000_0100_0000,
    42'h3FF_0000_0000,
    42'h000_8080_0000
  };

  class fl_port_tests extends fl_sync_tests;
    localparam int unsigned RSP_GIVEN = 5;
    localparam int unsigned DATO_GIVEN = 3;
    localparam int unsigned SNP_GIVEN = 2;

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Common steps

    function bit fp_built();
      return has_fp && features[0];
    endfunction

    function bit acc_built();
      return has_fp && features[1];
    endfunction

    function void set_budgets(int unsigned rsp, int unsigned dato, int unsigned snp);
      env.rsp_budget = rsp;
      env.dato_budget = dato;
      env.snp_budget = snp;
    endfunction

    // Waits until no output flit has moved for quiet cycles
    task settle(int unsigned quiet = 300, longint limit = 20000);
      longint start = env.now;
      longint last = env.now;
      int unsigned seen = env.rsp_flits + env.dato_flits + env.snp_flits;
      while (env.now - last < quiet && env.now - start < limit) begin
        @(posedge vif.clk);
        if (env.rsp_flits + env.dato_flits + env.snp_flits != seen) begin
          seen = env.rsp_flits + env.dato_flits + env.snp_flits;
          last = env.now;
        end
      end
    endtask

    task expect_flits(string what, int unsigned rsp, int unsigned dato, int unsigned snp);
      $display("fl_tb: %s: %0d RSP, %0d DAT out, %0d SNP flits since reset", what,
               env.rsp_flits, env.dato_flits, env.snp_flits);
      if (env.rsp_flits != rsp || env.dato_flits != dato || env.snp_flits != snp)
        env.error($sformatf("%s: %0d RSP, %0d DAT out and %0d SNP flits since reset, expected %0d, %0d and %0d",
                            what, env.rsp_flits, env.dato_flits, env.snp_flits, rsp, dato, snp));
    endtask

    // Reset with every output credit pulsed while the unit is in reset. Requests not yet
    // sent are dropped, and the budgets are given from the first cycle after reset.
    task reset_with_noise(int unsigned low_cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      env.note_reset();
      foreach (env.requesters[i]) env.requesters[i].pending.delete();
      set_budgets(RSP_GIVEN, DATO_GIVEN, SNP_GIVEN);
      repeat (low_cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    // Output credits across reset
    //
    // Pulses seen in reset must be ignored and the counters start at 0, so the unit can send
    // exactly what the fabric gives from the first cycle after reset on. A counter kept over
    // a reset or fed by the pulses in reset sends too much, and a pulse of the first cycle
    // dropped leaves one flit behind.
    task test_port_reset_credits();
      localparam int unsigned ROUNDS = 4;
      int unsigned n = 9000;
      env.check_reset_ports = 1'b1;
      env.credit_noise_in_reset = 1'b1;
      env.out_credit_budget_on = 1'b1;
      env.home_latency_min = 20;
      env.home_latency_max = 60;
      set_budgets(RSP_GIVEN, DATO_GIVEN, SNP_GIVEN);
      sync_start(1'b0, 1'b1);

      for (int round = 0; round < ROUNDS; round++) begin
        line_addr_t watched[3];
        fl_req arms[$];

        // Mid-traffic reset while the fabric keeps the unit near 63 credits on each channel
        if (round > 0) begin
          set_budgets(32'h4000_0000, 32'h4000_0000, 32'h4000_0000);
          cycles(80);
          random_traffic(300, 4, 24, n, 20, 3);
          n += 30;
          cycles($urandom_range(80, 400));
          reset_with_noise($urandom_range(1, 5));
          cycles(30);
        end

        // Store forms spend only RSP credits
        for (int i = 0; i < RSP_GIVEN + 2; i++)
          void'(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {line_at(n++), 6'd0}, 128'h1)));
        settle();
        expect_flits($sformatf("round %0d, %0d stores", round, RSP_GIVEN + 2), RSP_GIVEN, 0, 0);

        // Fetch forms spend DAT out credits too
        env.rsp_budget += 60;
        for (int i = 0; i < DATO_GIVEN + 2; i++)
          void'(submit(make_scalar(3, OP_XOR, 1'b1, SZ_8, {line_at(n++), 6'd8}, 128'h3)));
        settle();
        if (env.dato_flits != DATO_GIVEN)
          env.error($sformatf("round %0d: %0d DAT out beats with %0d DAT out credits given",
                              round, env.dato_flits, DATO_GIVEN));
        env.dato_budget += 60;
        settle();
        expect_flits($sformatf("round %0d, fetches", round), RSP_GIVEN + DATO_GIVEN + 4,
                     DATO_GIVEN + 2, 0);

        // Wakes spend SNP credits
        for (int i = 0; i < 3; i++) begin
          watched[i] = fresh_line(n);
          arms.push_back(submit(mon_req(10 + i, OP_MON_ARM, watched[i])));
        end
        foreach (arms[i]) wait_done(arms[i]);
        for (int i = 0; i < 3; i++)
          void'(submit(make_scalar(13, OP_ADD, 1'b0, SZ_8, {watched[i], 6'd0}, 128'h1)));
        settle();
        if (env.snp_flits != SNP_GIVEN)
          env.error($sformatf("round %0d: %0d wakes with %0d SNP credits given", round,
                              env.snp_flits, SNP_GIVEN));
        env.snp_budget += 60;
        settle();
        if (env.snp_flits != 3)
          env.error($sformatf("round %0d: %0d of 3 wakes left after more SNP credits", round,
                              env.snp_flits));
        wait_idle();
      end

      env.credit_noise_in_reset = 1'b0;
      env.out_credit_budget_on = 1'b0;
      $display("fl_tb: first cycles checked after %0d resets", env.reset_releases_checked);
      sync_finish();
    endtask

    // Full-width line addresses
    //
    // Every other test uses lines below bit 23. Here lines differ only in bits 23 to 41, so a
    // tag, address field or log field cut short makes two lines one.
    task test_port_wide_lines();
      line_addr_t lines[$];
      line_addr_t line;
      line_addr_t low;
      line_addr_t high;
      fl_req r;
      int from;
      int found;
      sync_start(1'b0, 1'b1);

      // Random traffic over 48 lines, eight low parts each with six high parts
      for (int l = 0; l < 8; l++)
        for (int h = 0; h < NUM_HIGH; h++) lines.push_back(line_at(10000 + l) ^ HIGH_BITS[h]);
      env.core_rate_permille = 15;
      for (int i = 0; i < 1500; i++) begin
        int unsigned rid = 1 + $urandom_range(0, 3);
        bit ordered = $urandom_range(0, 99) < 20;
        line = lines[$urandom_range(0, lines.size() - 1)];
        if (fp_built() && $urandom_range(0, 99) < 20) r = random_fp_op(rid, line, ordered);
        else r = random_int_op(rid, line, ordered, 20, 15);
        void'(submit(r));
      end
      wait_idle();
      env.core_rate_permille = 0;
      $display("fl_tb: %0d acquires, %0d evictions, %0d recalls over %0d lines", env.cnt_acquire,
               env.cnt_evict, env.cnt_recall, lines.size());
      if (env.cnt_evict == 0 || env.cnt_recall == 0)
        env.error("cover: the wide lines were not both evicted and recalled");

      // A recall names the high line and leaves its low twin owned
      for (int h = 1; h < NUM_HIGH; h++) begin
        low = line_at(10100 + h);
        high = low ^ HIGH_BITS[h];
        run_and_wait(make_scalar(5, OP_ADD, 1'b1, SZ_8, {low, 6'd0}, 128'h1));
        run_and_wait(make_scalar(5, OP_ADD, 1'b1, SZ_8, {high, 6'd0}, 128'h2));
        if (!env.owned_lines.exists(low) || !env.owned_lines.exists(high))
          env.error($sformatf("lines 0x%0h and 0x%0h are not both owned after their adds", low,
                              high));
        env.recall_request[high] = 1'b1;
        while (env.owned_lines.exists(high) && env.now < max_cycles) @(posedge vif.clk);
        cycles(20);
        if (!env.owned_lines.exists(low))
          env.error($sformatf("recall of line 0x%0h released line 0x%0h", high, low));
        run_and_wait(make_scalar(6, OP_ADD, 1'b1, SZ_8, {low, 6'd8}, 128'h3));
      end

      // Each source of the error log captures all 42 line bits
      clear_error_log();
      line = line_at(10200) ^ 42'h2A5_0000_0000;
      r = submit(make_scalar(20, OP_ADD, 1'b1, SZ_8, {line, 6'd4}, 128'h1));
      wait_done(r);
      expect_status(r, ST_ERR_UNSUPPORTED);
      expect_error_log(ERRC_UNSUPPORTED, 20, r.flit.txn, line, 1, 1'b0);
      clear_error_log();
      line = line_at(10201) ^ 42'h155_0000_0000;
      env.force_poison[line] = 8'h01;
      r = submit(make_scalar(21, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
      wait_done(r);
      expect_status(r, ST_ERR_POISON);
      expect_error_log(ERRC_POISON_LINE, 21, r.flit.txn, line, 1, 1'b0);
      clear_error_log();
      line = line_at(10202) ^ 42'h3FF_8000_0000;
      env.force_error[line] = 1;
      r = submit(make_scalar(22, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
      wait_done(r);
      expect_status(r, ST_ERR_HOME);
      expect_error_log(ERRC_HOME_GRANT, 22, r.flit.txn, line, 1, 1'b0);
      clear_error_log();

      // Monitor wakes carry the whole line
      high = line_at(10300) ^ 42'h202_0000_0000;
      low = line_at(10300);
      run_and_wait(mon_req(30, OP_MON_ARM, high));
      run_and_wait(mon_req(31, OP_MON_ARM, low));
      from = env.snp_log.size();
      run_and_wait(add_to(32, high));
      wait_mon_wake(high, 30, from, 500, found);
      if (found >= 0 && env.snp_log[found].kind != WAKE_MONITOR)
        env.error($sformatf("wake for line 0x%0h is a %s", high, env.snp_log[found].kind.name()));
      from = env.snp_log.size();
      run_and_wait(add_to(32, low));
      wait_mon_wake(low, 31, from, 500, found);
      if (found >= 0 && env.snp_log[found].kind != WAKE_MONITOR)
        env.error($sformatf("wake for line 0x%0h is a %s", low, env.snp_log[found].kind.name()));
      sync_finish();
    endtask

    // Monitor sets
    //
    // The testbench's own set function comes from the package, so the sets are checked here
    // against the formula of the specification. Lines that share a set only through the
    // upper bytes and bits 41:40 must overflow it, and lines that a dropped term would put
    // in one set must not.
    task check_sets(line_addr_t lines[$], logic [7:0] want[$], string what);
      foreach (lines[i])
        if (spec_set(lines[i]) != want[i])
          env.error($sformatf("test construction: %s line 0x%0h is in set %0d, not %0d", what,
                              lines[i], spec_set(lines[i]), want[i]));
    endtask

    task test_port_mon_sets();
      line_addr_t base = 42'h1A5_C3E7_9B2D;
      line_addr_t other = 42'h0E1_7F20_4C6B;
      line_addr_t same[$];
      line_addr_t apart[$];
      logic [7:0] want[$];
      fl_req arms[$];
      int unsigned mismatches = 0;
      int from;
      int found;
      sync_start(1'b0, 1'b1);

      for (int i = 0; i < 2000; i++) begin
        line_addr_t line = {10'($urandom()), $urandom()};
        if (monitor_set(line) != spec_set(line) && mismatches++ < 4)
          env.error($sformatf("fl_pkg::monitor_set puts line 0x%0h in set %0d, the specification in %0d",
                              line, monitor_set(line), spec_set(line)));
      end

      // Six lines of one set, five of them differing in the upper bytes or bits 41:40
      same.push_back(base);
      same.push_back(base ^ (42'h5A << 16) ^ (42'h5A << 24));
      same.push_back(base ^ (42'h3C << 24) ^ (42'h3C << 32));
      same.push_back(base ^ (42'h81 << 32) ^ 42'h81);
      same.push_back(base ^ (42'h3 << 40) ^ 42'h3);
      same.push_back(base ^ (42'h2 << 40) ^ (42'h2 << 16));
      foreach (same[i]) want.push_back(spec_set(base));
      check_sets(same, want, "same-set");

      // Five requesters arm five of them, so the fifth ARM overflows the set
      for (int i = 0; i < 5; i++) arms.push_back(submit(mon_req(1 + i, OP_MON_ARM, same[i])));
      foreach (arms[i]) wait_done(arms[i]);
      foreach (arms[i]) expect_status(arms[i], ST_OK);
      from = env.snp_log.size();
      run_and_wait(add_to(40, same[0]));
      cycles(100);
      found = find_broadcast(same[0], from);
      if (found < 0)
        env.error($sformatf("no broadcast for line 0x%0h after five lines of set %0d were armed",
                            same[0], spec_set(base)));
      else if (env.snp_log[found].targets != '1)
        env.error($sformatf("broadcast for line 0x%0h targets %0h", same[0],
                            env.snp_log[found].targets));

      // The broadcast cleared the set, so two new ARMs fit
      run_and_wait(mon_req(6, OP_MON_ARM, same[5]));
      run_and_wait(mon_req(7, OP_MON_ARM, same[1]));
      from = env.snp_log.size();
      run_and_wait(add_to(40, same[5]));
      wait_mon_wake(same[5], 6, from, 500, found);
      if (found >= 0 && env.snp_log[found].kind != WAKE_MONITOR)
        env.error("wake after the overflowed set was cleared is not a monitor wake");
      run_and_wait(add_to(40, same[1]));
      wait_mon_wake(same[1], 7, from, 500, found);

      // Four lines of one set, and four lines that differ from it in one upper term each
      want.delete();
      for (int k = 0; k < 4; k++) begin
        apart.push_back(other ^ (line_addr_t'(k) << 8) ^ line_addr_t'(k));
        want.push_back(spec_set(other));
      end
      apart.push_back(other ^ (42'h1 << 16));
      want.push_back(spec_set(other) ^ 8'h1);
      apart.push_back(other ^ (42'h2 << 24));
      want.push_back(spec_set(other) ^ 8'h2);
      apart.push_back(other ^ (42'h4 << 32));
      want.push_back(spec_set(other) ^ 8'h4);
      apart.push_back(other ^ (42'h3 << 40));
      want.push_back(spec_set(other) ^ 8'h3);
      check_sets(apart, want, "apart");
      if (spec_set(other) == spec_set(base)) env.error("test construction: both groups in one set");
      arms.delete();
      foreach (apart[i]) arms.push_back(submit(mon_req(11 + i, OP_MON_ARM, apart[i])));
      foreach (arms[i]) wait_done(arms[i]);
      from = env.snp_log.size();
      foreach (apart[i]) begin
        int since = env.snp_log.size();
        run_and_wait(add_to(41, apart[i]));
        wait_mon_wake(apart[i], 11 + i, since, 500, found);
        if (found >= 0 && env.snp_log[found].kind != WAKE_MONITOR)
          env.error($sformatf("wake for line 0x%0h of set %0d is a %s", apart[i],
                              spec_set(apart[i]), env.snp_log[found].kind.name()));
      end
      cycles(100);
      for (int i = from; i < env.snp_log.size(); i++)
        if (env.snp_log[i].kind == WAKE_BROADCAST) begin
          env.error($sformatf("broadcast wake for line 0x%0h, but no set held more than four lines",
                              env.snp_log[i].line));
          break;
        end
      sync_finish();
    endtask

    // Response order on one line
    //
    // Pipeline responses leave RSP in WB order, which for one line is commit order, whatever
    // the form, the beats and the output credits. We sort each line's responses by epoch and
    // commit index and require their COMP flits in that order.
    task check_line_rsp_order(output int unsigned pairs, output int unsigned data_first);
      fl_req by_line[line_addr_t][$];
      int unsigned bad = 0;
      pairs = 0;
      data_first = 0;
      foreach (env.model.epochs[key]) begin
        fl_epoch e = env.model.epochs[key];
        if (e.era != env.model.era) continue;
        foreach (e.ops[c]) by_line[e.line].push_back(e.ops[c]);
      end
      foreach (by_line[line]) begin
        fl_req list[$] = by_line[line];
        for (int i = 1; i < list.size(); i++) begin
          pairs++;
          if (list[i-1].rsp.beats != 0 && list[i].rsp.beats == 0) data_first++;
          if (list[i].t_rsp <= list[i-1].t_rsp && bad++ < 4)
            env.error($sformatf("line 0x%0h: %s (epoch %0d cidx %0d) left RSP in cycle %0d, not after %s (epoch %0d cidx %0d) in cycle %0d",
                                line, fl_ref_model::req_name(list[i]), list[i].rsp.epoch,
                                list[i].rsp.cidx, list[i].t_rsp,
                                fl_ref_model::req_name(list[i-1]), list[i-1].rsp.epoch,
                                list[i-1].rsp.cidx, list[i-1].t_rsp));
        end
      end
    endtask

    task test_port_rsp_line_order();
      int unsigned pairs;
      int unsigned data_first;
      sync_start(1'b0, 1'b0);
      for (int round = 0; round < 2; round++) begin
        // DAT out starved in round 0, RSP in round 1
        env.rsp_credit_pct = round == 0 ? 100 : 8;
        env.dato_credit_pct = round == 0 ? 4 : 100;
        env.grant_poison_pct = 4;
        env.core_rate_permille = 8;
        for (int i = 0; i < 1200; i++) begin
          int unsigned rid = 1 + $urandom_range(0, 5);
          line_addr_t line = line_at(10500 + 10 * round + $urandom_range(0, 3));
          bit ordered = $urandom_range(0, 99) < 25;
          int unsigned pick = $urandom_range(0, 99);
          fl_req r;
          if (acc_built() && pick < 10) begin
            fp_fmt_e fmt = fp_fmt_e'(1 + line % 3);
            int unsigned bytes = 1 << fp_size(fmt);
            r = make_fp(rid, OP_FADD, 1'b0, fmt, round_mode_e'(line % 5), line,
                        $urandom_range(0, LINE_BYTES / bytes - 1), fp_random(fmt), ordered);
            r.flit.acc = 1'b1;
          end else if (fp_built() && pick < 35) begin
            r = random_fp_op(rid, line, ordered);
          end else begin
            r = random_int_op(rid, line, ordered, 25, 20);
          end
          void'(submit(r));
        end
        wait_idle();
      end
      env.rsp_credit_pct = 100;
      env.dato_credit_pct = 100;
      env.grant_poison_pct = 0;
      env.core_rate_permille = 0;
      check_line_rsp_order(pairs, data_first);
      $display("fl_tb: %0d same-line response pairs checked, %0d with data before a response without",
               pairs, data_first);
      if (pairs < 1500 || data_first < 100)
        env.error($sformatf("cover: %0d same-line pairs and %0d with data first", pairs, data_first));
      finish_test();
    endtask

    // Hold window
    //
    // A request that finds no tracker is held for up to the window and takes a tracker that
    // frees in that time. Windows of 300, 1,100 and 33,000 cycles need bits 8, 10 and 15 of
    // CTRL. A window of 0 gives RETRY at once.
    task repin(int unsigned n, ref fl_req pinned[$]);
      line_addr_t line = line_at(n);
      fl_req r;
      longint t;
      env.hold_line[line] = 1'b1;
      r = submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1));
      wait_sent(r, t);
      cycles(40);
      if (r.retries != 0) env.error("a tracker meant to be pinned again was not free");
      pinned.push_back(r);
    endtask

    task test_port_hold_window();
      int unsigned taken[4] = '{64, 300, 1100, 33000};
      int unsigned expire[3] = '{0, 1, 300};
      fl_req pinned[$];
      int unsigned n = 9800;
      start_test();
      pin_trackers(1, 1'b0, pinned, 9700);

      foreach (taken[w]) begin
        fl_req x;
        fl_req freed = pinned.pop_front();
        longint t;
        longint slack;
        write_reg(REG_CTRL, taken[w]);
        x = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(n++), 6'd0}, 128'h5));
        wait_sent(x, t);
        wait_until(t + longint'(taken[w] / 2));
        env.hold_line.delete(freed.flit.addr[47:6]);
        wait_done(x, longint'(taken[w]) + 4000);
        wait_done(freed);
        slack = x.t_sent + longint'(taken[w]) - freed.t_rsp;
        $display("fl_tb: window %0d, tracker freed %0d cycles before it ran out, %0d RETRY",
                 taken[w], slack, x.retries);
        if (slack < 8)
          env.error($sformatf("test construction: the tracker freed only %0d cycles before the window of %0d ran out",
                              slack, taken[w]));
        else if (x.retries != 0)
          env.error($sformatf("RETRY with a window of %0d cycles, although a tracker freed %0d cycles before it ran out",
                              taken[w], slack));
        expect_status(x, ST_OK);
        repin(n, pinned);
        n++;
      end

      foreach (expire[w]) begin
        fl_req x;
        fl_req freed = pinned.pop_front();
        longint t;
        longint waited;
        write_reg(REG_CTRL, expire[w]);
        x = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(n++), 6'd0}, 128'h6));
        wait_sent(x, t);
        while (x.retries == 0 && !x.done && env.now - t < longint'(expire[w]) + 500)
          @(posedge vif.clk);
        if (x.retries == 0) begin
          env.error($sformatf("no RETRY within %0d cycles with a window of %0d and every tracker pinned",
                              expire[w] + 500, expire[w]));
        end else begin
          waited = x.t_retry - x.t_sent;
          $display("fl_tb: window %0d, RETRY after %0d cycles", expire[w], waited);
          if (waited < longint'(expire[w]) || waited > longint'(expire[w]) + 24)
            env.error($sformatf("RETRY after %0d cycles with a window of %0d", waited, expire[w]));
        end
        env.hold_line.delete(freed.flit.addr[47:6]);
        wait_done(x);
        expect_status(x, ST_OK);
        repin(n, pinned);
        n++;
      end

      write_reg(REG_CTRL, HOLD_RESET);
      release_holds();
      wait_idle();
      finish_test();
    endtask

    // Requester ids
    //
    // Ingress keeps owed and unsent counts for each of the 256 requesters. Other tests retry
    // requesters 1 to 16 only, so here the ids differ only in their upper bits.
    task test_port_requester_ids();
      int unsigned order[8] = '{133, 5, 255, 127, 69, 0, 128, 200};
      int unsigned pairs[5][2] = '{'{5, 133}, '{200, 72}, '{255, 127}, '{0, 128}, '{37, 69}};
      fl_req pinned[$];
      fl_req retried[$];
      int unsigned first;
      start_test();
      write_reg(REG_CTRL, 8);

      // Grants follow the order of the first RETRY
      pin_trackers(1, 1'b0, pinned, 11000);
      foreach (order[i]) env.requester(order[i]).hold_resend = 1'b1;
      foreach (order[i]) begin
        fl_req r = submit(make_scalar(order[i], OP_ADD, 1'(i % 2), SZ_8, {line_at(11100 + i), 6'd0},
                                      128'(i + 1), '0, i % 3 == 0));
        while (r.retries == 0 && !r.done && env.now < max_cycles) @(posedge vif.clk);
        if (r.done) env.error($sformatf("%s accepted with every tracker pinned",
                                        fl_ref_model::req_name(r)));
        retried.push_back(r);
      end
      cycles(20);
      first = env.grant_log.size();
      release_holds();
      while (env.grant_log.size() < first + 8 && env.now < max_cycles) @(posedge vif.clk);
      cycles(20);
      if (env.grant_log.size() != first + 8)
        env.error($sformatf("%0d credit grants for 8 RETRY flits", env.grant_log.size() - first));
      foreach (order[i])
        if (first + i < env.grant_log.size() && env.grant_log[first + i] != order[i]) begin
          env.error($sformatf("credit grants went to %p, expected %p", env.grant_log, order));
          break;
        end
      foreach (order[i]) env.requester(order[i]).hold_resend = 1'b0;
      wait_idle();
      foreach (retried[i]) expect_status(retried[i], ST_OK);

      // An unsent retried request of A holds back A's ordered newcomers, never B's. The
      // window of 64 cycles keeps a RETRY from the window apart from one at once.
      write_reg(REG_CTRL, 64);
      foreach (pairs[p]) begin
        int unsigned a = pairs[p][0];
        int unsigned b = pairs[p][1];
        fl_req r1;
        fl_req rb;
        fl_req r2;
        pinned.delete();
        pin_trackers(1, 1'b0, pinned, 11200 + 80 * p);
        env.requester(a).hold_resend = 1'b1;
        r1 = submit(make_scalar(a, OP_ADD, 1'b1, SZ_8, {line_at(11270 + 80 * p), 6'd0}, 128'h1, '0, 1'b1));
        while (r1.retries == 0 && !r1.done && env.now < max_cycles) @(posedge vif.clk);
        if (r1.done) env.error("ordered request accepted with every tracker pinned");

        // One tracker reserved for A's credit, a second one free
        env.hold_line.delete(pinned[0].flit.addr[47:6]);
        while (env.requester(a).grants == 0 && env.now < max_cycles) @(posedge vif.clk);
        env.hold_line.delete(pinned[1].flit.addr[47:6]);
        wait_done(pinned[1]);
        cycles(20);

        rb = submit(make_scalar(b, OP_ADD, 1'b1, SZ_8, {line_at(11271 + 80 * p), 6'd0}, 128'h2, '0, 1'b1));
        wait_done(rb);
        if (rb.retries != 0)
          env.error($sformatf("ordered request of rid %0d retried while only rid %0d had a retried request unsent",
                              b, a));
        cycles(10);
        r2 = submit(make_scalar(a, OP_ADD, 1'b1, SZ_8, {line_at(11272 + 80 * p), 6'd0}, 128'h3, '0, 1'b1));
        while (r2.retries == 0 && !r2.done && env.now < max_cycles) @(posedge vif.clk);
        if (r2.retries == 0)
          env.error($sformatf("ordered request of rid %0d accepted while its retried predecessor was unsent",
                              a));
        else if (r2.t_retry - r2.t_sent >= 32)
          env.error($sformatf("ordered request of rid %0d retried after %0d cycles, not at once",
                              a, r2.t_retry - r2.t_sent));
        env.requester(a).hold_resend = 1'b0;
        release_holds();
        wait_idle();
        expect_status(r1, ST_OK);
        expect_status(rb, ST_OK);
        expect_status(r2, ST_OK);
      end
      write_reg(REG_CTRL, HOLD_RESET);
      finish_test();
    endtask

    // Fields that barrier and monitor requests ignore
    //
    // These requests carry no operand beat and use neither size, vec, mask, fmt, rm nor fetch.
    // Each is followed by a lane-wise add with two beats, so a beat taken by mistake shows in
    // the replay of the add.
    function void scramble(fl_req r, bit keep_line);
      logic [63:0] masks[4];
      masks = '{64'h0, '1, 64'h0000_0000_0000_0700, {$urandom(), $urandom()}};
      r.flit.vec = 1'($urandom_range(0, 3) != 0);
      r.flit.size = size_e'($urandom_range(0, 7));
      r.flit.mask = masks[$urandom_range(0, 3)];
      r.flit.fmt = fp_fmt_e'($urandom_range(0, 3));
      r.flit.rm = round_mode_e'($urandom_range(0, 7));
      r.flit.fetch = 1'($urandom_range(0, 1));
      if (keep_line) r.flit.addr[5:0] = 6'($urandom());
      else r.flit.addr = {16'($urandom()), $urandom()};
    endfunction

    function fl_req beat_add(line_addr_t line);
      line_data_t operand;
      for (int i = 0; i < LINE_W / 32; i++) operand[i*32+:32] = $urandom();
      return make_vec(9, OP_ADD, 1'($urandom_range(0, 1)), size_e'($urandom_range(0, 3)), line,
                      '1, operand);
    endfunction

    task test_port_sync_fields();
      line_addr_t data_line = line_at(12000);
      int unsigned n = 12100;
      sync_start(1'b1, 1'b1);
      env.dat_lag_pct = 30;
      env.hdr_lag_pct = 30;

      for (int round = 0; round < 4; round++) begin
        int unsigned barrier = 9 + round;
        line_addr_t watched = fresh_line(n);
        fl_req r;
        fl_req arrivals[$];
        bit seen[3];
        int from;
        int found;

        // Barrier of three
        r = bar_init(1, barrier, 3, 0);
        scramble(r, 1'b0);
        void'(submit(r));
        void'(submit(beat_add(data_line)));
        wait_done(r);
        expect_info(r, ST_OK, 16'd0, 0, 0);
        for (int rid = 1; rid <= 3; rid++) begin
          fl_req a = bar_arrive(rid, barrier, 16'd0);
          scramble(a, 1'b0);
          arrivals.push_back(submit(a));
          void'(submit(beat_add(data_line)));
        end
        foreach (arrivals[i]) wait_done(arrivals[i]);
        seen = '{default: 1'b0};
        foreach (arrivals[i]) begin
          bar_info_t info = info_of(arrivals[i]);
          expect_info(arrivals[i], ST_OK, 16'd0, -1, 0);
          if (info.arrival < 3) seen[info.arrival] = 1'b1;
        end
        if (!(seen[0] && seen[1] && seen[2]))
          env.error($sformatf("barrier %0d: arrival indices are not 0, 1 and 2", barrier));
        wait_bar_wake(barrier, 16'd0, 500, found);
        if (found >= 0 && (env.snp_log[found].targets != 256'hE || env.snp_log[found].timed_out))
          env.error($sformatf("barrier %0d wake targets %0h timed_out %0d", barrier,
                              env.snp_log[found].targets, env.snp_log[found].timed_out));

        // A stale arrival and a refused INIT
        r = bar_arrive(4, barrier, 16'd0);
        scramble(r, 1'b0);
        void'(submit(r));
        void'(submit(beat_add(data_line)));
        wait_done(r);
        expect_info(r, ST_BAR_STALE, 16'd1, 0, 0);
        r = bar_init(1, barrier, round % 2 == 0 ? 0 : 1025, 0);
        scramble(r, 1'b0);
        void'(submit(r));
        void'(submit(beat_add(data_line)));
        wait_done(r);
        expect_status(r, ST_ERR_UNSUPPORTED);

        // Monitor requests name their line by addr[47:6] alone
        r = mon_req(5, OP_MON_ARM, watched);
        scramble(r, 1'b1);
        void'(submit(r));
        void'(submit(beat_add(data_line)));
        wait_done(r);
        r = mon_req(6, OP_MON_DISARM, watched);
        scramble(r, 1'b1);
        void'(submit(r));
        void'(submit(beat_add(data_line)));
        wait_done(r);
        r = mon_req(6, OP_MON_ARM, watched);
        scramble(r, 1'b1);
        void'(submit(r));
        void'(submit(beat_add(data_line)));
        wait_done(r);
        wait_idle();
        from = env.snp_log.size();
        run_and_wait(add_to(8, watched));
        wait_mon_wake(watched, 5, from, 500, found);
        if (found >= 0 && env.snp_log[found].kind == WAKE_MONITOR && !env.snp_log[found].targets[6])
          env.error($sformatf("wake for line 0x%0h misses rid 6", watched));
      end
      env.dat_lag_pct = 0;
      env.hdr_lag_pct = 0;
      sync_finish();
    endtask

    // DRAIN names its line by addr[47:6] alone. The first two DRAINs carry size 7 and an
    // empty lane mask, the rest random fields. Variant I refuses every DRAIN.
    task test_port_drain_fields();
      line_addr_t line = line_at(12400);
      start_test();
      for (int round = 0; round < 8; round++) begin
        fl_req add = make_fp(1 + round % 4, OP_FADD, 1'b0, FMT_FP32, RM_RNE, line, round,
                             64'h3F80_0000);
        fl_req r = make_req(5, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0});
        add.flit.acc = 1'b1;
        scramble(r, 1'b1);
        if (round == 0) r.flit.size = size_e'(7);
        if (round == 1) begin
          r.flit.vec = 1'b1;
          r.flit.mask = '0;
        end
        void'(submit(add));
        void'(submit(r));
        void'(submit(beat_add(line_at(12401))));
        wait_done(r);
        expect_status(r, acc_built() ? ST_OK : ST_ERR_UNSUPPORTED);
      end
      wait_idle();
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "port_reset_credits": test_port_reset_credits();
        "port_wide_lines": test_port_wide_lines();
        "port_mon_sets": test_port_mon_sets();
        "port_rsp_line_order": test_port_rsp_line_order();
        "port_hold_window": test_port_hold_window();
        "port_requester_ids": test_port_requester_ids();
        "port_sync_fields": test_port_sync_fields();
        "port_drain_fields": test_port_drain_fields();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
