// Top-level tests, chosen by name
package fl_top_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;

  import "DPI-C" function int fl_reg_offset(input string name);
  import "DPI-C" function int unsigned fl_reg_id_value();
  import "DPI-C" function int unsigned fl_reg_version_value();
  import "DPI-C" function int unsigned fl_reg_ctrl_reset();

  // Status counters in register order
  localparam int unsigned NUM_COUNTERS = 10;
  localparam logic [11:0] COUNTER_ADDRS[NUM_COUNTERS] = '{
    REG_CNT_COMMIT,
    REG_CNT_RETRY,
    REG_CNT_ACQUIRE,
    REG_CNT_RECALL,
    REG_CNT_EVICT,
    REG_CNT_NOTICE,
    REG_CNT_DRAIN,
    REG_CNT_BAR_WAKE,
    REG_CNT_MON_WAKE,
    REG_CNT_BROADCAST
  };
  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
    "CNT_COMMIT",
    "CNT_RETRY",
    "CNT_ACQUIRE",
    "CNT_RECALL",
    "CNT_EVICT",
    "CNT_NOTICE",
    "CNT_DRAIN",
    "CNT_BAR_WAKE",
    "CNT_MON_WAKE",
    "CNT_BROADCAST"
  };
  localparam int unsigned FIRST_WAKE_COUNTER = 7;

  class fl_top_tests;
    virtual fl_tb_if vif;
    fl_apb_master apb;
    bit has_fp = 0;
    string test_name;
    longint max_cycles = 0;
    logic [31:0] features;

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      this.vif = vif;
      this.has_fp = has_fp;
      this.test_name = test_name;
      this.max_cycles = max_cycles;
      apb = new(vif);
    endfunction

    // Common steps

    function line_addr_t line_at(int unsigned n);
      return line_addr_t'(42'h000_0040_0000 + 42'(n) * 42'd7);
    endfunction

    function fl_req submit(fl_req r);
      return env.submit(r);
    endfunction

    task cycles(int unsigned n);
      repeat (n) @(posedge vif.clk);
    endtask

    task start_test();
      repeat (3) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      cycles(30);
      read_features();
    endtask

    task read_features();
      logic [31:0] value;
      bit err;
      apb.read(REG_FEATURES, value, err);
      if (err) env.error("PSLVERR on FEATURES");
      features = value;
      $display("fl_tb: FEATURES 0x%08h", value);
      if (!has_fp && value[1:0] != 2'b00) env.error("variant I reports FP or accumulate mode");
      if (has_fp && !value[0]) env.error("variant F reports no FP datapath");
      env.model.fp_present = value[0];
      env.model.acc_present = value[1];
      env.model.bar_present = value[2];
      env.model.mon_present = value[3];
    endtask

    task reset_unit(int unsigned low_cycles = 4);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      env.note_reset();
      repeat (low_cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    task report_open();
      int shown = 0;
      foreach (env.outstanding[k]) begin
        if (shown++ >= 6) break;
        $display("  open: %s sent at %0d", fl_ref_model::req_name(env.outstanding[k]),
                 env.outstanding[k].t_sent);
      end
      foreach (env.requesters[i])
        if (env.requesters[i].pending.size() + env.requesters[i].retried.size() > 0)
          $display("  rid %0d: %0d pending, %0d retried, %0d grants held", i,
                   env.requesters[i].pending.size(), env.requesters[i].retried.size(),
                   env.requesters[i].grants);
    endtask

    task wait_done(fl_req r, longint limit = 20000);
      longint start = env.now;
      while (!r.done && !r.lost && env.now - start < limit) @(posedge vif.clk);
      if (!r.done && !r.lost)
        env.error($sformatf("no response for %s within %0d cycles", fl_ref_model::req_name(r), limit));
    endtask

    // The limits are set for output credits returned at 10% of cycles or more. We stretch
    // them when the fabric returns RSP or DAT out credits more slowly, because every response
    // then waits for its credit and a slow run is not a hung one.
    task wait_idle(longint limit = 200000);
      longint start = env.now;
      int unsigned slowest = env.rsp_credit_pct < env.dato_credit_pct ? env.rsp_credit_pct :
                             env.dato_credit_pct;
      if (slowest < 10) limit = limit * 10 / (slowest > 0 ? slowest : 1);
      while (env.busy() != 0 && env.now - start < limit) @(posedge vif.clk);
      if (env.busy() != 0) begin
        env.error($sformatf("%0d requests still open after %0d cycles", env.busy(), limit));
        report_open();
      end
    endtask

    task expect_status(fl_req r, status_e status);
      if (!r.done) return;
      if (r.rsp.status != status)
        env.error($sformatf("%s: status %s, expected %s", fl_ref_model::req_name(r),
                            r.rsp.status.name(), status.name()));
    endtask

    task write_reg(logic [11:0] addr, logic [31:0] value);
      bit err;
      apb.write(addr, value, err);
      if (err) env.error($sformatf("PSLVERR writing 0x%03h", addr));
      else env.model.note_reg_write(addr, value);
    endtask

    task read_reg(logic [11:0] addr, output logic [31:0] value);
      bit err;
      apb.read(addr, value, err);
      if (err) env.error($sformatf("PSLVERR reading 0x%03h", addr));
    endtask

    // Ops of a set leave gap + 1 cycles apart, then the unit goes idle
    task submit_spaced(fl_req set[$], int unsigned gap);
      foreach (set[i]) begin
        void'(submit(set[i]));
        if (i + 1 < set.size()) cycles(gap + 1);
      end
      wait_idle();
    endtask

    // The counter is named by its place in COUNTER_ADDRS. Verilator 5.052 frees a string
    // array element passed into a task that waits, so no name is passed.
    task expect_counter(int unsigned index, int unsigned expected);
      logic [31:0] value;
      read_reg(COUNTER_ADDRS[index], value);
      $display("fl_tb: %s = %0d, testbench counted %0d", COUNTER_NAMES[index], value, expected);
      if (value != expected)
        env.error($sformatf("%s reads %0d, testbench counted %0d", COUNTER_NAMES[index], value,
                            expected));
    endtask

    function void target(string name, real value, real limit, bit at_most);
      bit pass = at_most ? value <= limit : value >= limit;
      $display("TARGET %s %0.3f %0.3f %s", name, value, limit, pass ? "PASS" : "FAIL");
      if (!pass) env.error($sformatf("target %s missed: %0.3f against %0.3f", name, value, limit));
    endfunction

    // Recalls every owned line and waits for the home to go quiet
    task recall_all_lines(string what, bit stop_cores = 1'b0);
      longint start;
      wait_idle();
      env.home_quiet = 1'b1;
      env.recall_after_grant_pct = 0;
      if (stop_cores) env.core_rate_permille = 0;
      env.hold_line.delete();
      cycles(20);
      env.recall_all_request = 1'b1;
      cycles(4);
      start = env.now;
      while ((env.home_owned != 0 || env.home_busy != 0) && env.now - start < 20000) cycles(1);
      if (env.home_owned != 0 || env.home_busy != 0)
        env.error($sformatf("%s stuck: %0d lines owned, %0d home transactions open", what,
                            env.home_owned, env.home_busy));
    endtask

    // Drains the unit, recalls every line and replays the whole history
    task finish_test();
      recall_all_lines("final recall sweep");
      if (env.home_owned == 0 && env.home_busy == 0) env.model.flushed = 1'b1;
      cycles(20);
      if (env.req_credits != REQ_CREDITS || env.dat_credits != DAT_CREDITS)
        env.error($sformatf("link credits not all returned at rest: REQ %0d DAT %0d",
                            env.req_credits, env.dat_credits));
      foreach (env.requesters[i])
        if (env.requesters[i].grant_count != env.requesters[i].retry_count)
          env.error($sformatf("rid %0d got %0d credit grants for %0d RETRY flits", i,
                              env.requesters[i].grant_count, env.requesters[i].retry_count));
      env.model.check_all();
      env.model.sync.check_all();
      env.check_b_holds();
      $display("fl_tb: %0d responses, %0d commits replayed, %0d retries, %0d acquires, %0d grants, %0d grant errors, %0d recalls, %0d evictions, %0d notices, worst recall %0d cycles, %0d cycles",
               env.model.responses, env.model.replayed, env.cnt_retry, env.cnt_acquire, env.cnt_grant,
               env.cnt_grant_error, env.cnt_recall, env.cnt_evict, env.cnt_notice, env.recall_worst,
               env.now);
      if (env.total_errors() == 0) begin
        $display("TEST %s PASS", test_name);
        $finish;
      end else begin
        $display("TEST %s FAIL %s (%0d errors)", test_name, env.first_failure(), env.total_errors());
        $fatal(1, "test failed");
      end
    endtask

    // Directed integer tests

    function void check_alu_vectors();
      bit fail;
      logic [127:0] v;
      v = fl_ref_model::int_apply(OP_ADD, 1, 128'hFF, 128'h01, '0, fail);
      if (v != 128'h00) env.error("model: 1-byte add does not wrap");
      v = fl_ref_model::int_apply(OP_SMIN, 1, 128'h80, 128'h7F, '0, fail);
      if (v != 128'h80) env.error("model: 1-byte signed min");
      v = fl_ref_model::int_apply(OP_UMIN, 1, 128'h80, 128'h7F, '0, fail);
      if (v != 128'h7F) env.error("model: 1-byte unsigned min");
      v = fl_ref_model::int_apply(OP_SMAX, 2, 128'hFFFF, 128'h0001, '0, fail);
      if (v != 128'h0001) env.error("model: 2-byte signed max");
      v = fl_ref_model::int_apply(OP_UMAX, 2, 128'hFFFF, 128'h0001, '0, fail);
      if (v != 128'hFFFF) env.error("model: 2-byte unsigned max");
      v = fl_ref_model::int_apply(OP_CLR, 4, 128'hF0F0_F0F0, 128'h00FF_00FF, '0, fail);
      if (v != 128'hF000_F000) env.error("model: clear");
      v = fl_ref_model::int_apply(OP_ADD, 16, '1, 128'h1, '0, fail);
      if (v != '0) env.error("model: 16-byte add");
      v = fl_ref_model::int_apply(OP_SMIN, 16, 128'h1 << 127, 128'h0, '0, fail);
      if (v != 128'h1 << 127) env.error("model: 16-byte signed min");
      v = fl_ref_model::int_apply(OP_CAS, 8, 128'h1234, 128'h1234, 128'h5678, fail);
      if (v != 128'h5678 || fail) env.error("model: CAS success");
      v = fl_ref_model::int_apply(OP_CAS, 8, 128'h1234, 128'h1235, 128'h5678, fail);
      if (v != 128'h1234 || !fail) env.error("model: CAS failure");
    endfunction

    task test_int_scalar();
      start_test();
      check_alu_vectors();
      foreach (INT_OPS[o])
        for (int s = 0; s <= 4; s++)
          for (int f = 0; f <= 1; f++)
            for (int rep = 0; rep < 3; rep++) begin
              int unsigned bytes = 1 << s;
              logic [47:0] addr = {line_at(rep), 6'(($urandom_range(0, 63) / bytes) * bytes)};
              void'(submit(make_scalar(1 + rep % 2, INT_OPS[o], 1'(f), size_e'(s), addr,
                                       random_value(bytes), random_value(bytes))));
            end
      finish_test();
    endtask

    task test_int_vec();
      start_test();
      for (int o = 0; o < 9; o++)
        for (int s = 0; s <= 4; s++)
          for (int f = 0; f <= 1; f++)
            for (int rep = 0; rep < 2; rep++) begin
              int unsigned bytes = 1 << s;
              line_data_t operand;
              for (int i = 0; i < LINE_BYTES; i += bytes)
                operand = fl_ref_model::put_bytes(operand, i, bytes, random_value(bytes));
              void'(submit(make_vec(1 + rep, INT_OPS[o], 1'(f), size_e'(s), line_at(10 + rep),
                                    random_element_mask(size_e'(s)), operand)));
            end
      finish_test();
    endtask

    task test_cas_sizes();
      fl_req sets[$];
      start_test();
      for (int s = 0; s <= 4; s++)
        for (int f = 0; f <= 1; f++) begin
          int unsigned bytes = 1 << s;
          logic [47:0] addr = {line_at(20), 6'(($urandom_range(0, 63) / bytes) * bytes)};
          logic [127:0] first = random_value(bytes);
          logic [127:0] second = first ^ 128'h1;
          sets.push_back(submit(make_scalar(1, OP_SWAP, 1'b0, size_e'(s), addr, first)));
          sets.push_back(submit(make_scalar(1, OP_CAS, 1'(f), size_e'(s), addr, first, second)));
          sets.push_back(submit(make_scalar(1, OP_CAS, 1'(f), size_e'(s), addr, first, first)));
          sets.push_back(submit(make_scalar(1, OP_CAS, 1'(f), size_e'(s), addr, second, first)));
        end
      wait_idle();
      for (int i = 0; i < sets.size(); i += 4) begin
        expect_status(sets[i], ST_OK);
        expect_status(sets[i+1], ST_OK);
        expect_status(sets[i+2], ST_CAS_FAIL);
        expect_status(sets[i+3], ST_OK);
      end
      finish_test();
    endtask

    task test_read_sizes();
      line_data_t image;
      start_test();
      for (int i = 0; i < LINE_W / 32; i++) image[i*32+:32] = $urandom();
      void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line_at(30), '1, image)));
      for (int s = 0; s <= 6; s++) begin
        int unsigned bytes = 1 << s;
        for (int offset = 0; offset < LINE_BYTES; offset += bytes)
          if (s >= 4 || offset % 8 == bytes % 8 || $urandom_range(0, 3) == 0)
            void'(submit(make_req(1 + s % 2, OP_READ, 1'b1, size_e'(s), {line_at(30), 6'(offset)})));
      end
      finish_test();
    endtask

    // Malformed requests of every kind
    task test_err_cases();
      fl_req bad[$];
      fl_req r;
      logic [47:0] base = {line_at(40), 6'd0};
      start_test();
      for (int s = 1; s <= 4; s++)
        bad.push_back(make_scalar(1, OP_ADD, 1'b1, size_e'(s), base + (48'd1 << (s - 1)), 128'h1));
      bad.push_back(make_scalar(1, OP_CAS, 1'b1, SZ_16, base + 48'd8, 128'h1, 128'h2));
      bad.push_back(make_scalar(1, OP_ADD, 1'b1, SZ_32, base, 128'h1));
      bad.push_back(make_scalar(1, OP_XOR, 1'b0, SZ_64, base, 128'h1));
      bad.push_back(make_scalar(1, OP_SET, 1'b0, size_e'(3'd7), base, 128'h1));
      bad.push_back(make_vec(1, OP_ADD, 1'b1, SZ_32, line_at(40), '1, '0));
      r = make_vec(1, OP_ADD, 1'b1, SZ_4, line_at(40), '1, '0);
      r.flit.addr[5:0] = 6'd4;
      bad.push_back(r);
      bad.push_back(make_vec(1, OP_ADD, 1'b1, SZ_4, line_at(40), '0, '0));
      bad.push_back(make_vec(1, OP_ADD, 1'b1, SZ_4, line_at(40), 64'h7, '0));
      bad.push_back(make_vec(1, OP_UMAX, 1'b0, SZ_16, line_at(40), 64'h00FF, '0));
      bad.push_back(make_vec(1, OP_CAS, 1'b1, SZ_8, line_at(40), '1, '0));
      bad.push_back(make_req(1, OP_READ, 1'b1, size_e'(3'd7), base));
      r = make_req(1, OP_READ, 1'b1, SZ_8, base);
      r.flit.vec = 1'b1;
      r.flit.mask = '1;
      bad.push_back(r);
      bad.push_back(make_req(1, OP_READ, 1'b1, SZ_8, base + 48'd4));
      bad.push_back(make_req(1, OP_READ, 1'b1, SZ_64, base + 48'd32));
      for (int code = 0; code < 32; code++)
        if (!fl_ref_model::opcode_known(5'(code)))
          bad.push_back(make_scalar(2, opcode_e'(5'(code)), 1'b1, SZ_4, base, 128'h1));
      r = make_scalar(2, OP_ADD, 1'b1, SZ_4, base, 128'h1);
      r.flit.credit = 1'b1;
      r.credit_forged = 1'b1;
      bad.push_back(r);
      r = make_scalar(2, OP_ADD, 1'b1, SZ_4, base + 48'd2, 128'h1);
      r.poison[0] = 4'h1;
      bad.push_back(r);
      r = make_scalar(2, OP_ADD, 1'b0, SZ_4, base, 128'h1);
      r.flit.acc = 1'b1;
      bad.push_back(r);
      r = make_req(2, OP_READ, 1'b1, SZ_8, base);
      r.flit.acc = 1'b1;
      bad.push_back(r);
      foreach (bad[i]) void'(submit(bad[i]));
      wait_idle();
      foreach (bad[i]) expect_status(bad[i], ST_ERR_UNSUPPORTED);

      // The unit still works afterwards
      void'(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, base, 128'h5)));
      finish_test();
    endtask

    // FP, accumulate, barrier and monitor requests in a build that may lack them. Each is
    // refused exactly when FEATURES says its feature is missing.
    task test_fp_unsupported();
      fl_req sent[$];
      fl_req r;
      size_e fmt_size[4] = '{SZ_8, SZ_4, SZ_2, SZ_2};
      opcode_e fp_ops[5] = '{OP_FADD, OP_FMIN, OP_FMAX, OP_FMINNUM, OP_FMAXNUM};
      logic [47:0] base = {line_at(45), 6'd0};
      start_test();
      foreach (fp_ops[o])
        for (int fmt = 0; fmt < 4; fmt++)
          for (int v = 0; v <= 1; v++) begin
            if (v) r = make_vec(1, fp_ops[o], 1'b1, fmt_size[fmt], line_at(45), '1, '0);
            else r = make_scalar(1, fp_ops[o], 1'b1, fmt_size[fmt], base, 128'h3C00);
            r.flit.fmt = fp_fmt_e'(fmt);
            r.flit.rm = round_mode_e'($urandom_range(0, 4));
            sent.push_back(r);
          end
      r = make_scalar(1, OP_FADD, 1'b0, SZ_4, base, 128'h3F80_0000);
      r.flit.fmt = FMT_FP32;
      r.flit.acc = 1'b1;
      sent.push_back(r);
      sent.push_back(make_req(1, OP_DRAIN, 1'b1, SZ_64, base));
      if (!env.model.bar_present) begin
        sent.push_back(make_req(1, OP_BAR_INIT, 1'b0, SZ_1, base));
        sent.push_back(make_req(1, OP_BAR_ARRIVE, 1'b0, SZ_1, base));
      end
      if (!env.model.mon_present) begin
        sent.push_back(make_req(1, OP_MON_ARM, 1'b0, SZ_1, base));
        sent.push_back(make_req(1, OP_MON_DISARM, 1'b0, SZ_1, base));
      end
      foreach (sent[i]) void'(submit(sent[i]));
      wait_idle();
      foreach (sent[i]) begin
        bit missing;
        if (is_fp_op(sent[i].flit.opcode)) missing = !features[0] || sent[i].flit.acc && !features[1];
        else if (sent[i].flit.opcode == OP_DRAIN) missing = !features[1];
        else missing = 1'b1;
        expect_status(sent[i], missing ? ST_ERR_UNSUPPORTED : ST_OK);
      end
      finish_test();
    endtask

    task test_poison_operand();
      fl_req bad[$];
      fl_req r;
      line_addr_t line = line_at(50);
      start_test();
      void'(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h11)));
      r = make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd8}, 128'h1);
      r.poison[0] = 4'b0001;
      bad.push_back(r);
      r = make_vec(1, OP_XOR, 1'b1, SZ_8, line, '1, '1);
      r.poison[1] = 4'b1000;
      bad.push_back(r);
      r = make_scalar(2, OP_CAS, 1'b1, SZ_8, {line, 6'd0}, 128'h11, 128'h22);
      r.poison[0] = 4'b0100;
      bad.push_back(r);
      r = make_scalar(2, OP_SWAP, 1'b0, SZ_1, {line, 6'd63}, 128'h5A);
      r.poison[0] = 4'b1111;
      bad.push_back(r);
      foreach (bad[i]) void'(submit(bad[i]));
      void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
      wait_idle();
      foreach (bad[i]) expect_status(bad[i], ST_ERR_POISON);
      finish_test();
    endtask

    task test_poison_grant();
      fl_req hit[$];
      fl_req miss[$];
      fl_req again;
      line_addr_t line = line_at(55);
      line_addr_t full = line_at(56);
      bit poisoned_after;
      start_test();
      env.force_poison[line] = 8'b0000_0100;
      env.force_poison[full] = 8'hFF;
      hit.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd16}, 128'h1)));
      miss.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_4, {line, 6'd0}, 128'h7)));
      hit.push_back(submit(make_vec(1, OP_SET, 1'b0, SZ_8, line, 64'h0000_0000_00FF_0000, '1)));
      miss.push_back(submit(make_vec(1, OP_SET, 1'b1, SZ_8, line, 64'h0000_0000_0000_FF00, '1)));
      hit.push_back(submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
      hit.push_back(submit(make_req(1, OP_READ, 1'b1, SZ_8, {line, 6'd16})));
      hit.push_back(submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0})));
      miss.push_back(submit(make_req(1, OP_READ, 1'b1, SZ_8, {line, 6'd24})));
      hit.push_back(submit(make_scalar(2, OP_SWAP, 1'b0, SZ_1, {line, 6'd23}, 128'h1)));
      hit.push_back(submit(make_scalar(2, OP_ADD, 1'b0, SZ_16, {full, 6'd48}, 128'h1)));
      wait_idle();
      foreach (hit[i]) expect_status(hit[i], ST_ERR_POISON);
      foreach (miss[i]) expect_status(miss[i], ST_OK);

      // Write the line back and take it again: the chunk must still be poisoned
      env.recall_request[line] = 1'b1;
      cycles(300);
      again = submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd16}, 128'h1));
      wait_done(again);
      expect_status(again, ST_ERR_POISON);
      poisoned_after = env.mem_poison[line][2];
      if (!poisoned_after) env.error("home memory lost the poison of chunk 2 after writeback");
      finish_test();
    endtask

    task test_grant_error();
      fl_req waiting[$];
      fl_req later[$];
      line_addr_t line = line_at(60);
      start_test();
      env.latency_of_line[line] = 120;
      env.force_error[line] = 1;
      for (int i = 0; i < 6; i++)
        waiting.push_back(submit(make_scalar(1 + i % 2, OP_ADD, i % 3 == 0, SZ_4, {line, 6'(4 * i)},
                                             128'(i + 1), '0, i % 2 == 1)));
      wait_idle();
      foreach (waiting[i]) expect_status(waiting[i], ST_ERR_HOME);
      env.latency_of_line.delete(line);
      for (int i = 0; i < 3; i++)
        later.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_4, {line, 6'(4 * i)}, 128'h9)));
      wait_idle();
      foreach (later[i]) expect_status(later[i], ST_OK);
      if (env.cnt_grant_error != 1) env.error($sformatf("%0d grant errors sent, expected 1",
                                                        env.cnt_grant_error));
      finish_test();
    endtask

    // Fills every tracker with ops on held lines
    task pin_trackers(int unsigned rid, bit one_line, output fl_req pinned[$],
                      input int unsigned base = 100);
      for (int i = 0; i < NUM_TRK; i++) begin
        line_addr_t line = one_line ? line_at(base) : line_at(base + i);
        env.hold_line[line] = 1'b1;
        pinned.push_back(submit(make_scalar(rid, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
      end
      while (env.requesters[rid].pending.size() > 0) @(posedge vif.clk);
      cycles(40);
    endtask

    task release_holds();
      env.hold_line.delete();
    endtask

    task test_hold_expire();
      fl_req pinned[$];
      fl_req late[$];
      logic [31:0] ctrl;
      int unsigned windows[2] = '{HOLD_RESET, 16};
      start_test();
      read_reg(REG_CTRL, ctrl);
      if (ctrl[15:0] != HOLD_RESET) env.error($sformatf("CTRL hold window %0d after reset", ctrl[15:0]));
      foreach (windows[w]) begin
        if (w > 0) write_reg(REG_CTRL, windows[w]);
        pinned.delete();
        late.delete();
        pin_trackers(1, 1'b0, pinned, 100 + 64 * w);
        for (int i = 0; i < 4; i++)
          late.push_back(submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(300 + 10 * w + i), 6'd0},
                                            128'h2)));
        while (late[0].retries == 0 && !late[0].done && env.now < max_cycles) @(posedge vif.clk);
        if (late[0].done) begin
          env.error("request answered while every tracker was pinned");
        end else begin
          longint waited = late[0].t_retry - late[0].t_sent;
          $display("fl_tb: hold window %0d, RETRY after %0d cycles", windows[w], waited);
          if (waited < windows[w] || waited > windows[w] + 24)
            env.error($sformatf("RETRY after %0d cycles with a hold window of %0d", waited,
                                windows[w]));
        end
        release_holds();
        wait_idle();
        foreach (late[i]) expect_status(late[i], ST_OK);
      end
      finish_test();
    endtask

    task test_pinned_hot_line();
      fl_req pinned[$];
      fl_req other[$];
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b1, pinned);
      for (int i = 0; i < 6; i++)
        other.push_back(submit(make_scalar(2, OP_XOR, 1'b1, SZ_4, {line_at(200 + i), 6'd0},
                                           128'h3, '0, i % 2 == 0)));
      cycles(400);
      if (env.requester(2).retry_count == 0) env.error("second requester was never retried");
      foreach (other[i]) if (other[i].done) env.error("request answered while the hot line pinned every tracker");
      release_holds();
      wait_idle();
      foreach (other[i]) expect_status(other[i], ST_OK);
      if (env.requester(1).grant_count != 0) env.error("credit granted to the pinning requester");
      if (env.requester(2).grant_count != env.requester(2).retry_count)
        env.error($sformatf("rid 2: %0d retries but %0d grants", env.requester(2).retry_count,
                            env.requester(2).grant_count));
      finish_test();
    endtask

    // Lane-wise requests retried while every tracker is pinned, then resent with credits
    task test_retry_vec_operands();
      fl_req pinned[$];
      line_addr_t line = line_at(140);
      line_data_t image = 512'h38fd88b029fc383700000000fffffffe46e0657e000000030000000372aa5b227b492f4800000000771deb09cfc2eab398280001_20068412_dffeeff9_402a5d1b;
      line_data_t operand = 512'h9f7a575dffffffff00000000fffffffe46e0657e0000000000000003000000018000000000000000ffffffffffffffffffffffff8000000080000000bf5093bc;
      start_test();
      write_reg(REG_CTRL, 8);
      void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, '1, image)));
      wait_idle();
      pin_trackers(1, 1'b0, pinned, 1200);
      void'(submit(make_vec(3, OP_XOR, 1'b0, SZ_4, line, 64'hF00F_0000_000F_F0F0, '0)));
      void'(submit(make_vec(3, OP_SMAX, 1'b1, SZ_4, line, 64'h00FF_F0FF_FF00_FFF0, operand)));
      for (int i = 0; i < 8; i++) begin
        size_e size = size_e'($urandom_range(0, 4));
        line_data_t value;
        for (int b = 0; b < LINE_W / 32; b++) value[b*32+:32] = $urandom();
        void'(submit(make_vec(3, INT_OPS[$urandom_range(0, 8)], 1'($urandom_range(0, 1)), size, line,
                              random_element_mask(size), value, i % 2 == 0)));
      end
      void'(submit(make_req(2, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
      cycles(200);
      if (env.requester(3).retry_count == 0) env.error("lane-wise requests were not retried");
      release_holds();
      wait_idle();
      finish_test();
    endtask

    // Recalls of lines the unit never held, alone and next to traffic on other lines
    task test_recall_not_held();
      start_test();
      for (int i = 0; i < 4; i++) begin
        env.stray_recall[line_at(1800 + i)] = 1'b1;
        cycles(3);
      end
      cycles(100);
      if (env.cnt_recall != 4) env.error($sformatf("%0d of 4 stray recalls taken", env.cnt_recall));
      random_traffic(300, 2, 8, 1810, 20, 0);
      for (int i = 0; i < 20; i++) begin
        cycles($urandom_range(5, 30));
        env.stray_recall[line_at(1830 + i)] = 1'b1;
      end
      wait_idle();
      finish_test();
    endtask

    task test_recall_mid_chain();
      line_addr_t line = line_at(70);
      int unsigned epochs;
      start_test();
      for (int i = 0; i < 300; i++)
        void'(submit(make_scalar(1 + i % 2, OP_ADD, 1'($urandom_range(0, 1)), SZ_8,
                                 {line, 6'(8 * (i % 8))}, 128'(i), '0, i % 4 == 0)));
      for (int k = 0; k < 40 && env.busy() != 0; k++) begin
        cycles(20 + $urandom_range(0, 20));
        env.recall_request[line] = 1'b1;
      end
      wait_idle();
      foreach (env.model.epochs[k])
        if (env.model.epochs[k].line == line && env.model.epochs[k].ops.size() > 0) epochs++;
      $display("fl_tb: %0d epochs of the hot line", epochs);
      if (epochs < 3) env.error($sformatf("only %0d epochs: recalls did not land mid-chain", epochs));
      finish_test();
    endtask

    // Random traffic

    task make_bad(int unsigned rid, line_addr_t line, output fl_req r);
      unique case ($urandom_range(0, 4))
        0: r = make_scalar(rid, OP_ADD, 1'b1, SZ_8, {line, 6'd4}, 128'h1);
        1: r = make_vec(rid, OP_ADD, 1'b1, SZ_4, line, 64'h3, '0);
        2: r = make_scalar(rid, opcode_e'(5'd12), 1'b1, SZ_4, {line, 6'd0}, 128'h1);
        3: begin
          r = make_scalar(rid, OP_XOR, 1'b1, SZ_4, {line, 6'd8}, 128'h1);
          r.poison[0] = 4'b0001;
        end
        default: begin
          r = make_scalar(rid, OP_FMAX, 1'b1, SZ_4, {line, 6'd0}, 128'h1);
          r.flit.fmt = FMT_FP32;
          if (env.model.fp_present) r = make_scalar(rid, OP_ADD, 1'b1, SZ_4, {line, 6'd1}, 128'h1);
        end
      endcase
    endtask

    task random_traffic(int unsigned count, int unsigned requesters, int unsigned lines,
                                  int unsigned line_base, int unsigned ordered_pct,
                                  int unsigned bad_pct, int unsigned vec_pct = 15,
                                  int unsigned read_pct = 10);
      for (int i = 0; i < count; i++) begin
        int unsigned rid = 1 + $urandom_range(0, requesters - 1);
        line_addr_t line = line_at(line_base + $urandom_range(0, lines - 1));
        fl_req r;
        if ($urandom_range(0, 99) < bad_pct) make_bad(rid, line, r);
        else r = random_int_op(rid, line, $urandom_range(0, 99) < ordered_pct, vec_pct, read_pct);
        void'(submit(r));
      end
    endtask

    task test_evict_pressure();
      start_test();
      random_traffic(1500, 4, 120, 400, 20, 0);
      wait_idle();
      if (env.cnt_evict == 0) env.error("no eviction with 120 lines in use");
      finish_test();
    endtask

    // Same-line pairs and triples at every issue gap
    task test_dr01_same_line_gaps();
      line_addr_t line = line_at(80);
      line_data_t ones = '1;
      start_test();
      void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, '1, ones)));
      wait_idle();
      for (int gap = 0; gap <= 7; gap++)
        for (int pattern = 0; pattern < 9; pattern++) begin
          fl_req set[$];
          unique case (pattern)
            0: begin
              set.push_back(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
              set.push_back(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h2));
            end
            1: begin
              set.push_back(make_scalar(1, OP_ADD, 1'b0, SZ_4, {line, 6'd4}, 128'h3));
              set.push_back(make_scalar(2, OP_ADD, 1'b1, SZ_4, {line, 6'd4}, 128'h5));
              set.push_back(make_scalar(1, OP_ADD, 1'b1, SZ_4, {line, 6'd4}, 128'h7));
            end
            2: begin
              set.push_back(make_scalar(1, OP_SWAP, 1'b0, SZ_16, {line, 6'd16}, random_value(16)));
              set.push_back(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
            end
            3: begin
              set.push_back(make_vec(1, OP_ADD, 1'b1, SZ_2, line, '1, '1));
              set.push_back(make_scalar(2, OP_XOR, 1'b1, SZ_2, {line, 6'd2}, 128'hA5A5));
              set.push_back(make_vec(1, OP_UMAX, 1'b1, SZ_4, line, 64'h0000_FFFF_0000_FFFF, '1));
            end
            4: begin
              set.push_back(make_req(1, OP_READ, 1'b1, SZ_8, {line, 6'd8}));
              set.push_back(make_scalar(1, OP_SET, 1'b1, SZ_8, {line, 6'd8}, 128'h80));
              set.push_back(make_req(2, OP_READ, 1'b1, SZ_8, {line, 6'd8}));
            end
            6: begin
              line_data_t image = '0;
              line_data_t ones = '1;
              image[127:96] = 32'h9828_0001;
              set.push_back(make_vec(1, OP_SWAP, 1'b0, SZ_4, line, 64'h0000_0000_0000_F000, image));
              set.push_back(make_vec(3, OP_XOR, 1'b0, SZ_4, line, 64'hF00F_0000_000F_F0F0, '0));
              set.push_back(make_vec(3, OP_SMAX, 1'b1, SZ_4, line, 64'h00FF_F0FF_FF00_FFF0, ones));
            end
            7: begin
              line_data_t image = '0;
              line_data_t ones = '1;
              image[127:96] = 32'h9828_0001;
              set.push_back(make_vec(1, OP_SWAP, 1'b0, SZ_4, line, 64'h0000_0000_0000_F000, image));
              set.push_back(make_vec(3, OP_SMAX, 1'b1, SZ_4, line, 64'h0000_0000_0000_F000, ones));
              set.push_back(make_scalar(2, OP_SMAX, 1'b1, SZ_4, {line, 6'd12}, 128'hFFFF_FFFF));
            end
            8: begin
              // Lane-wise signed max on 4-byte elements next to negative neighbours
              line_data_t image = 512'h38fd88b029fc383700000000fffffffe46e0657e000000030000000372aa5b227b492f4800000000771deb09cfc2eab398280001_20068412_dffeeff9_402a5d1b;
              line_data_t operand = 512'h9f7a575dffffffff00000000fffffffe46e0657e0000000000000003000000018000000000000000ffffffffffffffffffffffff8000000080000000bf5093bc;
              set.push_back(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, '1, image));
              set.push_back(make_vec(3, OP_SMAX, 1'b1, SZ_4, line, 64'h00FF_F0FF_FF00_FFF0, operand));
              set.push_back(make_req(2, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
            end
            default: begin
              set.push_back(make_scalar(1, OP_CAS, 1'b1, SZ_8, {line, 6'd32}, random_value(8),
                                        random_value(8)));
              set.push_back(make_scalar(2, OP_SMIN, 1'b1, SZ_8, {line, 6'd32}, random_value(8)));
              set.push_back(make_scalar(1, OP_SMAX, 1'b0, SZ_1, {line, 6'd33}, random_value(1)));
            end
          endcase
          submit_spaced(set, gap);
        end
      finish_test();
    endtask

    // Integer ops only, so every op has the same depth; streams spaced three cycles apart
    task test_dr02_wb_slots();
      start_test();
      for (int i = 0; i < 4; i++) void'(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line_at(90 + i), 6'd0}, 128'h1)));
      wait_idle();
      for (int i = 0; i < 200; i++) begin
        void'(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line_at(90 + i % 4), 6'(8 * (i % 8))},
                                 128'(i))));
        if (i % 2 == 1) cycles(3);
        void'(submit(make_scalar(2, OP_XOR, 1'b1, SZ_4, {line_at(91 + i % 3), 6'(4 * (i % 16))},
                                 128'(i * 3))));
      end
      finish_test();
    endtask

    task test_dr03_grant_order();
      fl_req first;
      fl_req second;
      line_addr_t slow = line_at(110);
      line_addr_t fast = line_at(111);
      line_addr_t hot = line_at(112);
      start_test();
      env.latency_of_line[slow] = 180;
      env.latency_of_line[fast] = 20;
      first = submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {slow, 6'd0}, 128'h1, '0, 1'b1));
      second = submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {fast, 6'd0}, 128'h1, '0, 1'b1));
      wait_done(first, 2000);
      wait_done(second, 2000);
      if (first.done && second.done && second.t_done < first.t_done)
        env.error("ordered requests completed in grant order, not stream order");
      env.latency_of_line.delete();

      // Grants landing under hot-line traffic
      void'(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {hot, 6'd0}, 128'h1)));
      wait_idle();
      for (int i = 0; i < 300; i++) begin
        void'(submit(make_scalar(2, OP_ADD, i % 5 == 0, SZ_8, {hot, 6'(8 * (i % 8))}, 128'(i))));
        if (i < 60) void'(submit(make_scalar(3, OP_ADD, 1'b1, SZ_8, {line_at(120 + i), 6'd0}, 128'h1)));
        if (i < 60) void'(submit(make_scalar(4, OP_SWAP, 1'b1, SZ_4,
                                             {i % 2 ? hot : line_at(200 + i), 6'd8}, 128'(i), '0,
                                             1'b1)));
      end
      finish_test();
    endtask

    // Saturating requesters on distinct lines against a 100-cycle home
    task distinct_lines(int unsigned requesters, int unsigned per_requester,
                                  output real rate, output longint span);
      longint start = env.now;
      int unsigned previous = env.cnt_rsp;
      int unsigned n = requesters * per_requester;
      for (int i = 0; i < n; i++) begin
        int unsigned rid = 1 + i % requesters;
        env.requester(rid).window = 64;
        void'(submit(make_scalar(rid, OP_ADD, 1'b0, SZ_8, {line_at(5000 + i), 6'd0}, 128'h1)));
      end
      wait_idle();
      span = env.last_rsp_time - start;
      rate = real'(env.cnt_rsp - previous) / real'(span);
    endtask

    task test_dr06_distinct_rate();
      real rate;
      longint span;
      start_test();
      env.home_fixed_latency = 1'b1;
      distinct_lines(8, 500, rate, span);
      $display("fl_tb: %0d ops in %0d cycles, %0d retries, %0d credit grants", 8 * 500, span,
               env.cnt_retry, total_grants());
      target("distinct_lines_rate", rate, 0.55, 1'b0);
      finish_test();
    endtask

    function int unsigned total_grants();
      int unsigned n = 0;
      foreach (env.requesters[i]) n += env.requesters[i].grant_count;
      return n;
    endfunction

    task test_dr07_ordered_retry();
      fl_req pinned[$];
      fl_req first;
      fl_req second;
      fl_requester q;
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b0, pinned);
      q = env.requester(2);
      q.hold_resend = 1'b1;
      first = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(400), 6'd0}, 128'h1, '0, 1'b1));
      while (first.retries == 0 && !first.done && env.now < max_cycles) @(posedge vif.clk);
      if (first.done) env.error("ordered request accepted with every tracker pinned");

      // One tracker frees, and its credit goes to the owed requester
      env.hold_line[line_at(100)] = 1'b0;
      while (q.grants == 0 && env.now < max_cycles) @(posedge vif.clk);
      second = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(401), 6'd0}, 128'h1, '0, 1'b1));
      while (!second.sent && !second.done && second.retries == 0) @(posedge vif.clk);
      cycles(30);
      if (second.retries == 0)
        env.error("ordered request accepted while an earlier retried request of its stream was not resent");
      q.hold_resend = 1'b0;
      release_holds();
      wait_idle();
      if (first.done && second.done && second.t_done < first.t_done)
        env.error("ordered stream reordered across a retry");
      finish_test();
    endtask

    task hot_line_rate(int unsigned count, bit ordered, output real rate);
      line_addr_t line = line_at(130);
      longint start;
      int unsigned previous;
      fl_req last;
      void'(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
      wait_idle();
      start = env.now;
      previous = env.cnt_rsp;
      for (int i = 0; i < count; i++) begin
        int unsigned rid = ordered ? 1 : 1 + i % 4;
        env.requester(rid).window = 64;
        last = submit(make_scalar(rid, OP_ADD, 1'b0, SZ_8, {line, 6'(8 * (i % 8))}, 128'(i), '0,
                                  ordered));
      end
      wait_idle();
      rate = real'(env.cnt_rsp - previous) / real'(env.last_rsp_time - start);
    endtask

    task fetch_latency(line_addr_t line, bit ordered, int unsigned burst,
                                 output longint worst);
      fl_req set[$];
      worst = 0;
      for (int i = 0; i < burst; i++)
        set.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'(8 * i)}, 128'h1, '0,
                                         ordered)));
      wait_idle();
      foreach (set[i]) if (set[i].t_done - set[i].t_sent > worst) worst = set[i].t_done - set[i].t_sent;
    endtask

    task test_dr08_ordered_hot();
      line_addr_t line = line_at(131);
      longint worst;
      longint latency;
      real rate;
      start_test();
      void'(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
      wait_idle();
      worst = 0;
      for (int k = 0; k < 8; k++) begin
        cycles(10);
        fetch_latency(line, 1'b1, 2, latency);
        if (latency > worst) worst = latency;
      end
      target("ordered_pair_fetch_latency", real'(worst), 8.0, 1'b1);
      hot_line_rate(2000, 1'b1, rate);
      target("hot_line_ordered_rate", rate, 0.9, 1'b0);
      finish_test();
    endtask

    task test_dr12_recall_vs_evict();
      start_test();
      env.home_c_ready_pct = 25;
      env.core_rate_permille = 120;
      env.home_latency_min = 20;
      env.home_latency_max = 60;
      random_traffic(2500, 4, 40, 600, 20, 0);
      wait_idle();
      env.home_c_ready_pct = 100;
      if (env.cnt_recall == 0 || env.cnt_evict == 0) env.error("no recall raced an eviction");
      finish_test();
    endtask

    task test_dr13_reset_partners();
      start_test();
      env.core_rate_permille = 10;
      random_traffic(3000, 4, 24, 700, 25, 3);
      cycles(1500 + $urandom_range(0, 500));
      reset_unit();
      cycles(1200 + $urandom_range(0, 500));
      reset_unit(1);
      wait_idle();
      finish_test();
    endtask

    // Reset asserted between clock edges, then an access in the first cycle after it ends
    task test_reset_first_access();
      logic [31:0] value;
      bit err;
      longint released;
      start_test();
      env.core_rate_permille = 20;
      random_traffic(2000, 4, 16, 800, 25, 0);
      cycles(1000 + $urandom_range(0, 300));
      #2;
      vif.rst_n = 1'b0;
      env.note_reset();
      repeat (3) @(negedge vif.clk);
      env.notice_request.push_back(line_at(801));
      env.stray_recall[line_at(802)] = 1'b1;
      vif.rst_n = 1'b1;
      released = env.now;
      fork
        apb.read(REG_ID, value, err);
        while (env.req_credits_total == 0 && env.now - released < 20) @(posedge vif.clk);
      join
      if (err || value != ID_VALUE)
        env.error($sformatf("first APB read after reset: 0x%08h err %0d", value, err));
      $display("fl_tb: first REQ credit %0d cycles after reset release, APB read took %0d cycles",
               env.req_first_credit - released, apb.wait_cycles);
      if (env.req_credits_total == 0) env.error("no REQ credit within 20 cycles of reset release");
      wait_idle();
      finish_test();
    endtask

    // Resets at random points of traffic, asserted and released between clock edges. fl_tb
    // checks the credit pulses and B, D and PREADY over the first cycles after each reset.
    task test_reset_port_rules();
      localparam int unsigned ROUNDS = 6;
      logic [31:0] value;
      bit err;
      longint released;
      longint answered;
      env.check_reset_ports = 1'b1;
      start_test();
      env.core_rate_permille = 20;

      for (int round = 0; round < ROUNDS; round++) begin
        bit read_in_reset = round % 2 == 1;
        random_traffic(500, 4, 16, 900 + 20 * round, 25, 3);
        cycles(150 + $urandom_range(0, 450));
        #($urandom_range(1, 9));
        vif.rst_n = 1'b0;
        env.note_reset();
        repeat ($urandom_range(1, 5)) @(posedge vif.clk);

        // A notice and a stray recall wait on B as the reset ends
        if (!read_in_reset) begin
          env.notice_request.push_back(line_at(1000 + round));
          env.stray_recall[line_at(1010 + round)] = 1'b1;
        end

        // An APB read started in reset must wait for it to end
        #($urandom_range(1, 4));
        answered = 0;
        fork
          if (read_in_reset) begin
            apb.read(REG_ID, value, err);
            answered = env.now;
          end
          begin
            #($urandom_range(1, 4));
            vif.rst_n = 1'b1;
            released = env.now;
          end
        join
        if (read_in_reset) begin
          if (err || value != ID_VALUE)
            env.error($sformatf("APB read held across reset returned 0x%08h err %0d", value,
                                err));
          if (answered - released > 4)
            env.error($sformatf("APB read held across reset answered %0d cycles after release",
                                answered - released));
        end
        cycles(DAT_CREDITS + 4);
      end

      wait_idle();
      $display("fl_tb: first cycles checked after %0d resets, %0d with B valid in the second cycle",
               env.reset_releases_checked, env.reset_b_waiting);
      if (env.reset_b_waiting < ROUNDS / 2)
        env.error($sformatf("B was valid in the second cycle after only %0d resets",
                            env.reset_b_waiting));
      if (env.reset_releases_checked != ROUNDS + 1)
        env.error($sformatf("the first cycles were checked after %0d of %0d resets",
                            env.reset_releases_checked, ROUNDS + 1));
      finish_test();
    endtask

    // Epochs that ended without a commit are legal only for a head held by its stream
    function void report_empty_epochs();
      int unsigned empty = 0;
      foreach (env.model.epochs[k]) if (env.model.epochs[k].ops.size() == 0) empty++;
      $display("fl_tb: %0d of %0d epochs released without a commit", empty, env.model.epochs.size());
    endfunction

    task test_r2_1_recall_after_grant();
      start_test();
      env.recall_after_grant_pct = 100;
      random_traffic(400, 2, 8, 900, 30, 0, 10, 10);
      wait_idle(100000);
      $display("fl_tb: %0d acquires for 400 requests", env.cnt_acquire);
      report_empty_epochs();
      finish_test();
    endtask

    task test_r2_2_grant_two_requesters();
      fl_req pinned[$];
      fl_req others[$];
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b0, pinned);
      for (int i = 0; i < 5; i++) begin
        others.push_back(submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(950 + i), 6'd0}, 128'h1)));
        others.push_back(submit(make_scalar(3, OP_ADD, 1'b1, SZ_8, {line_at(960 + i), 6'd0}, 128'h1,
                                            '0, 1'b1)));
      end
      cycles(300);
      release_holds();
      wait_idle();
      foreach (others[i]) expect_status(others[i], ST_OK);
      for (int rid = 2; rid <= 3; rid++)
        if (env.requester(rid).grant_count != env.requester(rid).retry_count)
          env.error($sformatf("rid %0d: %0d retries, %0d grants", rid, env.requester(rid).retry_count,
                              env.requester(rid).grant_count));
      if (env.requester(2).retry_count == 0 || env.requester(3).retry_count == 0)
        env.error("both requesters should have been retried");

      // Rid 2 was retried first, so the grants start with it and then take turns
      if (env.grant_log.size() < 2 || env.grant_log[0] != 2 || env.grant_log[1] != 3)
        env.error($sformatf("credit grants went to %p, expected 2 first and 3 next",
                            env.grant_log));
      finish_test();
    endtask

    task test_r2_5_retry_no_lock();
      real rate;
      longint span;
      start_test();
      env.home_fixed_latency = 1'b1;
      write_reg(REG_CTRL, 1);
      distinct_lines(4, 300, rate, span);
      $display("fl_tb: %0.3f ops per cycle with a one-cycle hold window, %0d retries", rate,
               env.cnt_retry);
      if (env.cnt_retry == 0) env.error("no RETRY with a one-cycle hold window");
      if (rate < 0.25)
        env.error($sformatf("%0.3f ops per cycle after retries: the unit runs with too few trackers",
                            rate));
      finish_test();
    endtask

    // Registers

    typedef enum int {
      ACC_RO,
      ACC_RW,
      ACC_RW1C
    } reg_access_e;

    typedef struct {
      logic [11:0] addr;
      string name;
      reg_access_e access;
      logic [31:0] reset_value;
      logic [31:0] writable;
      bit check_reset = 0;
    } reg_desc_t;

    // Register map, checked against the C header
    function void register_map(output reg_desc_t regs[$], input logic [31:0] feature_bits);
      logic [31:0] fp_mask = has_fp ? 32'hF : 32'h0;
      regs.delete();
      regs.push_back('{REG_ID, "ID", ACC_RO, ID_VALUE, 0, 1});
      regs.push_back('{REG_VERSION, "VERSION", ACC_RO, VERSION_VALUE, 0, 1});
      regs.push_back('{REG_FEATURES, "FEATURES", ACC_RO, feature_bits, 0, 1});
      regs.push_back('{REG_CTRL, "CTRL", ACC_RW, 32'(HOLD_RESET), 32'h0000_FFFF, 1});
      regs.push_back('{REG_FTZ, "FTZ", ACC_RW, 0, fp_mask, 1});
      regs.push_back('{REG_DRAIN_FLAGS, "DRAIN_FLAGS", ACC_RW1C, 0, 0, 1});
      regs.push_back('{REG_STICKY_SEL, "STICKY_SEL", ACC_RW, 0, STICKY_SEL_MASK, 1});
      regs.push_back('{REG_STICKY, "STICKY", ACC_RW1C, 0, 0, 1});
      regs.push_back('{REG_ERR_STATUS, "ERR_STATUS", ACC_RW1C, 0, 0, 1});
      regs.push_back('{REG_ERR_INFO, "ERR_INFO", ACC_RO, 0, 0, 1});
      regs.push_back('{REG_ERR_LINE_LO, "ERR_LINE_LO", ACC_RO, 0, 0, 1});
      regs.push_back('{REG_ERR_LINE_HI, "ERR_LINE_HI", ACC_RO, 0, 0, 1});
      regs.push_back('{REG_ERR_COUNT, "ERR_COUNT", ACC_RO, 0, 0, 1});
      regs.push_back('{REG_IRQ_ENABLE, "IRQ_ENABLE", ACC_RW, 0, 32'h1, 1});
      for (int i = 0; i < NUM_COUNTERS; i++)
        regs.push_back('{COUNTER_ADDRS[i], COUNTER_NAMES[i], ACC_RO, 0, 0, 1});

      // Offsets come from the software header, which must agree with the package
      foreach (regs[i]) begin
        int offset = fl_reg_offset(regs[i].name);
        if (offset < 0) env.error($sformatf("register %s missing from the C header", regs[i].name));
        else if (offset != int'(regs[i].addr))
          env.error($sformatf("register %s at 0x%03h in the C header, 0x%03h in the package",
                              regs[i].name, offset, regs[i].addr));
      end
    endfunction

    task test_apb_regs();
      reg_desc_t regs[$];
      logic [31:0] value;
      bit err;
      logic [11:0] holes[10] = '{12'h00C, 12'h01C, 12'h028, 12'h02C, 12'h048, 12'h07C, 12'h0A8,
                                 12'hFFC, 12'h001, 12'h012};
      logic [31:0] feature_bits;
      start_test();

      // Barriers and monitors are in both variants. Accumulate mode may be reported only
      // with the FP datapath, and the model follows whichever it reports.
      feature_bits = {28'd0, 2'b11, features[1] & has_fp, has_fp};
      if (features[1] && !has_fp) env.error("FEATURES reports accumulate mode without FP");
      register_map(regs, feature_bits);
      if (fl_reg_id_value() != ID_VALUE || fl_reg_version_value() != VERSION_VALUE ||
          fl_reg_ctrl_reset() != HOLD_RESET)
        env.error("identification or CTRL reset value differs between the C header and the package");

      // Reset values
      foreach (regs[i]) begin
        apb.read(regs[i].addr, value, err);
        if (err) env.error($sformatf("PSLVERR reading %s", regs[i].name));
        if (apb.wait_cycles != 1) env.error($sformatf("%s read took %0d access cycles", regs[i].name,
                                                      apb.wait_cycles));
        if (regs[i].check_reset && value !== regs[i].reset_value)
          env.error($sformatf("%s reads 0x%08h after reset, expected 0x%08h", regs[i].name, value,
                              regs[i].reset_value));
      end
      apb.read(REG_FEATURES, value, err);
      if (value[31:4] != '0) env.error($sformatf("FEATURES reserved bits set: 0x%08h", value));

      // Access types
      foreach (regs[i]) begin
        logic [31:0] previous;
        apb.read(regs[i].addr, previous, err);
        unique case (regs[i].access)
          ACC_RO: begin
            apb.write(regs[i].addr, ~previous, err);
            if (!err) env.error($sformatf("write to read-only %s without PSLVERR", regs[i].name));
            apb.read(regs[i].addr, value, err);
            if (value !== previous && regs[i].addr < REG_CNT_COMMIT)
              env.error($sformatf("write to read-only %s changed it to 0x%08h", regs[i].name, value));
          end
          ACC_RW: begin
            apb.write(regs[i].addr, 32'hFFFF_FFFF, err);
            if (err) env.error($sformatf("PSLVERR writing %s", regs[i].name));
            apb.read(regs[i].addr, value, err);
            if (value !== regs[i].writable)
              env.error($sformatf("%s reads 0x%08h after writing ones, expected 0x%08h", regs[i].name,
                                  value, regs[i].writable));
            apb.write(regs[i].addr, 32'h0, err);
            apb.read(regs[i].addr, value, err);
            if (value !== 32'h0) env.error($sformatf("%s reads 0x%08h after writing 0", regs[i].name,
                                                     value));
            apb.write(regs[i].addr, regs[i].reset_value, err);
          end
          default: begin
            apb.write(regs[i].addr, 32'hFFFF_FFFF, err);
            if (err) env.error($sformatf("PSLVERR writing ones to %s", regs[i].name));
            apb.read(regs[i].addr, value, err);
            if (value !== 32'h0) env.error($sformatf("%s reads 0x%08h after clearing", regs[i].name,
                                                     value));
          end
        endcase
      end

      // Unmapped offsets and partial strobes
      foreach (holes[i]) begin
        apb.read(holes[i], value, err);
        if (!err) env.error($sformatf("read of unmapped 0x%03h without PSLVERR", holes[i]));
        if (value != 0) env.error($sformatf("refused read of 0x%03h returned 0x%08h", holes[i], value));
        apb.write(holes[i], 32'h1, err);
        if (!err) env.error($sformatf("write to unmapped 0x%03h without PSLVERR", holes[i]));
      end
      apb.write(REG_CTRL, 32'h0000_0011, err, 4'h1);
      if (!err) env.error("CTRL write with pstrb 0x1 without PSLVERR");
      apb.read(REG_CTRL, value, err);
      if (value != HOLD_RESET) env.error($sformatf("CTRL 0x%08h after a refused partial write", value));
      apb.write(REG_IRQ_ENABLE, 32'h1, err, 4'hE);
      if (!err) env.error("IRQ_ENABLE write with pstrb 0xE without PSLVERR");
      apb.read(REG_IRQ_ENABLE, value, err);
      if (value != 0) env.error("IRQ_ENABLE changed by a refused partial write");
      finish_test();
    endtask

    task expect_error_log(err_code_e code, int unsigned rid, int unsigned txn,
                                    line_addr_t line, int unsigned count, bit overflow);
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] total;
      cycles(4);
      read_reg(REG_ERR_STATUS, status);
      read_reg(REG_ERR_INFO, info);
      read_reg(REG_ERR_LINE_LO, low);
      read_reg(REG_ERR_LINE_HI, high);
      read_reg(REG_ERR_COUNT, total);
      if (status[1:0] != {overflow, 1'b1} || info[3:0] != code ||
          (code != ERRC_HOME_GRANT && (info[15:8] != rid || info[25:16] != txn)) ||
          {high[9:0], low} != line || total != count)
        env.error($sformatf("error log status 0x%0h info 0x%08h line 0x%0h count %0d, expected code %s rid %0d txn %0d line 0x%0h count %0d overflow %0d",
                            status, info, {high[9:0], low}, total, code.name(), rid, txn, line, count,
                            overflow));
    endtask

    task clear_error_log();
      logic [31:0] value;
      write_reg(REG_ERR_STATUS, 32'h1);
      read_reg(REG_ERR_STATUS, value);
      if (value[1:0] != 0) env.error("ERR_STATUS not cleared by writing 1");
      read_reg(REG_ERR_COUNT, value);
      if (value != 0) env.error("ERR_COUNT not cleared with ERR_STATUS");
    endtask

    task test_err_log();
      fl_req r;
      fl_req second;
      line_addr_t line = line_at(1500);
      logic [31:0] value;
      start_test();
      if (vif.irq !== 1'b0) env.error("irq asserted after reset");

      r = submit(make_scalar(7, OP_ADD, 1'b1, SZ_8, {line, 6'd4}, 128'h1));
      wait_done(r);
      expect_error_log(ERRC_UNSUPPORTED, 7, r.flit.txn, line, 1, 1'b0);
      if (vif.irq !== 1'b0) env.error("irq asserted while IRQ_ENABLE is clear");
      second = make_scalar(8, OP_ADD, 1'b1, SZ_8, {line_at(1501), 6'd0}, 128'h1);
      second.poison[0] = 4'h2;
      wait_done(submit(second));
      expect_error_log(ERRC_UNSUPPORTED, 7, r.flit.txn, line, 2, 1'b1);
      write_reg(REG_ERR_STATUS, 32'h2);
      read_reg(REG_ERR_STATUS, value);
      if (value[1:0] != 2'b01) env.error($sformatf("ERR_STATUS 0x%0h after clearing overflow alone", value));
      read_reg(REG_ERR_COUNT, value);
      if (value != 2) env.error($sformatf("ERR_COUNT %0d after clearing overflow alone", value));
      write_reg(REG_IRQ_ENABLE, 1);
      cycles(3);
      if (vif.irq !== 1'b1) env.error("irq not raised with IRQ_ENABLE set and an error captured");
      clear_error_log();
      cycles(3);
      if (vif.irq !== 1'b0) env.error("irq still raised after ERR_STATUS was cleared");

      // Each source and code
      second = make_scalar(8, OP_ADD, 1'b1, SZ_8, {line_at(1501), 6'd0}, 128'h1);
      second.poison[0] = 4'h2;
      wait_done(submit(second));
      expect_error_log(ERRC_POISON_OPERAND, 8, second.flit.txn, line_at(1501), 1, 1'b0);
      clear_error_log();
      r = make_scalar(9, OP_ADD, 1'b1, SZ_8, {line_at(1502), 6'd0}, 128'h1);
      r.flit.credit = 1'b1;
      r.credit_forged = 1'b1;
      wait_done(submit(r));
      expect_error_log(ERRC_CREDIT, 9, r.flit.txn, line_at(1502), 1, 1'b0);
      clear_error_log();
      env.force_poison[line_at(1503)] = 8'h01;
      r = submit(make_scalar(10, OP_ADD, 1'b1, SZ_8, {line_at(1503), 6'd0}, 128'h1));
      wait_done(r);
      expect_error_log(ERRC_POISON_LINE, 10, r.flit.txn, line_at(1503), 1, 1'b0);
      clear_error_log();
      env.force_error[line_at(1504)] = 1;
      r = submit(make_scalar(11, OP_ADD, 1'b1, SZ_8, {line_at(1504), 6'd0}, 128'h1));
      wait_done(r);
      expect_error_log(ERRC_HOME_GRANT, 11, r.flit.txn, line_at(1504), 1, 1'b0);
      clear_error_log();
      write_reg(REG_IRQ_ENABLE, 0);
      finish_test();
    endtask

    task test_csr_counters();
      int unsigned expected[NUM_COUNTERS];
      start_test();
      env.core_rate_permille = 30;
      write_reg(REG_CTRL, 4);
      random_traffic(1500, 4, 60, 1600, 20, 0);
      wait_idle();
      env.home_quiet = 1'b1;
      env.recall_all_request = 1'b1;
      while (env.home_owned != 0 || env.home_busy != 0) @(posedge vif.clk);
      cycles(20);
      // Integer traffic alone drains no line and wakes nobody
      expected = '{env.model.commits, env.cnt_retry, env.cnt_acquire, env.cnt_recall, env.cnt_evict,
                   env.cnt_notice, 0, 0, 0, 0};
      for (int i = 0; i < NUM_COUNTERS; i++) expect_counter(i, expected[i]);
      finish_test();
    endtask

    // Measured targets

    task test_target_int_latency();
      line_addr_t line = line_at(1700);
      longint worst = 0;
      longint latency;
      start_test();
      void'(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
      wait_idle();
      for (int k = 0; k < 10; k++) begin
        cycles(10);
        fetch_latency(line, 1'b0, 1, latency);
        if (latency > worst) worst = latency;
      end
      target("int_fetch_latency", real'(worst), 8.0, 1'b1);

      // Lane-wise fetch, to its last data beat
      worst = 0;
      for (int k = 0; k < 10; k++) begin
        fl_req r;
        r = make_vec(1, OP_ADD, 1'b1, SZ_8, line, '1, '1);
        cycles(10);
        void'(submit(r));
        wait_idle();
        if (!r.done || r.rsp.status != ST_OK)
          env.error($sformatf("latency probe %s did not complete", fl_ref_model::req_name(r)));
        else if (r.t_done - r.t_sent > worst) worst = r.t_done - r.t_sent;
      end
      $display("MEASURE int_vec_fetch_latency %0d", worst);
      finish_test();
    endtask

    task test_target_hot_line();
      real rate;
      start_test();
      hot_line_rate(2000, 1'b0, rate);
      target("hot_line_unordered_rate", rate, 0.9, 1'b0);
      hot_line_rate(2000, 1'b1, rate);
      target("hot_line_ordered_rate", rate, 0.9, 1'b0);
      finish_test();
    endtask

    // Sixteen requesters keep eight store adds each in flight on one owned line, and the home
    // recalls it once. While the line is away the backlog fills every tracker and the head of
    // the REQ queue gets RETRY, and the rate must come back once the line is owned again.
    // +home_latency sets the grant latency of every acquire.
    task test_hot_line_recall_rate();
      localparam int unsigned FIRST_RID = 40;
      localparam int unsigned REQUESTERS = 16;
      localparam int unsigned IN_FLIGHT = 8;
      localparam longint WARMUP = 1500;
      localparam longint SETTLE = 2000;
      localparam longint MEASURE = 6000;
      line_addr_t line = line_at(7000);
      int unsigned latency = 200;
      int unsigned sent = 0;
      int unsigned responses_at[4];
      int unsigned retries_at[4];
      longint marks[4];
      longint recall_time;
      real steady;
      real rate;
      start_test();

      // At reduced sizes the requester ids wrap, so no submit would ever count as pending
      // and the loop below would never end
      if (FIRST_RID + REQUESTERS > NUM_REQ) begin
        env.error($sformatf("needs %0d requesters, built with %0d", FIRST_RID + REQUESTERS,
                            NUM_REQ));
        finish_test();
        return;
      end
      void'($value$plusargs("home_latency=%d", latency));
      env.latency_of_line[line] = latency;
      void'(submit(make_scalar(FIRST_RID, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
      wait_idle();
      for (int rid = FIRST_RID; rid < FIRST_RID + REQUESTERS; rid++)
        env.requester(rid).window = IN_FLIGHT;

      // Counts are taken over the last 1,000 cycles before the recall and over the measured
      // span after it
      recall_time = env.now + WARMUP;
      marks = '{recall_time - 1000, recall_time, recall_time + SETTLE,
                recall_time + SETTLE + MEASURE};
      for (int m = 0; m < 4; m++) begin
        while (env.now < marks[m]) begin
          for (int rid = FIRST_RID; rid < FIRST_RID + REQUESTERS; rid++)
            while (env.requester(rid).pending.size() < 2) begin
              void'(submit(make_scalar(rid, OP_ADD, 1'b0, SZ_8, {line, 6'(8 * (sent % 8))},
                                       128'(sent + 1))));
              sent++;
            end
          if (env.now == recall_time) env.recall_request[line] = 1'b1;
          @(posedge vif.clk);
        end
        responses_at[m] = env.cnt_rsp;
        retries_at[m] = env.cnt_retry;
      end

      steady = real'(responses_at[1] - responses_at[0]) / 1000.0;
      rate = real'(responses_at[3] - responses_at[2]) / real'(MEASURE);
      $display("fl_tb: home latency %0d, %0.3f adds per cycle before the recall with %0d RETRY, %0d RETRY in the %0d cycles after it, %0.3f from %0d to %0d cycles after it with %0d RETRY, %0d recalls",
               latency, steady, retries_at[1] - retries_at[0], retries_at[2] - retries_at[1],
               SETTLE, rate, SETTLE, SETTLE + MEASURE, retries_at[3] - retries_at[2],
               env.cnt_recall);
      if (env.cnt_recall != 1)
        env.error($sformatf("%0d recalls of the hot line, expected 1", env.cnt_recall));

      // From about 140 cycles on, the line is still away when the held head runs out its
      // window, so the retry path is crossed
      if (latency >= 140 && retries_at[2] == retries_at[1])
        env.error("cover: no RETRY while the line was away");
      if (steady < 0.9)
        env.error($sformatf("test construction: only %0.3f adds per cycle before the recall",
                            steady));
      target($sformatf("hot_line_rate_after_recall_h%0d", latency), rate, 0.9, 1'b0);
      wait_idle();
      finish_test();
    endtask

    // Random tests

    task random_knobs();
      env.rsp_credit_pct = $urandom_range(30, 100);
      env.dato_credit_pct = $urandom_range(30, 100);
      env.snp_credit_pct = $urandom_range(30, 100);
      env.dat_lag_pct = $urandom_range(0, 40);
      env.hdr_lag_pct = $urandom_range(0, 40);
      env.home_a_ready_pct = $urandom_range(40, 100);
      env.home_c_ready_pct = $urandom_range(40, 100);
      env.home_e_ready_pct = $urandom_range(40, 100);
      env.grant_poison_pct = $urandom_range(0, 3);
      env.grant_error_pct = $urandom_range(0, 2);
      env.core_rate_permille = $urandom_range(0, 30);
      foreach (env.requesters[i]) env.requesters[i].send_pct = $urandom_range(20, 100);

      // Overrides for narrowing a failure down
      void'($value$plusargs("grant_error_pct=%d", env.grant_error_pct));
      void'($value$plusargs("grant_poison_pct=%d", env.grant_poison_pct));
      void'($value$plusargs("core_rate=%d", env.core_rate_permille));
      void'($value$plusargs("rsp_credit_pct=%d", env.rsp_credit_pct));
      void'($value$plusargs("dato_credit_pct=%d", env.dato_credit_pct));
      void'($value$plusargs("dat_lag_pct=%d", env.dat_lag_pct));
      void'($value$plusargs("hdr_lag_pct=%d", env.hdr_lag_pct));
      void'($value$plusargs("home_c_ready_pct=%d", env.home_c_ready_pct));
      $display("fl_tb: credits %0d/%0d/%0d%% lag %0d%% home ready %0d/%0d/%0d%% poison %0d%% grant error %0d%% core %0d/1000",
               env.rsp_credit_pct, env.dato_credit_pct, env.snp_credit_pct, env.dat_lag_pct,
               env.home_a_ready_pct, env.home_c_ready_pct, env.home_e_ready_pct, env.grant_poison_pct,
               env.grant_error_pct, env.core_rate_permille);
    endtask

    task test_rand_traffic();
      int unsigned requesters = $urandom_range(2, 8);
      int unsigned lines = $urandom_range(4, 64);
      start_test();
      random_traffic(3000, requesters, lines, 2000, $urandom_range(0, 60), 4);
      random_knobs();
      if ($urandom_range(0, 1)) write_reg(REG_CTRL, $urandom_range(1, 64));
      wait_idle();
      finish_test();
    endtask

    task test_rand_home100();
      start_test();
      env.home_fixed_latency = 1'b1;
      random_traffic(3000, 6, 200, 2500, 30, 2, 10, 10);
      random_knobs();
      env.grant_error_pct = 0;
      wait_idle();
      finish_test();
    endtask

    // +requests and +resets lengthen the run, and the gaps between resets grow with it
    task test_rand_reset();
      int unsigned resets = $urandom_range(1, 3);
      int unsigned count = 4000;
      start_test();
      void'($value$plusargs("requests=%d", count));
      void'($value$plusargs("resets=%d", resets));
      random_traffic(count, $urandom_range(2, 6), $urandom_range(8, 48), 3000, 30, 3);
      random_knobs();
      for (int i = 0; i < resets; i++) begin
        cycles($urandom_range(300, 1500) * count / 4000);
        reset_unit($urandom_range(1, 6));
      end
      wait_idle(longint'(200000) * count / 4000);
      finish_test();
    endtask

    // Many requesters on two lines, so same-line hazards meet at every distance
    task test_rand_hot_lines();
      start_test();
      random_traffic(4000, 6, 2, 3500, 30, 2, 25, 15);
      random_knobs();
      env.rsp_credit_pct = 100;
      env.dato_credit_pct = 100;
      env.core_rate_permille = $urandom_range(0, 5);
      wait_idle();
      finish_test();
    endtask

    // Output credits trickle back, so egress fills and issue must wait for reservations
    task test_rand_backpressure();
      int unsigned count = 1200;
      start_test();
      void'($value$plusargs("requests=%d", count));
      random_traffic(count, 4, 24, 3600, 30, 3);
      random_knobs();
      env.rsp_credit_pct = $urandom_range(2, 10);
      env.dato_credit_pct = $urandom_range(2, 10);
      env.home_c_ready_pct = $urandom_range(10, 40);
      wait_idle(longint'(350000) * count / 1200);
      finish_test();
    endtask

    // RSP credits come back at once and DAT out credits trickle, so entries
    // whose RSP flit has left keep their data while new responses fill
    task test_rand_dato_starved();
      start_test();
      random_traffic(1200, 4, 24, 3600, 30, 3);
      random_knobs();
      env.rsp_credit_pct = 100;
      env.dato_credit_pct = 2;
      wait_idle(350000);
      finish_test();
    endtask

    // A hot line writes its bank every cycle while a second requester walks
    // distinct lines, so grants keep arriving while one bank's write port is
    // taken. Accepting D must not wait for the hot stream to end.
    task test_grant_during_hot_bank();
      line_addr_t hot = line_at(140);
      fl_req walk[$];
      longint worst = 0;
      start_test();
      env.home_fixed_latency = 1'b1;
      // Older lines in both banks, so evictions free slots in the hot bank too
      for (int i = 0; i < 31; i++)
        void'(submit(make_scalar(6, OP_ADD, 1'b0, SZ_8, {line_at(3000 + i), 6'd0}, 128'h1)));
      void'(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {hot, 6'd0}, 128'h1)));
      wait_idle();
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 8;
      env.requester(5).window = 4;
      for (int i = 0; i < 4000; i++)
        void'(submit(make_scalar(1 + i % 4, OP_ADD, 1'b0, SZ_8, {hot, 6'(8 * (i % 8))}, 128'(i))));
      for (int i = 0; i < 160; i++)
        walk.push_back(submit(make_scalar(5, OP_ADD, 1'b1, SZ_8, {line_at(2000 + i), 6'd0}, 128'h3)));
      wait_idle();
      foreach (walk[i]) if (walk[i].t_done - walk[i].t_sent > worst) worst = walk[i].t_done - walk[i].t_sent;
      $display("fl_tb: worst distinct-line latency %0d cycles beside a hot line", worst);
      if (worst > 1500) env.error($sformatf("a distinct-line atomic took %0d cycles beside a hot line", worst));
      finish_test();
    endtask

    // Sixteen requesters against a short hold window and a slow home
    task test_rand_retry_storm();
      start_test();
      write_reg(REG_CTRL, $urandom_range(1, 8));
      random_traffic(4000, 16, 300, 3700, 40, 2, 10, 10);
      random_knobs();
      env.home_latency_min = 100;
      env.home_latency_max = 200;
      wait_idle();
      finish_test();
    endtask

    // Other agents hit the lines in use all the time
    task test_rand_recall_storm();
      int unsigned count = 3000;
      start_test();
      void'($value$plusargs("requests=%d", count));
      random_traffic(count, 4, 12, 4100, 30, 2);
      random_knobs();
      env.core_rate_permille = $urandom_range(100, 300);
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      wait_idle(longint'(200000) * count / 3000);
      finish_test();
    endtask

    // Protocol model counterexamples

    // Lines the testbench used, least recently used first
    line_addr_t use_order[$];

    function void note_use(line_addr_t line);
      foreach (use_order[i])
        if (use_order[i] == line) begin
          use_order.delete(i);
          break;
        end
      use_order.push_back(line);
    endfunction

    function bit oldest_owned(output line_addr_t line);
      foreach (use_order[i])
        if (env.owned_lines.exists(use_order[i])) begin
          line = use_order[i];
          return 1'b1;
        end
      return 1'b0;
    endfunction

    task wait_home_quiet(longint limit = 5000);
      longint start = env.now;
      while (env.home_busy != 0 && env.now - start < limit) @(posedge vif.clk);
      if (env.home_busy != 0)
        env.error($sformatf("home still has %0d transactions open after %0d cycles", env.home_busy,
                            limit));
    endtask

    task wait_sent(fl_req r, output longint t);
      longint start = env.now;
      while (!r.sent && !r.done && env.now - start < 2000) @(posedge vif.clk);
      t = r.t_sent;
    endtask

    task wait_until(longint t);
      while (env.now < t) @(posedge vif.clk);
    endtask

    // The home model counts the recall as open only from the edge after it takes the request
    task recall_line(line_addr_t line);
      env.recall_request[line] = 1'b1;
      while (env.recall_request.exists(line)) @(posedge vif.clk);
      cycles(2);
    endtask

    // Grants whose E is held back, each followed at once by a release of the line
    task test_m1_release_after_ack();
      start_test();
      env.e_stall_cycles = 3;
      env.home_e_ready_pct = 70;
      env.recall_after_grant_pct = 40;
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int i = 0; i < 400; i++)
        void'(submit(make_scalar(1 + i % 3, OP_ADD, 1'(i % 2), SZ_8,
                                 {line_at(2600 + (i * 5) % 48), 6'(8 * (i % 8))}, 128'(i + 1))));
      wait_idle();
      $display("fl_tb: %0d cycles of D waiting for E, %0d releases soon after a delayed ack",
               env.cnt_e_stall, env.cnt_quick_release);
      if (env.cnt_e_stall == 0) env.error("cover: no grant waited for E ready");
      if (env.cnt_quick_release < 10)
        env.error($sformatf("cover: only %0d releases soon after a grant with a delayed ack",
                            env.cnt_quick_release));
      finish_test();
    endtask

    // One free tracker, so every acquire reuses the id of the grant just before it
    task test_m2_ack_reuse();
      fl_req pinned[$];
      start_test();
      env.e_stall_cycles = 4;
      env.home_latency_min = 20;
      env.home_latency_max = 30;
      for (int i = 0; i < NUM_TRK - 1; i++) begin
        env.hold_line[line_at(3000 + i)] = 1'b1;
        pinned.push_back(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line_at(3000 + i), 6'd0},
                                            128'h1)));
      end
      while (env.requester(1).pending.size() > 0) @(posedge vif.clk);
      cycles(40);
      env.requester(2).window = 1;
      for (int i = 0; i < 60; i++)
        void'(submit(make_scalar(2, OP_XOR, 1'(i % 2), SZ_4, {line_at(3100 + i % 40), 6'(4 * (i % 16))},
                                 128'(i * 7 + 1))));
      while (env.requester(2).pending.size() > 0 || env.requester(2).outstanding > 0)
        @(posedge vif.clk);
      $display("fl_tb: %0d acquire ids reused soon after a grant with a delayed ack, %0d retries",
               env.cnt_id_reuse, env.cnt_retry);
      if (env.cnt_id_reuse < 20)
        env.error($sformatf("cover: only %0d acquire ids reused after a delayed ack",
                            env.cnt_id_reuse));
      release_holds();
      wait_idle();
      finish_test();
    endtask

    // Unordered heads only, so every epoch must commit its first request before the recall
    task test_m3_recall_each_grant();
      int unsigned empty = 0;
      start_test();
      env.recall_after_grant_pct = 100;
      random_traffic(300, 2, 8, 3300, 0, 0, 10, 10);
      wait_idle(100000);
      foreach (env.model.epochs[k])
        if (env.model.epochs[k].ops.size() == 0) begin
          if (empty++ < 4)
            $display("fl_tb: epoch %0d of line 0x%0h granted at %0d ended without a commit",
                     env.model.epochs[k].epoch, env.model.epochs[k].line,
                     env.model.epochs[k].t_grant);
        end
      $display("fl_tb: %0d acquires for 300 requests, %0d epochs without a commit", env.cnt_acquire,
               empty);
      if (empty != 0)
        env.error($sformatf("%0d grants to an unordered head were recalled before it issued", empty));
      finish_test();
    endtask

    // Ordered r1 arrives with a credit granted to its retried predecessor and a free
    // unreserved tracker, so only the unsent count can retry it
    task test_m4_ordered_free_tracker();
      fl_req pinned[$];
      fl_req first;
      fl_req second;
      fl_requester q;
      longint waited;
      start_test();
      write_reg(REG_CTRL, 200);
      pin_trackers(1, 1'b0, pinned, 3400);
      q = env.requester(2);
      q.hold_resend = 1'b1;
      first = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(3500), 6'd0}, 128'h1, '0, 1'b1));
      while (first.retries == 0 && !first.done && env.now < max_cycles) @(posedge vif.clk);
      if (first.done) env.error("ordered request accepted with every tracker pinned");

      // Two trackers free, one of them reserved for the granted credit
      env.hold_line[line_at(3400)] = 1'b0;
      while (q.grants == 0 && env.now < max_cycles) @(posedge vif.clk);
      env.hold_line[line_at(3401)] = 1'b0;
      while (!pinned[1].done && env.now < max_cycles) @(posedge vif.clk);
      cycles(20);
      second = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(3501), 6'd0}, 128'h2, '0, 1'b1));
      while (!second.done && second.retries == 0 && env.now < max_cycles) @(posedge vif.clk);
      if (second.done) begin
        env.error("ordered request accepted while its retried predecessor was not resent");
      end else begin
        waited = second.t_retry - second.t_sent;
        $display("fl_tb: ordered request retried %0d cycles after it arrived", waited);
        if (waited >= 100)
          env.error($sformatf("ordered request retried only after %0d cycles, not at once", waited));
      end
      q.hold_resend = 1'b0;
      release_holds();
      wait_idle();
      if (first.done && second.done && second.t_done < first.t_done)
        env.error("ordered stream reordered across a retry");
      finish_test();
    endtask

    // Recall of the line being evicted, swept over every cycle from the request that
    // forces the eviction, with C ready high and then held low
    task test_m5_recall_sweep();
      int unsigned next = 0;
      int unsigned outcomes[2][4];
      fl_req r;
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 20;

      // Fill the buffer until a new line forces an eviction
      while (env.cnt_evict == 0 && next < 80) begin
        line_addr_t line = line_at(3600 + next);
        r = submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'(next + 1)));
        wait_done(r);
        note_use(line);
        next++;
      end
      wait_idle();
      wait_home_quiet();
      if (env.cnt_evict == 0) env.error("no eviction after 80 lines");

      for (int mode = 0; mode < 2; mode++)
        for (int offset = 0; offset <= 40; offset++) begin
          line_addr_t fresh = line_at(3600 + next);
          line_addr_t victim;
          int unsigned first = env.c_log.size();
          bit evicted = 1'b0;
          bit not_held = 1'b0;
          bit acked = 1'b0;
          longint start;
          next++;
          if (!oldest_owned(victim)) begin
            env.error("no owned line left to recall");
            break;
          end
          r = submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {fresh, 6'd0}, 128'(next)));
          if (mode == 1) env.home_c_ready_pct = 0;
          wait_sent(r, start);
          wait_until(start + offset);
          recall_line(victim);
          if (mode == 1) begin
            cycles(10);
            env.home_c_ready_pct = 100;
          end
          wait_done(r);
          wait_idle();
          wait_home_quiet();
          cycles(4);
          note_use(fresh);

          // What the home saw of the victim
          for (int i = first; i < env.c_log.size(); i++) begin
            if (env.c_log[i].line != victim) continue;
            unique case (env.c_log[i].kind)
              HC_WB_DIRTY, HC_EVICT_CLEAN: evicted = 1'b1;
              HC_RACK_NOTHELD: begin
                not_held = 1'b1;
                if (!evicted) env.error($sformatf("RACK_NOTHELD of line 0x%0h before its eviction", victim));
              end
              default: acked = 1'b1;
            endcase
          end
          if (evicted && not_held) outcomes[mode][0]++;
          else if (acked && !evicted) outcomes[mode][1]++;
          else if (evicted) outcomes[mode][2]++;
          else outcomes[mode][3]++;
        end
      env.home_c_ready_pct = 100;

      $display("fl_tb: C ready high: %0d writeback then not-held, %0d recall ack only, %0d eviction before the recall, %0d other",
               outcomes[0][0], outcomes[0][1], outcomes[0][2], outcomes[0][3]);
      $display("fl_tb: C held low: %0d writeback then not-held, %0d recall ack only, %0d eviction before the recall, %0d other",
               outcomes[1][0], outcomes[1][1], outcomes[1][2], outcomes[1][3]);
      for (int mode = 0; mode < 2; mode++)
        if (outcomes[mode][1] == 0 || outcomes[mode][0] + outcomes[mode][2] == 0)
          env.error($sformatf("cover: the recall sweep with C %s did not cross the eviction",
                              mode ? "held low" : "ready"));
      if (outcomes[1][0] == 0) env.error("cover: no recall met a writeback waiting on C");
      finish_test();
    endtask

    // RETRY bursts to one requester while RSP credits trickle back
    task test_m6_retry_order();
      fl_req pinned[$];
      fl_req burst[$];
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b0, pinned, 3800);
      env.rsp_credit_pct = 15;
      for (int i = 0; i < 24; i++) begin
        burst.push_back(submit(make_scalar(2, OP_ADD, 1'(i % 3 == 0), SZ_8,
                                           {line_at(3900 + i % 4), 6'(8 * (i % 8))}, 128'(i + 1), '0,
                                           i % 4 != 3)));
        if (i % 3 == 1)
          void'(submit(make_scalar(3, OP_SET, 1'b1, SZ_4, {line_at(3910 + i % 2), 6'd0},
                                   128'(1 << (i % 32)))));
      end
      while (env.requester(2).retry_count < burst.size() && env.now < max_cycles - 30000)
        @(posedge vif.clk);
      $display("fl_tb: %0d RETRY flits to rid 2, %0d to rid 3", env.requester(2).retry_count,
               env.requester(3).retry_count);
      if (env.requester(2).retry_count < burst.size())
        env.error($sformatf("cover: %0d of %0d requests retried", env.requester(2).retry_count,
                            burst.size()));
      release_holds();
      wait_idle();

      // Ordered requests of the burst complete in stream order
      for (int i = 1, last = 0; i < burst.size(); i++) begin
        if (!burst[i].flit.ordered) continue;
        if (burst[last].flit.ordered && burst[i].done && burst[last].done &&
            burst[i].t_done < burst[last].t_done)
          env.error($sformatf("ordered request %0d completed before request %0d", i, last));
        last = i;
      end
      finish_test();
    endtask

    // Recall of a hot line swept across the issue cycles of a burst
    task test_p6_recall_at_issue();
      line_addr_t line = line_at(4000);
      int unsigned split = 0;
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int round = 0; round < 2; round++)
        for (int offset = 0; offset < 16; offset++) begin
          fl_req burst[$];
          epoch_t first_epoch;
          bit two_epochs = 1'b0;
          longint start;
          if (!env.owned_lines.exists(line)) begin
            wait_done(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd0}, 128'h1)));
            wait_idle();
          end
          for (int i = 0; i < 8; i++)
            burst.push_back(submit(make_scalar(1 + round * (i % 2), OP_ADD, 1'b1, SZ_8,
                                               {line, 6'(8 * i)}, 128'(offset * 8 + i + 1), '0,
                                               round == 1 && i % 2 == 1)));
          wait_sent(burst[0], start);
          wait_until(start + offset);
          recall_line(line);
          wait_idle();
          wait_home_quiet();
          first_epoch = burst[0].rsp.epoch;
          foreach (burst[i]) if (burst[i].rsp.epoch != first_epoch) two_epochs = 1'b1;
          if (two_epochs) split++;
        end
      $display("fl_tb: %0d of 32 recalls split a burst", split);
      if (split < 4) env.error($sformatf("cover: only %0d recalls landed inside a burst", split));
      finish_test();
    endtask

    // Release reads of eight lines while one hot line issues every cycle
    task test_p7_release_same_bank();
      line_addr_t hot = line_at(4100);
      int unsigned first_log;
      int unsigned during = 0;
      fl_req stream[$];
      longint stream_start;
      longint stream_end;
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 30;
      wait_done(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {hot, 6'd0}, 128'h1)));
      env.requester(1).window = 40;
      for (int i = 0; i < 1500; i++)
        stream.push_back(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {hot, 6'(8 * (i % 8))},
                                            128'(i))));
      first_log = env.c_log.size();
      for (int round = 0; round < 8; round++) begin
        for (int y = 0; y < 8; y++)
          void'(submit(make_scalar(2, OP_XOR, 1'b0, SZ_8, {line_at(4110 + y), 6'(8 * y)},
                                   128'(round * 8 + y + 1))));
        cycles(70);
        for (int y = 0; y < 8; y++) begin
          env.recall_request[line_at(4110 + y)] = 1'b1;
          cycles(1 + (round + y) % 4);
        end
        cycles(30);
      end
      wait_idle();
      stream_start = stream[0].t_sent;
      stream_end = stream[stream.size()-1].t_done;
      for (int i = first_log; i < env.c_log.size(); i++)
        if (env.c_log[i].kind == HC_RACK_DATA && env.c_log[i].line != hot &&
            env.c_log_time[i] > stream_start && env.c_log_time[i] < stream_end)
          during++;
      $display("fl_tb: %0d dirty recall acks while the hot line streamed (%0d to %0d)", during,
               stream_start, stream_end);
      if (during < 16) env.error($sformatf("cover: only %0d release reads met the hot stream", during));
      finish_test();
    endtask

    // Grant-first-op rule while egress holds the first op. RSP credits are withheld, so no
    // op can issue, and the home recalls every line in the cycle after its grant ack. Each
    // recall may wait 8 cycles for the first op and must then go ahead within the bound.
    task test_recall_first_op_egress_held();
      line_addr_t other = line_at(4300);
      int unsigned empty = 0;
      fl_req probes[$];
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 30;
      env.requester(2).window = 96;
      wait_done(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
      for (int round = 0; round < 4; round++) begin
        env.rsp_credit_pct = 0;
        for (int i = 0; i < 72; i++)
          void'(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
        cycles(300);
        env.recall_after_grant_pct = 100;
        for (int i = 0; i < 6; i++)
          probes.push_back(submit(make_scalar(1 + i % 2, OP_ADD, 1'(i % 2), SZ_8,
                                              {line_at(4310 + 8 * round + i), 6'(8 * i)}, 128'(i + 1),
                                              '0, round % 2 == 1 && i % 2 == 1)));
        cycles(300 + 100 * round);

        // Round 3 lets credits trickle back while every grant is still recalled at once
        env.rsp_credit_pct = round == 3 ? 5 : 100;
        if (round < 2) env.recall_after_grant_pct = 0;
        wait_idle();
        env.recall_after_grant_pct = 0;
        env.rsp_credit_pct = 100;
        wait_home_quiet();
      end

      // Forty new lines while egress is held again. Their first ops cannot issue, so the 32
      // slots fill with lines that no eviction may take, and the later grants wait on D
      // until credits return. Half of the new lines are also recalled meanwhile.
      env.rsp_credit_pct = 0;
      for (int i = 0; i < 72; i++)
        void'(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
      cycles(300);
      for (int i = 0; i < 40; i++)
        probes.push_back(submit(make_scalar(3 + i % 2, OP_XOR, 1'(i % 3 == 0), SZ_4,
                                            {line_at(4400 + i), 6'(4 * (i % 16))}, 128'(i + 7))));
      cycles(600);
      for (int i = 0; i < 40; i += 2) begin
        env.recall_request[line_at(4400 + i)] = 1'b1;
        cycles(3);
      end
      cycles(200);
      env.rsp_credit_pct = 100;
      wait_idle();
      wait_home_quiet();

      foreach (probes[i]) expect_status(probes[i], ST_OK);
      foreach (env.model.epochs[k]) if (env.model.epochs[k].ops.size() == 0) empty++;
      $display("fl_tb: %0d recalls, %0d epochs released without a commit, worst recall %0d cycles",
               env.cnt_recall, empty, env.recall_worst);
      if (empty < 8) env.error($sformatf("cover: only %0d recalls went ahead of a held first op",
                                         empty));
      finish_test();
    endtask

    // Requests to a line whose acquire ends in a grant error, with headers moved across the
    // D transfer. A request whose header and operand beats are all in more than two cycles
    // before it must get ST_ERR_HOME, and one complete more than two cycles after it must start
    // a new acquire.
    task test_grant_error_race();
      int seen[int];
      int seen_complete[int];
      int errors_at[int];
      int lagging_early = 0;
      start_test();
      for (int round = 0; round < 3; round++)
        for (int delta = -8; delta <= 8; delta++) begin
          line_addr_t line = line_at(5300 + 20 * round + delta + 8);
          int unsigned acquires = env.cnt_acquire;
          int unsigned errors_before = env.model.grant_errors.size();
          bit ordered = 1'($urandom_range(0, 1));
          fl_req first;
          fl_req probe;
          fl_req late;
          longint t_release;
          longint t_error;
          longint sent_at;
          int offset;
          int complete;
          env.hold_line[line] = 1'b1;
          env.latency_of_line[line] = 20;
          env.force_error[line] = 1;
          first = submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
          while (env.cnt_acquire == acquires) @(posedge vif.clk);
          cycles(30);

          // Round 1 sends a lane-wise probe, which carries two operand beats, and round 2 a
          // scalar probe whose beat follows its header by four cycles
          if (round == 1) probe = make_vec(2, OP_ADD, 1'b1, SZ_8, line, 64'hFF00, '1, ordered);
          else probe = make_scalar(2, OP_XOR, 1'b1, SZ_4, {line, 6'd12}, 128'h5A, '0, ordered);
          t_release = env.now + 20;
          if (round == 2) env.dat_lag_pct = 100;
          if (delta < 0) begin
            wait_until(t_release + delta - 1);
            void'(submit(probe));
            fork
              begin
                wait_sent(probe, sent_at);
                cycles(3);
                env.dat_lag_pct = 0;
              end
            join_none
            wait_until(t_release);
            env.hold_line.delete(line);
          end else begin
            wait_until(t_release);
            env.hold_line.delete(line);
            wait_until(t_release + delta - 1);
            void'(submit(probe));
            wait_sent(probe, sent_at);
            cycles(3);
            env.dat_lag_pct = 0;
          end
          wait_done(first);
          wait_done(probe);
          late = submit(make_scalar(3, OP_ADD, 1'b1, SZ_8, {line, 6'd8}, 128'h2));
          wait_done(late);
          expect_status(first, ST_ERR_HOME);
          expect_status(late, ST_OK);
          if (env.model.grant_errors.size() != errors_before + 1) begin
            env.error($sformatf("delta %0d: %0d grant errors logged, expected 1", delta,
                                env.model.grant_errors.size() - errors_before));
            continue;
          end
          t_error = env.model.grant_errors[errors_before].t;
          offset = int'(probe.t_sent - t_error);
          complete = int'(probe.t_complete() - t_error);
          seen[offset]++;
          seen_complete[complete]++;
          if (env.trace)
            $display("fl_tb: round %0d header %0d complete %0d from the grant error, %s", round,
                     offset, complete, probe.rsp.status.name());
          if (probe.done && probe.rsp.status == ST_ERR_HOME) errors_at[complete]++;
          if (complete > offset && complete < -2) lagging_early++;
          if (complete < -2 && probe.done && probe.rsp.status != ST_ERR_HOME)
            env.error($sformatf("%s: complete %0d cycles before the grant error (header %0d), answered %s",
                                fl_ref_model::req_name(probe), -complete, -offset,
                                probe.rsp.status.name()));
          if (complete > 2 && probe.done && probe.rsp.status == ST_ERR_HOME)
            env.error($sformatf("%s: complete %0d cycles after the grant error, answered ST_ERR_HOME",
                                fl_ref_model::req_name(probe), complete));
        end

      // An ordered probe held behind its stream's earlier request to a line whose grant is
      // withheld, so it is still waiting when the grant error of its own line arrives
      for (int trial = 0; trial < 4; trial++) begin
        line_addr_t line = line_at(5400 + 2 * trial);
        line_addr_t blocker = line_at(5401 + 2 * trial);
        fl_req first;
        fl_req ahead;
        fl_req probe;
        env.hold_line[line] = 1'b1;
        env.hold_line[blocker] = 1'b1;
        env.force_error[line] = 1;
        first = submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
        ahead = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {blocker, 6'd0}, 128'h1, '0, 1'b1));
        probe = submit(make_scalar(2, OP_XOR, trial % 2 == 0, SZ_4, {line, 6'(4 * trial)}, 128'h3, '0,
                                   1'b1));
        cycles(150);
        env.hold_line.delete(line);
        cycles(20 * trial);
        env.hold_line.delete(blocker);
        wait_done(first);
        wait_done(ahead);
        wait_done(probe);
        expect_status(first, ST_ERR_HOME);
        expect_status(ahead, ST_OK);
        expect_status(probe, ST_ERR_HOME);
      end

      foreach (seen[k]) $display("fl_tb: probe header %0d cycles from the grant error: %0d trials", k,
                                 seen[k]);
      foreach (seen_complete[k])
        $display("fl_tb: probe complete %0d cycles from the grant error: %0d trials, %0d ST_ERR_HOME",
                 k, seen_complete[k], errors_at.exists(k) ? errors_at[k] : 0);
      for (int k = -6; k <= 6; k++)
        if ((k < -2 || k > 2) && !seen.exists(k))
          env.error($sformatf("cover: no probe header %0d cycles from the grant error", k));
      if (lagging_early == 0)
        env.error("cover: no probe with a lagging beat complete more than two cycles ahead");
      finish_test();
    endtask

    // Requests complete three or more cycles before the grant error of their line, so each
    // is accepted before the D transfer and must get ST_ERR_HOME. The probe goes first and
    // the held grant is let go a chosen number of cycles after it is complete. Shapes: a
    // scalar with its beat beside the header, a scalar whose beat lags, a lane-wise add and
    // a store form.
    localparam int OFFSETS = 1000;

    task test_grant_error_early();
      int unsigned tried[int];
      int unsigned refused[int];
      int unsigned trials = 0;
      logic [31:0] logged;
      string shape_name[4] = '{"scalar", "lagging beat", "lane-wise", "store"};
      start_test();
      write_reg(REG_ERR_STATUS, 32'h1);
      for (int shape = 0; shape < 4; shape++)
        for (int wait_cycles = 0; wait_cycles <= 9; wait_cycles++) begin
          line_addr_t line = line_at(5600 + 12 * shape + wait_cycles);
          int unsigned acquires = env.cnt_acquire;
          int unsigned errors_before = env.model.grant_errors.size();
          fl_req first;
          fl_req probe;
          fl_req late;
          longint sent_at;
          longint release_at;
          int complete;
          int header;

          env.hold_line[line] = 1'b1;
          env.latency_of_line[line] = 20;
          env.force_error[line] = 1;
          first = submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
          while (env.cnt_acquire == acquires) @(posedge vif.clk);
          cycles(30);

          unique case (shape)
            0: probe = make_scalar(2, OP_XOR, 1'b1, SZ_4, {line, 6'd12}, 128'h5A, '0,
                                   1'($urandom_range(0, 1)));
            1: probe = make_scalar(3, OP_SWAP, 1'b1, SZ_2, {line, 6'd30}, 128'h1234, '0,
                                   1'($urandom_range(0, 1)));
            2: probe = make_vec(4, OP_ADD, 1'b1, SZ_8, line, 64'hFF00_0000_0000_FF00, '1,
                                1'($urandom_range(0, 1)));
            default: probe = make_scalar(5, OP_SET, 1'b0, SZ_8, {line, 6'd48}, 128'h80);
          endcase

          // The lagging beat leaves two to four cycles after its header
          if (shape == 1) env.dat_lag_pct = 100;
          void'(submit(probe));
          wait_sent(probe, sent_at);
          if (shape == 1) begin
            cycles($urandom_range(1, 3));
            env.dat_lag_pct = 0;
          end
          while (probe.t_beats == 0 && env.now - sent_at < 50) @(posedge vif.clk);

          // Let the grant go just after an edge, so the home model sees it at the next one and
          // D transfers one edge later, wait_cycles + 2 cycles after the probe is complete
          release_at = probe.t_complete() + longint'(wait_cycles);
          wait_until(release_at);
          #1;
          env.hold_line.delete(line);

          wait_done(first);
          wait_done(probe);
          late = submit(make_scalar(6, OP_ADD, 1'b1, SZ_8, {line, 6'd8}, 128'h2));
          wait_done(late);
          expect_status(first, ST_ERR_HOME);
          expect_status(late, ST_OK);
          if (env.model.grant_errors.size() != errors_before + 1) begin
            env.error($sformatf("%s probe, wait %0d: %0d grant errors logged, expected 1",
                                shape_name[shape], wait_cycles,
                                env.model.grant_errors.size() - errors_before));
            continue;
          end
          trials++;
          complete = int'(probe.t_complete() - env.model.grant_errors[errors_before].t);
          header = int'(probe.t_sent - env.model.grant_errors[errors_before].t);
          if (env.trace)
            $display("fl_tb: %s probe, header %0d and complete %0d from the grant error, %s",
                     shape_name[shape], header, complete, probe.rsp.status.name());
          if (!probe.done) continue;
          tried[OFFSETS * shape + complete]++;
          if (probe.rsp.status == ST_ERR_HOME) refused[OFFSETS * shape + complete]++;
          if (complete < -2 && probe.rsp.status != ST_ERR_HOME)
            env.error($sformatf("%s: header %0d and last beat %0d cycles before the grant error, answered %s",
                                fl_ref_model::req_name(probe), -header, -complete,
                                probe.rsp.status.name()));
          if (complete > 2 && probe.rsp.status == ST_ERR_HOME)
            env.error($sformatf("%s: complete %0d cycles after the grant error, answered ST_ERR_HOME",
                                fl_ref_model::req_name(probe), complete));
        end

      // Every shape reaches the edge of the window and the cycles beyond it
      for (int shape = 0; shape < 4; shape++) begin
        for (int k = -16; k <= 16; k++)
          if (tried.exists(OFFSETS * shape + k))
            $display("fl_tb: %s probe complete %0d cycles from the grant error: %0d trials, %0d ST_ERR_HOME",
                     shape_name[shape], k, tried[OFFSETS * shape + k],
                     refused.exists(OFFSETS * shape + k) ? refused[OFFSETS * shape + k] : 0);
        for (int k = -8; k <= -3; k++)
          if (!tried.exists(OFFSETS * shape + k))
            env.error($sformatf("cover: no %s probe complete %0d cycles before the grant error",
                                shape_name[shape], -k));
      end

      // One log entry per grant error, however many requests it answers
      read_reg(REG_ERR_COUNT, logged);
      if (logged != trials)
        env.error($sformatf("ERR_COUNT %0d after %0d grant errors with two waiting requests each",
                            logged, trials));
      finish_test();
    endtask

    // Owed credits are granted round the requesters in the order of their first RETRY, one
    // credit per turn. Four requesters are retried in a fixed order while every tracker is
    // pinned, then the trackers free together and the grants must follow the rotation.
    task test_retry_grant_rotation();
      fl_req pinned[$];
      fl_req retried[$];
      int unsigned order[8] = '{4, 2, 4, 3, 4, 3, 6, 4};
      int unsigned rotation[$];
      int unsigned owed[int];
      int unsigned expected[$];
      int unsigned first_grant;
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b0, pinned, 5700);
      foreach (order[i]) env.requester(order[i]).hold_resend = 1'b1;

      // One request at a time, so ingress decides them in this order
      foreach (order[i]) begin
        int unsigned rid = order[i];
        fl_req r = submit(make_scalar(rid, OP_ADD, 1'(i % 2), SZ_8,
                                      {line_at(5800 + i), 6'(8 * (i % 8))}, 128'(i + 1), '0,
                                      i % 3 == 0));
        while (r.retries == 0 && !r.done && env.now < max_cycles) @(posedge vif.clk);
        if (r.done) env.error($sformatf("%s accepted while every tracker was pinned",
                                        fl_ref_model::req_name(r)));
        retried.push_back(r);
        if (!owed.exists(rid)) begin
          owed[rid] = 0;
          rotation.push_back(rid);
        end
        owed[rid]++;
      end
      cycles(20);
      if (env.grant_log.size() != 0)
        env.error($sformatf("%0d credits granted with no tracker free", env.grant_log.size()));

      // Head of the rotation gets one credit and goes to the tail while still owed
      while (rotation.size() > 0) begin
        int unsigned rid = rotation.pop_front();
        expected.push_back(rid);
        owed[rid]--;
        if (owed[rid] > 0) rotation.push_back(rid);
      end

      first_grant = env.grant_log.size();
      release_holds();
      while (env.grant_log.size() < first_grant + expected.size() && env.now < max_cycles)
        @(posedge vif.clk);
      cycles(20);
      if (env.grant_log.size() != first_grant + expected.size())
        env.error($sformatf("%0d credit grants for %0d RETRY flits", env.grant_log.size() - first_grant,
                            expected.size()));
      foreach (expected[i])
        if (first_grant + i < env.grant_log.size() && env.grant_log[first_grant + i] != expected[i]) begin
          env.error($sformatf("credit grants went to %p, expected %p", env.grant_log, expected));
          break;
        end
      foreach (order[i]) env.requester(order[i]).hold_resend = 1'b0;
      wait_idle();
      foreach (retried[i]) expect_status(retried[i], ST_OK);
      finish_test();
    endtask

    // A resend that ingress refuses still uses up its granted credit, so the requester's
    // unsent count and the reserved tracker are given back. A forged credit changes nothing.
    task test_retry_refused_resend();
      fl_req pinned[$];
      fl_req poisoned;
      fl_req malformed;
      fl_req after;
      fl_req extra[$];
      fl_req waiting;
      fl_req forged;
      fl_requester q;
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b0, pinned, 6000);
      q = env.requester(2);
      q.hold_resend = 1'b1;
      poisoned = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(6100), 6'd0}, 128'h1, '0,
                                    1'b1));
      malformed = submit(make_vec(2, OP_XOR, 1'b1, SZ_4, line_at(6101), 64'h0000_FFFF_0000_00F0,
                                  '1, 1'b1));
      while ((poisoned.retries == 0 || malformed.retries == 0) && env.now < max_cycles)
        @(posedge vif.clk);

      // The resends are refused under the poison rule and the format rule
      poisoned.poison[0] = 4'b0001;
      malformed.flit.mask = 64'h0000_FFFF_0000_00F8;

      // Two trackers free, both reserved for the credits granted to rid 2
      env.hold_line[line_at(6000)] = 1'b0;
      env.hold_line[line_at(6001)] = 1'b0;
      while (q.grants < 2 && env.now < max_cycles) @(posedge vif.clk);
      cycles(20);
      q.hold_resend = 1'b0;
      wait_done(poisoned);
      wait_done(malformed);
      expect_status(poisoned, ST_ERR_POISON);
      expect_status(malformed, ST_ERR_UNSUPPORTED);
      cycles(20);

      // Nothing is left unsent or reserved, so an ordered request is taken at once
      after = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(6102), 6'd0}, 128'h3, '0, 1'b1));
      wait_done(after);
      if (after.retries != 0)
        env.error("ordered request retried after its refused predecessors used up their credits");
      expect_status(after, ST_OK);

      // Both freed trackers are open to newcomers
      for (int i = 0; i < 2; i++) begin
        env.hold_line[line_at(6110 + i)] = 1'b1;
        extra.push_back(submit(make_scalar(3, OP_ADD, 1'b0, SZ_8, {line_at(6110 + i), 6'd0},
                                           128'h1)));
      end
      cycles(60);
      foreach (extra[i])
        if (extra[i].retries != 0)
          env.error($sformatf("request %0d of 2 retried with two trackers freed by refused resends",
                              i));

      // A forged credit while rid 4 waits for a real one is refused and leaves its counts
      waiting = submit(make_scalar(4, OP_ADD, 1'b1, SZ_8, {line_at(6120), 6'd0}, 128'h4, '0, 1'b1));
      while (waiting.retries == 0 && !waiting.done && env.now < max_cycles) @(posedge vif.clk);
      if (waiting.done) env.error("request accepted with every tracker pinned");
      forged = make_scalar(4, OP_ADD, 1'b1, SZ_8, {line_at(6121), 6'd0}, 128'h5);
      forged.flit.credit = 1'b1;
      forged.credit_forged = 1'b1;
      wait_done(submit(forged));
      expect_status(forged, ST_ERR_UNSUPPORTED);
      release_holds();
      wait_idle();
      expect_status(waiting, ST_OK);
      finish_test();
    endtask

    // Lines whose operations left them unchanged go back clean. Each group takes its lines
    // with one kind of request that changes nothing (READ, a failed CAS, refusals on a
    // poisoned chunk, DRAIN outside accumulate mode). Half of each group is recalled and the
    // rest is evicted by a walk of other lines. A control group adds and must go back dirty.
    typedef enum int {
      GROUP_READ,
      GROUP_CAS_FAIL,
      GROUP_POISON,
      GROUP_DRAIN,
      GROUP_CHANGED
    } release_group_e;

    task test_release_clean();
      release_group_e group_of[line_addr_t];
      int unsigned evicted[5] = '{default: 0};
      int unsigned recalled[5] = '{default: 0};
      int unsigned walk = 0;
      int unsigned from_log;
      string group_name[5] = '{"READ", "failed CAS", "poisoned chunk", "DRAIN", "add"};
      bit drain_built;
      start_test();
      drain_built = has_fp && features[1];
      from_log = env.c_log.size();
      for (int round = 0; round < 2; round++) begin
        line_addr_t lines[$];
        for (int g = 0; g < 5; g++)
          for (int i = 0; i < 4; i++) begin
            line_addr_t line = line_at(6200 + 100 * round + 10 * g + i);
            release_group_e group = release_group_e'(g);
            if (group == GROUP_DRAIN && !drain_built) continue;
            group_of[line] = group;
            lines.push_back(line);
            if (group == GROUP_POISON) env.force_poison[line] = 8'h01 << (2 * i);
            for (int k = 0; k < 3; k++) begin
              fl_req r;
              unique case (group)
                GROUP_READ: r = make_req(1 + k, OP_READ, 1'b1, size_e'(3 * k), {line, 6'd0});
                // A random compare value misses the line's bytes except by a fluke of 2^-32
                GROUP_CAS_FAIL: r = make_scalar(1 + k, OP_CAS, 1'(k % 2), size_e'(k + 2),
                                                {line, 6'd16},
                                                {$urandom(), $urandom(), $urandom(), $urandom()},
                                                128'h77);
                GROUP_POISON: r = make_vec(1 + k, OP_SET, 1'(k % 2), SZ_8, line,
                                           64'hFF << (16 * i), '1);
                GROUP_DRAIN: r = make_req(1 + k, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0});
                default: r = make_scalar(1 + k, OP_ADD, 1'b1, SZ_8, {line, 6'(8 * k)}, 128'h1);
              endcase
              void'(submit(r));
            end
          end
        wait_idle();

        // Recall half, then walk 40 lines of READs through the 32 slots to evict the rest
        foreach (lines[i]) if (i % 2 == 0) env.recall_request[lines[i]] = 1'b1;
        cycles(150);
        for (int i = 0; i < 40; i++)
          void'(submit(make_req(5, OP_READ, 1'b1, SZ_8, {line_at(6500 + walk++), 6'd0})));
        wait_idle();
        cycles(100);
      end

      for (int i = from_log; i < env.c_log.size(); i++) begin
        home_c_t c = env.c_log[i];
        release_group_e group;
        if (!group_of.exists(c.line) || c.kind == HC_RACK_NOTHELD) continue;
        group = group_of[c.line];
        if (c.kind inside {HC_RACK_DATA, HC_RACK_CLEAN}) recalled[group]++;
        else evicted[group]++;
        if (group == GROUP_CHANGED) begin
          if (!(c.kind inside {HC_WB_DIRTY, HC_RACK_DATA}))
            env.error($sformatf("line 0x%0h went back %s after adds changed it", c.line,
                                c.kind.name()));
        end else if (!(c.kind inside {HC_EVICT_CLEAN, HC_RACK_CLEAN})) begin
          env.error($sformatf("line 0x%0h went back %s, but only %s requests reached it", c.line,
                              c.kind.name(), group_name[group]));
        end
      end
      for (int g = 0; g < 5; g++) begin
        if (g == GROUP_DRAIN && !drain_built) continue;
        $display("fl_tb: %s lines: %0d evicted, %0d recalled", group_name[g], evicted[g],
                 recalled[g]);
        if (evicted[g] == 0 || recalled[g] == 0)
          env.error($sformatf("cover: %s lines were not both evicted and recalled", group_name[g]));
      end
      finish_test();
    endtask

    // Responses made at ingress leave RSP in the order ingress decided them. With every
    // tracker pinned, two requesters send bursts that mix requests bound for RETRY with
    // format refusals, poisoned operands and forged credits while RSP credits trickle back.
    task test_ingress_response_order();
      fl_req pinned[$];
      fl_req burst[$];
      fl_req by_port[$];
      int unsigned kinds[4] = '{default: 0};
      longint last = 0;
      start_test();
      write_reg(REG_CTRL, 8);
      pin_trackers(1, 1'b0, pinned, 6600);
      for (int rid = 2; rid <= 3; rid++) env.requester(rid).hold_resend = 1'b1;
      env.rsp_credit_pct = 20;
      for (int i = 0; i < 40; i++) begin
        int unsigned rid = 2 + $urandom_range(0, 1);
        line_addr_t line = line_at(6700 + i % 5);
        int unsigned kind = i == 0 ? 3 : $urandom_range(0, 3);
        fl_req r;
        unique case (kind)
          0: r = make_scalar(rid, OP_ADD, 1'b1, SZ_8, {line, 6'd4}, 128'h1);
          1: begin
            r = make_vec(rid, OP_XOR, 1'($urandom_range(0, 1)), SZ_8, line, '1, '1);
            r.poison[$urandom_range(0, 1)] = 4'h2;
          end
          2: begin
            r = make_scalar(rid, OP_SET, 1'b1, SZ_4, {line, 6'd8}, 128'h1);
            r.flit.credit = 1'b1;
            r.credit_forged = 1'b1;
          end
          default: r = make_scalar(rid, OP_ADD, 1'($urandom_range(0, 1)), SZ_8, {line, 6'd0},
                                   128'(i + 1), '0, 1'($urandom_range(0, 1)));
        endcase
        kinds[kind]++;
        burst.push_back(submit(r));
      end
      foreach (burst[i])
        while (burst[i].retries == 0 && !burst[i].done && env.now < max_cycles) @(posedge vif.clk);
      $display("fl_tb: %0d misaligned, %0d poisoned, %0d forged credits, %0d for RETRY", kinds[0],
               kinds[1], kinds[2], kinds[3]);

      // Header order on REQ against the cycle of each ingress answer
      by_port = burst;
      by_port.sort(x) with (x.port_seq);
      foreach (by_port[i]) begin
        fl_req r = by_port[i];
        longint answered = r.retries > 0 ? r.t_retry : r.t_done;
        if (answered <= last) begin
          env.error($sformatf("%s answered at ingress in cycle %0d, after a later header was answered in cycle %0d",
                              fl_ref_model::req_name(r), answered, last));
          break;
        end
        last = answered;
      end

      env.rsp_credit_pct = 100;
      for (int rid = 2; rid <= 3; rid++) env.requester(rid).hold_resend = 1'b0;
      release_holds();
      wait_idle();
      finish_test();
    endtask

    // Recall acknowledges go ahead of writebacks and evictions of other lines. C is held
    // low while new lines push dirty lines out of a full buffer, then an idle line is
    // recalled and C opens. Only the message already valid on C may leave before the
    // acknowledge.
    task test_recall_ack_priority();
      int unsigned held_ahead = 0;
      int unsigned queued_behind = 0;
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 30;
      for (int trial = 0; trial < 4; trial++) begin
        line_addr_t target = line_at(7000 + 100 * trial + NUM_SLOT - 1);
        int unsigned start;
        int unsigned recalls;
        longint recalled_at;
        int ack = -1;
        int ahead = 0;
        for (int i = 0; i < NUM_SLOT; i++)
          void'(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {line_at(7000 + 100 * trial + i), 6'd0},
                                   128'h1)));
        wait_idle();
        wait_done(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {target, 6'd8}, 128'h1)));
        cycles(100);

        env.home_c_ready_pct = 0;
        start = env.c_log.size();
        for (int i = 0; i < 4 + 2 * trial; i++)
          void'(submit(make_scalar(3, OP_ADD, 1'b0, SZ_8, {line_at(7050 + 100 * trial + i), 6'd0},
                                   128'h1)));
        cycles(150);
        recalls = env.cnt_recall;
        env.recall_request[target] = 1'b1;
        while (env.cnt_recall == recalls && env.now < max_cycles) @(posedge vif.clk);
        recalled_at = env.now;
        cycles(30);
        env.home_c_ready_pct = 100;
        wait_idle();
        cycles(50);

        // Releases of other lines that left after the recall was taken on B
        for (int i = start; i < env.c_log.size(); i++) begin
          if (env.c_log[i].line == target) begin
            ack = i;
            break;
          end
          if (env.c_log_time[i] > recalled_at) ahead++;
        end
        if (ack < 0) begin
          env.error($sformatf("trial %0d: no recall acknowledge for line 0x%0h", trial, target));
          continue;
        end

        // A release of the recalled line itself that was already valid on C is answered
        // RACK_NOTHELD after it, which is not the case sought
        if (!(env.c_log[ack].kind inside {HC_RACK_DATA, HC_RACK_CLEAN})) begin
          $display("fl_tb: trial %0d: line 0x%0h left by %s before its recall", trial, target,
                   env.c_log[ack].kind.name());
          continue;
        end
        if (ahead > 1)
          env.error($sformatf("trial %0d: %0d releases of other lines left C after the recall of line 0x%0h and ahead of its acknowledge",
                              trial, ahead, target));
        held_ahead += ahead;
        for (int i = ack + 1; i < env.c_log.size(); i++)
          if (env.c_log_time[i] <= env.c_log_time[ack] + 8 &&
              env.c_log[i].kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN})
            queued_behind++;
      end
      $display("fl_tb: %0d releases ahead of the recall acknowledges, %0d right behind them",
               held_ahead, queued_behind);
      if (queued_behind < 4)
        env.error($sformatf("cover: only %0d releases of other lines were waiting behind the recall acknowledges",
                            queued_behind));
      finish_test();
    endtask

    // Recall storms while C is held

    fl_req storm_reqs[$];
    int unsigned storm_kinds = 5;
    int unsigned storm_kind_count[5];
    int unsigned storm_never_held = 0;

    // Last time the testbench used each line, from the storm's own requests
    function longint last_use(line_addr_t line);
      longint t = -1;
      foreach (storm_reqs[i])
        if (storm_reqs[i].flit.addr[PADDR_W-1:6] == line) begin
          longint u = storm_reqs[i].done ? storm_reqs[i].t_done : env.now;
          if (u > t) t = u;
        end
      return t;
    endfunction

    // One recall of a line that is owned, owned and least recently used (so likely to be
    // evicted next), releasing on C, just released, or never held
    task storm_recall();
      int unsigned kind = $urandom_range(0, storm_kinds - 1);
      line_addr_t line;
      line_addr_t owned[$];
      bit found = 1'b0;
      foreach (env.owned_lines[l]) owned.push_back(l);
      if (kind == 2 && !env.c_valid_release) kind = 1;
      if (kind <= 1 && owned.size() == 0) kind = 4;
      unique case (kind)
        0: line = owned[$urandom_range(0, owned.size() - 1)];
        1: begin
          longint oldest = -1;
          foreach (owned[i]) begin
            longint t = last_use(owned[i]);
            if (!found || t < oldest) begin
              line = owned[i];
              oldest = t;
              found = 1'b1;
            end
          end
        end
        2: line = env.c_valid_line;
        3: begin
          for (int i = env.c_log.size() - 1; i >= 0 && i >= env.c_log.size() - 8; i--)
            if (env.c_log[i].kind != HC_RACK_NOTHELD && !env.owned_lines.exists(env.c_log[i].line)) begin
              line = env.c_log[i].line;
              found = 1'b1;
              break;
            end
          if (!found) kind = 4;
        end
        default: ;
      endcase
      if (kind == 4) line = line_at(8900 + storm_never_held++);
      storm_kind_count[kind]++;
      if (kind <= 2) env.recall_request[line] = 1'b1;
      else env.stray_recall[line] = 1'b1;
    endtask

    task storm_burst(int unsigned count);
      for (int i = 0; i < count; i++) begin
        storm_recall();
        cycles($urandom_range(1, 4));
      end
    endtask

    // Per-line order of C. A recall taken while the home still records the line as owned is
    // answered by RACK_DATA or RACK_CLEAN, unless a release of the line was already valid on
    // C when the recall was taken, which must then leave first and be followed by
    // RACK_NOTHELD.
    task check_c_order(output int unsigned release_then_not_held);
      release_then_not_held = 0;
      foreach (env.recall_log[r]) begin
        line_addr_t line = env.recall_log[r];
        longint taken = env.recall_log_time[r];
        int first = -1;
        int second = -1;
        for (int i = 0; i < env.c_log.size(); i++) begin
          if (env.c_log[i].line != line || env.c_log_time[i] <= taken) continue;
          if (first < 0) first = i;
          else begin
            second = i;
            break;
          end
        end
        if (first < 0) begin
          env.error($sformatf("recall of line 0x%0h taken at %0d has no C message after it", line,
                              taken));
          continue;
        end
        if (!env.recall_log_owned[r]) begin
          if (env.c_log[first].kind != HC_RACK_NOTHELD)
            env.error($sformatf("recall of line 0x%0h taken at %0d while not held is answered by %s",
                                line, taken, env.c_log[first].kind.name()));
          continue;
        end
        unique case (env.c_log[first].kind)
          HC_RACK_DATA, HC_RACK_CLEAN: ;
          HC_WB_DIRTY, HC_EVICT_CLEAN: begin
            if (env.c_log_valid_time[first] > taken)
              env.error($sformatf("%s of line 0x%0h valid on C at %0d, after its recall was taken at %0d, instead of the recall acknowledge",
                                  env.c_log[first].kind.name(), line, env.c_log_valid_time[first],
                                  taken));
            if (second < 0 || env.c_log[second].kind != HC_RACK_NOTHELD)
              env.error($sformatf("%s of line 0x%0h taken on C after its recall at %0d is not followed by RACK_NOTHELD",
                                  env.c_log[first].kind.name(), line, taken));
            else release_then_not_held++;
          end
          default:
            env.error($sformatf("recall of line 0x%0h taken at %0d while owned is answered by %s first",
                                line, taken, env.c_log[first].kind.name()));
        endcase
      end
    endtask

    // Releases that leave ahead of recall acknowledges after a long stall of C. A stretch
    // counts when C ready was low for RECALL_BOUND cycles or more and no recall was taken on
    // B in its last RECALL_BOUND cycles, so every recall still open at its end has its
    // acknowledge ready. We count the writebacks and evictions of any line taken after the
    // stretch. At most one may leave before the first acknowledge, and before the
    // acknowledge of a recall that was open alone, and at most three before any other.
    task check_ack_order(output int unsigned checked, output int unsigned storms,
                         output int unsigned behind);
      checked = 0;
      storms = 0;
      behind = 0;
      foreach (env.c_held_end[k]) begin
        longint stop = env.c_held_end[k];
        int open_recall[$];
        int ack_of[$];
        int next_ack = -1;
        int last_ack = -1;
        bit late_recall = 1'b0;
        int unsigned ahead;
        foreach (env.recall_log_time[r])
          if (env.recall_log_time[r] <= stop && env.recall_log_time[r] > stop - longint'(RECALL_BOUND))
            late_recall = 1'b1;
        if (late_recall) continue;

        // Recalls open at the end of the stretch and the C message that answers each
        foreach (env.recall_log[r]) begin
          int ack = -1;
          if (env.recall_log_time[r] > stop) break;
          for (int i = 0; i < env.c_log.size(); i++)
            if (env.c_log[i].line == env.recall_log[r] && env.c_log_time[i] > env.recall_log_time[r] &&
                env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD}) begin
              ack = i;
              break;
            end
          if (ack < 0 || env.c_log_time[ack] <= stop) continue;
          open_recall.push_back(r);
          ack_of.push_back(ack);
          if (ack > last_ack) last_ack = ack;
        end
        if (open_recall.size() == 0) continue;
        checked++;
        if (open_recall.size() > 1) storms++;

        // The first acknowledge of any recall after the stretch
        for (int i = 0; i < env.c_log.size() && next_ack < 0; i++)
          if (env.c_log_time[i] > stop &&
              env.c_log[i].kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD})
            next_ack = i;
        ahead = 0;
        for (int i = 0; i < next_ack; i++)
          if (env.c_log_time[i] > stop && env.c_log[i].kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN})
            ahead++;
        if (ahead > 1)
          env.error($sformatf("%0d releases left C ahead of the first recall acknowledge after C was held from %0d to %0d with %0d recalls open, at most 1 allowed",
                              ahead, env.c_held_start[k], stop, open_recall.size()));

        foreach (open_recall[j]) begin
          int unsigned limit = open_recall.size() == 1 ? 1 : 3;
          ahead = 0;
          for (int i = 0; i < ack_of[j]; i++)
            if (env.c_log_time[i] > stop && env.c_log[i].kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN})
              ahead++;
          if (ahead > limit)
            env.error($sformatf("%0d releases left C ahead of %s of line 0x%0h (recall taken at %0d, C held from %0d to %0d, %0d recalls open), at most %0d allowed",
                                ahead, env.c_log[ack_of[j]].kind.name(), env.recall_log[open_recall[j]],
                                env.recall_log_time[open_recall[j]], env.c_held_start[k], stop,
                                open_recall.size(), limit));
        end

        // Releases waiting behind the acknowledges, which show that the stall filled the queue
        for (int i = last_ack + 1; i < env.c_log.size() && env.c_log_time[i] <= env.c_log_time[last_ack] + 8; i++)
          if (env.c_log[i].kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN}) behind++;
      end
    endtask

    task test_recall_storm_c_held();
      int unsigned rounds = 30;
      int unsigned per_round = 160;
      int unsigned release_then_not_held;
      int unsigned stretches;
      int unsigned storms;
      int unsigned behind;
      start_test();
      void'($value$plusargs("rounds=%d", rounds));
      // Narrowing a failure down: 2 recalls only lines the home records as owned
      void'($value$plusargs("storm_kinds=%d", storm_kinds));
      env.home_latency_min = 20;
      env.home_latency_max = 60;
      env.recall_bound_c_ready_only = 1'b1;
      for (int round = 0; round < rounds; round++) begin
        // New requests over more lines than the buffer holds, so lines keep being evicted
        for (int i = 0; i < per_round; i++) begin
          int unsigned rid = 1 + $urandom_range(0, 3);
          line_addr_t line = line_at(8200 + $urandom_range(0, 55));
          storm_reqs.push_back(submit(random_int_op(rid, line, $urandom_range(0, 99) < 20, 10,
                                                    20)));
        end

        // C open, with a few recalls whose bound is checked
        env.home_c_ready_pct = 100;
        env.core_rate_permille = 4;
        cycles($urandom_range(40, 160));
        storm_burst($urandom_range(1, 4));
        cycles($urandom_range(40, 160));

        // C held while evictions pile up behind it, then one or two storms. The home's own
        // recalls stop, so none lands in the last RECALL_BOUND cycles of the stretch.
        env.home_c_ready_pct = 0;
        env.core_rate_permille = 0;
        cycles($urandom_range(10, 120));
        storm_burst($urandom_range(4, 12));
        if ($urandom_range(0, 1) == 1) begin
          cycles($urandom_range(5, 60));
          storm_burst($urandom_range(2, 8));
        end
        cycles(RECALL_BOUND + $urandom_range(40, 240));
      end
      env.home_c_ready_pct = 100;
      wait_idle();
      recall_all_lines("storm recall sweep");
      check_c_order(release_then_not_held);
      check_ack_order(stretches, storms, behind);
      $display("fl_tb: storm recalls of %0d owned, %0d least recently used, %0d releasing on C, %0d just released, %0d never held lines",
               storm_kind_count[0], storm_kind_count[1], storm_kind_count[2], storm_kind_count[3],
               storm_kind_count[4]);
      $display("fl_tb: %0d releases followed by RACK_NOTHELD, recall bound checked on %0d recalls, %0d recalls saw C held (%0d of them past the bound)",
               release_then_not_held, env.cnt_bound_ready, env.cnt_bound_stalled,
               env.cnt_bound_unchecked);
      $display("fl_tb: %0d stretches of C held with recalls open at their end, %0d of them with several, %0d releases right behind the acknowledges",
               stretches, storms, behind);
      if (storms < rounds / 2)
        env.error($sformatf("cover: only %0d stretches of C held ended with several recalls open",
                            storms));
      if (behind < rounds / 2)
        env.error($sformatf("cover: only %0d releases were waiting behind the recall acknowledges",
                            behind));
      if (storm_kinds > 2 && release_then_not_held < 4)
        env.error($sformatf("cover: only %0d recalls met a release of their line on C",
                            release_then_not_held));
      if (env.cnt_bound_ready < 20)
        env.error($sformatf("cover: recall bound checked on only %0d recalls", env.cnt_bound_ready));
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "int_scalar": test_int_scalar();
        "int_vec": test_int_vec();
        "cas_sizes": test_cas_sizes();
        "read_sizes": test_read_sizes();
        "err_cases": test_err_cases();
        "fp_unsupported": test_fp_unsupported();
        "poison_operand": test_poison_operand();
        "poison_grant": test_poison_grant();
        "grant_error": test_grant_error();
        "hold_expire": test_hold_expire();
        "pinned_hot_line": test_pinned_hot_line();
        "recall_mid_chain": test_recall_mid_chain();
        "retry_vec_operands": test_retry_vec_operands();
        "recall_not_held": test_recall_not_held();
        "evict_pressure": test_evict_pressure();
        "dr01_same_line_gaps": test_dr01_same_line_gaps();
        "dr02_wb_slots": test_dr02_wb_slots();
        "dr03_grant_order": test_dr03_grant_order();
        "dr06_distinct_rate": test_dr06_distinct_rate();
        "dr07_ordered_retry": test_dr07_ordered_retry();
        "dr08_ordered_hot": test_dr08_ordered_hot();
        "dr12_recall_vs_evict": test_dr12_recall_vs_evict();
        "dr13_reset_partners": test_dr13_reset_partners();
        "reset_first_access": test_reset_first_access();
        "reset_port_rules": test_reset_port_rules();
        "r2_1_recall_after_grant": test_r2_1_recall_after_grant();
        "r2_2_grant_two_requesters": test_r2_2_grant_two_requesters();
        "r2_5_retry_no_lock": test_r2_5_retry_no_lock();
        "apb_regs": test_apb_regs();
        "err_log": test_err_log();
        "csr_counters": test_csr_counters();
        "target_int_latency": test_target_int_latency();
        "target_hot_line": test_target_hot_line();
        "hot_line_recall_rate": test_hot_line_recall_rate();
        "rand_traffic": test_rand_traffic();
        "rand_home100": test_rand_home100();
        "rand_reset": test_rand_reset();
        "rand_hot_lines": test_rand_hot_lines();
        "rand_backpressure": test_rand_backpressure();
        "rand_dato_starved": test_rand_dato_starved();
        "grant_during_hot_bank": test_grant_during_hot_bank();
        "rand_retry_storm": test_rand_retry_storm();
        "rand_recall_storm": test_rand_recall_storm();
        "m1_release_after_ack": test_m1_release_after_ack();
        "m2_ack_reuse": test_m2_ack_reuse();
        "m3_recall_each_grant": test_m3_recall_each_grant();
        "m4_ordered_free_tracker": test_m4_ordered_free_tracker();
        "m5_recall_sweep": test_m5_recall_sweep();
        "m6_retry_order": test_m6_retry_order();
        "p6_recall_at_issue": test_p6_recall_at_issue();
        "p7_release_same_bank": test_p7_release_same_bank();
        "recall_first_op_egress_held": test_recall_first_op_egress_held();
        "grant_error_race": test_grant_error_race();
        "grant_error_early": test_grant_error_early();
        "retry_grant_rotation": test_retry_grant_rotation();
        "retry_refused_resend": test_retry_refused_resend();
        "release_clean": test_release_clean();
        "ingress_response_order": test_ingress_response_order();
        "recall_ack_priority": test_recall_ack_priority();
        "recall_storm_c_held": test_recall_storm_c_held();
        default: begin
          $display("TEST %s FAIL unknown test", name);
          $fatal(1, "unknown test");
        end
      endcase
    endtask
  endclass

endpackage
