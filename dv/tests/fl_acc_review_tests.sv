// Directed accumulate tests of the registered manager issue
package fl_acc_review_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;

  class fl_acc_review_tests extends fl_fp_tests;
    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Exact small values, so a lost or doubled add always changes the sum
    function logic [63:0] exact_term(fp_fmt_e fmt);
      logic [63:0] one = fp_const(fmt, FK_ONE);
      logic [63:0] unit = 64'd1 << man_bits(fmt);
      logic [63:0] v;
      unique case ($urandom_range(0, 3))
        0: v = one;
        1: v = one + unit;
        2: v = one - unit;
        default: v = one - 2 * unit;
      endcase
      if ($urandom_range(0, 2) == 0) v |= fp_sign(fmt);
      return v;
    endfunction

    function line_data_t term_image(fp_fmt_e fmt);
      line_data_t image = '0;
      int unsigned bytes = 1 << fp_size(fmt);
      for (int e = 0; e < LINE_BYTES / bytes; e++)
        image = fl_ref_model::put_bytes(image, e * bytes, bytes, 128'(acc_term(fmt)));
      return image;
    endfunction

    function fl_req last_committed(fl_req set[$]);
      fl_req last = set[0];
      foreach (set[i]) if (set[i].rsp.cidx > last.rsp.cidx) last = set[i];
      return last;
    endfunction

    // DR-21: a two-pass add onto a line whose half 1 is untouched, with a DRAIN, READ or
    // integer op 1 to 8 cycles behind its header. We sweep headers because the issue cycles
    // are not visible at the ports.
    task test_dr21_two_pass_then_drain();
      line_addr_t line = line_at(11000);
      int unsigned seen_gap[int];
      start_test();
      require_accumulate();
      for (int kind = 0; kind < 3; kind++)
        for (int f = 1; f <= 3; f++)
          for (int gap = 0; gap <= 7; gap++) begin
            fp_fmt_e fmt = fp_fmt_e'(f);
            round_mode_e rm = round_mode_e'((gap + f + kind) % 5);
            int unsigned half_elements = BEAT_BYTES / (1 << fp_size(fmt));
            fl_req adds[$];
            fl_req two_pass;
            fl_req probe;
            fl_req close;
            longint t;
            string what = $sformatf("kind %0d %s gap %0d", kind, fmt.name(), gap);
            fill_line(1, line, term_image(fmt));
            wait_idle();

            // Opening and a few adds, all in half 0
            void'(submit(make_acc(1, fmt, rm, line, 0, acc_term(fmt))));
            wait_idle();
            for (int i = 0; i < 3; i++)
              adds.push_back(submit(make_acc(1, fmt, rm, line, $urandom_range(0, half_elements - 1),
                                             acc_term(fmt))));

            two_pass = submit(make_acc_vec(1, fmt, rm, line, '1, term_image(fmt)));
            adds.push_back(two_pass);
            wait_sent(two_pass, t);
            wait_until(t + gap);
            unique case (kind)
              0: probe = submit(make_req(5, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
              1: probe = submit(make_req(5, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
              default: probe = submit(make_scalar(5, OP_ADD, 1'b1, SZ_8, {line, 6'd40}, 128'h1));
            endcase
            close = submit(make_req(5, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
            void'(submit(make_req(5, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
            wait_idle();
            if (probe.sent) seen_gap[int'(probe.t_sent - t)]++;
            if (last_committed(adds) != two_pass)
              env.error($sformatf("%s: the two-pass add did not commit last of the adds", what));
            expect_drains(two_pass, probe, kind == 2 ? 1 : 0, what);
            expect_drains(probe, close, 0, what);
          end
      for (int gap = 1; gap <= 8; gap++)
        if (!seen_gap.exists(gap))
          env.error($sformatf("cover: no probe header arrived %0d cycles after the two-pass add",
                              gap));
      check_sticky('{1, 5});
      finish_test();
    endtask

    // DR-22: recall at every offset from the first add of a line that is not yet accumulating
    task test_dr22_first_add_recall();
      line_addr_t line = line_at(11100);
      int unsigned landed = 0;
      int unsigned after = 0;
      int unsigned recalls = env.cnt_recall;
      int unsigned rounds = 0;
      int unsigned round_landed[3];
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int round = 0; round < 3; round++)
        for (int offset = 0; offset <= 14; offset++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + (round + offset) % 3);
          round_mode_e rm = round_mode_e'(offset % 5);
          fl_req fill;
          fl_req first;
          longint t;
          if (env.owned_lines.exists(line)) begin
            void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
            wait_idle();
          end
          fill = submit(make_vec(1, OP_SWAP, 1'b1, SZ_8, line, '1, term_image(fmt)));
          wait_idle();

          // Round 0 sends the opening add alone, round 1 three more right behind it, and
          // round 2 a two-pass opening add
          if (round == 2) first = submit(make_acc_vec(1, fmt, rm, line, '1, term_image(fmt)));
          else first = submit(make_acc(1, fmt, rm, line, 2, acc_term(fmt)));
          if (round == 1)
            for (int i = 0; i < 3; i++)
              void'(submit(make_acc(1 + i, fmt, rm, line, 2 + i, acc_term(fmt))));
          wait_sent(first, t);
          wait_until(t + offset);
          recall_line(line);
          wait_idle();
          wait_home_quiet();
          rounds++;
          if (first.rsp.epoch == fill.rsp.epoch) begin
            landed++;
            round_landed[round]++;
          end else begin
            after++;
          end
        end
      foreach (round_landed[r]) begin
        $display("fl_tb: round %0d, opening add in the released epoch at %0d of 15 offsets", r,
                 round_landed[r]);
        if (round_landed[r] == 0 || round_landed[r] == 15)
          env.error($sformatf("cover: round %0d never crossed the recall", r));
      end
      recalls = env.cnt_recall - recalls;
      $display("fl_tb: %0d recalls, opening add in the released epoch %0d times, after it %0d",
               recalls, landed, after);
      $display("fl_tb: worst recall %0d cycles", env.recall_worst);
      if (recalls < rounds)
        env.error($sformatf("only %0d of %0d recalls reached the unit", recalls, rounds));
      if (landed == 0 || after == 0)
        env.error($sformatf("cover: first add in the released epoch %0d times, after it %0d",
                            landed, after));
      finish_test();
    endtask

    // DR-23: a hot line at one add per cycle where some adds touch a poisoned chunk
    task test_dr23_poison_hot_acc();
      int unsigned patterns = 0;
      int unsigned refusals = 0;
      start_test();
      require_accumulate();
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 64;
      for (int round = 0; round < 6; round++) begin
        line_addr_t line = line_at(11200 + round);
        fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
        round_mode_e rm = round_mode_e'(round % 5);
        int unsigned bytes = 1 << fp_size(fmt);
        int unsigned elements = LINE_BYTES / bytes;
        int unsigned clean_elements = (LINE_BYTES - 8) / bytes;
        byte_mask_t clean = 64'h00FF_FFFF_FFFF_FFFF;
        line_data_t image = '0;
        fl_req adds[$];
        fl_req by_cidx[int];
        fl_req read;
        fl_req drain;
        for (int e = 0; e < elements; e++)
          image = fl_ref_model::put_bytes(image, e * bytes, bytes, 128'(exact_term(fmt)));
        env.force_poison[line] = 8'h80;
        void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, clean, image)));
        wait_idle();
        void'(submit(make_acc(1, fmt, rm, line, 0, exact_term(fmt))));
        wait_idle();

        // One add in four touches chunk 7, and the clean ones gather on four elements
        for (int i = 0; i < 400; i++) begin
          int unsigned pick = $urandom_range(0, 99);
          fl_req r;
          if (pick < 20)
            r = make_acc(1 + i % 4, fmt, rm, line, $urandom_range(clean_elements, elements - 1),
                         exact_term(fmt));
          else if (pick < 25)
            r = make_acc_vec(1 + i % 4, fmt, rm, line, '1, term_image(fmt));
          else if (pick < 35)
            r = make_acc_vec(1 + i % 4, fmt, rm, line, clean, term_image(fmt));
          else
            r = make_acc(1 + i % 4, fmt, rm, line, $urandom_range(0, 3), exact_term(fmt));
          adds.push_back(submit(r));
        end
        wait_idle();
        $display("fl_tb: %s, %0d adds in %0d cycles", fmt.name(), adds.size(),
                 adds[$].t_done - adds[0].t_sent);
        read = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
        void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
        drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
        void'(submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0})));
        wait_idle();

        // A refused add, a clean add on the same partial right behind it, and the add four
        // after that on the same partial again
        foreach (adds[i])
          if (adds[i].done && adds[i].rsp.epoch == drain.rsp.epoch)
            by_cidx[int'(adds[i].rsp.cidx)] = adds[i];
        foreach (by_cidx[c]) begin
          bit hit = by_cidx[c].rsp.status == ST_ERR_POISON;
          if (hit) refusals++;
          for (int k = 1; k <= 5; k++)
            if (!by_cidx.exists(c + k) || by_cidx[c + k].rsp.status != ST_OK) hit = 1'b0;
          if (hit) patterns++;
        end
      end
      $display("fl_tb: %0d refused adds, %0d followed by five clean adds", refusals, patterns);
      if (patterns < 20)
        env.error($sformatf("cover: only %0d refused adds followed by five clean adds", patterns));
      check_sticky('{1, 2, 3, 4});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the poisoned hot lines");
      finish_test();
    endtask

    // DR-24: DRAINs and two-pass adds on one line while other lines of the full buffer are
    // evicted and recalled
    task test_dr24_drain_beside_release();
      line_addr_t line = line_at(11300);
      int unsigned evictions = env.cnt_evict;
      int unsigned recalls = env.cnt_recall;
      fl_req drains[$];
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int rid = 1; rid <= 6; rid++) env.requester(rid).window = 32;
      fill_line(1, line, term_image(FMT_FP16));
      wait_idle();
      void'(submit(make_acc(1, FMT_FP16, RM_RNE, line, 0, acc_term(FMT_FP16))));
      wait_idle();
      for (int round = 0; round < 8; round++) begin
        fp_fmt_e fmt = round % 4 == 3 ? FMT_BF16 : FMT_FP16;
        round_mode_e rm = round_mode_e'(round % 5);
        for (int i = 0; i < 48; i++) begin
          line_addr_t other = line_at(11400 + (round * 48 + i) % 160);
          void'(submit(make_scalar(5 + i % 2, OP_ADD, 1'b0, SZ_8, {other, 6'(8 * (i % 8))},
                                   128'(i + 1))));
          if (i % 8 == 5) env.recall_request[line_at(11400 + (round * 48 + i + 140) % 160)] = 1'b1;
          unique case (i % 6)
            0, 3: void'(submit(make_acc_vec(1 + i % 4, fmt, rm, line, '1, term_image(fmt))));
            1: void'(submit(make_acc(1 + i % 4, fmt, rm, line, i % 32, acc_term(fmt))));
            2: drains.push_back(submit(make_req(1 + i % 4, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
            4: void'(submit(make_acc_vec(1 + i % 4, fmt, rm, line, 64'hFFFF_0000_0000_FFFF,
                                         term_image(fmt))));
            default: begin
              void'(submit(make_acc_vec(1 + i % 4, fmt, rm, line, '1, term_image(fmt))));
              drains.push_back(submit(make_req(1 + i % 4, OP_DRAIN, 1'b1, SZ_64, {line, 6'd0})));
            end
          endcase
        end
        cycles(30);
      end
      wait_idle();
      evictions = env.cnt_evict - evictions;
      recalls = env.cnt_recall - recalls;
      $display("fl_tb: %0d DRAINs, %0d evictions, %0d recalls beside them", drains.size(),
               evictions, recalls);
      if (evictions < 100)
        env.error($sformatf("cover: only %0d evictions beside the DRAINs", evictions));
      check_sticky('{1, 2, 3, 4});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after DRAINs beside release reads");
      finish_test();
    endtask

    // DR-25: eight live slots, an add to the least recently used line and a ninth line opening
    // 0 to 6 cycles behind it
    task test_dr25_lru_victim();
      int unsigned victims[int];
      start_test();
      require_accumulate();
      for (int i = 0; i < 9; i++) fill_line(1, line_at(11600 + i), fp_image(FMT_FP32));
      wait_idle();
      for (int kind = 0; kind < 2; kind++)
        for (int gap = 0; gap <= 6; gap++) begin
          fl_req earlier[9];
          fl_req later[9];
          fl_req used;
          fl_req opening;
          int unsigned drains;
          int victim = -1;
          int victim_count = 0;
          longint t;
          string what = $sformatf("kind %0d gap %0d", kind, gap);

          // Every line back in normal mode, then lines 0 to 7 open in turn and 1 to 7 are
          // used again, so line 0 is the least recently used
          for (int i = 0; i < 9; i++)
            void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line_at(11600 + i), 6'd0})));
          wait_idle();
          for (int i = 0; i < 8; i++) begin
            void'(submit(make_acc(1, FMT_FP32, RM_RNE, line_at(11600 + i), 0,
                                  fp_random(FMT_FP32))));
            wait_idle();
          end
          for (int i = 1; i < 8; i++) begin
            void'(submit(make_acc(1, FMT_FP32, RM_RNE, line_at(11600 + i), 1,
                                  fp_random(FMT_FP32))));
            wait_idle();
          end
          for (int i = 0; i < 9; i++) begin
            earlier[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(11600 + i), 6'd0}));
            wait_idle();
          end
          read_count(REG_CNT_DRAIN, drains);

          // Kind 1 uses line 0 with a two-pass add
          if (kind == 0)
            used = submit(make_acc(1, FMT_FP32, RM_RNE, line_at(11600), 2, fp_random(FMT_FP32)));
          else
            used = submit(make_acc_vec(1, FMT_FP32, RM_RNE, line_at(11600), '1,
                                       fp_image(FMT_FP32)));
          wait_sent(used, t);
          wait_until(t + gap);
          opening = submit(make_acc(2, FMT_FP32, RM_RNE, line_at(11608), 3, fp_random(FMT_FP32)));
          wait_idle();
          for (int i = 0; i < 9; i++) begin
            later[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(11600 + i), 6'd0}));
            wait_idle();
          end

          // One of lines 0 to 7 gives up its slot, which shows as a drain index in its epoch
          expect_count_step(REG_CNT_DRAIN, drains, 1, what);
          expect_drains(opening, later[8], 0, {what, ", ninth line"});
          for (int i = 0; i < 8; i++) begin
            int seen = drains_between(earlier[i], later[i]);

            // The add itself takes one index of line 0
            if (i == 0 && seen >= 0) seen--;
            if (seen < 0) env.error($sformatf("%s: line %0d left its epoch", what, i));
            if (seen > 0) begin
              victim = i;
              victim_count += seen;
            end
          end
          if (victim_count != 1)
            env.error($sformatf("%s: %0d drain indices over lines 0 to 7, expected 1", what,
                                victim_count));
          victims[victim]++;
          $display("fl_tb: %s victim line %0d", what, victim);

          // Line 0 was used before the opening asked, so the rule picks line 1
          if (victim != 1)
            env.error($sformatf("%s: victim line %0d, expected line 1 after the add to line 0",
                                what, victim));
        end
      foreach (victims[v]) $display("fl_tb: victim line %0d in %0d cases", v, victims[v]);
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "dr21_two_pass_then_drain": test_dr21_two_pass_then_drain();
        "dr22_first_add_recall": test_dr22_first_add_recall();
        "dr23_poison_hot_acc": test_dr23_poison_hot_acc();
        "dr24_drain_beside_release": test_dr24_drain_beside_release();
        "dr25_lru_victim": test_dr25_lru_victim();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
