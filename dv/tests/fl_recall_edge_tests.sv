// Directed tests at the edges of the recall bound, the B hold and the C queue
package fl_recall_edge_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_acc_review_tests_pkg::*;
  import fl_acc_recall_tests_pkg::*;

  localparam int unsigned FILL_RID = 20;
  localparam int unsigned HELD_CREDITS = (1 << OUT_CREDIT_W) - 1;

  class fl_recall_edge_tests extends fl_acc_recall_tests;
    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Index of the first recall acknowledge of a line taken on C after a cycle, or -1
    function int ack_index(line_addr_t line, longint after, int from = 0);
      for (int i = from; i < env.c_log.size(); i++)
        if (env.c_log_time[i] > after && env.c_log[i].line == line &&
            env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
          return i;
      return -1;
    endfunction

    // Recalls of each line at once, so that B presents them in consecutive cycles
    task recall_together(line_addr_t lines[$]);
      foreach (lines[i]) begin
        if (env.owned_lines.exists(lines[i])) env.recall_request[lines[i]] = 1'b1;
        else env.stray_recall[lines[i]] = 1'b1;
      end
      cycles(1);
    endtask

    // Eight accumulate lines at the recall bound

    // The unit spends the RSP credits it holds on store adds to one line, and the responses
    // of the extra adds wait in egress. Egress then lets no operation issue until credits come
    // back and those responses have left.
    task fill_egress(line_addr_t line, int unsigned extra);
      env.rsp_credit_pct = 0;
      for (int i = 0; i < HELD_CREDITS + extra; i++)
        void'(submit(make_scalar(FILL_RID, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
      cycles(300);
    endtask

    // Eight new lines each get one lane-wise accumulate add over both halves, which opens
    // accumulate mode. The grants are held until all eight acquires are in and then land one
    // a cycle. Forms 0 to 3 recall the eight lines one a cycle from the given number of
    // cycles after the grants are let go, in grant order (forms 0 and 3) or in reverse
    // (forms 1 and 2). Forms 2 and 3 also open two more lines, which wait for an accumulate
    // slot, and send direct FP and integer streams beside the recalls. In form 4 the adds wait
    // on a full egress, the home recalls each line as soon as it is granted, so the recalls
    // wait out the first-op rule, and RSP credits come back one a cycle from the given cycle
    // on, counted from the release of the grants.
    task acc_eight_trial(int unsigned trial, int unsigned form, int setting, fp_fmt_e fmt,
                         round_mode_e rm, output longint worst, output longint worst_excused,
                         output int unsigned drained, output int first_rank);
      int unsigned base = 20000 + 16 * trial;
      bit held_first = form == 4;
      bit reverse = form == 1 || form == 2;
      bit extras = form == 2 || form == 3;
      line_addr_t lines[8];
      line_addr_t filler = line_at(base + 8);
      line_addr_t openers[2];
      line_addr_t busy_line = line_at(base + 11);
      int unsigned acquires;
      int unsigned grants;
      int unsigned recall_start;
      int unsigned c_start;
      longint released;
      longint first_recall = -1;
      bit seen[8];
      string where = $sformatf("form %0d setting %0d %s", form, setting, fmt.name());

      foreach (lines[i]) lines[i] = line_at(base + i);
      openers[0] = line_at(base + 9);
      openers[1] = line_at(base + 10);
      worst = 0;
      worst_excused = 0;
      drained = 0;
      first_rank = -1;

      // Nothing owned and no line accumulating, then the lines that stay owned
      recall_all_lines("recall before a trial", 1'b1);
      env.home_quiet = 1'b0;
      if (extras) begin
        foreach (openers[k]) fill_line(1, openers[k], term_image(fmt));
        fill_line(1, busy_line, fp_image(fmt));
      end
      void'(submit(make_scalar(FILL_RID, OP_ADD, 1'b0, SZ_8, {filler, 6'd0}, 128'h1)));
      wait_idle();
      cycles(HELD_CREDITS + 20);

      if (held_first) fill_egress(filler, 0);
      foreach (lines[i]) begin
        env.hold_line[lines[i]] = 1'b1;
        env.latency_of_line[lines[i]] = 20;
      end
      acquires = env.cnt_acquire;
      foreach (lines[i])
        void'(submit(make_acc_vec(1 + i, fmt, rm, lines[i], '1, term_image(fmt))));
      while (env.cnt_acquire < acquires + 8 && env.now < max_cycles) cycles(1);
      cycles(130);

      recall_start = env.recall_log.size();
      c_start = env.c_log.size();
      env.recall_worst = 0;
      grants = env.cnt_grant;
      if (held_first) begin
        env.recall_after_grant_pct = 100;
        if (setting < 0) begin
          env.rsp_credit_pct = 100;
          cycles(-setting);
        end
      end
      released = env.now;
      env.hold_line.delete();
      if (held_first) begin
        while (env.now < released + 400) begin
          if (env.cnt_grant >= grants + 8) env.recall_after_grant_pct = 0;
          if (env.now >= released + longint'(setting)) env.rsp_credit_pct = 100;
          if (env.rsp_credit_pct == 100 && env.recall_after_grant_pct == 0) break;
          cycles(1);
        end
      end else begin
        cycles(setting);
        if (extras) begin
          foreach (openers[k])
            void'(submit(make_acc(9 + k, fmt, rm, openers[k], 3 + k, acc_term(fmt))));
          for (int i = 0; i < 12; i++) begin
            void'(submit(make_fp(12, OP_FADD, 1'b0, fmt, rm, busy_line, i % 4, fp_random(fmt))));
            void'(submit(make_scalar(13, OP_ADD, 1'b0, SZ_8, {filler, 6'd8}, 128'h1)));
          end
        end
        for (int k = 0; k < 8; k++) begin
          env.recall_request[lines[reverse ? 7 - k : k]] = 1'b1;
          cycles(1);
        end
      end
      wait_idle();
      wait_home_quiet();
      env.recall_after_grant_pct = 0;
      env.latency_of_line.delete();

      // The first recall of each line after the grants were let go, and its acknowledge
      foreach (seen[i]) seen[i] = 1'b0;
      for (int r = recall_start; r < env.recall_log.size(); r++) begin
        int y = -1;
        int ack;
        int unsigned ahead = 0;
        longint took;
        foreach (lines[i]) if (lines[i] == env.recall_log[r]) y = i;
        if (y < 0 || seen[y]) continue;
        seen[y] = 1'b1;
        if (first_recall < 0) first_recall = env.recall_log_time[r];
        ack = ack_index(lines[y], env.recall_log_time[r], c_start);
        if (ack < 0) begin
          env.error($sformatf("%s: no acknowledge for the recall of line %0d", where, y));
          continue;
        end
        took = env.c_log_valid_time[ack] - env.recall_log_time[r];
        for (int i = c_start; i < ack; i++)
          if (env.c_log_time[i] >= env.recall_log_time[r] &&
              env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
            ahead++;
        if (took > longint'(RECALL_BOUND) + longint'(ahead))
          env.error($sformatf("%s: recall of line %0d acknowledged after %0d cycles with %0d acknowledges ahead, bound %0d",
                              where, y, took, ahead, RECALL_BOUND));
        if (took > worst) worst = took;
        if (took - longint'(ahead) > worst_excused) worst_excused = took - longint'(ahead);
        if (env.c_log[ack].kind == HC_RACK_DATA) drained++;
        if (first_rank < 0) begin
          first_rank = 0;
          for (int i = c_start; i < ack; i++)
            if (env.c_log_time[i] >= env.recall_log_time[r] &&
                env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
              foreach (lines[k]) if (lines[k] == env.c_log[i].line) first_rank++;
        end
      end
      foreach (seen[i])
        if (!seen[i]) env.error($sformatf("%s: line %0d was never recalled", where, i));
      $display("fl_tb: %s, first recall %0d cycles after the grants were let go, %0d lines drained, first recalled line acknowledged %0d of 8, worst recall %0d cycles (%0d less the acknowledges ahead)",
               where, first_recall - released, drained, first_rank + 1, worst, worst_excused);
    endtask

    task test_recall_edge_acc_eight();
      int unsigned first_delay = 10;
      int unsigned last_delay = 64;
      int unsigned forms = 5;
      int unsigned trial = 0;
      int unsigned all_drained = 0;
      int unsigned drained_last = 0;
      longint worst = 0;
      longint worst_excused = 0;
      longint held_worst = 0;
      int unsigned held_drained = 0;
      string worst_where = "none";
      start_test();
      require_accumulate();
      void'($value$plusargs("first_delay=%d", first_delay));
      void'($value$plusargs("last_delay=%d", last_delay));
      void'($value$plusargs("forms=%d", forms));
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      env.requester(FILL_RID).window = 128;
      for (int form = 0; form < int'(forms); form++)
        for (int setting = form == 4 ? -20 : int'(first_delay);
             setting <= (form == 4 ? 6 : int'(last_delay)); setting += 2) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + trial % 3);
          round_mode_e rm = round_mode_e'(trial % 5);
          longint trial_worst;
          longint trial_excused;
          int unsigned drained;
          int first_rank;
          acc_eight_trial(trial++, form, setting, fmt, rm, trial_worst, trial_excused, drained,
                          first_rank);
          if (form == 4) begin
            held_drained += drained;
            if (trial_worst > held_worst) held_worst = trial_worst;
          end
          if (drained == 8) all_drained++;
          if (drained == 8 && first_rank == 7) drained_last++;
          if (trial_excused > worst_excused) worst_excused = trial_excused;
          if (trial_worst > worst) begin
            worst = trial_worst;
            worst_where = $sformatf("form %0d setting %0d %s", form, setting, fmt.name());
          end
        end
      $display("fl_tb: %0d trials, %0d with all eight lines drained, %0d of them with the first recalled line acknowledged last",
               trial, all_drained, drained_last);
      $display("fl_tb: adds held by egress through the first-op wait: %0d lines drained, worst recall %0d cycles",
               held_drained, held_worst);
      $display("fl_tb: longest recall %0d cycles (%s), %0d less the acknowledges ahead, bound %0d",
               worst, worst_where, worst_excused, RECALL_BOUND);
      if (all_drained == 0)
        env.error("cover: no trial drained all eight recalled lines");
      finish_accumulate('{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12}, "after the eight-line trials");
    endtask

    // B held only while the queue of not-held acknowledges is full

    // Each round owns 24 lines, then holds C while B brings recalls of twelve of them at once.
    // No recall can then be answered RACK_NOTHELD, so B must take every one. Next, with C
    // still held, 24 recalls of lines never held and four of owned lines arrive at once, which
    // fill the not-held queue, so B may be held. Last, with C ready, 24 more recalls of lines
    // never held arrive at once.
    task test_recall_edge_b_hold();
      int unsigned rounds = 8;
      int unsigned stray = 0;
      int unsigned owned_held = 0;
      int unsigned storm_held = 0;
      int unsigned open_held = 0;
      int unsigned release_then_not_held;
      start_test();
      void'($value$plusargs("rounds=%d", rounds));
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      env.recall_bound_c_ready_only = 1'b1;
      for (int round = 0; round < int'(rounds); round++) begin
        int unsigned base = 40000 + 64 * round;
        line_addr_t lines[$];
        int unsigned held;
        for (int i = 0; i < 24; i++)
          void'(submit(random_int_op(1 + i % 4, line_at(base + i), 1'b0, 10, 20)));
        wait_idle();
        cycles(60);

        // Owned lines only
        env.home_c_ready_pct = 0;
        cycles($urandom_range(2, 30));
        held = env.b_held_time.size();
        for (int i = 0; i < 12; i++) lines.push_back(line_at(base + (5 * i + round) % 24));
        recall_together(lines);
        cycles(RECALL_BOUND + 40);
        owned_held += env.b_held_time.size() - held;
        env.home_c_ready_pct = 100;
        wait_home_quiet();

        // Lines never held fill the not-held queue
        for (int i = 0; i < 24; i++)
          void'(submit(random_int_op(1 + i % 4, line_at(base + i), 1'b0, 10, 20)));
        wait_idle();
        env.home_c_ready_pct = 0;
        cycles($urandom_range(2, 30));
        held = env.b_held_time.size();
        lines.delete();
        for (int i = 0; i < 24; i++) lines.push_back(line_at(49000 + stray++));
        for (int i = 0; i < 4; i++) lines.push_back(line_at(base + (7 * i + round) % 24));
        lines.shuffle();
        recall_together(lines);
        cycles(RECALL_BOUND + 40 + $urandom_range(0, 60));
        storm_held += env.b_held_time.size() - held;
        env.home_c_ready_pct = 100;
        wait_home_quiet();

        // C ready
        held = env.b_held_time.size();
        lines.delete();
        for (int i = 0; i < 24; i++) lines.push_back(line_at(49000 + stray++));
        recall_together(lines);
        cycles(60);
        wait_home_quiet();
        open_held += env.b_held_time.size() - held;
      end
      check_c_order(release_then_not_held);
      $display("fl_tb: B held a recall for %0d cycles with only owned lines recalled, %0d with lines never held recalled under a C stall, %0d with C ready, %0d releases followed by RACK_NOTHELD",
               owned_held, storm_held, open_held, release_then_not_held);
      if (owned_held != 0)
        env.error($sformatf("B held recalls of owned lines for %0d cycles with no not-held acknowledge waiting",
                            owned_held));
      if (storm_held == 0) env.error("cover: the not-held queue never filled");
      finish_test();
    endtask

    // Recall storms while C holds three releases

    // Each round owns NUM_SLOT new lines, holds C and asks for three to five more lines, so
    // three releases wait in the C queue. Then two to eight recalls arrive at once, of lines
    // the releases are leaving, lines next in line for eviction, lines used last and lines
    // never held. C stays held for RECALL_BOUND + 40 cycles or more after the last recall,
    // and then opens, ready every cycle or in about 40% of cycles. One round in eight keeps C
    // ready through the storm, so the recall bound applies there.
    task test_recall_edge_storm_c_held();
      int unsigned rounds = 24;
      int unsigned never = 0;
      int unsigned rank_ahead[int];
      int unsigned release_then_not_held;
      int unsigned stretches;
      int unsigned storms;
      int unsigned behind;
      int unsigned full_passes = 0;
      start_test();
      void'($value$plusargs("rounds=%d", rounds));
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      env.recall_bound_c_ready_only = 1'b1;
      // Three releases passing a later acknowledge is rare, so a seed that has not shown it
      // after the planned rounds goes on for up to as many again.
      for (int round = 0;
           round < int'(rounds) || (full_passes == 0 && round < 2 * int'(rounds));
           round++) begin
        int unsigned base = 30000 + 64 * round;
        int unsigned count = 2 + round % 7;
        bit storm_c_ready = round % 8 == 7;
        line_addr_t choices[$];
        line_addr_t lines[$];
        int unsigned c_start;
        longint stop;
        int acks[$];

        for (int i = 0; i < NUM_SLOT; i++) begin
          void'(submit(random_int_op(1 + i % 4, line_at(base + i), 1'b0, 10, 20)));
          cycles(2);
        end
        wait_idle();
        cycles(80);

        env.home_c_ready_pct = storm_c_ready ? 100 : 0;
        for (int i = 0; i < 3 + round % 3; i++)
          void'(submit(random_int_op(5, line_at(base + 40 + i), 1'b0, 10, 20)));
        cycles(100);

        // Lines by kind, taken in turn from a place that moves each round
        choices = '{line_at(base), line_at(base + 1), line_at(base + 2), line_at(base + 3),
                    line_at(base + NUM_SLOT - 1), line_at(49500 + never),
                    line_at(base + NUM_SLOT - 2), line_at(base + 4)};
        never++;
        for (int k = 0; k < int'(count); k++) lines.push_back(choices[(round + k) % 8]);
        c_start = env.c_log.size();
        recall_together(lines);
        cycles(RECALL_BOUND + 40 + $urandom_range(0, 40));
        stop = env.now;
        env.home_c_ready_pct = round % 2 == 0 ? 100 : 40;
        wait_idle();
        wait_home_quiet();
        env.home_c_ready_pct = 100;
        cycles(20);
        if (storm_c_ready) continue;

        // Releases taken ahead of each acknowledge after the stall, by the place of the
        // acknowledge among those of the storm
        for (int i = c_start; i < env.c_log.size(); i++)
          if (env.c_log_time[i] > stop &&
              env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
            acks.push_back(i);
        foreach (acks[j]) begin
          int unsigned ahead = 0;
          for (int i = c_start; i < acks[j]; i++)
            if (env.c_log_time[i] > stop && env.c_log[i].kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN})
              ahead++;
          rank_ahead[(j < 3 ? j : 3) * 10 + ahead]++;
          if (j > 0 && ahead == 3) full_passes++;
        end
      end
      check_c_order(release_then_not_held);
      check_ack_order(stretches, storms, behind);
      foreach (rank_ahead[key])
        $display("fl_tb: acknowledge %0d after the stall (4 counts every later one) with %0d releases ahead: %0d",
                 key / 10 + 1, key % 10, rank_ahead[key]);
      $display("fl_tb: %0d releases followed by RACK_NOTHELD, %0d stretches checked, %0d storms, %0d releases right behind the acknowledges, recall bound checked on %0d recalls, %0d rounds",
               release_then_not_held, stretches, storms, behind, env.cnt_bound_ready, never);
      if (storms < rounds / 2)
        env.error($sformatf("cover: only %0d stretches of C held ended with several recalls open",
                            storms));
      if (full_passes == 0)
        env.error("cover: no later acknowledge was passed by three releases after a stall");
      if (release_then_not_held == 0)
        env.error("cover: no recall met a release of its line on C");
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "recall_edge_acc_eight": test_recall_edge_acc_eight();
        "recall_edge_b_hold": test_recall_edge_b_hold();
        "recall_edge_storm_c_held": test_recall_edge_storm_c_held();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
