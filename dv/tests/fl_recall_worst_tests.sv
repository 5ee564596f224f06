// Recalls built towards the worst cases of the recall bound
package fl_recall_worst_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_acc_review_tests_pkg::*;
  import fl_acc_recall_tests_pkg::*;
  import fl_recall_edge_tests_pkg::*;

  localparam int unsigned WORST_LINES = 8;
  localparam int unsigned PACK_RID = 30;

  class fl_recall_worst_tests extends fl_recall_edge_tests;
    // Largest recall time over a test, with the acknowledges ahead of it and where it was seen
    longint best = 0;
    int unsigned best_ahead = 0;
    longint best_less_ahead = 0;
    string best_where = "none";

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Recall times at the ports

    // For the first recall of each line taken on B after recall_start, the cycles from that
    // recall to its acknowledge valid on C, and the acknowledges of other lines taken on C in
    // between. Each of those may add one cycle to the bound. A recall taken before C opened
    // at ready_from has no bound at the ports, so it is only counted here. The home model
    // still checks it with the cycles of C held taken off.
    task measure(line_addr_t lines[$], int unsigned recall_start, int unsigned c_start,
                 string where, longint ready_from, output longint worst,
                 output int unsigned worst_ahead, output int unsigned drained);
      bit seen[int];
      int unsigned unchecked = 0;
      worst = 0;
      worst_ahead = 0;
      drained = 0;
      for (int r = recall_start; r < env.recall_log.size(); r++) begin
        int y = -1;
        int ack;
        int unsigned ahead = 0;
        longint took;
        foreach (lines[i]) if (lines[i] == env.recall_log[r]) y = i;
        if (y < 0 || seen.exists(y)) continue;
        seen[y] = 1'b1;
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
        if (env.c_log[ack].kind == HC_RACK_DATA) drained++;
        if (env.recall_log_time[r] < ready_from) begin
          unchecked++;
          continue;
        end
        if (took > longint'(RECALL_BOUND) + longint'(ahead))
          env.error($sformatf("%s: recall of line %0d acknowledged after %0d cycles with %0d acknowledges ahead, bound %0d",
                              where, y, took, ahead, RECALL_BOUND));
        if (took > worst || (took == worst && ahead < worst_ahead)) begin
          worst = took;
          worst_ahead = ahead;
        end
        if (took - longint'(ahead) > best_less_ahead) best_less_ahead = took - longint'(ahead);
      end
      if (unchecked > 0)
        $display("fl_tb: %s, %0d recalls taken while C was held, not timed", where, unchecked);
      foreach (lines[i])
        if (!seen.exists(i)) env.error($sformatf("%s: line %0d was never recalled", where, i));
      if (worst > best) begin
        best = worst;
        best_ahead = worst_ahead;
        best_where = where;
      end
    endtask

    function void show_best(string what);
      $display("fl_tb: %s, worst recall %0d cycles with %0d acknowledges ahead (%s), %0d at most less the acknowledges ahead, bound %0d",
               what, best, best_ahead, best_where, best_less_ahead, RECALL_BOUND);
    endfunction

    // The unit spends its RSP credits and fills egress, so no operation issues until the
    // fabric returns credits. Credits come back one a cycle when set to 100%.
    task block_egress(line_addr_t filler);
      env.requester(FILL_RID).window = 128;
      void'(submit(make_scalar(FILL_RID, OP_ADD, 1'b0, SZ_8, {filler, 6'd0}, 128'h1)));
      wait_idle();
      cycles(HELD_CREDITS + 20);
      fill_egress(filler, EGR_ENTRIES);
    endtask

    // Owns every line slot but one with integer lines, then holds C and asks for new lines,
    // so that releases wait in the C queue when the test lines need room
    task pack_slots(int unsigned base, int unsigned count);
      for (int i = 0; i < int'(count); i++) begin
        void'(submit(make_scalar(PACK_RID, OP_ADD, 1'b0, SZ_8, {line_at(base + i), 6'd0},
                                 128'(i + 1))));
        cycles(1);
      end
      wait_idle();
    endtask

    // Accumulate lines whose first add waits on egress

    // Each line gets one lane-wise accumulate add over both halves while egress is full, so
    // the add can open its line but cannot issue. Once all are granted the home recalls them
    // in consecutive cycles, and the first-op rule holds each recall until its add issues or
    // its wait runs out. The fabric returns RSP credits from a chosen cycle, so the adds issue
    // near the end of their waits.
    //
    // Form 0 recalls the eight lines in acquire order and form 1 in reverse. In form 2 line 7
    // accumulates before egress is blocked and a READ of it, recalled last, asks for a
    // snapshot beside the recalls. In form 3 line 7 is granted only around the recalls and is
    // recalled at its grant, so its opening meets the other drains.
    task first_op_trial(int unsigned trial, int unsigned form, int setting, int credit_at,
                        fp_fmt_e fmt, round_mode_e rm, output longint worst,
                        output int unsigned worst_ahead, output int unsigned drained);
      int unsigned base = 50000 + 16 * trial;
      line_addr_t lines[$];
      line_addr_t order[$];
      line_addr_t filler = line_at(base + WORST_LINES);
      int unsigned held = form >= 2 ? WORST_LINES - 1 : WORST_LINES;
      int unsigned acquires;
      int unsigned recall_start;
      int unsigned c_start;
      int unsigned grants;
      int first = 0;
      int last;
      fl_req read;
      string where = $sformatf("form %0d setting %0d credits at %0d %s", form, setting,
                               credit_at, fmt.name());

      recall_all_lines("recall before a trial", 1'b1);
      env.home_quiet = 1'b0;
      for (int i = 0; i < int'(WORST_LINES); i++) lines.push_back(line_at(base + i));
      if (form == 2) begin
        fill_line(WORST_LINES, lines[WORST_LINES-1], term_image(fmt));
        wait_idle();
        void'(submit(make_acc_vec(WORST_LINES, fmt, rm, lines[WORST_LINES-1], '1,
                                  term_image(fmt))));
      end
      block_egress(filler);

      // First adds, which open their lines and wait
      acquires = env.cnt_acquire;
      if (form == 3) env.hold_line[lines[WORST_LINES-1]] = 1'b1;
      for (int i = 0; i < int'(WORST_LINES); i++)
        if (i < int'(held) || form == 3)
          void'(submit(make_acc_vec(1 + i, fmt, rm, lines[i], '1, term_image(fmt))));
      while (env.cnt_acquire < acquires + WORST_LINES - (form == 2 ? 1 : 0) &&
             env.now < max_cycles)
        cycles(1);
      cycles(150);

      for (int i = 0; i < int'(held); i++) order.push_back(lines[form == 1 ? held - 1 - i : i]);
      if (form == 2) order.push_back(lines[WORST_LINES-1]);
      recall_start = env.recall_log.size();
      c_start = env.c_log.size();

      // Cycle 0 is the one in which the home queues the recalls
      if (setting < first) first = setting;
      if (credit_at < first) first = credit_at;
      last = setting > credit_at ? setting : credit_at;
      for (int k = first; k <= last; k++) begin
        if (k == 0) begin
          foreach (order[i]) env.recall_request[order[i]] = 1'b1;
        end
        if (k == setting && form == 2)
          read = submit(make_req(WORST_LINES, OP_READ, 1'b1, SZ_64,
                                 {lines[WORST_LINES-1], 6'd0}));
        if (k == setting && form == 3) begin
          grants = env.cnt_grant;
          env.recall_after_grant_pct = 100;
          env.hold_line.delete();
        end
        if (k == credit_at) env.rsp_credit_pct = 100;
        cycles(1);
      end
      if (form == 3) begin
        while (env.cnt_grant == grants && env.now < max_cycles) cycles(1);
        cycles(2);
        env.recall_after_grant_pct = 0;
      end
      wait_idle();
      wait_home_quiet();
      env.rsp_credit_pct = 100;
      measure(lines, recall_start, c_start, where, 0, worst, worst_ahead, drained);
      $display("fl_tb: %s, %0d of %0d lines drained, worst recall %0d cycles with %0d acknowledges ahead",
               where, drained, WORST_LINES, worst, worst_ahead);
    endtask

    task test_recall_worst_acc_first_op();
      int unsigned forms = 4;
      int unsigned trial = 0;
      int unsigned all_drained = 0;
      int unsigned form_drained[4] = '{0, 0, 0, 0};
      longint form_worst[4] = '{0, 0, 0, 0};
      start_test();
      require_accumulate();
      void'($value$plusargs("forms=%d", forms));
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int form = 0; form < int'(forms); form++)
        for (int setting = form < 2 ? 0 : -6; setting <= (form < 2 ? 16 : 14); setting++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + trial % 3);
          round_mode_e rm = round_mode_e'(trial % 5);
          int credit_at = form < 2 ? setting : 9 + int'(trial % 3);
          longint worst;
          int unsigned ahead;
          int unsigned drained;
          first_op_trial(trial++, form, setting, credit_at, fmt, rm, worst, ahead, drained);
          if (drained == WORST_LINES) all_drained++;
          if (drained > form_drained[form]) form_drained[form] = drained;
          if (worst > form_worst[form]) form_worst[form] = worst;
        end
      for (int form = 0; form < int'(forms); form++)
        $display("fl_tb: form %0d, at most %0d lines drained in a trial, worst recall %0d cycles",
                 form, form_drained[form], form_worst[form]);
      $display("fl_tb: %0d trials, %0d with all eight lines drained", trial, all_drained);
      show_best("first adds held by egress");
      if (form_drained[0] < 2)
        env.error("cover: no trial of form 0 drained two or more of the lines held in their first-op wait");
      finish_accumulate('{1, 2, 3, 4, 5, 6, 7, 8}, "after the first-op trials");
    endtask

    // Eight accumulating lines with a frame ahead of their drains

    // Lines 0 to 7 accumulate with both halves touched and are recalled in consecutive
    // cycles. A two-pass add to line 0 arrives around its recall, so that line settles late,
    // and a frame of another kind is asked for beside the recalls: a snapshot for a READ of
    // line 7 (form 0), snapshots for READs of lines 6 and 7 (form 1), or the victim drain and
    // opening of a ninth line (form 2). Cycle 0 is the one in which the home queues the
    // recalls, and the frame's header is sent at frame_at.
    task frame_ahead_trial(int unsigned trial, int unsigned form, int add_at, int frame_at,
                           fp_fmt_e fmt, round_mode_e rm, output longint worst,
                           output int unsigned worst_ahead, output int unsigned drained);
      int unsigned base = 70000 + 16 * trial;
      line_addr_t lines[$];
      line_addr_t ninth = line_at(base + WORST_LINES);
      int first;
      int last;
      int unsigned recall_start;
      int unsigned c_start;
      string where = $sformatf("form %0d add at %0d frame at %0d %s", form, add_at, frame_at,
                               fmt.name());

      recall_all_lines("recall before a trial", 1'b1);
      env.home_quiet = 1'b0;
      for (int i = 0; i < int'(WORST_LINES); i++) begin
        lines.push_back(line_at(base + i));
        fill_line(1 + i, lines[i], term_image(fmt));
      end
      if (form == 2) fill_line(WORST_LINES + 1, ninth, term_image(fmt));
      wait_idle();
      for (int round = 0; round < 2; round++) begin
        foreach (lines[i])
          void'(submit(make_acc_vec(1 + i, fmt, rm, lines[i], '1, term_image(fmt))));
        wait_idle();
      end
      cycles(20);

      recall_start = env.recall_log.size();
      c_start = env.c_log.size();
      first = add_at < frame_at ? add_at : frame_at;
      if (first > 0) first = 0;
      last = add_at > frame_at ? add_at : frame_at;
      if (last < 0) last = 0;
      for (int k = first; k <= last; k++) begin
        if (k == 0) foreach (lines[i]) env.recall_request[lines[i]] = 1'b1;
        if (k == add_at)
          void'(submit(make_acc_vec(1, fmt, rm, lines[0], '1, term_image(fmt))));
        if (k == frame_at) begin
          if (form == 2)
            void'(submit(make_acc(WORST_LINES + 1, fmt, rm, ninth, 1, acc_term(fmt))));
          else
            void'(submit(make_req(WORST_LINES, OP_READ, 1'b1, SZ_64, {lines[7], 6'd0})));
          if (form == 1)
            void'(submit(make_req(WORST_LINES - 1, OP_READ, 1'b1, SZ_64, {lines[6], 6'd0})));
        end
        cycles(1);
      end
      wait_idle();
      wait_home_quiet();
      measure(lines, recall_start, c_start, where, 0, worst, worst_ahead, drained);
      $display("fl_tb: %s, worst recall %0d cycles with %0d acknowledges ahead", where, worst,
               worst_ahead);
    endtask

    task test_recall_worst_acc_frame_ahead();
      int unsigned forms = 3;
      int unsigned trial = 0;
      longint form_worst[3] = '{0, 0, 0};
      start_test();
      require_accumulate();
      void'($value$plusargs("forms=%d", forms));
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int form = 0; form < int'(forms); form++)
        for (int add_at = -1; add_at <= 1; add_at++)
          for (int frame_at = -8; frame_at <= 6; frame_at++) begin
            fp_fmt_e fmt = fp_fmt_e'(1 + trial % 3);
            round_mode_e rm = round_mode_e'(trial % 5);
            longint worst;
            int unsigned ahead;
            int unsigned drained;
            frame_ahead_trial(trial++, form, add_at, frame_at, fmt, rm, worst, ahead, drained);
            if (worst > form_worst[form]) form_worst[form] = worst;
          end
      for (int form = 0; form < int'(forms); form++)
        $display("fl_tb: form %0d, worst recall %0d cycles", form, form_worst[form]);
      show_best("eight accumulating lines with a frame ahead");
      finish_accumulate('{1, 2, 3, 4, 5, 6, 7, 8, 9}, "after the frame-ahead trials");
    endtask

    // Lines without a drain, with their first operation held by egress

    // Eight new lines each get one operation while egress is full: a direct FP fetch add in
    // variant F, which takes the longest to reach WB, and an integer fetch add in variant I.
    // The grants are held until all eight acquires are in and land one a cycle, the home
    // recalls each line as it is granted, and RSP credits come back from the given cycle
    // counted from the release of the grants. In form 1 the slots are full and C is held
    // with releases queued when the grants are let go, and C opens at the given cycle.
    task int_first_op_trial(int unsigned trial, int unsigned form, int setting,
                            output longint worst, output int unsigned worst_ahead,
                            output int unsigned drained);
      int unsigned base = 60000 + 64 * trial;
      bit use_fp = has_fp && features[0];
      line_addr_t lines[$];
      line_addr_t filler = line_at(base + WORST_LINES);
      int unsigned acquires;
      int unsigned grants;
      int unsigned recall_start;
      int unsigned c_start;
      longint released;
      longint ready_from = 0;
      string where = $sformatf("form %0d setting %0d", form, setting);

      recall_all_lines("recall before a trial", 1'b1);
      env.home_quiet = 1'b0;
      for (int i = 0; i < int'(WORST_LINES); i++) lines.push_back(line_at(base + i));
      // The filler takes one slot, so the packed lines and the filler fill the buffer
      if (form == 1) pack_slots(base + 16, NUM_SLOT - 1);
      block_egress(filler);
      if (form == 1) begin
        env.home_c_ready_pct = 0;
        ready_from = max_cycles;
      end

      foreach (lines[i]) begin
        env.hold_line[lines[i]] = 1'b1;
        env.latency_of_line[lines[i]] = 20;
      end
      acquires = env.cnt_acquire;
      foreach (lines[i]) begin
        fl_req r;
        if (use_fp)
          r = make_fp(1 + i, OP_FADD, 1'b1, FMT_FP64, round_mode_e'(i % 5), lines[i], i % 8,
                      fp_random(FMT_FP64));
        else
          r = make_scalar(1 + i, OP_ADD, 1'b1, SZ_8, {lines[i], 6'(8 * (i % 8))}, 128'(i + 1));
        void'(submit(r));
      end
      while (env.cnt_acquire < acquires + WORST_LINES && env.now < max_cycles) cycles(1);
      cycles(60);

      recall_start = env.recall_log.size();
      c_start = env.c_log.size();
      grants = env.cnt_grant;
      env.recall_after_grant_pct = 100;
      if (setting < 0) begin
        env.rsp_credit_pct = 100;
        env.home_c_ready_pct = 100;
        ready_from = env.now;
        cycles(-setting);
      end
      released = env.now;
      env.hold_line.delete();
      while (env.now < released + 600) begin
        if (env.cnt_grant >= grants + WORST_LINES) env.recall_after_grant_pct = 0;
        if (env.now >= released + longint'(setting) && env.rsp_credit_pct != 100) begin
          env.rsp_credit_pct = 100;
          env.home_c_ready_pct = 100;
          if (ready_from > env.now) ready_from = env.now;
        end
        if (env.rsp_credit_pct == 100 && env.recall_after_grant_pct == 0) break;
        cycles(1);
      end
      env.recall_after_grant_pct = 0;
      wait_idle();
      wait_home_quiet();
      env.latency_of_line.delete();
      measure(lines, recall_start, c_start, where, ready_from, worst, worst_ahead, drained);
      $display("fl_tb: %s, %0d of %0d recalls answered with data, worst recall %0d cycles with %0d acknowledges ahead",
               where, drained, WORST_LINES, worst, worst_ahead);
    endtask

    task test_recall_worst_first_op();
      int unsigned trial = 0;
      int unsigned with_data = 0;
      longint form_worst[2] = '{0, 0};
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int form = 0; form < 2; form++)
        for (int setting = -4; setting <= 16; setting++) begin
          longint worst;
          int unsigned ahead;
          int unsigned drained;
          int_first_op_trial(trial++, form, setting, worst, ahead, drained);
          with_data += drained;
          if (worst > form_worst[form]) form_worst[form] = worst;
        end
      for (int form = 0; form < 2; form++)
        $display("fl_tb: form %0d, worst recall %0d cycles", form, form_worst[form]);
      show_best(has_fp && features[0] ? "first FP fetch adds held by egress" :
                "first integer fetch adds held by egress");
      $display("fl_tb: %0d of %0d recalls answered with data", with_data, trial * WORST_LINES);
      if (with_data == 0) env.error("cover: no first operation landed before its recall");
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "recall_worst_acc_first_op": test_recall_worst_acc_first_op();
        "recall_worst_first_op": test_recall_worst_first_op();
        "recall_worst_acc_frame_ahead": test_recall_worst_acc_frame_ahead();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
