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
        if (sent[i].done && !sent[i].lost && sent[i].flit.arg[7:0] < BARRIERS &&
            sent[i].rsp.status inside {ST_OK, ST_BAR_STALE})
          believed_generation[sent[i].flit.arg[7:0]] = info.generation;
      end
    endfunction

    // Statistics by kind of request

    static function string kind_of(fl_req r);
      string family = is_fp_op(r.flit.opcode) ? (r.flit.acc ? "acc" : "fp") : "int";
      if (r.flit.opcode inside {OP_READ, OP_DRAIN}) family = "read_drain";
      if (is_sync_op(r.flit.opcode)) family = "sync";
      return $sformatf("%s_%s_%s%s", family, r.flit.vec ? "vec" : "scalar",
                       r.flit.fetch ? "fetch" : "store", r.flit.ordered ? "_ordered" : "");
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

    // Distinct-line rate

    // Every request goes to a line never used before, against a home that grants in
    // exactly 100 cycles. Sixteen requesters with 32 requests in flight each can keep
    // far more than 64 trackers busy.
    task test_mix_distinct_rate();
      localparam int unsigned REQUESTERS = 16;
      int unsigned total = 8000;
      int unsigned fp_pct;
      fl_req sent[$];
      longint start;
      longint span;
      longint busy_cycles = 0;
      int unsigned headers = 0;
      int unsigned operand_beats = 0;
      int unsigned fetch_beats = 0;
      int unsigned previous;
      real rate;
      start_test();
      fp_pct = fp_built() ? 40 : 0;
      void'($value$plusargs("requests=%d", total));
      env.home_fixed_latency = 1'b1;
      set_ftz(4'($urandom_range(0, 15)));
      for (int rid = 1; rid <= REQUESTERS; rid++) env.requester(rid).window = 32;

      start = env.now;
      previous = env.cnt_rsp;
      for (int i = 0; i < total; i++) begin
        int unsigned rid = 1 + $urandom_range(0, REQUESTERS - 1);
        bit ordered = $urandom_range(0, 3) == 0;
        sent.push_back(submit(random_atomic(rid, line_at(20000 + i), ordered, fp_pct, 25, 0)));
      end
      wait_idle();
      span = env.last_rsp_time - start;
      rate = real'(env.cnt_rsp - previous) / real'(span);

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
      $display("fl_tb: %0d requests in %0d cycles, %0d retries, %0d credit grants, %0d acquires, %0d evictions",
               total, span, env.cnt_retry, total_grants(), env.cnt_acquire, env.cnt_evict);
      $display("fl_tb: per cycle %0.3f REQ headers, %0.3f DAT in beats, %0.3f DAT out beats, %0.1f requests accepted and open",
               real'(headers) / real'(span), real'(operand_beats) / real'(span),
               real'(fetch_beats) / real'(span), real'(busy_cycles) / real'(span));
      target("mix_distinct_lines_rate", rate, 0.55, 1'b0);
      finish_random(REQUESTERS);
    endtask

    // Stress mix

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
      logic [31:0] value;
      int unsigned rids[$];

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

      for (int b = 0; b < BARRIERS; b++) begin
        fl_req r = barrier_init(requesters + 1, b, 1'b0);
        believed_generation[b] = '0;
        bar_sent.push_back(submit(r));
      end

      for (int round = 0; round < rounds; round++) begin
        learn_generations(bar_sent);
        bar_sent = bar_sent.find(x) with (!x.done && !x.lost);
        for (int i = 0; i < 120; i++) begin
          int unsigned rid = 1 + $urandom_range(0, requesters - 1);
          line_addr_t line = lines[$urandom_range(0, lines.size() - 1)];
          bit ordered = $urandom_range(0, 3) == 0;
          int unsigned pick = $urandom_range(0, 99);
          fl_req r;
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
          sent.push_back(submit(r));
        end
        cycles($urandom_range(50, 400));
      end

      // Quiet home, so no drain is half way to a release when the registers are read
      wait_idle(400000);
      env.core_rate_permille = 0;
      env.recall_after_grant_pct = 0;
      env.notice_flood_pct = 0;
      wait_home_quiet();
      cycles(20);
      report_kinds(sent);
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== env.model.reg_expected(REG_DRAIN_FLAGS))
        env.error($sformatf("DRAIN_FLAGS reads 0x%02h, model 0x%02h", value,
                            env.model.reg_expected(REG_DRAIN_FLAGS)));
      for (int rid = 1; rid <= requesters + 1; rid++) rids.push_back(rid);
      check_sticky(rids);

      // Barrier timeouts close within three periods of 1,024 cycles
      env.snp_credit_pct = 100;
      cycles(4 * 1024);
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "mix_distinct_rate": test_mix_distinct_rate();
        "mix_random_all": test_mix_random_all();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
