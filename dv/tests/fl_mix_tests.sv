// Random mixes of every opcode and form, and their rate targets
package fl_mix_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;

  // Latency and retry totals of one kind of request
  class fl_mix_bucket;
    int unsigned count = 0;
    int unsigned retried = 0;
    longint latency_sum = 0;
    longint latency_worst = 0;
    longint wait_sum = 0;
  endclass

  class fl_mix_tests extends fl_fp_tests;
    localparam int unsigned BARRIERS = 4;

    fl_mix_bucket buckets[string];
    logic [15:0] believed_generation[BARRIERS];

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

    // The sync model judges barrier and monitor responses by what FEATURES reports
    function void note_sync_features();
      env.model.sync.bar_present = features[2];
      env.model.sync.mon_present = features[3];
    endfunction

    // Any well-formed atomic on a line, FP ones only when the build has them
    function fl_req random_atomic(int unsigned rid, line_addr_t line, bit ordered,
                                  int unsigned fp_pct, int unsigned vec_pct, int unsigned read_pct);
      if ($urandom_range(0, 99) < fp_pct) return random_fp_op(rid, line, ordered, vec_pct);
      return random_int_op(rid, line, ordered, vec_pct, read_pct);
    endfunction

    function fl_req random_acc(int unsigned rid, line_addr_t line, bit ordered);
      fp_fmt_e fmt = fp_fmt_e'($urandom_range(1, 3));
      round_mode_e rm = round_mode_e'($urandom_range(0, 4));
      int unsigned bytes = 1 << fp_size(fmt);
      fl_req r;

      // Most adds keep the line's format and mode, so partials build up before a drain
      if ($urandom_range(0, 99) < 80) begin
        fmt = fp_fmt_e'(1 + line % 3);
        rm = round_mode_e'(line % 5);
        bytes = 1 << fp_size(fmt);
      end
      if ($urandom_range(0, 3) == 0)
        r = make_acc_vec(rid, fmt, rm, line, random_element_mask(fp_size(fmt)), fp_image(fmt));
      else
        r = make_acc(rid, fmt, rm, line, $urandom_range(0, LINE_BYTES / bytes - 1),
                     fp_random(fmt));
      r.flit.ordered = ordered;
      r.flit.arg = $urandom();
      return r;
    endfunction

    function fl_req drain_request(int unsigned rid, line_addr_t line, bit ordered);
      fl_req r = make_req(rid, OP_DRAIN, 1'($urandom_range(0, 1)), size_e'($urandom_range(0, 6)),
                          {line, 6'($urandom())}, ordered);
      r.flit.mask = {$urandom(), $urandom()};
      r.flit.vec = 1'($urandom_range(0, 1));
      return r;
    endfunction

    function fl_req barrier_init(int unsigned rid, int unsigned barrier, bit ordered);
      fl_req r = make_req(rid, OP_BAR_INIT, 1'($urandom_range(0, 1)), SZ_1,
                          {16'($urandom()), $urandom()}, ordered);
      int unsigned participants = $urandom_range(1, 5);
      int unsigned timeout = $urandom_range(0, 2) == 0 ? 1 : 0;
      r.flit.arg = {13'(timeout), 11'(participants), 8'(barrier)};
      return r;
    endfunction

    // One arrival in six names a generation other than the one last seen
    function fl_req barrier_arrive(int unsigned rid, int unsigned barrier, bit ordered);
      fl_req r = make_req(rid, OP_BAR_ARRIVE, 1'($urandom_range(0, 1)), SZ_1,
                          {16'($urandom()), $urandom()}, ordered);
      logic [15:0] generation = believed_generation[barrier];
      if ($urandom_range(0, 5) == 0) generation += 16'($urandom_range(1, 2));
      r.flit.arg = {8'h00, generation, 8'(barrier)};
      return r;
    endfunction

    function fl_req monitor_request(int unsigned rid, opcode_e op, line_addr_t line, bit ordered);
      fl_req r = make_req(rid, op, 1'($urandom_range(0, 1)), size_e'($urandom_range(0, 6)),
                          {line, 6'($urandom())}, ordered);
      r.flit.arg = $urandom();
      return r;
    endfunction

    // Generations the requesters last heard of, from barrier responses seen so far
    function void learn_generations(fl_req sent[$]);
      foreach (sent[i]) begin
        bar_info_t info = bar_info_t'(sent[i].rsp.sync_info);
        int barrier = int'(sent[i].flit.arg[7:0]);
        if (sent[i].done && !sent[i].lost && sent[i].era == env.model.era && barrier < BARRIERS &&
            sent[i].rsp.status inside {ST_OK, ST_BAR_STALE})
          believed_generation[barrier] = info.generation;
      end
    endfunction

    // Statistics by kind of request

    // A conditional between string literals of unequal length comes out space-padded in
    // our simulator, hence the ifs
    static function string kind_of(fl_req r);
      string family = "int";
      string shape = "scalar";
      string form = "store";
      if (is_fp_op(r.flit.opcode)) family = r.flit.acc ? "acc" : "fp";
      if (r.flit.opcode inside {OP_READ, OP_DRAIN}) family = "read_drain";
      if (is_sync_op(r.flit.opcode)) family = "sync";
      if (r.flit.vec) shape = "vec";
      if (r.flit.fetch) form = "fetch";
      if (r.flit.ordered) form = {form, "_ordered"};
      return $sformatf("%s_%s_%s", family, shape, form);
    endfunction

    function void count(string key, fl_req r);
      fl_mix_bucket b;
      longint latency = r.t_done - r.t_sent;
      if (!buckets.exists(key)) buckets[key] = new();
      b = buckets[key];
      b.count++;
      if (r.retries > 0) b.retried++;
      b.latency_sum += latency;
      if (latency > b.latency_worst) b.latency_worst = latency;
      b.wait_sum += r.t_sent - r.t_first;
    endfunction

    // Latency runs from the header that was accepted, so a request retried once
    // counts only its resend
    function void report_kinds(fl_req sent[$]);
      buckets.delete();
      foreach (sent[i])
        if (sent[i].done) begin
          count(kind_of(sent[i]), sent[i]);
          count(sent[i].flit.opcode.name() == "" ? "other" : sent[i].flit.opcode.name(), sent[i]);
        end
      foreach (buckets[key])
        $display("fl_tb: %-28s %5d requests, %4d retried, latency mean %0.1f worst %0d, queued mean %0.1f",
                 key, buckets[key].count, buckets[key].retried,
                 real'(buckets[key].latency_sum) / real'(buckets[key].count),
                 buckets[key].latency_worst,
                 real'(buckets[key].wait_sum) / real'(buckets[key].count));
    endfunction

    // Opcodes and forms in a mix

    static function string shape_key(opcode_e op, bit vec, bit fetch, bit acc);
      string shape = "scalar";
      string form = "store";
      if (vec) shape = "vec";
      if (fetch) form = "fetch";
      if (acc) form = {form, " acc"};
      return $sformatf("%s %s %s", op.name(), shape, form);
    endfunction

    // Every atomic the build executes, by opcode and form, with integer sizes, FP formats
    // and FADD rounding modes
    function void expected_shapes(bit with_acc, ref int unsigned seen[string]);
      seen.delete();
      foreach (INT_OPS[o])
        for (int vec = 0; vec <= 1; vec++)
          for (int fetch = 0; fetch <= 1; fetch++)
            if (!(vec == 1 && INT_OPS[o] == OP_CAS))
              seen[shape_key(INT_OPS[o], 1'(vec), 1'(fetch), 1'b0)] = 0;
      for (int size = 0; size <= 4; size++) seen[$sformatf("integer %0d bytes", 1 << size)] = 0;
      if (fp_built()) begin
        foreach (FP_OPS[o])
          for (int vec = 0; vec <= 1; vec++)
            for (int fetch = 0; fetch <= 1; fetch++)
              seen[shape_key(FP_OPS[o], 1'(vec), 1'(fetch), 1'b0)] = 0;
        for (int f = 0; f < 4; f++) begin
          fp_fmt_e fmt = fp_fmt_e'(f);
          seen[$sformatf("format %s", fmt.name())] = 0;
        end
        for (int m = 0; m < 5; m++) begin
          round_mode_e rm = round_mode_e'(m);
          seen[$sformatf("FADD %s", rm.name())] = 0;
        end
      end
      if (with_acc)
        for (int vec = 0; vec <= 1; vec++) seen[shape_key(OP_FADD, 1'(vec), 1'b0, 1'b1)] = 0;
    endfunction

    // Entries of the shape table that one atomic counts towards, its shape first
    static function void shape_keys(req_flit_t f, ref string keys[$]);
      keys.delete();
      keys.push_back(shape_key(f.opcode, f.vec, f.fetch, f.acc));
      if (is_fp_op(f.opcode)) begin
        keys.push_back($sformatf("format %s", f.fmt.name()));
        if (f.opcode == OP_FADD) keys.push_back($sformatf("FADD %s", f.rm.name()));
      end else begin
        keys.push_back($sformatf("integer %0d bytes", 1 << f.size));
      end
    endfunction

    function void count_shapes(fl_req sent[$], bit with_acc, ref int unsigned seen[string]);
      string keys[$];
      expected_shapes(with_acc, seen);
      foreach (sent[i]) begin
        shape_keys(sent[i].flit, keys);
        if (!sent[i].done || sent[i].lost || !(sent[i].rsp.status inside {ST_OK, ST_CAS_FAIL}) ||
            !seen.exists(keys[0]))
          continue;
        foreach (keys[k]) seen[keys[k]]++;
      end
    endfunction

    // One of every shape with fixed operands, as 1.0 in FP
    function void shape_examples(bit with_acc, int unsigned rid, line_addr_t line,
                                 ref fl_req examples[$]);
      logic [63:0] one[4] = '{64'h3FF0_0000_0000_0000, 64'h3F80_0000, 64'h3C00, 64'h3F80};
      line_data_t ones32 = {16{32'h3F80_0000}};
      line_data_t pattern = {8{64'h0123_4567_89AB_CDEF}};
      examples.delete();
      foreach (INT_OPS[o])
        for (int vec = 0; vec <= 1; vec++)
          for (int fetch = 0; fetch <= 1; fetch++)
            if (vec == 0)
              examples.push_back(make_scalar(rid, INT_OPS[o], 1'(fetch), SZ_8, {line, 6'd0}, 128'h5));
            else if (INT_OPS[o] != OP_CAS)
              examples.push_back(make_vec(rid, INT_OPS[o], 1'(fetch), SZ_8, line, '1, pattern));
      for (int size = 0; size <= 4; size++)
        examples.push_back(make_scalar(rid, OP_ADD, 1'b0, size_e'(size), {line, 6'd0}, 128'h1));
      if (fp_built()) begin
        foreach (FP_OPS[o])
          for (int vec = 0; vec <= 1; vec++)
            for (int fetch = 0; fetch <= 1; fetch++)
              if (vec == 0)
                examples.push_back(make_fp(rid, FP_OPS[o], 1'(fetch), FMT_FP32, RM_RNE, line, 0,
                                           one[FMT_FP32]));
              else
                examples.push_back(make_fp_vec(rid, FP_OPS[o], 1'(fetch), FMT_FP32, RM_RNE, line,
                                               '1, ones32));
        for (int f = 0; f < 4; f++)
          examples.push_back(make_fp(rid, OP_FADD, 1'b0, fp_fmt_e'(f), RM_RNE, line, 0, one[f]));
        for (int m = 0; m < 5; m++)
          examples.push_back(make_fp(rid, OP_FADD, 1'b0, FMT_FP32, round_mode_e'(m), line, 0,
                                     one[FMT_FP32]));
      end
      if (with_acc) begin
        examples.push_back(make_acc(rid, FMT_FP32, RM_RNE, line, 0, one[FMT_FP32]));
        examples.push_back(make_acc_vec(rid, FMT_FP32, RM_RNE, line, '1, ones32));
      end
    endfunction

    // A rare form is drawn only a few times in a mix, and poisoned grants or grant
    // errors can refuse every one of them. Each form that never executed gets one request
    // of its own on a clean line, so that the shape check judges the unit and not the
    // draw. A mix that executed every form sends nothing here and draws no random number.
    task top_up_shapes(ref fl_req sent[$], input bit with_acc, input int unsigned rid,
                       input line_addr_t line);
      int unsigned seen[string];
      fl_req examples[$];
      string keys[$];
      int unsigned added = 0;
      int unsigned missing = 0;
      count_shapes(sent, with_acc, seen);
      foreach (seen[key]) if (seen[key] == 0) missing++;
      if (missing == 0) return;

      env.grant_poison_pct = 0;
      env.grant_error_pct = 0;
      shape_examples(with_acc, rid, line, examples);
      foreach (examples[i]) begin
        bit wanted = 1'b0;
        shape_keys(examples[i].flit, keys);
        foreach (keys[k]) if (seen.exists(keys[k]) && seen[keys[k]] == 0) wanted = 1'b1;
        if (!wanted) continue;
        foreach (keys[k]) seen[keys[k]]++;
        sent.push_back(submit(examples[i]));
        added++;
      end
      $display("fl_tb: %0d requests added for forms the mix never executed", added);
      wait_idle();
    endtask

    // Counts the atomics that executed and fails on any shape the mix never ran
    function void check_shapes(fl_req sent[$], string what, bit with_acc);
      int unsigned seen[string];
      count_shapes(sent, with_acc, seen);
      foreach (seen[key]) begin
        $display("fl_tb: %s executed %-26s %5d", what, key, seen[key]);
        if (seen[key] == 0) env.error($sformatf("%s never executed %s", what, key));
      end
    endfunction

    // Distinct-line rate

    // Every request goes to a line never used before, against a home that grants in
    // exactly 100 cycles. Sixteen requesters with 32 requests in flight each can keep
    // far more than 64 trackers busy. The rate is taken between the 10th and 90th
    // percentile of responses, and only while every requester still has requests waiting.
    // Accumulate adds are left out by default because accumulate mode has a hot-line
    // target of its own. Set +acc_pct to mix them in.
    task test_mix_distinct_rate();
      localparam int unsigned REQUESTERS = 16;
      int unsigned total = 8000;
      int unsigned fp_pct;
      int unsigned acc_pct;
      fl_req sent[$];
      longint done_times[$];
      longint start;
      longint span;
      longint window_start;
      longint window_end;
      longint saturated_until = 0;
      longint busy_cycles = 0;
      bit watching = 1'b1;
      int unsigned in_window = 0;
      int unsigned headers = 0;
      int unsigned operand_beats = 0;
      int unsigned fetch_beats = 0;
      int unsigned previous;
      real rate;
      real whole_rate;
      start_test();
      fp_pct = fp_built() ? 40 : 0;
      acc_pct = 0;
      void'($value$plusargs("requests=%d", total));
      if (acc_built()) void'($value$plusargs("acc_pct=%d", acc_pct));
      env.home_fixed_latency = 1'b1;
      set_ftz(4'($urandom_range(0, 15)));
      for (int rid = 1; rid <= REQUESTERS; rid++) env.requester(rid).window = 32;

      start = env.now;
      previous = env.cnt_rsp;
      for (int i = 0; i < total; i++) begin
        int unsigned rid = 1 + i % REQUESTERS;
        bit ordered = $urandom_range(0, 3) == 0;
        line_addr_t line = line_at(20000 + i);
        if ($urandom_range(0, 99) < acc_pct) sent.push_back(submit(random_acc(rid, line, ordered)));
        else sent.push_back(submit(random_atomic(rid, line, ordered, fp_pct, 25, 0)));
      end

      // First cycle in which some requester has nothing left to send
      fork
        while (watching) begin
          @(posedge vif.clk);
          if (saturated_until == 0)
            for (int rid = 1; rid <= REQUESTERS; rid++)
              if (env.requester(rid).pending.size() + env.requester(rid).retried.size() == 0)
                saturated_until = env.now;
        end
      join_none
      wait_idle();
      watching = 1'b0;
      span = env.last_rsp_time - start;
      whole_rate = real'(env.cnt_rsp - previous) / real'(span);

      // Steady state
      foreach (sent[i]) if (sent[i].done) done_times.push_back(sent[i].t_done);
      done_times.sort();
      window_start = done_times[done_times.size() / 10];
      window_end = done_times[done_times.size() * 9 / 10];
      if (saturated_until != 0 && saturated_until < window_end) window_end = saturated_until;
      foreach (done_times[i]) if (done_times[i] > window_start && done_times[i] <= window_end) in_window++;
      if (window_end - window_start < 2000)
        env.error($sformatf("steady-state window of %0d cycles is too short to measure",
                            window_end - window_start));
      rate = real'(in_window) / real'(window_end - window_start);

      // Port loads and tracker occupancy by Little's law
      foreach (sent[i]) begin
        headers += sent[i].sends;
        operand_beats += sent[i].sends * req_beats(sent[i].flit);
        if (sent[i].done) begin
          fetch_beats += sent[i].rsp.beats;
          busy_cycles += sent[i].t_done - sent[i].t_sent;
        end
      end
      report_kinds(sent);
      check_shapes(sent, "distinct mix", acc_pct > 0);
      $display("fl_tb: %0d requests in %0d cycles, %0d retries, %0d credit grants, %0d acquires, %0d evictions",
               total, span, env.cnt_retry, total_grants(), env.cnt_acquire, env.cnt_evict);
      $display("fl_tb: per cycle %0.3f REQ headers, %0.3f DAT in beats, %0.3f DAT out beats, %0.1f requests accepted and open",
               real'(headers) / real'(span), real'(operand_beats) / real'(span),
               real'(fetch_beats) / real'(span), real'(busy_cycles) / real'(span));
      $display("fl_tb: %0d responses in the window from %0d to %0d (saturated until %0d), whole run %0.3f per cycle",
               in_window, window_start - start, window_end - start,
               saturated_until == 0 ? 0 : saturated_until - start, whole_rate);
      target("mix_distinct_lines_rate", rate, 0.55, 1'b0);
      finish_random(REQUESTERS);
    endtask

    // Stress mix

    // Any request at all, with FP and accumulate shares set by the caller
    task random_request(int unsigned rid, line_addr_t line, int unsigned fp_weight,
                        int unsigned acc_weight, ref fl_req bar_sent[$], output fl_req r);
      bit ordered = $urandom_range(0, 3) == 0;
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 3) make_bad(rid, line, r);
      else if (pick < 3 + fp_weight) r = random_fp_op(rid, line, ordered);
      else if (pick < 3 + fp_weight + acc_weight) r = random_acc(rid, line, ordered);
      else if (pick < 6 + fp_weight + acc_weight) r = drain_request(rid, line, ordered);
      else if (pick < 12 + fp_weight + acc_weight) begin
        int unsigned b = $urandom_range(0, BARRIERS - 1);
        r = $urandom_range(0, 9) == 0 ? barrier_init(rid, b, ordered) :
            barrier_arrive(rid, b, ordered);
        bar_sent.push_back(r);
      end else if (pick < 16 + fp_weight + acc_weight)
        r = monitor_request(rid, OP_MON_ARM, line, ordered);
      else if (pick < 17 + fp_weight + acc_weight)
        r = monitor_request(rid, OP_MON_DISARM, line, ordered);
      else r = random_int_op(rid, line, ordered, 25, 12);
    endtask

    task init_barriers(int unsigned rid, ref fl_req bar_sent[$]);
      for (int b = 0; b < BARRIERS; b++) begin
        believed_generation[b] = '0;
        bar_sent.push_back(submit(barrier_init(rid, b, 1'b0)));
      end
    endtask

    // Every opcode of the table has been answered at least once
    function void check_opcodes(fl_req sent[$], bit with_fp);
      int unsigned answered[opcode_e];
      opcode_e all[$];
      foreach (INT_OPS[o]) all.push_back(INT_OPS[o]);
      if (with_fp) foreach (FP_OPS[o]) all.push_back(FP_OPS[o]);
      all.push_back(OP_READ);
      all.push_back(OP_DRAIN);
      all.push_back(OP_BAR_INIT);
      all.push_back(OP_BAR_ARRIVE);
      all.push_back(OP_MON_ARM);
      all.push_back(OP_MON_DISARM);
      foreach (all[i]) answered[all[i]] = 0;
      foreach (sent[i])
        if (sent[i].done && !sent[i].lost && answered.exists(sent[i].flit.opcode))
          answered[sent[i].flit.opcode]++;
      foreach (answered[op])
        if (answered[op] == 0) env.error($sformatf("mix never got an answer to %s", op.name()));
    endfunction

    // Registers that replay alone can check, read with the home quiet so that no drain is
    // half way to a release
    task check_flag_registers(int unsigned last_rid);
      logic [31:0] value;
      int unsigned rids[$];
      env.core_rate_permille = 0;
      env.recall_after_grant_pct = 0;
      env.notice_flood_pct = 0;
      wait_home_quiet();
      cycles(20);
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== env.model.reg_expected(REG_DRAIN_FLAGS))
        env.error($sformatf("DRAIN_FLAGS reads 0x%02h, model 0x%02h", value,
                            env.model.reg_expected(REG_DRAIN_FLAGS)));
      for (int rid = 1; rid <= last_rid; rid++) rids.push_back(rid);
      check_sticky(rids);
    endtask

    // Everything at once on a handful of lines. Recalls, slow and fast grants and
    // withheld output credits keep hazards, drains and retries coming.
    task test_mix_random_all();
      int unsigned requesters = $urandom_range(3, 10);
      int unsigned line_count = $urandom_range(3, 10);
      int unsigned rounds = 30;
      int unsigned fp_weight;
      int unsigned acc_weight;
      line_addr_t lines[$];
      fl_req sent[$];
      fl_req bar_sent[$];

      start_test();
      note_sync_features();
      set_ftz(4'($urandom_range(0, 15)));
      if ($urandom_range(0, 1)) write_reg(REG_CTRL, $urandom_range(1, 64));
      for (int i = 0; i < line_count; i++) lines.push_back(line_at(21000 + 3 * i));

      // FP shares stay low in variant I, where they only check the refusals
      fp_weight = fp_built() ? 20 : 3;
      acc_weight = fp_built() ? 15 : 2;

      for (int rid = 1; rid <= requesters + 1; rid++) void'(env.requester(rid));
      random_knobs();
      env.home_latency_min = $urandom_range(20, 60);
      env.home_latency_max = $urandom_range(env.home_latency_min, 200);
      env.core_rate_permille = $urandom_range(10, 60);
      env.recall_after_grant_pct = $urandom_range(0, 10);
      env.notice_lines = lines;
      env.notice_flood_pct = $urandom_range(0, 3);
      void'($value$plusargs("core_rate=%d", env.core_rate_permille));
      void'($value$plusargs("grant_error_pct=%d", env.grant_error_pct));
      $display("fl_tb: %0d requesters, %0d lines, home %0d to %0d cycles, recall after grant %0d%%",
               requesters, line_count, env.home_latency_min, env.home_latency_max,
               env.recall_after_grant_pct);
      init_barriers(requesters + 1, bar_sent);

      for (int round = 0; round < rounds; round++) begin
        learn_generations(bar_sent);
        bar_sent = bar_sent.find(x) with (!x.done && !x.lost);
        for (int i = 0; i < 120; i++) begin
          int unsigned rid = 1 + $urandom_range(0, requesters - 1);
          line_addr_t line = lines[$urandom_range(0, lines.size() - 1)];
          fl_req r;
          random_request(rid, line, fp_weight, acc_weight, bar_sent, r);
          sent.push_back(submit(r));
        end
        cycles($urandom_range(50, 400));
      end

      wait_idle(400000);
      check_flag_registers(requesters + 1);
      report_kinds(sent);
      check_opcodes(sent, 1'b1);
      top_up_shapes(sent, acc_built(), 1, line_at(21100));
      check_shapes(sent, "stress mix", acc_built());

      // Barrier timeouts close within three periods of 1,024 cycles
      env.snp_credit_pct = 100;
      cycles(4 * 1024);
      finish_test();
    endtask

    // Reset in mid-traffic

    // Asserts reset between clock edges while the mix runs. Senders pause over the reset,
    // so the FTZ write made in the first cycle after it lands before any request is in
    // flight, which the model needs to know each request's FTZ. A notice and a recall of a
    // line the unit no longer holds meet that first cycle too, and a batch of requests on
    // lines that were accumulating goes out as soon as the first REQ credit allows.
    task reset_in_traffic(line_addr_t lines[$], int unsigned early_rid, ref fl_req early[$]);
      int unsigned send_pct[int];
      logic [3:0] ftz = 4'($urandom_range(0, 15));
      longint released;
      longint first_credit;
      longint apb_done;
      bit err;

      #2;
      vif.rst_n = 1'b0;
      $display("fl_tb: reset at %0d with %0d requests in flight", env.now, env.outstanding.size());
      env.note_reset();
      foreach (env.requesters[i]) begin
        send_pct[i] = env.requesters[i].send_pct;
        env.requesters[i].send_pct = 0;
      end
      believed_generation = '{default: '0};

      // First requests after reset
      early.push_back(submit(make_scalar(early_rid, OP_ADD, 1'b1, SZ_8, {lines[2], 6'd0}, 128'h1)));
      if (fp_built()) begin
        early.push_back(submit(random_acc(early_rid, lines[3], 1'b0)));
        early.push_back(submit(random_fp_op(early_rid, lines[4], 1'b1)));
      end
      early.push_back(submit(make_req(early_rid, OP_READ, 1'b1, SZ_64, {lines[3], 6'd0})));
      early.push_back(submit(barrier_arrive(early_rid, 0, 1'b0)));
      early.push_back(submit(monitor_request(early_rid, OP_MON_ARM, lines[2], 1'b1)));
      early.push_back(submit(drain_request(early_rid, lines[3], 1'b1)));

      repeat ($urandom_range(1, 5)) @(negedge vif.clk);
      env.notice_request.push_back(lines[0]);
      env.stray_recall[lines[1]] = 1'b1;
      #1;
      vif.rst_n = 1'b1;
      released = env.now;

      apb.write(REG_FTZ, {28'd0, ftz}, err);
      apb_done = env.now;
      if (err) env.error("PSLVERR on the FTZ write in the first cycle after reset");
      else env.model.note_reg_write(REG_FTZ, {28'd0, ftz});
      env.requesters[early_rid].send_pct = 100;
      cycles(2);
      foreach (send_pct[i]) env.requesters[i].send_pct = send_pct[i];

      // Released just after a falling edge, so the first cycle after reset ends at the third
      // rising edge, where the testbench clock count has gone up by two
      first_credit = env.req_credits_total > 0 ? env.req_first_credit - released : -1;
      $display("fl_tb: reset released at %0d, first REQ credit after %0d cycles, FTZ write done after %0d",
               released, first_credit, apb_done - released);
      if (first_credit != 2)
        env.error($sformatf("first REQ credit %0d cycles after reset release, expected in the first cycle after reset",
                            first_credit));
    endtask

    // Adds into an accumulate line and returns a few cycles after the first is answered,
    // so the reset finds the line open, most likely with later adds still in flight
    task open_accumulate(int unsigned rid, line_addr_t line);
      fl_req first = submit(make_acc(rid, FMT_FP32, RM_RNE, line, 0, fp_random(FMT_FP32)));
      for (int i = 1; i < 12; i++)
        void'(submit(make_acc(rid, FMT_FP32, RM_RNE, line, i % 16, fp_random(FMT_FP32))));
      wait_done(first, 5000);
      cycles($urandom_range(0, 4));
    endtask

    // Full mix on a few hot lines, reset one to three times while FP ops, accumulate
    // lines, barriers and monitors are all in use
    task test_mix_reset();
      int unsigned requesters = $urandom_range(3, 8);
      int unsigned resets = $urandom_range(1, 3);
      int unsigned fp_weight;
      int unsigned acc_weight;
      line_addr_t lines[$];
      fl_req sent[$];
      fl_req bar_sent[$];
      fl_req early[$];
      logic [31:0] value;

      start_test();
      note_sync_features();
      for (int i = 0; i < 6; i++) lines.push_back(line_at(23000 + 3 * i));
      fp_weight = fp_built() ? 20 : 3;
      acc_weight = fp_built() ? 25 : 2;
      for (int rid = 1; rid <= requesters + 2; rid++) void'(env.requester(rid));
      random_knobs();
      env.home_latency_min = 20;
      env.home_latency_max = $urandom_range(40, 150);
      env.core_rate_permille = $urandom_range(5, 30);
      env.notice_lines = lines;
      env.notice_flood_pct = $urandom_range(0, 2);
      $display("fl_tb: %0d requesters, %0d resets, home 20 to %0d cycles", requesters, resets,
               env.home_latency_max);

      for (int era = 0; era <= resets; era++) begin
        init_barriers(requesters + 1, bar_sent);
        for (int burst = 0; burst < 3; burst++) begin
          learn_generations(bar_sent);
          bar_sent = bar_sent.find(x) with (!x.done && !x.lost);
          for (int i = 0; i < 150; i++) begin
            int unsigned rid = 1 + $urandom_range(0, requesters - 1);
            line_addr_t line = lines[$urandom_range(0, lines.size() - 1)];
            fl_req r;
            random_request(rid, line, fp_weight, acc_weight, bar_sent, r);
            sent.push_back(submit(r));
          end
          cycles($urandom_range(100, 500));
        end
        if (era < resets) begin
          if (acc_built()) open_accumulate(requesters + 1, lines[3]);
          reset_in_traffic(lines, requesters + 2, early);
        end
      end

      wait_idle(400000);
      foreach (early[i])
        if (!early[i].done && !early[i].lost)
          env.error($sformatf("%s sent after reset got no answer", fl_ref_model::req_name(early[i])));
      check_flag_registers(requesters + 2);
      read_reg(REG_FTZ, value);
      if (value !== (fp_built() ? {28'd0, env.model.ftz} : 32'd0))
        env.error($sformatf("FTZ reads 0x%0h after the write in the first cycle after reset", value));
      report_kinds(sent);

      // Variant I sees too few FP refusals here to count on every opcode
      check_opcodes(sent, fp_built());

      env.snp_credit_pct = 100;
      cycles(4 * 1024);
      finish_test();
    endtask

    // Poisoned lines in accumulate mode

    localparam int unsigned POISON_LINES = 12;

    line_addr_t poison_lines[POISON_LINES];
    fp_fmt_e poison_fmt[POISON_LINES];
    round_mode_e poison_rm[POISON_LINES];

    // Values near the bottom of the range, so that FTZ changes widened operands and the
    // final rounding
    function logic [63:0] low_value(fp_fmt_e fmt);
      int unsigned m = man_bits(fmt);
      logic [63:0] fraction = {$urandom(), $urandom()} & ((64'd1 << m) - 64'd1);
      logic [63:0] v;
      unique case ($urandom_range(0, 9))
        0, 1, 2: v = fraction == '0 ? 64'd1 : fraction;
        3: v = fp_const(fmt, $urandom_range(0, 1) ? FK_MIN_SUB : FK_MAX_SUB);
        4: v = '0;
        5: v = fp_const(fmt, FK_MIN_NORM);
        6: v = (64'($urandom_range(1, 3)) << m) | fraction;
        default: return fp_random(fmt);
      endcase
      if ($urandom_range(0, 1)) v ^= fp_sign(fmt);
      return v & fp_keep(fmt);
    endfunction

    function line_data_t low_image(fp_fmt_e fmt);
      line_data_t image;
      int unsigned bytes = 1 << fp_size(fmt);
      for (int i = 0; i < LINE_BYTES; i += bytes)
        image = fl_ref_model::put_bytes(image, i, bytes, 128'(low_value(fmt)));
      return image;
    endfunction

    // Poison the home will grant the line with, as far as the test knows
    function line_poison_t poison_of(line_addr_t line);
      line_poison_t poison = '0;
      if (env.mem_poison.exists(line)) poison = env.mem_poison[line];
      if (env.force_poison.exists(line)) poison |= env.force_poison[line];
      return poison;
    endfunction

    static function byte_mask_t clean_bytes(line_poison_t poison);
      byte_mask_t mask = '1;
      for (int c = 0; c < LINE_POISON_W; c++) if (poison[c]) mask[c*8+:8] = '0;
      return mask;
    endfunction

    // Zero to three poisoned chunks, none in two lines out of five
    static function line_poison_t random_poison();
      line_poison_t poison = '0;
      if ($urandom_range(0, 4) < 2) return poison;
      repeat ($urandom_range(1, 3)) poison[$urandom_range(0, LINE_POISON_W - 1)] = 1'b1;
      return poison;
    endfunction

    // An accumulate add, in the line's own format and mode most of the time. A third of
    // the scalar adds to a poisoned line aim at a poisoned chunk, and half of the lane-wise
    // ones keep clear of them.
    function fl_req poison_acc(int unsigned rid, int unsigned index, bit ordered);
      line_addr_t line = poison_lines[index];
      line_poison_t poison = poison_of(line);
      fp_fmt_e fmt = poison_fmt[index];
      round_mode_e rm = poison_rm[index];
      int unsigned bytes;
      fl_req r;

      if ($urandom_range(0, 99) < 15) begin
        fmt = fp_fmt_e'($urandom_range(1, 3));
        rm = round_mode_e'($urandom_range(0, 4));
      end
      bytes = 1 << fp_size(fmt);

      if ($urandom_range(0, 3) == 0) begin
        byte_mask_t mask = random_element_mask(fp_size(fmt));
        if ($urandom_range(0, 1) && (mask & clean_bytes(poison)) != '0)
          mask &= clean_bytes(poison);
        r = make_acc_vec(rid, fmt, rm, line, mask, low_image(fmt));
      end else begin
        int unsigned element = $urandom_range(0, LINE_BYTES / bytes - 1);
        if (poison != '0 && $urandom_range(0, 2) == 0) begin
          int unsigned chunk;
          do chunk = $urandom_range(0, LINE_POISON_W - 1); while (!poison[chunk]);
          element = (chunk * 8 + $urandom_range(0, 7)) / bytes;
        end
        r = make_acc(rid, fmt, rm, line, element, low_value(fmt));
      end
      r.flit.ordered = ordered;
      r.flit.arg = $urandom();
      return r;
    endfunction

    // A swap that writes FP values, mostly in the line's accumulate format
    function fl_req fp_swap(int unsigned rid, int unsigned index, bit ordered);
      fp_fmt_e fmt = poison_fmt[index];
      size_e size = fp_size(fmt);
      int unsigned bytes = 1 << size;
      bit fetch = 1'($urandom_range(0, 1));
      int unsigned offset;
      if ($urandom_range(0, 9) < 3) begin
        fmt = fp_fmt_e'($urandom_range(0, 3));
        size = fp_size(fmt);
        bytes = 1 << size;
      end
      offset = $urandom_range(0, LINE_BYTES / bytes - 1) * bytes;
      if ($urandom_range(0, 1))
        return make_vec(rid, OP_SWAP, fetch, size, poison_lines[index], random_element_mask(size),
                        low_image(fmt), ordered);
      return make_scalar(rid, OP_SWAP, fetch, size, {poison_lines[index], 6'(offset)},
                         128'(low_value(fmt)), '0, ordered);
    endfunction

    // A scalar add in the line's own format and mode, on a clean element or on a poisoned
    // chunk. Returns null when the line has no such element.
    function fl_req aimed_acc(int unsigned rid, int unsigned index, bit clean);
      line_poison_t poison = poison_of(poison_lines[index]);
      fp_fmt_e fmt = poison_fmt[index];
      int unsigned bytes = 1 << fp_size(fmt);
      int unsigned elements[$];
      for (int e = 0; e < LINE_BYTES / bytes; e++)
        if (poison[e * bytes / 8] != clean) elements.push_back(e);
      if (elements.size() == 0) return null;
      return make_acc(rid, fmt, poison_rm[index], poison_lines[index],
                      elements[$urandom_range(0, elements.size() - 1)], low_value(fmt));
    endfunction

    function fl_req poison_request(int unsigned rid, int unsigned index, int unsigned acc_pct);
      bit ordered = $urandom_range(0, 4) == 0;
      line_addr_t line = poison_lines[index];
      int unsigned pick = $urandom_range(0, 99);
      fl_req r;
      if ($urandom_range(0, 99) < acc_pct) return poison_acc(rid, index, ordered);
      if (pick < 15) r = random_int_op(rid, line, ordered, 0, 100);
      else if (pick < 27) r = drain_request(rid, line, ordered);
      else if (pick < 52) r = fp_swap(rid, index, ordered);
      else if (pick < 80) r = random_int_op(rid, line, ordered, 25, 0);
      else r = random_fp_op(rid, line, ordered);
      return r;
    endfunction

    // Recalls every line, so that DRAIN_FLAGS has seen every drain. The home then changes
    // the poison of some lines, as if other agents had written them meanwhile.
    task poison_sweep();
      logic [31:0] value;
      recall_every_line();
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== env.model.reg_expected(REG_DRAIN_FLAGS))
        env.error($sformatf("DRAIN_FLAGS reads 0x%02h, model 0x%02h", value,
                            env.model.reg_expected(REG_DRAIN_FLAGS)));
      if ($urandom_range(0, 1)) write_reg(REG_DRAIN_FLAGS, 32'h1F);

      // New poison, and now and then a new format and mode for a line's adds
      foreach (poison_lines[i]) begin
        line_addr_t line = poison_lines[i];
        if ($urandom_range(0, 2) == 0) begin
          if (env.mem_poison.exists(line)) env.mem_poison[line] = random_poison();
          else env.force_poison[line] = random_poison();
        end
        if ($urandom_range(0, 3) == 0) begin
          poison_fmt[i] = fp_fmt_e'($urandom_range(1, 3));
          poison_rm[i] = round_mode_e'($urandom_range(0, 4));
        end
      end
      env.home_quiet = 1'b0;
    endtask

    // Walks the replayed histories the way the model does, and counts the cases this test
    // exists for. An add that opens a line right after refused adds of its format and mode
    // is where a refused add that opened the line by mistake would show.
    function void count_poison_cases(output int unsigned normal_refusals,
                                     output int unsigned open_refusals,
                                     output int unsigned mode_refusals,
                                     output int unsigned read_refusals,
                                     output int unsigned reopened, output int unsigned across_ftz,
                                     output int unsigned slot_drains);
      normal_refusals = 0;
      open_refusals = 0;
      mode_refusals = 0;
      read_refusals = 0;
      reopened = 0;
      across_ftz = 0;
      slot_drains = 0;
      env.model.replay_all();
      foreach (env.model.epochs[key]) begin
        fl_epoch e = env.model.epochs[key];
        bit open = 1'b0;
        fp_fmt_e fmt = FMT_FP32;
        round_mode_e rm = RM_RNE;
        fl_req refused = null;
        bit drained = 1'b0;
        int last = -1;
        foreach (e.ops[c]) if (c > last) last = c;

        for (int c = 0; c <= last; c++) begin
          fl_req r;
          req_flit_t f;
          bit acc_add;
          bit same;

          // A drain that the next op did not cause was a slot eviction
          if (!e.ops.exists(c)) begin
            if (open && e.ops.exists(c + 1)) begin
              f = e.ops[c+1].flit;
              if (f.opcode inside {OP_READ, OP_DRAIN} ||
                  (fl_ref_model::is_acc_add(f) && f.fmt == fmt && f.rm == rm))
                slot_drains++;
            end
            drained = open;
            open = 1'b0;
            refused = null;
            continue;
          end

          r = e.ops[c];
          f = r.flit;
          acc_add = fl_ref_model::is_acc_add(f);
          same = acc_add && open && f.fmt == fmt && f.rm == rm;

          // A refused add in another mode drains the line first, so the index before it
          // is missing
          if (acc_add && r.rsp.status == ST_ERR_POISON) begin
            if (drained && (f.fmt != fmt || f.rm != rm)) mode_refusals++;
            else if (!open) normal_refusals++;
            else if (same) open_refusals++;
            if (!same) begin
              open = 1'b0;
              if (refused == null || refused.flit.fmt != f.fmt || refused.flit.rm != f.rm)
                refused = r;
            end
          end else if (acc_add && r.rsp.status == ST_OK) begin
            if (!open && refused != null && refused.flit.fmt == f.fmt &&
                refused.flit.rm == f.rm) begin
              reopened++;
              if (r.ftz[f.fmt] != refused.ftz[f.fmt]) across_ftz++;
            end
            open = 1'b1;
            fmt = f.fmt;
            rm = f.rm;
            refused = null;
          end else if (f.opcode == OP_READ) begin
            if (open && r.rsp.status == ST_ERR_POISON) read_refusals++;
          end else begin
            open = 1'b0;
            refused = null;
          end
          drained = 1'b0;
        end
      end
    endfunction

    // Bursts over twelve lines, some granted with poisoned chunks, with accumulate adds,
    // READ, DRAIN, swaps of small FP values, integer and FP ops from several requesters.
    // FTZ changes only at idle points between bursts. Before each change some lines get a
    // refused add as their last op, and after it an add in the same format and mode, so a
    // refused add that opened its line would show under the old FTZ.
    task test_mix_acc_poison();
      int unsigned requesters = $urandom_range(3, 6);
      int unsigned phases = 30;
      int unsigned burst = 120;
      int unsigned rids[$];
      int unsigned tailed[$];
      int unsigned normal_refusals;
      int unsigned open_refusals;
      int unsigned mode_refusals;
      int unsigned read_refusals;
      int unsigned reopened;
      int unsigned across_ftz;
      int unsigned slot_drains;

      start_test();
      require_accumulate();
      note_sync_features();
      foreach (poison_lines[i]) begin
        poison_lines[i] = line_at(24000 + 3 * i);
        poison_fmt[i] = fp_fmt_e'($urandom_range(1, 3));
        poison_rm[i] = round_mode_e'($urandom_range(0, 4));
        env.force_poison[poison_lines[i]] = random_poison();
      end
      for (int rid = 1; rid <= requesters; rid++) begin
        void'(env.requester(rid));
        rids.push_back(rid);
      end
      random_knobs();
      env.home_latency_min = $urandom_range(20, 40);
      env.home_latency_max = $urandom_range(env.home_latency_min, 120);
      $display("fl_tb: %0d requesters, home %0d to %0d cycles", requesters,
               env.home_latency_min, env.home_latency_max);

      for (int phase = 0; phase < phases; phase++) begin
        int unsigned acc_pct = $urandom_range(40, 85);
        set_ftz(4'($urandom_range(0, 15)));
        env.core_rate_permille = $urandom_range(0, 15);
        env.recall_after_grant_pct = $urandom_range(0, 4);
        $display("fl_tb: phase %0d at %0d, FTZ 0x%0h, %0d%% accumulate adds", phase, env.now,
                 env.model.ftz, acc_pct);

        // First adds after the change
        foreach (tailed[i])
          if ($urandom_range(0, 4) != 0) begin
            fl_req r = aimed_acc(rids[$urandom_range(0, rids.size() - 1)], tailed[i], 1'b1);
            if (r != null) void'(submit(r));
          end

        // Requests go out in groups, and the home now and then recalls one of the lines
        for (int i = 0; i < int'(burst); i++) begin
          int unsigned rid = rids[$urandom_range(0, rids.size() - 1)];
          void'(submit(poison_request(rid, $urandom_range(0, POISON_LINES - 1), acc_pct)));
          if (i % 20 == 19) begin
            if ($urandom_range(0, 3) == 0)
              env.recall_request[poison_lines[$urandom_range(0, POISON_LINES - 1)]] = 1'b1;
            cycles($urandom_range(0, 80));
          end
        end
        wait_idle();

        // Refused adds last
        tailed.delete();
        foreach (poison_lines[i])
          if ($urandom_range(0, 1)) begin
            fl_req r = aimed_acc(rids[$urandom_range(0, rids.size() - 1)], i, 1'b0);
            if (r != null) begin
              void'(submit(r));
              tailed.push_back(i);
            end
          end
        wait_idle();

        // FTZ is written with no recall or release under way either
        env.core_rate_permille = 0;
        env.recall_after_grant_pct = 0;
        wait_home_quiet();
        check_sticky(rids);
        if ($urandom_range(0, 3) == 0)
          clear_sticky(rids[$urandom_range(0, rids.size() - 1)], 5'h1F);
        if (phase % 6 == 5 || phase == phases - 1) begin
          poison_sweep();
          check_sticky(rids);
        end
      end

      count_poison_cases(normal_refusals, open_refusals, mode_refusals, read_refusals, reopened,
                         across_ftz, slot_drains);
      $display("fl_tb: refused adds: %0d on lines in normal mode, %0d on open lines, %0d in another mode",
               normal_refusals, open_refusals, mode_refusals);
      $display("fl_tb: %0d lines opened right after refused adds, %0d of them under another FTZ",
               reopened, across_ftz);
      $display("fl_tb: %0d refused READs of open lines, %0d slot evictions seen", read_refusals,
               slot_drains);
      if (normal_refusals == 0 || across_ftz == 0 || open_refusals == 0 || mode_refusals == 0)
        env.error("cover: a kind of refused accumulate add never happened");
      if (slot_drains == 0) env.error("cover: no slot eviction seen");
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "mix_distinct_rate": test_mix_distinct_rate();
        "mix_random_all": test_mix_random_all();
        "mix_reset": test_mix_reset();
        "mix_acc_poison": test_mix_acc_poison();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
