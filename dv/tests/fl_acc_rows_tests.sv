// Accumulate tests whose sums tell which partial took each add
package fl_acc_rows_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;

  // Exponent windows. Every sum of distinct powers of two from a window is exact in the
  // storage format, so a sum names the adds it holds. The big power absorbs every window
  // value in a wide partial sum, so a pair of big adds of opposite sign cancels to +0 and
  // wipes out the window values that met it. Which values survive then depends on the
  // partial each add took and on the pairs of the combine tree, which exact sums cannot show.

  function automatic int big_exponent(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP32: return 60;
      FMT_FP16: return 15;
      default: return 40;
    endcase
  endfunction

  function automatic int low_exponent(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP32: return -17;
      FMT_FP16: return -24;
      default: return 0;
    endcase
  endfunction

  function automatic int exponent_count(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP32: return 24;
      FMT_FP16: return 11;
      default: return 8;
    endcase
  endfunction

  // 2^exponent in the format, subnormal when the exponent is below the normal range
  function automatic logic [63:0] fp_pow2(fp_fmt_e fmt, int exponent, bit negative = 1'b0);
    int bias = (1 << (exp_bits(fmt) - 1)) - 1;
    int m = man_bits(fmt);
    logic [63:0] v;
    if (exponent + bias >= 1) v = 64'(exponent + bias) << m;
    else v = 64'd1 << (m - 1 + exponent + bias);
    return negative ? v | fp_sign(fmt) : v;
  endfunction

  // A planned run of accumulate adds to one line. Elements are numbered in the storage
  // format, and touch[k] has a bit per element that add k targets.
  class fl_acc_plan;
    fp_fmt_e fmt = FMT_FP32;
    round_mode_e rm = RM_RNE;
    line_addr_t line = '0;
    line_data_t image = '0;
    logic [31:0] touch[$];
    bit vec[$];
    int unsigned element[$];
    logic [63:0] scalar[$];
    line_data_t operand[$];
    int unsigned cancel_pairs = 0;
  endclass

  localparam int unsigned ROW_LINES = 10;

  // Fault kinds for the check that a plan's values tell faults apart
  localparam int FAULT_NONE = 0;
  localparam int FAULT_NEXT_PARTIAL = 1;
  localparam int FAULT_LOST = 2;
  localparam int FAULT_SECOND_PASS = 3;
  localparam int FAULT_ROTATED = 4;
  localparam int FAULT_PAIRS = 5;
  localparam int FAULT_KINDS = 6;

  class fl_acc_rows_tests extends fl_fp_tests;
    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Plans

    // Elements of the plan's format that overlap a chunk of the avoid mask are never targeted
    function fl_acc_plan make_plan(fp_fmt_e fmt, round_mode_e rm, line_addr_t line,
                                   int unsigned count, int unsigned scalar_pct, bit use_line,
                                   line_poison_t avoid = '0);
      fl_acc_plan plan = new();
      int unsigned bytes = 1 << fp_size(fmt);
      int unsigned elements = LINE_BYTES / bytes;
      int unsigned half = elements / 2;
      int unsigned allowed[$];
      int unsigned hot[3];
      plan.fmt = fmt;
      plan.rm = rm;
      plan.line = line;
      for (int e = 0; e < elements; e++)
        if (!avoid[(e * bytes) / 8]) allowed.push_back(e);
      foreach (hot[i]) hot[i] = allowed[$urandom_range(0, allowed.size() - 1)];

      // Shapes: lane-wise over both halves (two passes), over one half, or scalar on one of
      // three hot elements, so that scalar runs meet their partial through forwarding
      for (int k = 0; k < int'(count); k++) begin
        logic [31:0] touch = '0;
        if ($urandom_range(0, 99) < scalar_pct) begin
          int unsigned e = hot[$urandom_range(0, 2)];
          touch[e] = 1'b1;
          plan.vec.push_back(1'b0);
          plan.element.push_back(e);
        end else begin
          int unsigned shape = $urandom_range(0, 2);
          int unsigned low[$];
          int unsigned high[$];
          foreach (allowed[i]) begin
            if (allowed[i] < half && shape != 2) low.push_back(allowed[i]);
            if (allowed[i] >= half && shape != 1) high.push_back(allowed[i]);
          end
          foreach (low[i]) if ($urandom_range(0, 3) != 0) touch[low[i]] = 1'b1;
          foreach (high[i]) if ($urandom_range(0, 3) != 0) touch[high[i]] = 1'b1;
          if (low.size() > 0) touch[low[$urandom_range(0, low.size() - 1)]] = 1'b1;
          if (high.size() > 0) touch[high[$urandom_range(0, high.size() - 1)]] = 1'b1;
          plan.vec.push_back(1'b1);
          plan.element.push_back(0);
        end
        plan.touch.push_back(touch);
        plan.scalar.push_back('0);
        plan.operand.push_back({random_beat(), random_beat()});
      end

      // Untouched elements keep bits that need not be FP values
      plan.image = {random_beat(), random_beat()};
      for (int e = 0; e < int'(elements); e++) begin
        int sources[$];
        int big_at = -2;
        int cancel_at = -2;
        bit big_negative = 1'($urandom_range(0, 1));
        int unsigned rank = 0;
        if (use_line) sources.push_back(-1);
        for (int k = 0; k < int'(count); k++) if (plan.touch[k][e]) sources.push_back(k);
        if (sources.size() == 0 || (sources.size() == 1 && sources[0] == -1)) continue;

        // The line value (source -1, in P0) or an add takes +/-2^big and a later add the
        // opposite. The pair sits in one partial or in the two partials of one inner add. A
        // pair across the halves of the tree would cancel everything and show nothing.
        if ($urandom_range(0, 9) != 0) begin
          int firsts[$];
          int seconds[$];
          foreach (sources[a])
            for (int b = a + 1; b < sources.size(); b++)
              if ((sources[a] < 0 ? 0 : sources[a] % 4) / 2 == (sources[b] % 4) / 2) begin
                firsts.push_back(sources[a]);
                seconds.push_back(sources[b]);
              end
          if (firsts.size() > 0) begin
            int pick = $urandom_range(0, firsts.size() - 1);
            big_at = firsts[pick];
            cancel_at = seconds[pick];
            plan.cancel_pairs++;
          end
        end
        foreach (sources[s]) begin
          int c = sources[s];
          logic [63:0] value;
          if (c == big_at) value = fp_pow2(fmt, big_exponent(fmt), big_negative);
          else if (c == cancel_at) value = fp_pow2(fmt, big_exponent(fmt), !big_negative);
          else begin
            value = fp_pow2(fmt, low_exponent(fmt) + (5 * e + int'(rank)) % exponent_count(fmt));
            rank++;
          end
          if (c < 0) plan.image = fl_ref_model::put_bytes(plan.image, e * bytes, bytes,
                                                          128'(value));
          else if (plan.vec[c]) plan.operand[c] = fl_ref_model::put_bytes(plan.operand[c],
                                                                          e * bytes, bytes,
                                                                          128'(value));
          else plan.scalar[c] = value;
        end
      end
      return plan;
    endfunction

    function byte_mask_t touch_mask(fl_acc_plan plan, int k);
      int unsigned bytes = 1 << fp_size(plan.fmt);
      byte_mask_t mask = '0;
      for (int e = 0; e < LINE_BYTES / int'(bytes); e++)
        if (plan.touch[k][e]) for (int b = 0; b < int'(bytes); b++) mask[e * bytes + b] = 1'b1;
      return mask;
    endfunction

    function fl_req plan_add(fl_acc_plan plan, int k, int unsigned rid);
      if (plan.vec[k])
        return make_acc_vec(rid, plan.fmt, plan.rm, plan.line, touch_mask(plan, k),
                            plan.operand[k]);
      return make_acc(rid, plan.fmt, plan.rm, plan.line, plan.element[k], plan.scalar[k]);
    endfunction

    // The drained line of a plan replayed in plan order with one fault: add k into the next
    // partial, add k lost, the second pass of two-pass add k into the next partial, every add
    // one partial on (n starting at 1), or a tree that pairs P0 with P2
    function line_data_t plan_result(fl_acc_plan plan, int kind, int k);
      fl_acc_state st = new();
      fp_flags_t flags;
      fl_ref_model::acc_open(st, plan.image, plan.fmt, plan.rm, 1'b0);
      if (kind == FAULT_ROTATED) st.n = 1;
      foreach (plan.touch[i]) begin
        fl_req r = plan_add(plan, i, 1);
        if (i != k || kind inside {FAULT_NONE, FAULT_ROTATED, FAULT_PAIRS}) begin
          flags = fl_ref_model::acc_add(st, r);
        end else if (kind == FAULT_NEXT_PARTIAL) begin
          st.n++;
          flags = fl_ref_model::acc_add(st, r);
          st.n--;
        end else if (kind == FAULT_LOST) begin
          st.n++;
        end else begin
          fl_req high = plan_add(plan, i, 1);
          r.flit.mask &= 64'hFFFF_FFFF;
          high.flit.mask &= ~64'hFFFF_FFFF;
          flags = fl_ref_model::acc_add(st, r);
          flags = fl_ref_model::acc_add(st, high);
          st.n--;
        end
      end
      if (kind == FAULT_PAIRS)
        for (int e = 0; e < 32; e++) begin
          logic [63:0] value = st.part[1][e];
          bit valid = st.valid[1][e];
          st.part[1][e] = st.part[2][e];
          st.valid[1][e] = st.valid[2][e];
          st.part[2][e] = value;
          st.valid[2][e] = valid;
        end
      return fl_ref_model::acc_combine(st, plan.image, flags);
    endfunction

    function bit two_pass(fl_acc_plan plan, int k);
      byte_mask_t mask = touch_mask(plan, k);
      return plan.vec[k] && mask[31:0] != '0 && mask[63:32] != '0;
    endfunction

    // Counts, per fault kind, the trials whose drained line differs from the plan's own
    int unsigned fault_trials[FAULT_KINDS] = '{default: 0};
    int unsigned fault_caught[FAULT_KINDS] = '{default: 0};

    function void count_faults(fl_acc_plan plan);
      line_data_t want = plan_result(plan, FAULT_NONE, -1);
      for (int kind = FAULT_NEXT_PARTIAL; kind < FAULT_KINDS; kind++)
        foreach (plan.touch[k]) begin
          if (kind inside {FAULT_ROTATED, FAULT_PAIRS} && k > 0) break;
          if (kind == FAULT_SECOND_PASS && !two_pass(plan, k)) continue;
          fault_trials[kind]++;
          if (plan_result(plan, kind, k) !== want) fault_caught[kind]++;
        end
    endfunction

    function void report_faults(int unsigned minimum_pct);
      string names[FAULT_KINDS] = '{"none", "next partial", "lost add", "second pass",
                                 "rotated", "pairs"};
      for (int kind = FAULT_NEXT_PARTIAL; kind < FAULT_KINDS; kind++) begin
        $display("fl_tb: fault %s changes the drained line in %0d of %0d trials", names[kind],
                 fault_caught[kind], fault_trials[kind]);
        if (fault_trials[kind] == 0 || fault_caught[kind] * 100 < minimum_pct * fault_trials[kind])
          env.error($sformatf("cover: fault %s changes the drained line in %0d of %0d trials",
                              names[kind], fault_caught[kind], fault_trials[kind]));
      end
    endfunction

    // Whole line most of the time, otherwise 1 to 32 aligned bytes
    function fl_req random_read(int unsigned rid, line_addr_t line);
      size_e size = $urandom_range(0, 2) == 0 ? size_e'($urandom_range(0, 5)) : SZ_64;
      int unsigned bytes = 1 << size;
      return make_req(rid, OP_READ, 1'b1, size, {line, 6'(($urandom_range(0, 63) / bytes) * bytes)});
    endfunction

    // Status of an accumulate add or DRAIN, refused where the build has no accumulate mode
    function void expect_acc_status(fl_req r, status_e status);
      status_e want = features[1] ? status : ST_ERR_UNSUPPORTED;
      if (r.done && r.rsp.status != want)
        env.error($sformatf("%s: status %s, expected %s", fl_ref_model::req_name(r),
                            r.rsp.status.name(), want.name()));
      if (r.done && want == ST_ERR_UNSUPPORTED && (r.rsp.epoch != '0 || r.rsp.cidx != '0 ||
                                                   r.rsp.flags != '0 || r.rsp.beats != 0))
        env.error($sformatf("%s: refused with epoch %0d cidx %0d flags 0x%02h beats %0d",
                            fl_ref_model::req_name(r), r.rsp.epoch, r.rsp.cidx, r.rsp.flags,
                            r.rsp.beats));
    endfunction

    // One line, runs of adds in every shape with READs among them, each run ended by DRAIN,
    // recall, an integer op or the next fill. The last rounds use a line with a poisoned
    // chunk, where refused adds between the planned ones must not move the partial.
    task test_acc_rows_pow2();
      line_addr_t line = line_at(11300);
      line_addr_t poisoned = line_at(11301);
      int unsigned pairs = 0;
      int unsigned two_pass_adds = 0;
      start_test();
      require_accumulate();
      env.requester(1).window = 64;
      env.force_poison[poisoned] = 8'h80;
      for (int round = 0; round < 30; round++) begin
        fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
        round_mode_e rm = round_mode_e'(round % 5);
        bit poison_round = round >= 24;
        line_addr_t target = poison_round ? poisoned : line;
        int unsigned count = $urandom_range(10, 20);
        fl_acc_plan plan = make_plan(fmt, rm, target, count, (round / 2) % 2 == 1 ? 60 : 20, 1'b1,
                                     poison_round ? 8'h80 : 8'h00);
        int unsigned read_first = $urandom_range(1, count - 1);
        int unsigned read_second = $urandom_range(1, count);
        fl_req refused[$];
        pairs += plan.cancel_pairs;
        foreach (plan.touch[k]) if (two_pass(plan, k)) two_pass_adds++;
        count_faults(plan);
        if (poison_round)
          void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, target, 64'h00FF_FFFF_FFFF_FFFF,
                                plan.image)));
        else fill_line(1, target, plan.image);

        for (int k = 0; k < int'(count); k++) begin
          if (k == int'(read_first) || k == int'(read_second)) void'(submit(random_read(1, target)));
          void'(submit(plan_add(plan, k, 1)));
          if (poison_round && $urandom_range(0, 2) == 0) begin
            if ($urandom_range(0, 1) == 1)
              refused.push_back(submit(make_acc(1, fmt, rm, target,
                                                LINE_BYTES / (1 << fp_size(fmt)) - 1,
                                                fp_pow2(fmt, big_exponent(fmt)))));
            else
              refused.push_back(submit(make_acc_vec(1, fmt, rm, target, '1, plan.operand[k])));
          end
        end
        if (read_second == count) void'(submit(random_read(1, target)));

        unique case (round % 4)
          0: begin
            void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {target, 6'd0})));
            void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {target, 6'd0})));
          end
          1: begin
            void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {target, 6'd0})));
            wait_idle();
            recall_line(target);
            wait_home_quiet();
          end
          2: begin
            void'(submit(make_scalar(1, OP_ADD, 1'b1, SZ_1, {target, 6'd0}, 128'h0)));
            void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {target, 6'd0})));
          end
          default: void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {target, 6'd0})));
        endcase
        wait_idle();
        foreach (refused[i]) expect_status(refused[i], ST_ERR_POISON);
      end
      $display("fl_tb: %0d cancelling pairs, %0d two-pass adds", pairs, two_pass_adds);
      if (pairs < 100 || two_pass_adds < 20)
        env.error($sformatf("cover: %0d cancelling pairs and %0d two-pass adds", pairs,
                            two_pass_adds));
      report_faults(50);
      check_sticky('{1});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the runs");
      finish_test();
    endtask

    // A drain index between two adds of one key can only come from a slot taken by an
    // opening, because DRAIN has a response and a recall ends the epoch
    function void count_slot_drains();
      int unsigned taken = 0;
      env.model.replay_all();
      foreach (env.model.epochs[key]) begin
        fl_epoch e = env.model.epochs[key];
        foreach (e.drain_index[i]) begin
          int c = e.drain_index[i];
          if (e.ops.exists(c - 1) && e.ops.exists(c + 1) &&
              fl_ref_model::is_acc_add(e.ops[c-1].flit) &&
              fl_ref_model::is_acc_add(e.ops[c+1].flit) &&
              e.ops[c-1].flit.fmt == e.ops[c+1].flit.fmt && e.ops[c-1].flit.rm == e.ops[c+1].flit.rm)
            taken++;
        end
      end
      $display("fl_tb: %0d drains between two adds of one key", taken);
      if (taken < 10) env.error($sformatf("cover: only %0d slots taken in mid-run", taken));
    endfunction

    // Ten lines, more than the eight accumulate slots, take their planned adds interleaved
    // at random, so openings keep draining other lines and slots change hands mid-run. Odd
    // rounds also recall lines while their adds arrive.
    task test_acc_rows_slots();
      int unsigned recalls = env.cnt_recall;
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 4; round++) begin
        fl_acc_plan plans[ROW_LINES];
        int unsigned next[ROW_LINES];
        int unsigned order[$];
        for (int i = 0; i < int'(ROW_LINES); i++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + (i + round) % 3);
          plans[i] = make_plan(fmt, round_mode_e'((i + 2 * round) % 5), line_at(11400 + i),
                               $urandom_range(8, 14), 30, 1'b1);
          env.requester(1 + i).window = 64;
          fill_line(1 + i, plans[i].line, plans[i].image);
          next[i] = 0;
          foreach (plans[i].touch[k]) order.push_back(i);
        end
        wait_idle();
        for (int i = order.size() - 1; i > 0; i--) begin
          int j = $urandom_range(0, i);
          int unsigned swap = order[i];
          order[i] = order[j];
          order[j] = swap;
        end

        // Each line has its own requester, so its adds keep their planned order
        foreach (order[s]) begin
          int unsigned i = order[s];
          void'(submit(plan_add(plans[i], next[i]++, 1 + i)));
          if ($urandom_range(0, 9) == 0) void'(submit(random_read(1 + i, plans[i].line)));
          if (round % 2 == 1 && $urandom_range(0, 11) == 0) env.recall_request[plans[i].line] = 1'b1;
          if ($urandom_range(0, 3) == 0) cycles($urandom_range(1, 6));
        end
        for (int i = 0; i < int'(ROW_LINES); i++) begin
          if (i % 3 == 0) void'(submit(make_req(1 + i, OP_DRAIN, 1'b0, SZ_64, {plans[i].line, 6'd0})));
          if (i % 3 != 2) void'(submit(make_req(1 + i, OP_READ, 1'b1, SZ_64, {plans[i].line, 6'd0})));
        end
        wait_idle();
        wait_home_quiet();
      end
      recalls = env.cnt_recall - recalls;
      $display("fl_tb: %0d recalls during the runs", recalls);
      if (recalls < 4) env.error($sformatf("cover: only %0d recalls met the runs", recalls));
      check_sticky('{1, 2, 3, 4, 5, 6, 7, 8, 9, 10});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the slot changes");
      count_slot_drains();
      finish_test();
    endtask

    // One line runs through segments of planned adds in changing formats and rounding modes,
    // with READs of every size among the adds. A segment ends in a change of key, DRAIN, an
    // integer op or a direct FP op. Variant I must refuse every add and DRAIN and leave the
    // line as the integer ops made it.
    task test_acc_rows_interleave();
      line_addr_t line = line_at(11500);
      int unsigned changes = 0;
      start_test();
      if (has_fp) require_accumulate();
      env.requester(1).window = 64;
      for (int round = 0; round < 6; round++) begin
        fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
        round_mode_e rm = round_mode_e'(round % 5);
        int unsigned ending = 0;
        for (int segment = 0; segment < 6; segment++) begin
          int unsigned count = $urandom_range(6, 14);
          fl_acc_plan plan = make_plan(fmt, rm, line, count, 40, segment == 0 || ending != 0);
          fl_req sent[$];
          if (segment == 0 || ending != 0) fill_line(1, line, plan.image);
          for (int k = 0; k < int'(count); k++) begin
            sent.push_back(submit(plan_add(plan, k, 1)));
            if ($urandom_range(0, 3) == 0) void'(submit(random_read(1, line)));
          end
          ending = $urandom_range(0, 3);
          unique case (ending)
            0: begin
              // The next segment opens with another key, which drains this one first
              fp_fmt_e next_fmt = fp_fmt_e'(1 + $urandom_range(0, 2));
              round_mode_e next_rm = round_mode_e'($urandom_range(0, 4));
              if (next_fmt == fmt && next_rm == rm) next_rm = round_mode_e'((rm + 1) % 5);
              fmt = next_fmt;
              rm = next_rm;
              changes++;
            end
            1: sent.push_back(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
            2: void'(submit(make_scalar(1, OP_XOR, 1'b1, SZ_2, {line, 6'd62}, 128'h0)));
            default: void'(submit(make_fp(1, OP_FADD, 1'b1, fmt, rm, line, 0,
                                          fp_const(fmt, FK_ZERO))));
          endcase
          void'(submit(random_read(1, line)));
          wait_idle();
          foreach (sent[i]) expect_acc_status(sent[i], ST_OK);
        end
        void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
        void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
        wait_idle();
      end
      if (changes < 4) env.error($sformatf("cover: only %0d changes of key between segments",
                                           changes));
      check_sticky('{1});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the segments");
      finish_test();
    endtask

    // Refused adds on lines in normal mode

    // Bytes of the elements that start at the given offsets
    function byte_mask_t element_mask(fp_fmt_e fmt, int unsigned offsets[$]);
      int unsigned bytes = 1 << fp_size(fmt);
      byte_mask_t mask = '0;
      foreach (offsets[i]) for (int b = 0; b < int'(bytes); b++) mask[offsets[i] + b] = 1'b1;
      return mask;
    endfunction

    // Each probe element pairs the smallest subnormal with the smallest normal value, so the
    // drained element shows whether the opening flushed. The element at twice the element
    // size ends tiny and exact, which only a flush turns into +0 with underflow and inexact.
    function line_data_t probe_image(fp_fmt_e fmt);
      int unsigned bytes = 1 << fp_size(fmt);
      logic [63:0] tiny = fp_const(fmt, FK_MIN_SUB);
      logic [63:0] normal = fp_const(fmt, FK_MIN_NORM);
      logic [63:0] normal_and_half = normal | (normal >> 1);
      line_data_t image = {random_beat(), random_beat()};
      image = fl_ref_model::put_bytes(image, 0, bytes, 128'(tiny));
      image = fl_ref_model::put_bytes(image, bytes, bytes, 128'(normal));
      image = fl_ref_model::put_bytes(image, 2 * bytes, bytes, 128'(normal_and_half));
      image = fl_ref_model::put_bytes(image, 16, bytes, 128'(tiny));
      image = fl_ref_model::put_bytes(image, 24, bytes, 128'(fp_const(fmt, FK_ONE)));
      image = fl_ref_model::put_bytes(image, 40, bytes, 128'(normal));
      image = fl_ref_model::put_bytes(image, 48, bytes, 128'(fp_const(fmt, FK_ONE)));
      return image;
    endfunction

    // The opening add and one add into each other partial, the third of them two-pass
    function fl_req probe_add(int unsigned rid, fp_fmt_e fmt, round_mode_e rm, line_addr_t line,
                              int k);
      int unsigned bytes = 1 << fp_size(fmt);
      logic [63:0] tiny = fp_const(fmt, FK_MIN_SUB);
      logic [63:0] normal = fp_const(fmt, FK_MIN_NORM);
      line_data_t operand = '0;
      unique case (k)
        0: return make_acc(rid, fmt, rm, line, 0, normal);
        1: return make_acc(rid, fmt, rm, line, 1, tiny);
        2: begin
          operand = fl_ref_model::put_bytes(operand, 16, bytes, 128'(normal));
          operand = fl_ref_model::put_bytes(operand, 40, bytes, 128'(tiny));
          return make_acc_vec(rid, fmt, rm, line, element_mask(fmt, '{16, 40}), operand);
        end
        default: return make_acc(rid, fmt, rm, line, 2, normal | fp_sign(fmt));
      endcase
    endfunction

    // Probe elements after the DRAIN, read back as bytes 0 to 31 and 32 to 47
    function void expect_probe(fl_req low, fl_req high, fl_req drain, fp_fmt_e fmt, bit ftz,
                               string what);
      int unsigned bytes = 1 << fp_size(fmt);
      logic [63:0] normal = fp_const(fmt, FK_MIN_NORM);
      logic [63:0] sum = ftz ? normal : normal | 64'd1;
      string where = $sformatf("%s, FTZ %0d at the opening", what, ftz);
      expect_element(low, 0, fmt, sum, where);
      expect_element(low, 1, fmt, sum, where);
      expect_element(low, 2, fmt, ftz ? 64'd0 : normal >> 1, where);
      expect_element(low, 16 / bytes, fmt, sum, where);
      expect_element(high, 8 / bytes, fmt, sum, where);
      expect_flags(drain, ftz ? FL_UF | FL_NX : FL_NONE, where);
    endfunction

    // A refused add that must not move the line. Shape 0 is scalar on chunk 7, shape 1
    // lane-wise on half 1 and shape 2 two-pass.
    function fl_req refused_add(int unsigned rid, fp_fmt_e fmt, round_mode_e rm, line_addr_t line,
                                int unsigned shape);
      int unsigned bytes = 1 << fp_size(fmt);
      unique case (shape)
        0: return make_acc(rid, fmt, rm, line, 56 / bytes, fp_random(fmt));
        1: return make_acc_vec(rid, fmt, rm, line, element_mask(fmt, '{32, 56}), fp_image(fmt));
        default: return make_acc_vec(rid, fmt, rm, line, element_mask(fmt, '{24, 56}),
                                     fp_image(fmt));
      endcase
    endfunction

    // Fills a line whose chunk 7 the home grants poisoned
    task fill_poisoned(int unsigned rid, line_addr_t line, line_data_t image);
      env.force_poison[line] = 8'h80;
      void'(submit(make_vec(rid, OP_SWAP, 1'b0, SZ_8, line, 64'h00FF_FFFF_FFFF_FFFF, image)));
      wait_idle();
    endtask

    function void expect_done_ok(fl_req adds[$], string what);
      foreach (adds[i]) expect_acc_status(adds[i], ST_OK);
      for (int i = 1; i < adds.size(); i++) expect_drains(adds[i-1], adds[i], 0, what);
    endfunction

    // A group of eight other lines, opened in turn from requester 2 so that line 0 of the
    // group is the least recently used accumulate line
    fl_req group_reads[3][8];

    task open_group(int unsigned base, int unsigned count);
      for (int i = 0; i < 8; i++)
        void'(submit(make_req(2, OP_DRAIN, 1'b0, SZ_64, {line_at(base + i), 6'd0})));
      wait_idle();
      for (int i = 0; i < int'(count); i++) begin
        void'(submit(make_acc(2, FMT_FP32, RM_RNE, line_at(base + i), 1 + i % 8,
                              fp_const(FMT_FP32, FK_ONE))));
        wait_idle();
      end
    endtask

    task read_group(int unsigned base, int unsigned stage);
      for (int i = 0; i < 8; i++) begin
        group_reads[stage][i] = submit(make_req(2, OP_READ, 1'b1, SZ_4,
                                                {line_at(base + i), 6'd0}));
        wait_idle();
      end
    endtask

    // Drain indices over the lines of the group between two stages of READs. Only the
    // victim may show one, and -1 names none.
    function void expect_group_drains(int unsigned from, int unsigned to, int unsigned lines,
                                      int victim, string what);
      for (int i = 0; i < int'(lines); i++)
        expect_drains(group_reads[from][i], group_reads[to][i], i == victim ? 1 : 0,
                      $sformatf("%s, line %0d of the group", what, i));
    endfunction

    // Lines of the group that left drain indices, with their counts
    function string group_drained(int unsigned from, int unsigned to, int unsigned lines);
      string names = "none";
      for (int i = 0; i < int'(lines); i++) begin
        int seen = drains_between(group_reads[from][i], group_reads[to][i]);
        if (seen == 0) continue;
        if (names == "none") names = $sformatf("%0d (%0d)", i, seen);
        else names = {names, $sformatf(", %0d (%0d)", i, seen)};
      end
      return names;
    endfunction

    // A two-pass add refused on half 1 of a line in normal mode, then a change of FTZ while
    // the unit is idle, then the adds that open the line. The opening must read the new FTZ,
    // and with eight other lines open only the opening may drain one of them.
    task test_acc_rows_refused_two_pass();
      int unsigned group = 11720;
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 12; round++) begin
        bit crowded = round >= 6;
        bit ftz_before = (round / 3) % 2 == 0;
        fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
        round_mode_e rm = round_mode_e'(round % 5);
        logic [3:0] fmt_bit = 4'b0001 << fmt;
        line_addr_t line = line_at(11700 + round);
        byte_mask_t mask = round % 2 == 0 ? '1 : element_mask(fmt, '{24, 56});
        int unsigned drains;
        fl_req refused;
        fl_req adds[$];
        fl_req drain;
        fl_req low;
        fl_req high;
        string what = $sformatf("round %0d %s %s", round, fmt.name(), rm.name());

        if (crowded) what = {what, " beside eight lines"};
        set_ftz(ftz_before ? fmt_bit : 4'b0000);
        fill_poisoned(1, line, probe_image(fmt));
        if (crowded) begin
          open_group(group, 8);
          read_group(group, 0);
        end
        read_count(REG_CNT_DRAIN, drains);
        refused = submit(make_acc_vec(1, fmt, rm, line, mask, fp_image(fmt)));
        wait_idle();
        if (crowded) read_group(group, 1);
        expect_count_step(REG_CNT_DRAIN, drains, 0, {what, ", refused two-pass add"});

        set_ftz(ftz_before ? 4'b0000 : fmt_bit);
        read_count(REG_CNT_DRAIN, drains);
        for (int k = 0; k < 4; k++) adds.push_back(submit(probe_add(1, fmt, rm, line, k)));
        drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
        low = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
        high = submit(make_req(1, OP_READ, 1'b1, SZ_16, {line, 6'd32}));
        wait_idle();
        if (crowded) read_group(group, 2);

        expect_status(refused, ST_ERR_POISON);
        expect_flags(refused, FL_NONE, what);
        expect_drains(refused, adds[0], 0, {what, ", opening after the refused add"});
        expect_done_ok(adds, what);
        expect_drains(adds[$], drain, 0, {what, ", DRAIN"});
        expect_probe(low, high, drain, fmt, !ftz_before, what);
        expect_count_step(REG_CNT_DRAIN, drains, crowded ? 2 : 1, what);
        if (crowded) begin
          expect_group_drains(0, 1, 8, -1, {what, ", refused add"});
          expect_group_drains(1, 2, 8, 0, {what, ", opening"});
          $display("fl_tb: %s, group lines drained for the refused add %s, for the opening %s",
                   what, group_drained(0, 1, 8), group_drained(1, 2, 8));
        end
        $display("fl_tb: %s, refused add at (%0d, %0d), opening at (%0d, %0d), DRAIN flags 0x%02h",
                 what, refused.rsp.epoch, refused.rsp.cidx, adds[0].rsp.epoch, adds[0].rsp.cidx,
                 drain.rsp.flags);
        recall_line(line);
        wait_home_quiet();
      end
      set_ftz(4'b0000);
      check_sticky('{1, 2});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the refused two-pass adds");
      finish_test();
    endtask

    // An FP32 RNE accumulate line takes a refused add of another format or rounding mode,
    // which drains it and leaves it in normal mode. A READ follows, FTZ changes while the
    // unit is idle, and the line opens again with the refused add's key, with FP32 RNE or
    // with a third key. In the crowded rounds seven other lines are open beside it, and an
    // eighth opens after the refusal, which must find the slot the drain freed.
    task test_acc_rows_refused_other_key();
      int unsigned group = 11830;
      logic [63:0] one = fp_const(FMT_FP32, FK_ONE);
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 18; round++) begin
        int unsigned form = round % 3;
        int unsigned shape = (round / 3) % 3;
        bit crowded = round >= 9;
        bit ftz_before = round % 2 == 1;
        fp_fmt_e refused_fmt = fp_fmt_e'(1 + (round + 1) % 3);
        round_mode_e refused_rm = round_mode_e'(1 + round % 4);
        fp_fmt_e fmt = refused_fmt;
        round_mode_e rm = refused_rm;
        logic [3:0] fmt_bit;
        line_addr_t line = line_at(11800 + round);
        line_data_t image;
        line_data_t operand = '0;
        int unsigned drains;
        fl_req last;
        fl_req refused;
        fl_req after;
        fl_req newcomer;
        fl_req adds[$];
        fl_req drain;
        fl_req low;
        fl_req high;
        string what;
        if (form == 1) begin
          fmt = FMT_FP32;
          rm = RM_RNE;
        end else if (form == 2) begin
          fmt = refused_fmt == FMT_FP16 ? FMT_BF16 : FMT_FP16;
          rm = round_mode_e'(round % 5);
        end
        fmt_bit = 4'b0001 << fmt;
        what = $sformatf("round %0d, %s %s refused, %s %s opens", round, refused_fmt.name(),
                         refused_rm.name(), fmt.name(), rm.name());
        if (crowded) what = {what, " beside seven lines"};

        // The FP32 adds work on words 6, 7, 12 and 13, away from the probe elements
        image = probe_image(fmt);
        image[32*6+:32] = one[31:0];
        image[32*7+:32] = one[31:0];
        image[32*12+:32] = one[31:0];
        image[32*13+:32] = one[31:0];
        operand[32*6+:32] = one[31:0];
        operand[32*12+:32] = one[31:0];
        operand[32*13+:32] = one[31:0];
        set_ftz(ftz_before ? fmt_bit : 4'b0000);
        fill_poisoned(1, line, image);
        if (crowded) open_group(group, 7);
        void'(submit(make_acc(1, FMT_FP32, RM_RNE, line, 6, one)));
        void'(submit(make_acc(1, FMT_FP32, RM_RNE, line, 7, one)));
        last = submit(make_acc_vec(1, FMT_FP32, RM_RNE, line, 64'h00FF_0000_0F00_0000, operand));
        wait_idle();
        if (crowded) read_group(group, 0);

        // The refused add drains the line, and the READ finds it in normal mode
        read_count(REG_CNT_DRAIN, drains);
        refused = submit(refused_add(1, refused_fmt, refused_rm, line, shape));
        wait_idle();
        after = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
        wait_idle();
        expect_count_step(REG_CNT_DRAIN, drains, 1, {what, ", drain by the refused add"});
        if (crowded) begin
          read_count(REG_CNT_DRAIN, drains);
          newcomer = submit(make_acc(2, FMT_FP32, RM_RNE, line_at(group + 7), 3, one));
          wait_idle();
          read_group(group, 1);
          expect_count_step(REG_CNT_DRAIN, drains, 0, {what, ", eighth line opening"});
        end

        set_ftz(ftz_before ? 4'b0000 : fmt_bit);
        read_count(REG_CNT_DRAIN, drains);
        for (int k = 0; k < 4; k++) adds.push_back(submit(probe_add(1, fmt, rm, line, k)));
        drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
        low = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
        high = submit(make_req(1, OP_READ, 1'b1, SZ_16, {line, 6'd32}));
        wait_idle();
        if (crowded) read_group(group, 2);

        expect_status(refused, ST_ERR_POISON);
        expect_flags(refused, FL_NONE, what);
        expect_drains(last, refused, 1, {what, ", refused add"});
        expect_drains(refused, after, 0, {what, ", READ after the refused add"});
        expect_status(after, ST_OK);
        expect_drains(after, adds[0], 0, {what, ", opening"});
        expect_done_ok(adds, what);
        expect_drains(adds[$], drain, 0, {what, ", DRAIN"});
        expect_probe(low, high, drain, fmt, !ftz_before, what);
        expect_count_step(REG_CNT_DRAIN, drains, crowded ? 2 : 1, what);
        if (crowded) begin
          expect_group_drains(0, 1, 7, -1, {what, ", eighth line opening"});
          expect_drains(group_reads[0][7], newcomer, 0, {what, ", eighth line opening"});
          expect_drains(newcomer, group_reads[1][7], 0, {what, ", eighth line opening"});
          expect_group_drains(1, 2, 8, 0, {what, ", opening again"});
          $display("fl_tb: %s, group lines drained for the eighth opening %s, for the opening again %s",
                   what, group_drained(0, 1, 7), group_drained(1, 2, 8));
        end
        $display("fl_tb: %s, last add at (%0d, %0d), refused add at (%0d, %0d), READ at (%0d, %0d), opening at (%0d, %0d), DRAIN flags 0x%02h",
                 what, last.rsp.epoch, last.rsp.cidx, refused.rsp.epoch, refused.rsp.cidx,
                 after.rsp.epoch, after.rsp.cidx, adds[0].rsp.epoch, adds[0].rsp.cidx,
                 drain.rsp.flags);
        recall_line(line);
        wait_home_quiet();
      end
      set_ftz(4'b0000);
      check_sticky('{1, 2});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the refused adds of another key");
      finish_test();
    endtask

    // A refused add on a line in normal mode with the opening add of the same key right
    // behind it, and more adds after that. The line must open at the second add, as if the
    // refused one had never come. Some rounds refuse one more add just after the opening.
    task test_acc_rows_refused_back_to_back();
      int unsigned group = 11930;
      int unsigned header_gaps[int];
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 18; round++) begin
        int unsigned shape = (round / 3) % 3;
        bit crowded = round >= 9;
        bit ftz = round % 2 == 1;
        bit refuse_again = (round / 2) % 2 == 1;
        fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
        round_mode_e rm = round_mode_e'(round % 5);
        int unsigned bytes = 1 << fp_size(fmt);
        logic [63:0] one = fp_const(fmt, FK_ONE);
        line_addr_t line = line_at(11900 + round);
        int unsigned drains;
        fl_req refused;
        fl_req again;
        fl_req adds[$];
        fl_req drain;
        fl_req low;
        fl_req high;
        string what = $sformatf("round %0d %s %s shape %0d", round, fmt.name(), rm.name(), shape);

        if (crowded) what = {what, " beside eight lines"};
        set_ftz(ftz ? 4'b0001 << fmt : 4'b0000);
        fill_poisoned(1, line, probe_image(fmt));
        if (crowded) begin
          open_group(group, 8);
          read_group(group, 0);
        end
        read_count(REG_CNT_DRAIN, drains);

        // One requester and no wait, so the headers follow each other on REQ
        refused = submit(refused_add(1, fmt, rm, line, shape));
        adds.push_back(submit(probe_add(1, fmt, rm, line, 0)));
        if (refuse_again) again = submit(refused_add(1, fmt, rm, line, shape));
        for (int k = 1; k < 4; k++) adds.push_back(submit(probe_add(1, fmt, rm, line, k)));
        adds.push_back(submit(make_acc(1, fmt, rm, line, 24 / bytes, one)));
        adds.push_back(submit(make_acc(1, fmt, rm, line, 48 / bytes, one)));
        adds.push_back(submit(make_acc(1, fmt, rm, line, 24 / bytes, one)));
        drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
        low = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
        high = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd32}));
        wait_idle();
        if (crowded) read_group(group, 1);
        if (refused.sent && adds[0].sent) header_gaps[int'(adds[0].t_sent - refused.t_sent)]++;

        expect_status(refused, ST_ERR_POISON);
        expect_flags(refused, FL_NONE, what);
        foreach (adds[i]) expect_acc_status(adds[i], ST_OK);
        expect_drains(refused, adds[0], 0, {what, ", opening behind the refused add"});
        if (refuse_again) begin
          expect_status(again, ST_ERR_POISON);
          expect_drains(adds[0], again, 0, {what, ", refused add after the opening"});
          expect_drains(again, adds[1], 0, {what, ", add after the second refusal"});
        end else begin
          expect_drains(adds[0], adds[1], 0, what);
        end
        for (int i = 2; i < adds.size(); i++) expect_drains(adds[i-1], adds[i], 0, what);
        expect_drains(adds[$], drain, 0, {what, ", DRAIN"});
        expect_probe(low, high, drain, fmt, ftz, what);
        expect_element(low, 24 / bytes, fmt, fp_const(fmt, FK_ONE) + (64'd1 << man_bits(fmt)) +
                       (64'd1 << (man_bits(fmt) - 1)), what);
        expect_element(high, 16 / bytes, fmt, fp_const(fmt, FK_ONE) + (64'd1 << man_bits(fmt)),
                       what);
        expect_status(high, ST_ERR_POISON);
        expect_count_step(REG_CNT_DRAIN, drains, crowded ? 2 : 1, what);
        if (crowded) begin
          expect_group_drains(0, 1, 8, 0, {what, ", opening"});
          $display("fl_tb: %s, group lines drained %s", what, group_drained(0, 1, 8));
        end
        $display("fl_tb: %s, refused add at (%0d, %0d), opening at (%0d, %0d) %0d cycles behind, DRAIN flags 0x%02h",
                 what, refused.rsp.epoch, refused.rsp.cidx, adds[0].rsp.epoch, adds[0].rsp.cidx,
                 adds[0].t_sent - refused.t_sent, drain.rsp.flags);
        recall_line(line);
        wait_home_quiet();
      end
      foreach (header_gaps[gap])
        $display("fl_tb: opening header %0d cycles after the refused one: %0d", gap,
                 header_gaps[gap]);
      if (header_gaps.size() == 0) env.error("cover: no opening header followed a refused one");
      foreach (header_gaps[gap])
        if (gap > 4)
          env.error($sformatf("cover: an opening header came %0d cycles after the refused one",
                              gap));
      set_ftz(4'b0000);
      check_sticky('{1, 2});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the refused adds back to back");
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "acc_rows_pow2": test_acc_rows_pow2();
        "acc_rows_slots": test_acc_rows_slots();
        "acc_rows_interleave": test_acc_rows_interleave();
        "acc_rows_refused_two_pass": test_acc_rows_refused_two_pass();
        "acc_rows_refused_other_key": test_acc_rows_refused_other_key();
        "acc_rows_refused_back_to_back": test_acc_rows_refused_back_to_back();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
