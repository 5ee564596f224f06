// Register tests over APB
package fl_reg_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;

  localparam fp_flags_t FLAG_NV = 5'b10000;
  localparam fp_flags_t FLAG_OF = 5'b00100;
  localparam fp_flags_t FLAG_NX = 5'b00001;

  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP32_TINY = 32'h3080_0000;
  localparam logic [31:0] FP32_MAX = 32'h7F7F_FFFF;
  localparam logic [31:0] FP32_SNAN = 32'h7F80_0001;
  localparam logic [15:0] FP16_60000 = 16'h7B53;

  // Monitor set of a line
  function automatic logic [7:0] set_of(line_addr_t line);
    return line[7:0] ^ line[15:8] ^ line[23:16] ^ line[31:24] ^ line[39:32] ^ {6'd0, line[41:40]};
  endfunction

  function automatic fl_req make_fp32(int unsigned rid, opcode_e op, bit fetch, line_addr_t line,
                                      int unsigned element, logic [31:0] value,
                                      round_mode_e rm = RM_RNE);
    fl_req r = make_scalar(rid, op, fetch, SZ_4, {line, 6'(4 * element)}, 128'(value));
    r.flit.fmt = FMT_FP32;
    r.flit.rm = rm;
    return r;
  endfunction

  function automatic fl_req make_acc32(int unsigned rid, line_addr_t line, int unsigned element,
                                       logic [31:0] value, round_mode_e rm = RM_RNE);
    fl_req r = make_fp32(rid, OP_FADD, 1'b0, line, element, value, rm);
    r.flit.acc = 1'b1;
    return r;
  endfunction

  function automatic fl_req make_acc16(int unsigned rid, line_addr_t line, int unsigned element,
                                       logic [15:0] value);
    fl_req r = make_scalar(rid, OP_FADD, 1'b0, SZ_2, {line, 6'(2 * element)}, 128'(value));
    r.flit.fmt = FMT_FP16;
    r.flit.rm = RM_RNE;
    r.flit.acc = 1'b1;
    return r;
  endfunction

  class fl_reg_tests extends fl_top_tests;
    // Sources of a flag that a clear can race
    typedef enum int {
      RACE_STICKY,
      RACE_DRAIN,
      RACE_ERROR
    } race_e;

    localparam int RACE_WINDOW = 60;

    // irq as seen in each cycle, sampled after the falling edge
    bit irq_log[longint];
    bit irq_sampler_on = 1'b0;

    // Access cycle of the last exact APB access
    longint access_cycle = 0;

    // Testbench counts at the last reset, and drains caused on purpose since then
    int unsigned count_base[NUM_COUNTERS];
    int unsigned drains_caused = 0;

    bit acc_built = 1'b0;
    line_addr_t race_line = '0;

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
      acc_built = has_fp;
      foreach (count_base[i]) count_base[i] = 0;
    endfunction

    // Common steps

    // Ends the access at the next rising edge
    task apb_release();
      @(posedge vif.clk);
      #1;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.pstrb = 4'h0;
      vif.pprot = 3'b000;
    endtask

    // One APB access driven on falling edges. With at set, the access phase falls in cycle
    // at, so a write takes effect at the rising edge inside that cycle and a read returns
    // the state of that cycle. The caller must be just past a falling edge to start at once.
    task apb_exact(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                   output logic [31:0] rdata, output bit err, input longint at = 0,
                   input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000);
      int unsigned waits = 0;
      if (at == 0) begin
        @(negedge vif.clk);
        #1;
      end else begin
        while (env.now < at - 1) begin
          @(negedge vif.clk);
          #1;
        end
        if (env.now != at - 1)
          env.error($sformatf("APB access meant for cycle %0d could start only in cycle %0d", at,
                              env.now + 1));
      end
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = prot;
      @(negedge vif.clk);
      #1;
      vif.penable = 1'b1;
      #1;
      while (!vif.pready && waits < 64) begin
        @(negedge vif.clk);
        #2;
        waits++;
      end
      if (waits != 0 && vif.rst_n)
        env.error($sformatf("APB access to 0x%03h took %0d wait states", addr, waits));
      rdata = vif.prdata;
      err = vif.pslverr;
      access_cycle = env.now;
      apb_release();
    endtask

    task read_exact(logic [11:0] addr, output logic [31:0] value);
      bit err;
      apb_exact(1'b0, addr, 32'h0, value, err);
      if (err) env.error($sformatf("PSLVERR reading 0x%03h", addr));
    endtask

    // A write the model does not hear about
    task write_raw(logic [11:0] addr, logic [31:0] value, longint at = 0);
      logic [31:0] unused;
      bit err;
      apb_exact(1'b1, addr, value, unused, err, at);
      if (err) env.error($sformatf("PSLVERR writing 0x%08h to 0x%03h", value, addr));
    endtask

    task expect_reg(logic [11:0] addr, logic [31:0] want, string what);
      logic [31:0] value;
      read_exact(addr, value);
      if (value !== want)
        env.error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value,
                            want));
    endtask

    task run(fl_req r);
      void'(submit(r));
      wait_done(r);
    endtask

    task start_irq_sampler();
      if (irq_sampler_on) return;
      irq_sampler_on = 1'b1;
      fork
        forever begin
          @(negedge vif.clk);
          #1;
          irq_log[env.now] = vif.irq;
        end
      join_none
    endtask

    // Testbench counts for each status counter, in the order of COUNTER_ADDRS
    function void counts_now(output int unsigned count[NUM_COUNTERS]);
      count[0] = env.model.commits;
      count[1] = env.cnt_retry;
      count[2] = env.cnt_acquire;
      count[3] = env.cnt_recall;
      count[4] = env.cnt_evict;
      count[5] = env.cnt_notice;
      count[6] = drains_caused;
      count[7] = env.model.sync.bar_wakes;
      count[8] = env.model.sync.mon_wake_count;
      count[9] = env.model.sync.broadcast_count;
    endfunction

    // The sync model clears its wake counts at a reset, so only the others need a base
    function void note_counter_base();
      counts_now(count_base);
      drains_caused = 0;
      count_base[6] = 0;
      for (int i = 7; i < NUM_COUNTERS; i++) count_base[i] = 0;
    endfunction

    function int unsigned counter_expected(int i);
      int unsigned count[NUM_COUNTERS];
      counts_now(count);
      return count[i] - count_base[i];
    endfunction

    // Reset between clock edges, with the testbench and model told
    task reset_now();
      @(negedge vif.clk);
      #2;
      vif.rst_n = 1'b0;
      env.note_reset();
      note_counter_base();
    endtask

    // Every counter against the testbench, while the unit is idle
    task check_counters(string when);
      logic [31:0] value;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read_exact(COUNTER_ADDRS[i], value);
        $display("fl_tb: %s %s = %0d, testbench %0d", when, COUNTER_NAMES[i], value,
                 counter_expected(i));
        if (value != counter_expected(i))
          env.error($sformatf("%s: %s reads %0d, testbench counted %0d", when, COUNTER_NAMES[i],
                              value, counter_expected(i)));
      end
    endtask

    // The barrier and monitor model judges responses and wakes only for units FEATURES names
    function void note_sync_features();
      env.model.sync.bar_present = features[2];
      env.model.sync.mon_present = features[3];
    endfunction

    function bit mapped(logic [11:0] addr, reg_desc_t regs[$]);
      foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
      return 1'b0;
    endfunction

    // 0xF in variant F and 0xC in variant I
    function logic [31:0] expected_features();
      return {28'd0, 1'b1, 1'b1, has_fp, has_fp};
    endfunction

    // Each unit FEATURES names must answer its own request exactly when its bit is set
    task probe_features();
      fl_req fp_op;
      fl_req acc_op;
      fl_req init;
      fl_req arm;
      fl_req disarm;
      bit acc_answered;
      line_addr_t line = line_at(6000);
      fp_op = make_fp32(1, OP_FADD, 1'b1, line, 0, FP32_ONE);
      acc_op = make_acc32(1, line_at(6001), 0, FP32_ONE);
      init = make_req(1, OP_BAR_INIT, 1'b0, SZ_1, '0);
      init.flit.arg = {13'd0, 11'd1, 8'd200};
      arm = make_req(1, OP_MON_ARM, 1'b0, SZ_1, {line_at(6002), 6'd0});
      disarm = make_req(1, OP_MON_DISARM, 1'b0, SZ_1, {line_at(6002), 6'd0});
      run(fp_op);
      run(acc_op);
      run(init);
      run(arm);
      run(disarm);
      wait_idle();
      acc_answered = acc_op.done && acc_op.rsp.status == ST_OK;
      if (fp_op.done && (fp_op.rsp.status == ST_OK) != features[0])
        env.error($sformatf("FEATURES[0] is %0d but an FP add was answered %s", features[0],
                            fp_op.rsp.status.name()));
      if (acc_op.done && acc_answered != features[1])
        env.error($sformatf("FEATURES[1] is %0d but an accumulate add was answered %s",
                            features[1], acc_op.rsp.status.name()));
      if (init.done && (init.rsp.status == ST_OK) != features[2])
        env.error($sformatf("FEATURES[2] is %0d but BAR_INIT was answered %s", features[2],
                            init.rsp.status.name()));
      if (arm.done && (arm.rsp.status == ST_OK) != features[3])
        env.error($sformatf("FEATURES[3] is %0d but MON_ARM was answered %s", features[3],
                            arm.rsp.status.name()));
      if (acc_answered != has_fp)
        env.error($sformatf("variant %s answered an accumulate add %s", has_fp ? "F" : "I",
                            acc_op.done ? acc_op.rsp.status.name() : "never"));
      $display("fl_tb: FEATURES 0x%08h, accumulate add %s", features,
               acc_op.done ? acc_op.rsp.status.name() : "unanswered");
    endtask

    // Reset values, read in the order of the map

    task test_reg_reset_values();
      reg_desc_t regs[$];
      logic [31:0] value;
      bit err;
      start_test();
      note_sync_features();
      register_map(regs, expected_features());
      if (fl_reg_id_value() != ID_VALUE || fl_reg_version_value() != VERSION_VALUE ||
          fl_reg_ctrl_reset() != HOLD_RESET)
        env.error("ID, VERSION or the CTRL reset value differs between the C header and the package");
      foreach (regs[i]) begin
        apb_exact(1'b0, regs[i].addr, 32'h0, value, err);
        if (err) env.error($sformatf("PSLVERR reading %s", regs[i].name));
        if (value !== regs[i].reset_value)
          env.error($sformatf("%s reads 0x%08h after reset, expected 0x%08h", regs[i].name, value,
                              regs[i].reset_value));
      end
      if (vif.irq !== 1'b0) env.error("irq_o set after reset");

      // The probes leave the unit with work done, so FEATURES is checked last
      probe_features();
      expect_reg(REG_FEATURES, expected_features(), "FEATURES against the build");
      finish_test();
    endtask

    // Access types of every register, unmapped and unaligned offsets, strobes

    task test_reg_access();
      reg_desc_t regs[$];
      logic [31:0] value;
      logic [31:0] seen_at_rest[int];
      bit err;
      logic [31:0] patterns[$];
      logic [3:0] partial[6] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8};
      start_test();
      note_sync_features();
      register_map(regs, expected_features());

      // Some traffic, a recall and a notice, so the counters are not zero
      for (int i = 0; i < 24; i++)
        void'(submit(make_scalar(1 + i % 3, OP_ADD, 1'(i % 2), SZ_8, {line_at(6100 + i % 6), 6'(8 * (i % 8))},
                                 128'(i + 1))));
      wait_idle();
      env.recall_request[line_at(6100)] = 1'b1;
      env.notice_request.push_back(line_at(6101));
      cycles(100);
      wait_idle();
      foreach (regs[i]) begin
        read_exact(regs[i].addr, value);
        seen_at_rest[int'(regs[i].addr)] = value;
      end
      if (seen_at_rest[int'(REG_CNT_COMMIT)] == 0 || seen_at_rest[int'(REG_CNT_ACQUIRE)] == 0)
        env.error("counters still zero after traffic, so the read-only check of counters is empty");

      // Read-only registers refuse writes and keep their value
      foreach (regs[i]) begin
        logic [31:0] old = seen_at_rest[int'(regs[i].addr)];
        if (regs[i].access != ACC_RO) continue;
        for (int k = 0; k < 3; k++) begin
          logic [31:0] data = k == 0 ? ~old : k == 1 ? 32'h0 : 32'hFFFF_FFFF;
          apb_exact(1'b1, regs[i].addr, data, value, err);
          if (!err) env.error($sformatf("write of 0x%08h to read-only %s without PSLVERR", data,
                                        regs[i].name));
          read_exact(regs[i].addr, value);
          if (value !== old)
            env.error($sformatf("write to read-only %s changed it from 0x%08h to 0x%08h",
                                regs[i].name, old, value));
        end
      end

      // Read-write registers hold what was written, in their own bits only
      patterns = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_0000, 32'h0000_FFFF};
      for (int b = 0; b < 32; b++) patterns.push_back(32'h1 << b);
      foreach (regs[i]) begin
        if (regs[i].access != ACC_RW) continue;
        foreach (patterns[p]) begin
          apb_exact(1'b1, regs[i].addr, patterns[p], value, err, 0, 4'hF, 3'(p));
          if (err) env.error($sformatf("PSLVERR writing 0x%08h to %s", patterns[p], regs[i].name));
          read_exact(regs[i].addr, value);
          if (value !== (patterns[p] & regs[i].writable))
            env.error($sformatf("%s reads 0x%08h after writing 0x%08h, expected 0x%08h",
                                regs[i].name, value, patterns[p], patterns[p] & regs[i].writable));
        end
        write_reg(regs[i].addr, regs[i].reset_value);
      end

      // Clear bits with nothing set stay clear, and writing 0 clears nothing
      foreach (regs[i]) begin
        if (regs[i].access != ACC_RW1C) continue;
        apb_exact(1'b1, regs[i].addr, 32'hFFFF_FFFF, value, err);
        if (err) env.error($sformatf("PSLVERR writing ones to %s", regs[i].name));
        read_exact(regs[i].addr, value);
        if (value !== 32'h0) env.error($sformatf("%s reads 0x%08h after writing ones", regs[i].name,
                                                 value));
      end

      // A logged error, then writes of 0 and refused partial writes leave it
      run(make_scalar(7, OP_ADD, 1'b1, SZ_8, {line_at(6110), 6'd4}, 128'h1));
      cycles(4);
      write_raw(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_ERR_STATUS, 32'h1, "ERR_STATUS after writing 0");
      foreach (partial[s]) begin
        apb_exact(1'b1, REG_ERR_STATUS, 32'hFFFF_FFFF, value, err, 0, partial[s]);
        if (!err) env.error($sformatf("ERR_STATUS write with pstrb 0x%0h without PSLVERR", partial[s]));
        apb_exact(1'b1, REG_CTRL, 32'h0000_0003, value, err, 0, partial[s]);
        if (!err) env.error($sformatf("CTRL write with pstrb 0x%0h without PSLVERR", partial[s]));
        apb_exact(1'b1, REG_STICKY_SEL, 32'h0000_0055, value, err, 0, partial[s]);
        if (!err) env.error($sformatf("STICKY_SEL write with pstrb 0x%0h without PSLVERR", partial[s]));
        apb_exact(1'b1, REG_IRQ_ENABLE, 32'h1, value, err, 0, partial[s]);
        if (!err) env.error($sformatf("IRQ_ENABLE write with pstrb 0x%0h without PSLVERR", partial[s]));
      end
      expect_reg(REG_ERR_STATUS, 32'h1, "ERR_STATUS after refused partial writes");
      expect_reg(REG_ERR_COUNT, 32'h1, "ERR_COUNT after refused partial writes");
      expect_reg(REG_CTRL, 32'(HOLD_RESET), "CTRL after refused partial writes");
      expect_reg(REG_STICKY_SEL, 32'h0, "STICKY_SEL after refused partial writes");
      expect_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after refused partial writes");
      write_reg(REG_ERR_STATUS, 32'h1);

      // Unaligned offsets of mapped registers
      foreach (regs[i])
        for (int low = 1; low < 4; low++) begin
          logic [11:0] addr = regs[i].addr + 12'(low);
          apb_exact(1'b0, addr, 32'h0, value, err);
          if (!err || value !== 32'h0)
            env.error($sformatf("read of unaligned 0x%03h: PSLVERR %0d data 0x%08h", addr, err, value));
          apb_exact(1'b1, addr, 32'hFFFF_FFFF, value, err);
          if (!err) env.error($sformatf("write to unaligned 0x%03h without PSLVERR", addr));
        end

      // Every unmapped word of the 4 KiB window
      for (int addr = 0; addr < 4096; addr += 4) begin
        if (mapped(12'(addr), regs)) continue;
        apb_exact(1'b0, 12'(addr), 32'h0, value, err);
        if (!err || value !== 32'h0)
          env.error($sformatf("read of unmapped 0x%03h: PSLVERR %0d data 0x%08h", addr, err, value));
        apb_exact(1'b1, 12'(addr), 32'hFFFF_FFFF, value, err);
        if (!err) env.error($sformatf("write to unmapped 0x%03h without PSLVERR", addr));
      end

      // None of the refused writes reached a register
      foreach (regs[i]) begin
        logic [31:0] want = seen_at_rest[int'(regs[i].addr)];
        if (regs[i].addr == REG_ERR_STATUS) want = 32'h0;
        if (regs[i].addr inside {REG_ERR_INFO, REG_ERR_LINE_LO, REG_ERR_LINE_HI, REG_ERR_COUNT})
          continue;
        read_exact(regs[i].addr, value);
        if (value !== want)
          env.error($sformatf("%s reads 0x%08h at the end, expected 0x%08h", regs[i].name, value,
                              want));
      end
      check_counters("at the end");
      finish_test();
    endtask

    // Accesses started in reset complete in the first cycle after it, before and during traffic

    // Holds an access in its access phase across a reset and checks ready, data and error
    // cycle by cycle. Returns what the access saw in the first cycle after reset.
    task access_across_reset(bit write, logic [11:0] addr, logic [31:0] wdata, bit initial_reset,
                             output logic [31:0] rdata, output bit err);
      @(negedge vif.clk);
      #1;
      if (!initial_reset) begin
        #1;
        vif.rst_n = 1'b0;
        env.note_reset();
        note_counter_base();

        // Requests not yet sent are dropped, so no error is logged after the reset
        env.core_rate_permille = 0;
        foreach (env.requesters[i]) env.requesters[i].pending.delete();
      end
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? 4'hF : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      #1;
      vif.penable = 1'b1;
      repeat (3) begin
        @(negedge vif.clk);
        #2;
        if (vif.pready !== 1'b0 || vif.prdata !== 32'h0 || vif.pslverr !== 1'b0)
          env.error($sformatf("in reset: pready %b prdata 0x%08h pslverr %b", vif.pready,
                              vif.prdata, vif.pslverr));
      end

      // Released between edges. The second rising edge after this ends the reset.
      vif.rst_n = 1'b1;
      @(negedge vif.clk);
      #2;
      if (vif.pready !== 1'b0)
        env.error("pready is 1 before the second rising edge after reset release");
      @(negedge vif.clk);
      #2;
      if (vif.pready !== 1'b1)
        env.error("pready is not 1 in the first cycle after reset");
      rdata = vif.prdata;
      err = vif.pslverr;
      apb_release();
    endtask

    // Registers away from their reset values, with an error, sticky and drain flags set
    task dirty_registers();
      write_reg(REG_CTRL, 32'h0000_1234);
      write_reg(REG_IRQ_ENABLE, 32'h1);
      write_reg(REG_FTZ, 32'h0000_000F);
      write_reg(REG_STICKY_SEL, 32'h42);
      run(make_scalar(9, OP_XOR, 1'b1, SZ_4, {line_at(6200), 6'd2}, 128'h1));
      if (has_fp) run(make_fp32(8'h42, OP_FADD, 1'b0, line_at(6201), 0, FP32_MAX));
      if (has_fp) run(make_fp32(8'h42, OP_FADD, 1'b0, line_at(6201), 0, FP32_MAX));
      if (acc_built) begin
        run(make_acc32(3, line_at(6202), 0, FP32_TINY));
        run(make_scalar(3, OP_ADD, 1'b0, SZ_8, {line_at(6202), 6'd8}, 128'h1));
      end
      wait_idle();
      write_reg(REG_FTZ, 32'h0);
      write_reg(REG_FTZ, 32'h0000_000A);
      cycles(4);
      if (vif.irq !== 1'b1) env.error("irq_o low with an error logged and IRQ_ENABLE set");
    endtask

    task expect_reset_values(string when);
      reg_desc_t regs[$];
      register_map(regs, expected_features());
      foreach (regs[i]) begin
        if (regs[i].access == ACC_RO && regs[i].addr >= REG_CNT_COMMIT) continue;
        expect_reg(regs[i].addr, regs[i].reset_value, $sformatf("%s, %s", when, regs[i].name));
      end
      if (vif.irq !== 1'b0) env.error($sformatf("%s: irq_o set", when));
    endtask

    task test_reg_first_cycle();
      logic [31:0] value;
      bit err;

      // The first reset, from time zero
      access_across_reset(1'b0, REG_ID, 32'h0, 1'b1, value, err);
      if (err || value !== ID_VALUE)
        env.error($sformatf("ID read across the first reset: 0x%08h PSLVERR %0d", value, err));
      cycles(30);
      read_features();
      note_sync_features();
      note_counter_base();

      // Reset in mid-traffic with a read of a changed register waiting
      dirty_registers();
      env.core_rate_permille = 20;
      random_traffic(600, 4, 16, 6300, 25, 3);
      cycles(400);
      access_across_reset(1'b0, REG_CTRL, 32'h0, 1'b0, value, err);
      if (err || value !== 32'(HOLD_RESET))
        env.error($sformatf("CTRL read in the first cycle after reset: 0x%08h PSLVERR %0d", value,
                            err));
      expect_reset_values("after a reset in traffic");
      write_reg(REG_STICKY_SEL, 32'h42);
      expect_reg(REG_STICKY, 32'h0, "STICKY of rid 0x42 after a reset in traffic");
      write_reg(REG_STICKY_SEL, 32'h0);

      // Again with a write waiting, which must take effect
      wait_idle();
      dirty_registers();
      random_traffic(400, 4, 16, 6400, 25, 3);
      cycles(300);
      access_across_reset(1'b1, REG_STICKY_SEL, 32'h0000_00C3, 1'b0, value, err);
      if (err) env.error("STICKY_SEL write in the first cycle after reset got PSLVERR");
      env.model.note_reg_write(REG_STICKY_SEL, 32'h0000_00C3);
      expect_reg(REG_STICKY_SEL, 32'h0000_00C3 & STICKY_SEL_MASK,
                 "STICKY_SEL written in the first cycle after reset");
      expect_reg(REG_CTRL, 32'(HOLD_RESET), "CTRL after the second reset");
      expect_reg(REG_ERR_STATUS, 32'h0, "ERR_STATUS after the second reset");
      wait_idle();

      // Counters restarted at the reset, so they match what the testbench saw since
      for (int i = 0; i < 6; i++)
        void'(submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(6500 + i % 3), 6'(8 * i)}, 128'h1)));
      cycles(50);
      wait_idle();
      check_counters("after two resets");
      finish_test();
    endtask

    // Sticky flags per requester

    task expect_sticky(int unsigned rid, logic [4:0] by_hand);
      logic [31:0] value;
      logic [31:0] model;
      write_reg(REG_STICKY_SEL, rid);
      read_exact(REG_STICKY, value);
      model = env.model.reg_expected(REG_STICKY);
      if (!has_fp || !features[0]) by_hand = '0;
      if (value !== model || value !== {27'd0, by_hand})
        env.error($sformatf("STICKY of rid %0d reads 0x%02h, model 0x%02h, by hand 0x%02h", rid,
                            value, model, by_hand));
    endtask

    task test_reg_sticky();
      line_addr_t line = line_at(6500);
      logic [31:0] value;
      bit err;
      start_test();
      note_sync_features();
      run(make_vec(1, OP_SWAP, 1'b0, SZ_4, line, '1, '0));
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line, 6'd0}, 128'(FP32_ONE)));
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line, 6'd4}, 128'(FP32_MAX)));
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line, 6'd8}, 128'(FP32_ONE)));
      wait_idle();

      // Store forms from four requesters, one fetch form that must leave STICKY alone
      run(make_fp32(0, OP_FADD, 1'b0, line, 0, FP32_TINY));
      run(make_fp32(1, OP_FADD, 1'b0, line, 1, FP32_MAX));
      run(make_fp32(77, OP_FMINNUM, 1'b0, line, 2, FP32_SNAN));
      run(make_fp32(255, OP_FADD, 1'b1, line, 1, FP32_MAX));
      run(make_fp32(255, OP_FMAX, 1'b1, line, 2, FP32_SNAN));
      wait_idle();
      expect_sticky(0, FLAG_NX);
      expect_sticky(1, FLAG_OF | FLAG_NX);
      expect_sticky(77, FLAG_NV);
      expect_sticky(255, 5'd0);
      expect_sticky(2, 5'd0);

      // Clearing is per requester and per bit, and writing 0 clears nothing
      write_reg(REG_STICKY_SEL, 1);
      write_reg(REG_STICKY, 32'h0);
      expect_sticky(1, FLAG_OF | FLAG_NX);
      write_reg(REG_STICKY, {27'd0, FLAG_OF});
      expect_sticky(1, FLAG_NX);
      expect_sticky(0, FLAG_NX);
      expect_sticky(77, FLAG_NV);
      write_reg(REG_STICKY_SEL, 77);
      write_reg(REG_STICKY, 32'hFFFF_FFFF);
      expect_sticky(77, 5'd0);
      expect_sticky(1, FLAG_NX);

      // Flags accumulate over several stores, and a poisoned store raises nothing
      run(make_fp32(0, OP_FMINNUM, 1'b0, line, 2, FP32_SNAN));
      env.force_poison[line_at(6501)] = 8'h01;
      run(make_fp32(77, OP_FADD, 1'b0, line_at(6501), 0, FP32_MAX));
      wait_idle();
      expect_sticky(0, FLAG_NX | FLAG_NV);
      expect_sticky(77, 5'd0);

      // Accumulate adds report to their requester too
      if (acc_built) begin
        run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line_at(6502), 6'd0}, 128'(FP32_ONE)));
        run(make_acc32(12, line_at(6502), 0, FP32_SNAN));
        run(make_req(12, OP_DRAIN, 1'b0, SZ_1, {line_at(6502), 6'd0}));
        wait_idle();
        expect_sticky(12, FLAG_NV);
      end

      // STICKY writes never raise PSLVERR
      apb_exact(1'b1, REG_STICKY, 32'h1F, value, err);
      if (err) env.error("PSLVERR writing STICKY");
      env.model.note_reg_write(REG_STICKY, 32'h1F);
      write_reg(REG_STICKY_SEL, 0);
      write_reg(REG_STICKY, 32'h1F);
      for (int rid = 0; rid < 256; rid += 51) expect_sticky(rid, 5'd0);
      finish_test();
    endtask

    // Drain flags of combines no response carried

    task expect_drain_flags(logic [4:0] by_hand, string when);
      logic [31:0] value;
      logic [31:0] model = env.model.reg_expected(REG_DRAIN_FLAGS);
      read_exact(REG_DRAIN_FLAGS, value);
      if (!acc_built) by_hand = '0;
      if (value !== model || value !== {27'd0, by_hand})
        env.error($sformatf("%s: DRAIN_FLAGS 0x%02h, model 0x%02h, by hand 0x%02h", when, value,
                            model, by_hand));
    endtask

    task test_reg_drain_flags();
      line_addr_t fp16_line = line_at(6600);
      line_addr_t fp32_line = line_at(6601);
      line_addr_t recalled = line_at(6602);
      line_addr_t poisoned = line_at(6603);
      fl_req drain;
      fl_req snapshot;
      fl_req refused[$];
      start_test();
      note_sync_features();
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_2, {fp16_line, 6'd0}, 128'(FP16_60000)));
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {fp32_line, 6'd0}, 128'(FP32_ONE)));
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {recalled, 6'd0}, 128'(FP32_ONE)));
      wait_idle();

      // 60000 + 60000 overflows FP16 at the combine. An integer op drains it, so no response
      // carries the flags.
      refused.push_back(submit(make_acc16(2, fp16_line, 0, FP16_60000)));
      wait_idle();
      refused.push_back(submit(make_scalar(2, OP_ADD, 1'b0, SZ_8, {fp16_line, 6'd8}, 128'h1)));
      wait_idle();
      if (acc_built) drains_caused++;
      expect_drain_flags(FLAG_OF | FLAG_NX, "drain by an integer op");
      write_reg(REG_DRAIN_FLAGS, 32'h0);
      expect_drain_flags(FLAG_OF | FLAG_NX, "after writing 0");
      write_reg(REG_DRAIN_FLAGS, {27'd0, FLAG_OF});
      expect_drain_flags(FLAG_NX, "after clearing overflow");

      // DRAIN and READ carry their flags, so the register keeps what it had
      write_reg(REG_DRAIN_FLAGS, 32'h1F);
      refused.push_back(submit(make_acc32(2, fp32_line, 0, FP32_TINY)));
      wait_idle();
      snapshot = submit(make_req(2, OP_READ, 1'b1, SZ_4, {fp32_line, 6'd0}));
      wait_idle();
      drain = submit(make_req(2, OP_DRAIN, 1'b0, SZ_1, {fp32_line, 6'd0}));
      wait_idle();
      if (acc_built) drains_caused++;
      expect_drain_flags(5'd0, "after READ and DRAIN");
      if (acc_built && (snapshot.rsp.flags !== FLAG_NX || drain.rsp.flags !== FLAG_NX))
        env.error($sformatf("READ flags 0x%02h and DRAIN flags 0x%02h, expected inexact on both",
                            snapshot.rsp.flags, drain.rsp.flags));

      // A recall drains the line before the release
      refused.push_back(submit(make_acc32(3, recalled, 0, FP32_TINY)));
      wait_idle();
      recall_line(recalled);
      wait_idle();
      wait_home_quiet();
      if (acc_built) drains_caused++;
      expect_drain_flags(FLAG_NX, "drain at a recall");
      write_reg(REG_DRAIN_FLAGS, 32'hFFFF_FFFF);
      expect_drain_flags(5'd0, "after clearing");

      // A READ refused for a poisoned chunk still combines, and no response carries its flags
      env.force_poison[poisoned] = 8'h80;
      run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {poisoned, 6'd0}, 128'(FP32_ONE)));
      wait_idle();
      refused.push_back(submit(make_acc32(2, poisoned, 0, FP32_TINY)));
      wait_idle();
      snapshot = submit(make_req(2, OP_READ, 1'b1, SZ_8, {poisoned, 6'd56}));
      wait_idle();
      expect_status(snapshot, ST_ERR_POISON);
      expect_drain_flags(FLAG_NX, "READ refused for poison");
      write_reg(REG_DRAIN_FLAGS, 32'h1F);
      refused.push_back(submit(make_req(2, OP_DRAIN, 1'b0, SZ_1, {poisoned, 6'd0})));
      wait_idle();
      if (acc_built) drains_caused++;
      if (acc_built && refused[$].rsp.flags !== FLAG_NX)
        env.error($sformatf("DRAIN beside a poisoned chunk has flags 0x%02h, expected inexact",
                            refused[$].rsp.flags));
      expect_drain_flags(5'd0, "after DRAIN beside a poisoned chunk");

      if (!acc_built) begin
        refused.push_back(drain);
        foreach (refused[i])
          if (refused[i].flit.acc || refused[i].flit.opcode == OP_DRAIN)
            expect_status(refused[i], ST_ERR_UNSUPPORTED);
      end
      expect_reg(REG_CNT_DRAIN, drains_caused, "CNT_DRAIN");
      finish_test();
    endtask

    // Same-cycle races between a clear and a new event

    function logic [11:0] race_reg(race_e kind);
      unique case (kind)
        RACE_STICKY: return REG_STICKY;
        RACE_DRAIN: return REG_DRAIN_FLAGS;
        default: return REG_ERR_STATUS;
      endcase
    endfunction

    task race_request(race_e kind, output fl_req r);
      unique case (kind)
        RACE_STICKY: r = make_fp32(5, OP_FADD, 1'b0, race_line, 0, FP32_TINY);
        RACE_DRAIN: begin
          run(make_acc32(5, race_line, 0, FP32_TINY));
          wait_idle();
          r = make_scalar(5, OP_ADD, 1'b0, SZ_8, {race_line, 6'd32}, 128'h1);
        end
        default: r = make_scalar(7, OP_ADD, 1'b1, SZ_8, {race_line, 6'd4}, 128'h1);
      endcase
    endtask

    // Submits just past a falling edge, so the header leaves at the next rising edge
    task race_send(fl_req r, output longint base);
      @(negedge vif.clk);
      #1;
      void'(submit(r));
      base = env.now + 1;
    endtask

    // Clears the flag with the model told, so the next trial starts from zero
    task race_restore(race_e kind, fl_req r, longint base);
      logic [31:0] value;
      wait_done(r);
      wait_idle();
      if (r.t_sent != base)
        env.error($sformatf("trial header sent in cycle %0d, planned for %0d", r.t_sent, base));
      write_reg(race_reg(kind), kind == RACE_ERROR ? 32'h3 : 32'h1F);
      read_exact(race_reg(kind), value);
      if (value !== 32'h0) env.error($sformatf("0x%03h reads 0x%08h after clearing", race_reg(kind), value));
    endtask

    // Finds the first cycle, counted from the header, in which the flag reads as set. Two
    // passes of back-to-back reads, one cycle apart, cover every cycle of the window.
    task race_calibrate(race_e kind, output int first);
      bit seen[int];
      first = -1;
      for (int phase = 0; phase < 2; phase++) begin
        fl_req r;
        longint base;
        logic [31:0] value;
        bit pass_seen[int];
        race_request(kind, r);
        race_send(r, base);
        for (longint at = base + phase; at <= base + RACE_WINDOW; at += 2) begin
          bit err;
          apb_exact(1'b0, race_reg(kind), 32'h0, value, err, at);
          seen[int'(at - base)] = value[0];
          pass_seen[int'(at - base)] = value[0];
        end

        // The irq log must reach one cycle past the last read before it is checked
        cycles(3);
        if (kind == RACE_ERROR)
          foreach (pass_seen[k])
            if (irq_log[base + k + 1] !== pass_seen[k])
              env.error($sformatf("irq_o is %0d one cycle after ERR_STATUS.valid read %0d at offset %0d",
                                  irq_log[base + k + 1], pass_seen[k], k));
        race_restore(kind, r, base);
      end
      foreach (seen[k]) begin
        if (seen[k] && first < 0) first = k;
        if (first >= 0 && !seen[k])
          env.error($sformatf("flag of 0x%03h read set at offset %0d and clear at %0d", race_reg(kind),
                              first, k));
      end
      if (first < 0)
        env.error($sformatf("flag of 0x%03h never set within %0d cycles of the header",
                            race_reg(kind), RACE_WINDOW));
      $display("fl_tb: 0x%03h first reads set %0d cycles after the header", race_reg(kind), first);
    endtask

    // The clear lands in each cycle around the set. A clear in the cycle before the flag reads
    // set meets the set at the same edge, and the set must survive it.
    task race_sweep(race_e kind);
      int first;
      race_calibrate(kind, first);
      if (first < 0) return;
      for (int offset = first - 3; offset <= first + 1; offset++) begin
        fl_req r;
        longint base;
        logic [31:0] value;
        logic [31:0] count;
        bit kept;
        bit want = offset <= first - 1;
        if (offset < 0) continue;
        race_request(kind, r);
        race_send(r, base);
        write_raw(race_reg(kind), kind == RACE_ERROR ? 32'h1 : 32'h1F, base + offset);
        wait_done(r);
        wait_idle();
        cycles(4);
        read_exact(race_reg(kind), value);
        kept = value[0];
        if (kept != want)
          env.error($sformatf("clear of 0x%03h %0d cycles after the header, %0d before the flag reads set: flag %s",
                              race_reg(kind), offset, first - offset, kept ? "kept" : "lost"));
        if (kind == RACE_ERROR) begin
          read_exact(REG_ERR_COUNT, count);
          if (count != 32'(kept))
            env.error($sformatf("ERR_COUNT %0d with ERR_STATUS 0x%0h after a clear at offset %0d",
                                count, value, offset));
          if (kept) begin
            read_exact(REG_ERR_INFO, value);
            if (value[3:0] != ERRC_UNSUPPORTED || value[15:8] != 8'd7 || value[25:16] != r.flit.txn)
              env.error($sformatf("ERR_INFO 0x%08h after a clear at offset %0d", value, offset));
          end
        end
        race_restore(kind, r, base);
      end
    endtask

    task test_reg_sticky_race();
      start_test();
      note_sync_features();
      race_line = line_at(6700);
      if (!(has_fp && features[0])) env.error("sticky flag race needs the FP datapath");
      run(make_scalar(5, OP_SWAP, 1'b0, SZ_4, {race_line, 6'd0}, 128'(FP32_ONE)));
      write_reg(REG_STICKY_SEL, 5);
      wait_idle();
      if (has_fp && features[0]) race_sweep(RACE_STICKY);
      finish_test();
    endtask

    task test_reg_drain_race();
      start_test();
      note_sync_features();
      race_line = line_at(6710);
      if (!features[1]) env.error("drain flag race needs accumulate mode");
      run(make_scalar(5, OP_SWAP, 1'b0, SZ_4, {race_line, 6'd0}, 128'(FP32_ONE)));
      wait_idle();
      if (features[1]) race_sweep(RACE_DRAIN);
      finish_test();
    endtask

    task test_reg_err_race();
      start_test();
      note_sync_features();
      start_irq_sampler();
      race_line = line_at(6720);
      write_reg(REG_IRQ_ENABLE, 1);
      race_sweep(RACE_ERROR);
      finish_test();
    endtask

    // Error log

    // Checks the log after one error and clears it, with irq_o followed cycle by cycle
    task expect_logged(string what, err_code_e code, int unsigned rid, int unsigned txn,
                       line_addr_t line, int unsigned count = 1, bit overflow = 1'b0);
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] total;
      longint cleared;
      cycles(4);
      read_exact(REG_ERR_STATUS, status);
      read_exact(REG_ERR_INFO, info);
      read_exact(REG_ERR_LINE_LO, low);
      read_exact(REG_ERR_LINE_HI, high);
      read_exact(REG_ERR_COUNT, total);
      if (status !== {30'd0, overflow, 1'b1} || info[3:0] !== code || info[15:8] !== rid[7:0] ||
          info[25:16] !== txn[9:0] || {info[31:26], info[7:4]} !== '0 || low !== line[31:0] ||
          high !== {22'd0, line[41:32]} || total !== count)
        env.error($sformatf("%s: ERR_STATUS 0x%0h INFO 0x%08h LINE 0x%03h_%08h COUNT %0d, expected code %s rid %0d txn %0d line 0x%0h count %0d overflow %0d",
                            what, status, info, high, low, total, code.name(), rid, txn, line, count,
                            overflow));
      if (vif.irq !== 1'b1) env.error($sformatf("%s: irq_o low with an error logged", what));
      write_raw(REG_ERR_STATUS, 32'h1);
      cleared = access_cycle;
      cycles(3);
      if (!irq_log.exists(cleared + 1) || irq_log[cleared + 1] !== 1'b1 || irq_log[cleared + 2] !== 1'b0)
        env.error($sformatf("%s: irq_o after the clear in cycle %0d: %0d then %0d", what, cleared,
                            irq_log[cleared + 1], irq_log[cleared + 2]));
      read_exact(REG_ERR_STATUS, status);
      read_exact(REG_ERR_COUNT, total);
      if (status !== 32'h0 || total !== 32'h0)
        env.error($sformatf("%s: ERR_STATUS 0x%0h ERR_COUNT %0d after the clear", what, status,
                            total));
    endtask

    task test_reg_err_codes();
      fl_req r;
      fl_req first;
      fl_req stale;
      bar_info_t info;
      line_addr_t line;
      logic [31:0] value;
      longint when;
      start_test();
      note_sync_features();
      start_irq_sampler();

      // irq_o follows IRQ_ENABLE and ERR_STATUS.valid one cycle late
      r = make_scalar(7, OP_ADD, 1'b1, SZ_8, {line_at(6800), 6'd4}, 128'h1);
      run(r);
      cycles(4);
      if (vif.irq !== 1'b0) env.error("irq_o set with IRQ_ENABLE clear");
      write_raw(REG_IRQ_ENABLE, 32'h1);
      when = access_cycle;
      cycles(3);
      if (irq_log[when + 1] !== 1'b0 || irq_log[when + 2] !== 1'b1)
        env.error($sformatf("irq_o after IRQ_ENABLE set in cycle %0d: %0d then %0d", when,
                            irq_log[when + 1], irq_log[when + 2]));
      write_raw(REG_IRQ_ENABLE, 32'h0);
      when = access_cycle;
      cycles(3);
      if (irq_log[when + 1] !== 1'b1 || irq_log[when + 2] !== 1'b0)
        env.error($sformatf("irq_o after IRQ_ENABLE cleared in cycle %0d: %0d then %0d", when,
                            irq_log[when + 1], irq_log[when + 2]));
      write_raw(REG_IRQ_ENABLE, 32'h1);
      expect_logged("misaligned add", ERRC_UNSUPPORTED, 7, r.flit.txn, line_at(6800));

      // Ingress refusals of every kind
      line = line_at(6801);
      r = make_scalar(8, opcode_e'(5'd13), 1'b1, SZ_4, {line, 6'd0}, 128'h1);
      run(r);
      expect_logged("unknown opcode", ERRC_UNSUPPORTED, 8, r.flit.txn, line);
      r = make_vec(9, OP_ADD, 1'b1, SZ_4, line, 64'h0000_0000_0000_0070, '0);
      run(r);
      expect_logged("mask not uniform", ERRC_UNSUPPORTED, 9, r.flit.txn, line);
      r = make_fp32(10, OP_FADD, 1'b1, line, 1, FP32_ONE);
      r.flit.rm = round_mode_e'(3'd5);
      run(r);
      expect_logged("rm 5", ERRC_UNSUPPORTED, 10, r.flit.txn, line);
      r = make_scalar(11, OP_FADD, 1'b0, SZ_8, {line, 6'd8}, 128'h1);
      r.flit.fmt = FMT_FP64;
      r.flit.acc = 1'b1;
      run(r);
      expect_logged("accumulate FP64", ERRC_UNSUPPORTED, 11, r.flit.txn, line);
      if (!has_fp) begin
        r = make_fp32(12, OP_FMAX, 1'b1, line, 2, FP32_ONE);
        run(r);
        expect_logged("FP op in variant I", ERRC_UNSUPPORTED, 12, r.flit.txn, line);
        r = make_req(12, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0});
        run(r);
        expect_logged("DRAIN in variant I", ERRC_UNSUPPORTED, 12, r.flit.txn, line);
      end

      // Format checks come before the poison check
      r = make_scalar(13, OP_ADD, 1'b1, SZ_8, {line, 6'd12}, 128'h1);
      r.poison[0] = 4'h1;
      run(r);
      expect_logged("misaligned with poison", ERRC_UNSUPPORTED, 13, r.flit.txn, line);

      // Barrier refusals log line 0
      r = make_req(14, OP_BAR_INIT, 1'b0, SZ_1, {line, 6'd0});
      r.flit.arg = {13'd0, 11'd0, 8'd5};
      run(r);
      expect_logged("BAR_INIT of 0 participants", ERRC_UNSUPPORTED, 14, r.flit.txn, '0);
      r = make_req(15, OP_BAR_INIT, 1'b0, SZ_1, {line, 6'd0});
      r.flit.arg = {13'd0, 11'd1025, 8'd5};
      run(r);
      expect_logged("BAR_INIT of 1,025 participants", ERRC_UNSUPPORTED, 15, r.flit.txn, '0);
      r = make_req(16, OP_BAR_ARRIVE, 1'b0, SZ_1, {line, 6'd0});
      r.flit.arg = {8'd0, 16'd0, 8'd77};
      run(r);
      expect_logged("BAR_ARRIVE to an uninitialized barrier", ERRC_UNSUPPORTED, 16, r.flit.txn, '0);

      // Poison, forged credits and grant errors
      line = line_at(6810);
      r = make_scalar(17, OP_SWAP, 1'b1, SZ_8, {line, 6'd40}, 128'h1);
      r.poison[0] = 4'h1;
      run(r);
      expect_logged("poisoned operand", ERRC_POISON_OPERAND, 17, r.flit.txn, line);
      r = make_vec(18, OP_XOR, 1'b0, SZ_8, line, '1, '0);
      r.poison[1] = 4'h8;
      run(r);
      expect_logged("poisoned second beat", ERRC_POISON_OPERAND, 18, r.flit.txn, line);
      r = make_scalar(19, OP_ADD, 1'b1, SZ_4, {line, 6'd0}, 128'h1);
      r.flit.credit = 1'b1;
      r.credit_forged = 1'b1;
      run(r);
      expect_logged("credit without a grant", ERRC_CREDIT, 19, r.flit.txn, line);
      line = line_at(6811);
      env.force_poison[line] = 8'h10;
      run(make_scalar(20, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
      wait_idle();
      cycles(4);
      expect_reg(REG_ERR_STATUS, 32'h0, "op beside a poisoned chunk");
      r = make_scalar(20, OP_ADD, 1'b1, SZ_8, {line, 6'd32}, 128'h1);
      run(r);
      expect_logged("poisoned line", ERRC_POISON_LINE, 20, r.flit.txn, line);
      line = line_at(6812);
      env.force_error[line] = 1;
      r = make_scalar(21, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1);
      run(r);
      expect_status(r, ST_ERR_HOME);
      expect_logged("grant error", ERRC_HOME_GRANT, 21, r.flit.txn, line);

      // Two requesters wait on one grant error, which is logged once for the acquiring one
      line = line_at(6818);
      run(make_req(28, OP_READ, 1'b1, SZ_8, {line_at(6819), 6'd0}));
      env.force_error[line] = 1;
      env.latency_of_line[line] = 150;
      first = submit(make_scalar(28, OP_ADD, 1'b1, SZ_8, {line, 6'd8}, 128'h1));
      wait_sent(first, when);
      r = submit(make_scalar(29, OP_XOR, 1'b0, SZ_4, {line, 6'd16}, 128'h1));
      wait_done(first);
      wait_done(r);
      expect_status(first, ST_ERR_HOME);
      expect_status(r, ST_ERR_HOME);
      if (first.flit.txn == 0) env.error("the acquiring request of the grant error case has txn 0");
      expect_logged("grant error with two waiting", ERRC_HOME_GRANT, 28, first.flit.txn, line);
      env.latency_of_line.delete(line);
      if (has_fp && features[0]) begin
        line = line_at(6813);
        env.force_poison[line] = 8'h01;
        r = make_fp32(22, OP_FMIN, 1'b1, line, 1, FP32_ONE);
        run(r);
        expect_logged("FP op on a poisoned line", ERRC_POISON_LINE, 22, r.flit.txn, line);
      end

      // Outcomes that are not errors log nothing
      r = make_req(23, OP_BAR_INIT, 1'b0, SZ_1, '0);
      r.flit.arg = {13'd0, 11'd2, 8'd6};
      run(r);
      stale = make_req(23, OP_BAR_ARRIVE, 1'b0, SZ_1, '0);
      info = bar_info_t'(r.rsp.sync_info);
      stale.flit.arg = {8'd0, info.generation + 16'd5, 8'd6};
      run(stale);
      expect_status(stale, ST_BAR_STALE);
      run(make_scalar(23, OP_CAS, 1'b1, SZ_8, {line_at(6814), 6'd0}, 128'h1234, 128'h1));
      wait_idle();
      cycles(4);
      expect_reg(REG_ERR_STATUS, 32'h0, "BAR_STALE and a failed CAS");
      if (vif.irq !== 1'b0) env.error("irq_o set with nothing logged");

      // The first error stays, later ones count and set overflow
      first = make_scalar(24, OP_ADD, 1'b1, SZ_2, {line_at(6815), 6'd1}, 128'h1);
      run(first);
      for (int i = 0; i < 6; i++) begin
        r = make_scalar(25, OP_SET, 1'b1, SZ_4, {line_at(6816), 6'd0}, 128'h1);
        r.poison[0] = 4'h1;
        run(r);
      end
      cycles(4);
      expect_reg(REG_ERR_STATUS, 32'h3, "seven errors");
      expect_reg(REG_ERR_COUNT, 32'd7, "seven errors");
      write_raw(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_ERR_STATUS, 32'h3, "ERR_STATUS after writing 0");
      write_raw(REG_ERR_STATUS, 32'h2);
      expect_reg(REG_ERR_STATUS, 32'h1, "after clearing overflow alone");
      expect_reg(REG_ERR_COUNT, 32'd7, "ERR_COUNT after clearing overflow alone");
      read_exact(REG_ERR_INFO, value);
      if (value[3:0] != ERRC_UNSUPPORTED || value[15:8] != 8'd24 || value[25:16] != first.flit.txn)
        env.error($sformatf("ERR_INFO 0x%08h does not hold the first of seven errors", value));
      expect_reg(REG_ERR_LINE_LO, 32'(line_at(6815)), "ERR_LINE_LO of the first of seven errors");
      write_raw(REG_ERR_STATUS, 32'h3);
      expect_reg(REG_ERR_STATUS, 32'h0, "after clearing both bits");
      expect_reg(REG_ERR_COUNT, 32'h0, "ERR_COUNT after clearing both bits");

      // A fresh capture after the clear
      r = make_scalar(26, OP_ADD, 1'b1, SZ_8, {line_at(6817), 6'd2}, 128'h1);
      run(r);
      expect_logged("first error after a clear", ERRC_UNSUPPORTED, 26, r.flit.txn, line_at(6817));
      write_reg(REG_IRQ_ENABLE, 0);
      finish_test();
    endtask

    // Status counters against the testbench

    task sample_counters(ref logic [31:0] last[NUM_COUNTERS], input string when);
      logic [31:0] value;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read_exact(COUNTER_ADDRS[i], value);
        if (value < last[i])
          env.error($sformatf("%s: %s went back from %0d to %0d", when, COUNTER_NAMES[i], last[i],
                              value));
        last[i] = value;
      end
    endtask

    task test_reg_counters();
      logic [31:0] last[NUM_COUNTERS];
      logic [31:0] value;
      fl_req init;
      logic [15:0] generation;
      bar_info_t info;
      line_addr_t overflow_lines[$];
      line_addr_t base = line_at(7000);
      int unsigned wakes_wanted = 0;
      int unsigned broadcasts_wanted = 0;
      int unsigned bar_wakes_wanted = 0;
      start_test();
      note_sync_features();
      note_counter_base();
      foreach (last[i]) last[i] = 0;

      // Accumulate drains, one for each way of ending the mode, and a snapshot that is none
      for (int i = 0; i < 4; i++) run(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line_at(7100 + i), 6'd0},
                                                   128'(FP32_ONE)));
      wait_idle();
      for (int i = 0; i < 4; i++) run(make_acc32(2, line_at(7100 + i), 0, FP32_TINY));
      wait_idle();
      run(make_req(2, OP_READ, 1'b1, SZ_4, {line_at(7100), 6'd0}));
      run(make_req(2, OP_DRAIN, 1'b0, SZ_1, {line_at(7100), 6'd0}));
      run(make_scalar(2, OP_ADD, 1'b0, SZ_8, {line_at(7101), 6'd8}, 128'h1));
      wait_idle();
      recall_line(line_at(7102));
      wait_idle();
      wait_home_quiet();
      run(make_acc32(2, line_at(7103), 1, FP32_TINY, RM_RUP));
      wait_idle();
      run(make_req(2, OP_DRAIN, 1'b0, SZ_1, {line_at(7103), 6'd0}));
      wait_idle();
      if (acc_built) drains_caused += 5;
      check_counters("after drains");
      sample_counters(last, "after drains");

      // Barrier wakes, three generations of two participants
      init = make_req(1, OP_BAR_INIT, 1'b0, SZ_1, '0);
      init.flit.arg = {13'd0, 11'd2, 8'd40};
      run(init);
      info = bar_info_t'(init.rsp.sync_info);
      generation = info.generation;
      for (int g = 0; g < 3; g++) begin
        fl_req first = make_req(3, OP_BAR_ARRIVE, 1'b0, SZ_1, '0);
        fl_req second = make_req(4, OP_BAR_ARRIVE, 1'b0, SZ_1, '0);
        first.flit.arg = {8'd0, generation, 8'd40};
        second.flit.arg = {8'd0, generation, 8'd40};
        run(first);
        run(second);
        generation++;
      end
      bar_wakes_wanted = 3;

      // Monitor wakes from an atomic and from a notice, on lines of different sets
      for (int k = 0; k < 2; k++) begin
        line_addr_t line = line_at(7200 + 3 * k);
        run(make_req(5 + k, OP_MON_ARM, 1'b0, SZ_1, {line, 6'd0}));
      end
      run(make_scalar(9, OP_ADD, 1'b0, SZ_8, {line_at(7200), 6'd0}, 128'h1));
      env.notice_request.push_back(line_at(7203));
      wakes_wanted = 2;

      // A set with five armed lines overflows, and its next lookup broadcasts
      for (int k = 0; k < 5; k++) begin
        line_addr_t line = base ^ line_addr_t'({8'(k + 1), 8'(k + 1)});
        if (set_of(line) != set_of(base)) env.error("lines meant for one monitor set are not");
        overflow_lines.push_back(line);
        run(make_req(10 + k, OP_MON_ARM, 1'b0, SZ_1, {line, 6'd0}));
      end
      wait_idle();
      run(make_scalar(9, OP_ADD, 1'b0, SZ_8, {overflow_lines[0], 6'd0}, 128'h1));
      broadcasts_wanted = 1;
      wait_idle();
      cycles(200);
      check_counters("after wakes");
      if (env.model.sync.bar_wakes < bar_wakes_wanted || env.model.sync.mon_wake_count < wakes_wanted ||
          env.model.sync.broadcast_count < broadcasts_wanted)
        env.error($sformatf("SNP carried %0d barrier, %0d monitor and %0d broadcast wakes, expected at least %0d, %0d and %0d",
                            env.model.sync.bar_wakes, env.model.sync.mon_wake_count,
                            env.model.sync.broadcast_count, bar_wakes_wanted, wakes_wanted,
                            broadcasts_wanted));
      sample_counters(last, "after wakes");

      // Busy: random traffic with retries, recalls and notices, the counters read all along
      write_reg(REG_CTRL, 4);
      env.core_rate_permille = 30;
      random_traffic(800, 6, 40, 7300, 25, 3);
      for (int k = 0; k < 8; k++)
        void'(submit(make_req(20, OP_MON_ARM, 1'b0, SZ_1, {line_at(7300 + k), 6'd0})));
      for (int round = 0; round < 12 && env.busy() > 0; round++) begin
        sample_counters(last, $sformatf("busy round %0d", round));
        write_reg(REG_STICKY_SEL, 32'(round * 17));
        expect_reg(REG_STICKY_SEL, 32'(round * 17), "STICKY_SEL written while busy");
        expect_reg(REG_CTRL, 32'h4, "CTRL while busy");
        cycles(60);
      end
      wait_idle();
      env.core_rate_permille = 0;
      cycles(300);
      wait_idle();
      sample_counters(last, "at rest");
      check_counters("at rest");
      if (counter_expected(1) == 0) env.error("cover: no RETRY in the busy phase");
      if (counter_expected(3) == 0 || counter_expected(4) == 0 || counter_expected(5) == 0)
        env.error("cover: recalls, evictions or notices missing from the busy phase");
      write_reg(REG_CTRL, 32'(HOLD_RESET));
      finish_test();
    endtask

    // Register accesses while random traffic runs, with the error log counting every refusal

    task test_reg_busy();
      reg_desc_t regs[$];
      fl_req sent[$];
      logic [31:0] last[NUM_COUNTERS];
      logic [31:0] value;
      logic [31:0] info;
      logic [31:0] status;
      bit err;
      bit found;
      int unsigned refused = 0;
      int unsigned round = 0;
      start_test();
      note_sync_features();
      start_irq_sampler();
      register_map(regs, expected_features());
      note_counter_base();
      foreach (last[i]) last[i] = 0;
      write_reg(REG_IRQ_ENABLE, 32'h1);

      // Integer traffic only, so FTZ can change under it without changing any result
      env.core_rate_permille = 30;
      env.rsp_credit_pct = 60;
      for (int i = 0; i < 1200; i++) begin
        int unsigned rid = 1 + $urandom_range(0, 5);
        line_addr_t line = line_at(7500 + $urandom_range(0, 23));
        fl_req r;
        if ($urandom_range(0, 99) < 6) make_bad(rid, line, r);
        else r = random_int_op(rid, line, $urandom_range(0, 99) < 25, 15, 10);
        sent.push_back(submit(r));
      end

      while (env.busy() > 0 && round < 400) begin
        int pick = $urandom_range(0, regs.size() - 1);
        logic [31:0] pattern = $urandom();
        round++;

        // A long hold window would stall the traffic for thousands of cycles
        if (regs[pick].addr == REG_CTRL) pattern[15:8] = '0;
        sample_counters(last, $sformatf("busy access %0d", round));
        unique case (regs[pick].access)
          ACC_RW: begin
            write_reg(regs[pick].addr, pattern);
            read_exact(regs[pick].addr, value);
            if (value !== (pattern & regs[pick].writable))
              env.error($sformatf("busy: %s reads 0x%08h after writing 0x%08h", regs[pick].name,
                                  value, pattern));
          end
          ACC_RO: begin
            if (regs[pick].addr inside {REG_ID, REG_VERSION, REG_FEATURES}) begin
              read_exact(regs[pick].addr, value);
              if (value !== regs[pick].reset_value)
                env.error($sformatf("busy: %s reads 0x%08h", regs[pick].name, value));
            end
            apb_exact(1'b1, regs[pick].addr, pattern, value, err);
            if (!err) env.error($sformatf("busy: write to read-only %s without PSLVERR",
                                          regs[pick].name));
          end
          default: begin
            // Writing 0 to a clear-on-one register leaves it alone
            read_exact(regs[pick].addr, value);
            write_reg(regs[pick].addr, 32'h0);
            read_exact(regs[pick].addr, status);
            if ((status & value) !== value)
              env.error($sformatf("busy: %s went from 0x%08h to 0x%08h after writing 0",
                                  regs[pick].name, value, status));
          end
        endcase
        apb_exact(1'b0, 12'h0FC + 12'(4 * (round % 8)), 32'h0, value, err);
        if (!err || value !== 32'h0)
          env.error($sformatf("busy: unmapped read PSLVERR %0d data 0x%08h", err, value));
        cycles($urandom_range(0, 12));
      end
      write_reg(REG_FTZ, 32'h0);
      write_reg(REG_CTRL, 32'(HOLD_RESET));
      write_reg(REG_IRQ_ENABLE, 32'h1);
      wait_idle();
      env.core_rate_permille = 0;
      env.rsp_credit_pct = 100;
      cycles(200);

      // Every refusal counted, and the captured one is one of them
      read_exact(REG_ERR_STATUS, status);
      read_exact(REG_ERR_INFO, info);
      read_exact(REG_ERR_COUNT, value);
      foreach (sent[i]) begin
        if (!sent[i].done || !(sent[i].rsp.status inside {ST_ERR_UNSUPPORTED, ST_ERR_POISON}))
          continue;
        refused++;
        if (info[3:0] inside {ERRC_UNSUPPORTED, ERRC_POISON_OPERAND, ERRC_POISON_LINE} &&
            info[15:8] == sent[i].flit.rid && info[25:16] == sent[i].flit.txn)
          found = 1'b1;
      end
      $display("fl_tb: %0d requests refused under traffic, ERR_COUNT %0d, ERR_STATUS 0x%0h", refused,
               value, status);
      if (refused < 2) env.error("cover: fewer than two refusals under traffic");
      if (value != refused)
        env.error($sformatf("ERR_COUNT %0d after %0d refused requests", value, refused));
      if (status !== {30'd0, refused > 1, refused > 0})
        env.error($sformatf("ERR_STATUS 0x%0h after %0d refused requests", status, refused));
      if (refused > 0 && !found)
        env.error($sformatf("ERR_INFO 0x%08h matches none of the refused requests", info));
      if (vif.irq !== (refused > 0))
        env.error($sformatf("irq_o %0d with IRQ_ENABLE set and ERR_STATUS 0x%0h", vif.irq, status));
      write_reg(REG_ERR_STATUS, 32'h1);
      write_reg(REG_IRQ_ENABLE, 32'h0);
      check_counters("after the busy phase");
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "reg_reset_values": test_reg_reset_values();
        "reg_access": test_reg_access();
        "reg_first_cycle": test_reg_first_cycle();
        "reg_sticky": test_reg_sticky();
        "reg_sticky_race": test_reg_sticky_race();
        "reg_drain_flags": test_reg_drain_flags();
        "reg_drain_race": test_reg_drain_race();
        "reg_err_codes": test_reg_err_codes();
        "reg_err_race": test_reg_err_race();
        "reg_counters": test_reg_counters();
        "reg_busy": test_reg_busy();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
