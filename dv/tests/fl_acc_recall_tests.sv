// Directed recalls of accumulate lines at the cycles where a drain meets other manager work
package fl_acc_recall_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_acc_review_tests_pkg::*;

  class fl_acc_recall_tests extends fl_acc_review_tests;
    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Recall timing

    task request_recall(line_addr_t line, output longint previous);
      previous = env.recall_taken.exists(line) ? env.recall_taken[line] : -1;
      env.recall_request[line] = 1'b1;
    endtask

    // Waits for the recall asked after the given B cycle and returns the cycle it was taken
    task wait_recall(line_addr_t line, longint previous, output longint taken);
      longint start = env.now;
      while (!(env.recall_taken.exists(line) && env.recall_taken[line] != previous) &&
             env.now - start < 400)
        cycles(1);
      if (env.recall_taken.exists(line) && env.recall_taken[line] != previous) begin
        taken = env.recall_taken[line];
      end else begin
        env.error($sformatf("recall of line 0x%0h never reached B", line));
        taken = env.now;
      end
    endtask

    // Sends a request, and the requests behind it from the same requester, and has the line
    // recalled so that the recall is taken on B about setting cycles after the request header.
    // For a setting of 0 or less the recall is asked first.
    task send_around_recall(fl_req r, fl_req behind[$], line_addr_t line, int setting,
                            output int gap);
      longint previous;
      longint sent;
      longint taken;
      if (setting <= 0) begin
        request_recall(line, previous);
        cycles(-setting);
      end
      void'(submit(r));
      foreach (behind[i]) void'(submit(behind[i]));
      wait_sent(r, sent);
      if (setting > 0) begin
        wait_until(sent + longint'(setting) - 1);
        request_recall(line, previous);
      end
      wait_recall(line, previous, taken);
      gap = int'(taken - sent);
    endtask

    // Every gap from low to high must have been seen for each of the forms
    function void expect_gaps(int unsigned seen[int], int forms, int low, int high, string what);
      for (int form = 0; form < forms; form++)
        for (int gap = low; gap <= high; gap++)
          if (!seen.exists(form * 1000 + gap))
            env.error($sformatf("cover: %s form %0d, no recall taken %0d cycles after the header",
                                what, form, gap));
    endfunction

    function void show_gaps(int unsigned seen[int], string what);
      foreach (seen[key]) begin
        int form = (key + 500) / 1000;
        $display("fl_tb: %s form %0d, recall %0d cycles after the header: %0d", what, form,
                 key - form * 1000, seen[key]);
      end
    endfunction

    task finish_accumulate(int unsigned rids[$], string what);
      wait_idle();
      check_sticky(rids);
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), what);
      finish_test();
    endtask

    // A recall in each cycle from the header of the last add to an open line to 13 cycles
    // after it. The last add is scalar, lane-wise on one half or two-pass, and goes to each of
    // the four partials.
    task test_acc_recall_after_add();
      line_addr_t line = line_at(12000);
      int unsigned seen[int];
      int unsigned landed[3] = '{0, 0, 0};
      int unsigned moved[3] = '{0, 0, 0};
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int kind = 0; kind < 3; kind++)
        for (int partial = 0; partial < 4; partial++)
          for (int setting = 0; setting <= 13; setting++) begin
            fp_fmt_e fmt = fp_fmt_e'(1 + (kind + partial + setting) % 3);
            round_mode_e rm = round_mode_e'((partial + setting) % 5);
            int unsigned run = partial == 0 ? 4 : partial;
            fl_req opening;
            fl_req last;
            fl_req behind[$];
            int gap;
            fill_line(1, line, term_image(fmt));
            wait_idle();
            opening = submit(make_acc(1, fmt, rm, line, 0, acc_term(fmt)));
            wait_idle();

            // One requester, so the headers keep this order and the last add is number run
            for (int i = 1; i < run; i++)
              void'(submit(make_acc(1, fmt, rm, line, i % 3 + 1, acc_term(fmt))));
            unique case (kind)
              0: last = make_acc(1, fmt, rm, line, 2, acc_term(fmt));
              1: last = make_acc_vec(1, fmt, rm, line, 64'h0000_0000_FFFF_FFFF, term_image(fmt));
              default: last = make_acc_vec(1, fmt, rm, line, '1, term_image(fmt));
            endcase
            send_around_recall(last, behind, line, setting, gap);
            wait_idle();
            wait_home_quiet();
            seen[kind * 1000 + gap]++;
            if (last.rsp.epoch == opening.rsp.epoch) landed[kind]++;
            else moved[kind]++;
            $display("fl_tb: form %0d %s run %0d, recall %0d cycles after the last header, last add at (%0d, %0d), opening at (%0d, %0d)",
                     kind, fmt.name(), run, gap, last.rsp.epoch, last.rsp.cidx,
                     opening.rsp.epoch, opening.rsp.cidx);
          end
      show_gaps(seen, "last add");
      for (int kind = 0; kind < 3; kind++) begin
        $display("fl_tb: form %0d, last add in the released epoch %0d times, after it %0d", kind,
                 landed[kind], moved[kind]);
        if (landed[kind] == 0 || moved[kind] == 0)
          env.error($sformatf("cover: form %0d, the recall never crossed the last add", kind));
      end
      expect_gaps(seen, 3, 0, 13, "last add");
      $display("fl_tb: worst recall %0d cycles", env.recall_worst);
      finish_accumulate('{1}, "after recalls behind the last add");
    endtask

    // A recall taken from six cycles before to 36 cycles after the header of the add that
    // opens a line. The add is alone, has three adds right behind it, is two-pass, or changes
    // the format of a line that is already accumulating, which drains it first.
    task test_acc_recall_at_open();
      line_addr_t line = line_at(12100);
      int unsigned seen[int];
      int unsigned landed[4] = '{0, 0, 0, 0};
      int unsigned moved[4] = '{0, 0, 0, 0};
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int form = 0; form < 4; form++)
        for (int setting = -6; setting <= 36; setting++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + (form + setting + 6) % 3);
          fp_fmt_e old_fmt = fp_fmt_e'(1 + (form + setting + 7) % 3);
          round_mode_e rm = round_mode_e'((setting + 6) % 5);
          fl_req fill;
          fl_req first;
          fl_req behind[$];
          int gap;
          fill = submit(make_vec(1, OP_SWAP, 1'b1, SZ_8, line, '1, term_image(fmt)));
          wait_idle();
          if (form == 3) begin
            void'(submit(make_acc(1, old_fmt, rm, line, 1, acc_term(old_fmt))));
            wait_idle();
            void'(submit(make_acc(1, old_fmt, rm, line, 2, acc_term(old_fmt))));
            wait_idle();
          end

          if (form == 2) first = make_acc_vec(1, fmt, rm, line, '1, term_image(fmt));
          else first = make_acc(1, fmt, rm, line, 2, acc_term(fmt));
          if (form == 1)
            for (int i = 0; i < 3; i++) behind.push_back(make_acc(1, fmt, rm, line, 3 + i,
                                                                 acc_term(fmt)));
          send_around_recall(first, behind, line, setting, gap);
          wait_idle();
          wait_home_quiet();
          seen[form * 1000 + gap]++;
          if (first.rsp.epoch == fill.rsp.epoch) landed[form]++;
          else moved[form]++;
          $display("fl_tb: form %0d %s, recall %0d cycles after the opening header, opening at (%0d, %0d), fill at (%0d, %0d)",
                   form, fmt.name(), gap, first.rsp.epoch, first.rsp.cidx, fill.rsp.epoch,
                   fill.rsp.cidx);
        end
      show_gaps(seen, "opening add");
      for (int form = 0; form < 4; form++) begin
        $display("fl_tb: form %0d, opening add in the released epoch %0d times, after it %0d",
                 form, landed[form], moved[form]);
        if (landed[form] == 0 || moved[form] == 0)
          env.error($sformatf("cover: form %0d, the recall never crossed the opening", form));
      end
      expect_gaps(seen, 4, -6, 36, "opening add");
      $display("fl_tb: worst recall %0d cycles", env.recall_worst);
      finish_accumulate('{1}, "after recalls around the opening");
    endtask

    // Cycle of the first recall acknowledge of a line on C at or after a cycle
    function longint ack_time(line_addr_t line, longint from);
      foreach (env.c_log[i])
        if (env.c_log_time[i] >= from && env.c_log[i].line == line &&
            env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
          return env.c_log_time[i];
      return -1;
    endfunction

    // Lines 0 to 7 of a group accumulate with line 0 the least recently used, and line 8
    // opens while the home recalls line recalled, from 26 cycles before to 40 cycles after
    // the opening header, every second cycle past 12. The opening is answered about 33 cycles
    // after its header. Without the recall line 8 would drain line 0.
    task recall_beside_ninth(int unsigned base, int unsigned recalled, string what);
      int unsigned seen[int];
      int unsigned victims[int];
      int unsigned opened_first = 0;
      for (int setting = -26; setting <= 40; setting += setting < 12 ? 1 : 2) begin
        fp_fmt_e fmt = fp_fmt_e'(1 + (setting + 26) % 3);
        round_mode_e rm = round_mode_e'((setting + 26) % 5);
        line_addr_t target = line_at(base + recalled);
        fl_req earlier[9];
        fl_req later[9];
        fl_req opening;
        fl_req behind[$];
        int unsigned drains;
        int victim = -1;
        int victim_count = 0;
        int allowed = recalled == 0 ? 1 : 0;
        int gap;
        longint taken;
        longint acked;
        string where = $sformatf("%s, setting %0d", what, setting);

        // Every line in normal mode, then lines 0 to 7 open in turn and 1 to 7 are used
        // again
        for (int i = 0; i < 9; i++)
          void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line_at(base + i), 6'd0})));
        wait_idle();
        for (int i = 0; i < 8; i++) begin
          void'(submit(make_acc(1, fmt, rm, line_at(base + i), 0, acc_term(fmt))));
          wait_idle();
        end
        for (int i = 1; i < 8; i++) begin
          void'(submit(make_acc(1, fmt, rm, line_at(base + i), 1, acc_term(fmt))));
          wait_idle();
        end
        for (int i = 0; i < 9; i++) begin
          earlier[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(base + i), 6'd0}));
          wait_idle();
        end
        read_count(REG_CNT_DRAIN, drains);

        opening = make_acc(2, fmt, rm, line_at(base + 8), 3, acc_term(fmt));
        send_around_recall(opening, behind, target, setting, gap);
        taken = env.recall_taken[target];
        wait_idle();
        wait_home_quiet();
        acked = ack_time(target, taken);
        seen[gap]++;
        for (int i = 0; i < 9; i++) begin
          later[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(base + i), 6'd0}));
          wait_idle();
        end

        // Each line other than the recalled one shows a drain only as an index left in its
        // own epoch
        expect_drains(opening, later[8], 0, {where, ", ninth line"});
        for (int i = 0; i < 8; i++) begin
          int found;
          if (i == int'(recalled)) continue;
          found = drains_between(earlier[i], later[i]);
          if (found < 0) env.error($sformatf("%s: line %0d left its epoch", where, i));
          if (found > 0) begin
            victim = i;
            victim_count += found;
          end
        end
        victims[victim]++;
        if (victim_count > 1)
          env.error($sformatf("%s: %0d drain indices over the lines not recalled", where,
                              victim_count));
        else if (victim_count == 1 && victim != allowed)
          env.error($sformatf("%s: line %0d gave up its slot, only line %0d may", where, victim,
                              allowed));

        // A slot was free once the acknowledge left, and the line recalled was still
        // accumulating while the opening finished ahead of the recall
        if (acked >= 0 && acked < opening.t_sent && victim_count != 0)
          env.error($sformatf("%s: line %0d drained although the recall ended at %0d, before the opening at %0d",
                              where, victim, acked, opening.t_sent));
        if (opening.done && opening.t_done < taken) opened_first++;
        if (opening.done && opening.t_done < taken && victim != (recalled == 0 ? -1 : 0))
          env.error($sformatf("%s: the opening finished at %0d before the recall at %0d, victim line %0d",
                              where, opening.t_done, taken, victim));
        expect_count_step(REG_CNT_DRAIN, drains, 1 + victim_count, where);
        $display("fl_tb: %s, recall %0d and its acknowledge %0d cycles after the opening header, opening answered at %0d, victim line %0d",
                 where, gap, acked - opening.t_sent, opening.t_done - opening.t_sent, victim);
      end
      foreach (victims[v]) $display("fl_tb: %s, victim line %0d in %0d cases", what, v, victims[v]);
      if (!victims.exists(-1) || !victims.exists(recalled == 0 ? 1 : 0))
        env.error($sformatf("cover: %s, the opening never both found a free slot and drained a line",
                            what));
      if (opened_first == 0)
        env.error($sformatf("cover: %s, the opening was never answered before the recall", what));
      for (int gap = -26; gap <= 40; gap += gap < 12 ? 1 : 2)
        if (!seen.exists(gap))
          env.error($sformatf("cover: %s, no recall taken %0d cycles after the opening header",
                              what, gap));
    endtask

    task test_acc_recall_lru_victim();
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      recall_beside_ninth(12200, 0, "least recently used line recalled");
      finish_accumulate('{1, 2}, "after recalls of the victim");
    endtask

    task test_acc_recall_slot_taken();
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      recall_beside_ninth(12300, 3, "line 3 recalled");
      finish_accumulate('{1, 2}, "after recalls beside the ninth line");
    endtask

    // A READ or DRAIN of an open line with the recall of that line taken from five cycles
    // before to 24 cycles after the probe header. In round 1 the fabric returns no RSP credits
    // until 40 cycles after the recall, and a burst of 56 to 91 store adds to another line
    // first spends the 63 credits the unit holds, so the probe's response, or its issue, waits
    // on egress when the recall comes.
    task test_acc_recall_with_probe();
      line_addr_t line = line_at(12400);
      line_addr_t other = line_at(12401);
      int unsigned seen[int];
      int unsigned landed[2] = '{0, 0};
      int unsigned moved[2] = '{0, 0};
      int unsigned trial = 0;
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      env.requester(3).window = 96;
      for (int round = 0; round < 2; round++)
        for (int kind = 0; kind < 2; kind++)
          for (int setting = -5; setting <= (round == 0 ? 24 : 40); setting += 1 + 2 * round) begin
            fp_fmt_e fmt = fp_fmt_e'(1 + trial % 3);
            round_mode_e rm = round_mode_e'(trial % 5);
            fl_req fill;
            fl_req last;
            fl_req probe;
            fl_req behind[$];
            longint sent;
            int gap;
            int unsigned burst = 56 + 5 * (trial % 8);
            trial++;
            fill = submit(make_vec(1, OP_SWAP, 1'b1, SZ_8, line, '1, term_image(fmt)));
            wait_idle();
            void'(submit(make_acc(1, fmt, rm, line, 0, acc_term(fmt))));
            wait_idle();
            if (round == 1) begin
              cycles(80);
              env.rsp_credit_pct = 0;
              for (int i = 0; i < burst; i++)
                void'(submit(make_scalar(3, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
              cycles(120);
            end

            // The probe leaves right after the adds, so a recall asked first can reach B
            // ahead of its header
            for (int i = 0; i < 3; i++)
              last = submit(make_acc(1, fmt, rm, line, 1 + i, acc_term(fmt)));
            wait_sent(last, sent);
            if (kind == 0) probe = make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0});
            else probe = make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0});
            send_around_recall(probe, behind, line, setting, gap);
            if (round == 1) begin
              cycles(40);
              env.rsp_credit_pct = 100;
            end
            wait_idle();
            wait_home_quiet();
            seen[(round * 2 + kind) * 1000 + gap]++;
            if (probe.rsp.epoch == fill.rsp.epoch) landed[kind]++;
            else moved[kind]++;
            $display("fl_tb: round %0d %s %s burst %0d, recall %0d cycles after the header, probe at (%0d, %0d) flags 0x%02h, last add at (%0d, %0d), fill at (%0d, %0d)",
                     round, probe.flit.opcode.name(), fmt.name(), round == 1 ? burst : 0, gap,
                     probe.rsp.epoch, probe.rsp.cidx, probe.rsp.flags, last.rsp.epoch,
                     last.rsp.cidx, fill.rsp.epoch, fill.rsp.cidx);
          end
      show_gaps(seen, "probe");
      for (int kind = 0; kind < 2; kind++) begin
        $display("fl_tb: %s in the released epoch %0d times, after it %0d",
                 kind == 1 ? "DRAIN" : "READ", landed[kind], moved[kind]);
        if (landed[kind] == 0 || moved[kind] == 0)
          env.error($sformatf("cover: the recall never crossed the %s", kind == 1 ? "DRAIN" : "READ"));
      end
      expect_gaps(seen, 2, -5, 24, "probe");
      $display("fl_tb: worst recall %0d cycles", env.recall_worst);
      finish_accumulate('{1, 3}, "after probes beside recalls");
    endtask

    // Eight open lines recalled in eight consecutive cycles while a ninth line opens, its
    // header from 2 cycles before the first recall to 10 cycles after it. In round 1 the adds
    // are still arriving when the recalls start.
    task test_acc_recall_eight_ninth();
      longint worst = 0;
      int unsigned seen[int];
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 2; round++)
        for (int setting = -2; setting <= 10; setting++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + (round + setting + 2) % 3);
          round_mode_e rm = round_mode_e'((setting + 2) % 5);
          int unsigned bytes = 1 << fp_size(fmt);
          int unsigned last_element = LINE_BYTES / bytes - 1;
          fl_req opening;
          fl_req read;
          longint earlier_taken[8];
          longint first;
          string where = $sformatf("round %0d setting %0d %s", round, setting, fmt.name());
          for (int y = 0; y < 9; y++) fill_line(1 + y, line_at(12500 + y), term_image(fmt));
          wait_idle();

          for (int i = 0; i < 4; i++)
            for (int y = 0; y < 8; y++) begin
              line_addr_t line = line_at(12500 + y);
              if (i % 2 == 0)
                void'(submit(make_acc_vec(1 + y, fmt, rm, line, '1, term_image(fmt))));
              else
                void'(submit(make_acc(1 + y, fmt, rm, line, i == 1 ? 0 : last_element,
                                      acc_term(fmt))));
            end
          if (round == 0) wait_idle();
          else cycles(4);

          env.recall_worst = 0;
          opening = make_acc(9, fmt, rm, line_at(12508), 5, acc_term(fmt));
          for (int k = setting < 0 ? setting : 0; k < (setting > 7 ? setting + 1 : 8); k++) begin
            if (k == setting) void'(submit(opening));
            if (k >= 0 && k < 8) request_recall(line_at(12500 + k), earlier_taken[k]);
            cycles(1);
          end
          wait_recall(line_at(12500), earlier_taken[0], first);
          wait_idle();
          wait_home_quiet();
          if (opening.sent) seen[int'(opening.t_sent - first)]++;
          read = submit(make_req(9, OP_READ, 1'b1, SZ_64, {line_at(12508), 6'd0}));
          wait_idle();
          // In round 1 the late adds open lines 0 to 7 again, so the ninth line may be the
          // victim of one of them
          if (round == 0) expect_drains(opening, read, 0, {where, ", ninth line"});
          $display("fl_tb: %s, opening header %0d cycles after the first recall, worst recall %0d cycles",
                   where, opening.t_sent - first, env.recall_worst);
          if (env.recall_worst > worst) worst = env.recall_worst;
        end
      foreach (seen[gap]) $display("fl_tb: opening header %0d cycles after the first recall: %0d",
                                   gap, seen[gap]);
      for (int gap = -1; gap <= 9; gap++)
        if (!seen.exists(gap))
          env.error($sformatf("cover: no opening header %0d cycles after the first recall", gap));
      $display("fl_tb: worst recall of eight lines beside a ninth opening %0d cycles, bound %0d",
               worst, RECALL_BOUND);
      if (worst > longint'(RECALL_BOUND))
        env.error($sformatf("worst recall %0d cycles exceeds %0d", worst, RECALL_BOUND));
      finish_accumulate('{1, 2, 3, 4, 5, 6, 7, 8, 9}, "after eight recalls beside a ninth line");
    endtask

    // A refused add on a line in normal mode, with the line recalled from four cycles before
    // its header to 24 cycles after it, so the recall lands before the add, while it is in
    // flight and after its response. The add opens nothing, so no recall may find a drain.
    // FTZ is flipped while the unit is idle, the home grants the line again without poison,
    // and the adds that open it must read the new FTZ.
    task test_acc_recall_refused_add();
      line_addr_t line = line_at(12600);
      int unsigned seen[int];
      int unsigned moved[3] = '{0, 0, 0};
      int unsigned answered_first[3] = '{0, 0, 0};
      int unsigned in_flight[3] = '{0, 0, 0};
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int shape = 0; shape < 3; shape++)
        for (int setting = -4; setting <= 24; setting++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + (shape + setting + 4) % 3);
          round_mode_e rm = round_mode_e'((setting + 4) % 5);
          int unsigned bytes = 1 << fp_size(fmt);
          int unsigned last_element = LINE_BYTES / bytes - 1;
          logic [63:0] one = fp_const(fmt, FK_ONE);
          logic [63:0] two = one + (64'd1 << man_bits(fmt));
          logic [63:0] three = two + (64'd1 << (man_bits(fmt) - 1));
          logic [63:0] normal = fp_const(fmt, FK_MIN_NORM);
          logic [3:0] fmt_bit = 4'b0001 << fmt;
          bit ftz = (shape + setting + 4) % 2 == 1;
          byte_mask_t ends = ((64'd1 << bytes) - 64'd1) |
                             (((64'd1 << bytes) - 64'd1) << (LINE_BYTES - bytes));
          line_data_t ones = '0;
          line_data_t clean;
          line_data_t operand = '0;
          fl_req fill;
          fl_req refused;
          fl_req adds[$];
          fl_req behind[$];
          fl_req drain;
          fl_req read;
          int unsigned drains;
          int gap;
          longint taken;
          string where;
          for (int e = 0; e <= int'(last_element); e++)
            ones = fl_ref_model::put_bytes(ones, e * bytes, bytes, 128'(one));
          operand = fl_ref_model::put_bytes(operand, 0, bytes, 128'(one));
          clean = fl_ref_model::put_bytes(ones, last_element * bytes, bytes,
                                          128'(fp_const(fmt, FK_MIN_SUB)));

          // Chunk 7 comes poisoned from the home
          set_ftz(ftz ? fmt_bit : 4'b0000);
          env.force_poison[line] = 8'h80;
          fill = submit(make_vec(1, OP_SWAP, 1'b1, SZ_8, line, 64'h00FF_FFFF_FFFF_FFFF, ones));
          wait_idle();
          read_count(REG_CNT_DRAIN, drains);

          unique case (shape)
            0: refused = make_acc(1, fmt, rm, line, last_element, one);
            1: refused = make_acc_vec(1, fmt, rm, line, 64'hFFFF_FFFF_0000_0000, ones);
            default: refused = make_acc_vec(1, fmt, rm, line, '1, ones);
          endcase
          send_around_recall(refused, behind, line, setting, gap);
          taken = env.recall_taken[line];
          wait_idle();
          wait_home_quiet();
          seen[shape * 1000 + gap]++;
          where = $sformatf("shape %0d %s %s, recall %0d cycles after the header", shape,
                            fmt.name(), rm.name(), gap);
          expect_status(refused, ST_ERR_POISON);
          if (refused.rsp.epoch == fill.rsp.epoch) begin
            expect_drains(fill, refused, 0, where);
          end else begin
            moved[shape]++;
            if (refused.rsp.cidx != '0)
              env.error($sformatf("%s: refused add at (%0d, %0d) after the recall, expected index 0",
                                  where, refused.rsp.epoch, refused.rsp.cidx));
          end
          if (refused.done && refused.t_done < taken) answered_first[shape]++;
          else if (refused.rsp.epoch == fill.rsp.epoch) in_flight[shape]++;

          // A grant after the recall carries the poison back, so that epoch ends here too
          if (env.owned_lines.exists(line)) begin
            recall_line(line);
            wait_home_quiet();
          end
          expect_count_step(REG_CNT_DRAIN, drains, 0, {where, ", drains before the clean grant"});

          // The home's copy is rewritten clean with a subnormal last element, so the opening
          // add shows the FTZ bit it read
          env.mem_poison[line] = '0;
          env.mem_data[line] = fl_ref_model::put_bytes(env.mem_data[line], 56, 8,
                                                       128'(clean[511:448]));
          set_ftz(ftz ? 4'b0000 : fmt_bit);
          read_count(REG_CNT_DRAIN, drains);
          adds.push_back(submit(make_acc(1, fmt, rm, line, last_element, normal)));
          adds.push_back(submit(make_acc_vec(1, fmt, rm, line, ends, operand)));
          adds.push_back(submit(make_acc(1, fmt, rm, line, 1, one)));
          adds.push_back(submit(make_acc(1, fmt, rm, line, 1, one)));
          drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
          read = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
          wait_idle();
          foreach (adds[i]) expect_status(adds[i], ST_OK);
          if (adds[0].done && (adds[0].rsp.cidx != '0 || adds[0].rsp.epoch == refused.rsp.epoch))
            env.error($sformatf("%s: first add after the clean grant at (%0d, %0d), refused add at (%0d, %0d)",
                                where, adds[0].rsp.epoch, adds[0].rsp.cidx, refused.rsp.epoch,
                                refused.rsp.cidx));
          for (int i = 1; i < adds.size(); i++) expect_drains(adds[i-1], adds[i], 0, where);
          expect_drains(adds[$], drain, 0, {where, ", DRAIN"});
          expect_status(read, ST_OK);
          expect_flags(drain, FL_NONE, where);
          expect_element(read, 0, fmt, two, where);
          expect_element(read, 1, fmt, three, where);
          expect_element(read, last_element, fmt, ftz ? normal | 64'd1 : normal,
                         {where, $sformatf(", FTZ %0d at the opening", !ftz)});
          expect_count_step(REG_CNT_DRAIN, drains, 1, {where, ", DRAIN after the clean grant"});
          recall_line(line);
          wait_home_quiet();
          $display("fl_tb: %s, refused add at (%0d, %0d) answered %0d cycles after the header, fill at (%0d, %0d), clean opening at (%0d, %0d)",
                   where, refused.rsp.epoch, refused.rsp.cidx, refused.t_done - refused.t_sent,
                   fill.rsp.epoch, fill.rsp.cidx, adds[0].rsp.epoch, adds[0].rsp.cidx);
        end
      show_gaps(seen, "refused add");
      for (int shape = 0; shape < 3; shape++) begin
        $display("fl_tb: shape %0d, refused add after the recall %0d times, answered before it %0d, in flight when it came %0d",
                 shape, moved[shape], answered_first[shape], in_flight[shape]);
        if (moved[shape] == 0 || answered_first[shape] == 0 || in_flight[shape] == 0)
          env.error($sformatf("cover: shape %0d, the recall did not cross the refused add both ways",
                              shape));
      end
      expect_gaps(seen, 3, -4, 24, "refused add");
      $display("fl_tb: worst recall %0d cycles", env.recall_worst);
      set_ftz(4'b0000);
      finish_accumulate('{1}, "after recalls around refused adds");
    endtask

    virtual task run_test(string name);
      case (name)
        "acc_recall_after_add": test_acc_recall_after_add();
        "acc_recall_at_open": test_acc_recall_at_open();
        "acc_recall_lru_victim": test_acc_recall_lru_victim();
        "acc_recall_slot_taken": test_acc_recall_slot_taken();
        "acc_recall_with_probe": test_acc_recall_with_probe();
        "acc_recall_eight_ninth": test_acc_recall_eight_ninth();
        "acc_recall_refused_add": test_acc_recall_refused_add();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
