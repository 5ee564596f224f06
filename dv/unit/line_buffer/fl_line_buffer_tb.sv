// Unit testbench of the line buffer against a sequential line model
module fl_line_buffer_tb;
  import fl_pkg::*;
  import fl_acc_pkg::*;
  import fl_int_alu_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned MAX_GAP = 7;

  // Op as the trackers would issue it
  typedef struct {
    int unsigned gap;
    slot_idx_t   slot;
    logic        err_home;
    logic        cas_hit;
    req_desc_t   desc;
    operand_t    operand;
  } op_t;

  // Response expected at WB
  typedef struct {
    longint unsigned due;
    logic            on_line;
    trk_idx_t        trk;
    slot_idx_t       slot;
    req_desc_t       desc;
    status_e         status;
    epoch_t          epoch;
    cidx_t           cidx;
    logic [1:0]      beats;
    line_data_t      data;
    line_poison_t    poison;
  } expect_rsp_t;

  // Line seen by an opening pass in RD, and the retire of the pass
  typedef struct {
    longint unsigned due;
    slot_idx_t       slot;
    line_data_t      data;
  } expect_open_t;

  // Release read data expected
  typedef struct {
    longint unsigned due;
    slot_idx_t       slot;
    line_data_t      data;
    line_poison_t    poison;
  } expect_release_t;

  logic clk;
  logic rst_n;
  logic in_reset;

  logic trk_lb_issue_valid;
  issue_t trk_lb_issue;
  operand_t trk_lb_operand;
  logic lb_trk_free_valid;
  trk_idx_t lb_trk_free;
  logic [NUM_BANK-1:0] lb_trk_bank_block;
  logic lb_trk_wb_free_int;
  logic lb_trk_wb_free_fp;
  logic hif_lb_fill_valid;
  fill_t hif_lb_fill;
  logic [NUM_BANK-1:0] lb_hif_bank_wr_free;
  logic hif_lb_rd_valid;
  slot_idx_t hif_lb_rd_slot;
  logic acc_lb_inject_valid;
  acc_inject_t acc_lb_inject;
  line_data_t lb_acc_line;
  logic acc_lb_fp_valid;
  fp_ctrl_t acc_lb_fp_ctrl;
  logic lb_hif_rd_ready;
  drain_data_t lb_hif_rd_data;
  logic [NUM_SLOT-1:0] lb_hif_slot_busy;
  logic [NUM_SLOT-1:0] lb_hif_slot_dirty;
  logic lb_hif_touch_valid;
  slot_idx_t lb_hif_touch_slot;
  logic lb_egr_rsp_valid;
  pipe_rsp_t lb_egr_rsp;
  err_report_t lb_csr_err;
  logic lb_csr_commit;
  logic lb_mon_commit_valid;
  slot_idx_t lb_mon_commit_slot;
  line_addr_t lb_mon_commit_line;
  logic lb_csr_flags_valid;
  // An integer op never raises the flags valid, so the rest is not read
  /* verilator lint_off UNUSEDSIGNAL */
  req_id_t lb_csr_flags_rid;
  fp_flags_t lb_csr_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  // Integer ops, READ, DRAIN and the opening passes of the accumulate manager,
  // which need the FP lanes
  fl_line_buffer #(
      .HAS_FP(1'b1)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .trk_lb_pick_valid_i   (trk_lb_issue_valid),
      .trk_lb_issue_valid_i  (trk_lb_issue_valid),
      .trk_lb_issue_i        (trk_lb_issue),
      .trk_lb_operand_i      (trk_lb_operand),
      .lb_trk_free_valid_o   (lb_trk_free_valid),
      .lb_trk_free_o         (lb_trk_free),
      .lb_trk_rearm_valid_o  (),
      .lb_trk_bank_block_o   (lb_trk_bank_block),
      .lb_trk_wb_free_int_o  (lb_trk_wb_free_int),
      .lb_trk_wb_free_fp_o   (lb_trk_wb_free_fp),
      .hif_lb_fill_valid_i   (hif_lb_fill_valid),
      .hif_lb_fill_i         (hif_lb_fill),
      .lb_hif_bank_wr_free_o (lb_hif_bank_wr_free),
      .hif_lb_rd_valid_i     (hif_lb_rd_valid),
      .hif_lb_rd_slot_i      (hif_lb_rd_slot),
      .lb_hif_rd_ready_o     (lb_hif_rd_ready),
      .lb_hif_rd_data_o      (lb_hif_rd_data),
      .lb_hif_slot_busy_o    (lb_hif_slot_busy),
      .lb_hif_slot_dirty_o   (lb_hif_slot_dirty),
      .lb_hif_touch_valid_o  (lb_hif_touch_valid),
      .lb_hif_touch_slot_o   (lb_hif_touch_slot),
      .hif_lb_slot_line_i    ('0),
      .acc_lb_inject_valid_i (acc_lb_inject_valid),
      .acc_lb_inject_i       (acc_lb_inject),
      .lb_acc_line_o         (lb_acc_line),
      .lb_acc_poisoned_o     (),
      .lb_acc_slot_busy_o    (),
      .acc_lb_fp_valid_i     ({NUM_FP_LANE{acc_lb_fp_valid}}),
      .acc_lb_fp_ctrl_i      ({NUM_FP_LANE{acc_lb_fp_ctrl}}),
      .acc_lb_fp_a_i         ('0),
      .acc_lb_fp_b_i         ('0),
      .acc_lb_fp_a_valid_i   ('0),
      .acc_lb_fp_b_valid_i   ('0),
      .lb_acc_fp_valid_o     (),
      .lb_acc_fp_result_o    (),
      .lb_acc_fp_flags_o     (),
      .acc_lb_wb_i           ('0),
      .bar_lb_rsp_valid_i    (1'b0),
      .bar_lb_rsp_status_i   (ST_OK),
      .bar_lb_rsp_info_i     ('0),
      .bar_lb_rsp_rearm_i    (1'b0),
      .lb_mon_commit_valid_o (lb_mon_commit_valid),
      .lb_mon_commit_slot_o  (lb_mon_commit_slot),
      .lb_mon_commit_line_o  (lb_mon_commit_line),
      .lb_egr_rsp_valid_o    (lb_egr_rsp_valid),
      .lb_egr_rsp_o          (lb_egr_rsp),
      .lb_egr_release_o      (),
      .csr_lb_ftz_i          (4'h0),
      .lb_csr_err_o          (lb_csr_err),
      .lb_csr_commit_o       (lb_csr_commit),
      .lb_csr_flags_valid_o  (lb_csr_flags_valid),
      .lb_csr_flags_rid_o    (lb_csr_flags_rid),
      .lb_csr_flags_o        (lb_csr_flags)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model state
  line_data_t model_line[NUM_SLOT];
  line_poison_t model_poison[NUM_SLOT];
  epoch_t model_epoch[NUM_SLOT];
  cidx_t model_cidx[NUM_SLOT];
  logic model_dirty[NUM_SLOT];
  line_addr_t model_addr[NUM_SLOT];
  int unsigned model_inflight[NUM_SLOT];
  logic owned[NUM_SLOT];
  logic owned_next[NUM_SLOT];
  logic stopped[NUM_SLOT];
  logic trk_busy[NUM_TRK];
  trk_idx_t trk_free_later[$];
  epoch_t next_epoch;

  // Work queues
  op_t op_queue[$];
  fill_t fill_queue[$];
  slot_idx_t release_queue[$];
  expect_rsp_t expect_rsp[$];
  expect_release_t expect_release[$];
  expect_open_t expect_open[$];
  expect_open_t open_retire[$];
  longint unsigned open_lanes[$];
  logic auto_refill;
  int unsigned open_percent;
  int unsigned open_count;
  int unsigned release_clash_count;
  int unsigned poison_fill_percent;

  longint unsigned cycle_count;
  int unsigned idle_cycles;
  logic operand_pending;
  operand_t operand_next;
  int unsigned errors;
  int unsigned test_errors;
  int unsigned rsp_checked;
  int unsigned release_checked;

  // Reporting
  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle_count, message);
    end
  endfunction

  function automatic void finish_test(string name);
    if (test_errors == 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $display("TEST %s FAIL %0d errors", name, test_errors);
    end
    test_errors = 0;
  endfunction

  // Stimulus helpers
  function automatic line_data_t random_line();
    line_data_t value;
    for (int b = 0; b < LINE_BYTES; b++) begin
      unique case ($urandom_range(
          0, 5
      ))
        0: value[8*b+:8] = 8'h00;
        1: value[8*b+:8] = 8'hFF;
        2: value[8*b+:8] = 8'h80;
        default: value[8*b+:8] = 8'($urandom);
      endcase
    end
    return value;
  endfunction

  function automatic line_poison_t random_poison();
    line_poison_t poison;
    poison = '0;
    if ($urandom_range(0, 99) < poison_fill_percent) begin
      poison[$urandom_range(0, LINE_POISON_W-1)] = 1'b1;
      if ($urandom_range(0, 2) == 0) begin
        poison[$urandom_range(0, LINE_POISON_W-1)] = 1'b1;
      end
    end
    return poison;
  endfunction

  function automatic op_t random_op(slot_idx_t slot, int unsigned gap, logic allow_read);
    op_t op;
    int unsigned bytes;
    opcode_e int_ops[10] = '{
        OP_ADD,
        OP_CLR,
        OP_XOR,
        OP_SET,
        OP_SMIN,
        OP_SMAX,
        OP_UMIN,
        OP_UMAX,
        OP_SWAP,
        OP_CAS
    };
    op.gap = gap;
    op.slot = slot;
    op.err_home = 1'b0;
    op.cas_hit = $urandom_range(0, 1) == 1;
    op.desc = '0;
    op.desc.opcode = int_ops[$urandom_range(0, 9)];
    if (allow_read && $urandom_range(0, 5) == 0) begin
      op.desc.opcode = ($urandom_range(0, 3) == 0) ? OP_DRAIN : OP_READ;
    end
    op.desc.fetch = $urandom_range(0, 1) == 1;
    op.desc.rid = req_id_t'($urandom);
    op.desc.txn = txn_id_t'($urandom);
    op.desc.line = model_addr[slot];
    op.desc.vec = is_int_op(op.desc.opcode) && (op.desc.opcode != OP_CAS) &&
        ($urandom_range(0, 2) == 0);
    op.operand.data = random_line();
    if (op.desc.opcode inside {OP_READ, OP_DRAIN}) begin
      op.desc.fetch = op.desc.fetch && (op.desc.opcode == OP_DRAIN);
      op.desc.size  = size_e'($urandom_range(int'(SZ_1), int'(SZ_64)));
    end else begin
      op.desc.size = size_e'($urandom_range(int'(SZ_1), int'(SZ_16)));
    end
    bytes = 1 << op.desc.size;
    if (op.desc.vec) begin
      op.desc.offset = '0;
      do begin
        for (int unsigned element = 0; element < LINE_BYTES / bytes; element++) begin
          logic take;
          take = $urandom_range(0, 1) == 1;
          for (int unsigned i = 0; i < bytes; i++) begin
            op.operand.mask[element*bytes+i] = take;
          end
        end
      end while (op.operand.mask == '0);
    end else begin
      op.desc.offset  = line_offset_t'($urandom_range(0, LINE_BYTES / bytes - 1) * bytes);
      op.operand.mask = '0;
      for (int unsigned i = 0; i < bytes; i++) begin
        op.operand.mask[int'(op.desc.offset)+i] = 1'b1;
      end
    end
    return op;
  endfunction

  function automatic op_t err_home_op(int unsigned gap);
    op_t op;
    op = random_op(slot_idx_t'($urandom), gap, 1'b1);
    op.err_home = 1'b1;
    op.desc.line = line_addr_t'({$urandom, $urandom});
    return op;
  endfunction

  function automatic void queue_fill(slot_idx_t slot);
    fill_t fill;
    fill.slot   = slot;
    fill.data   = random_line();
    fill.poison = random_poison();
    fill.epoch  = '0;
    fill_queue.push_back(fill);
  endfunction

  // Model of one op at issue
  function automatic expect_rsp_t model_issue(ref op_t op, input trk_idx_t trk);
    expect_rsp_t rsp;
    line_data_t old;
    line_data_t result;
    logic cas_fail;
    logic poisoned;
    logic returns_data;
    int unsigned bytes;
    slot_idx_t slot;
    slot = op.slot;

    rsp.due = cycle_count + longint'(INT_WB_DEPTH);
    rsp.on_line = !op.err_home;
    rsp.trk = trk;
    rsp.slot = op.slot;
    rsp.desc = op.desc;
    rsp.epoch = '0;
    rsp.cidx = '0;
    rsp.beats = '0;
    rsp.data = '0;
    rsp.poison = '0;
    if (op.err_home) begin
      rsp.status = ST_ERR_HOME;
      return rsp;
    end

    // A CAS meant to succeed compares against the line as it is now
    if (op.desc.opcode == OP_CAS && op.cas_hit) begin
      for (int unsigned i = 0; i < (1 << op.desc.size); i++) begin
        op.operand.data[8*(int'(op.desc.offset)+i)+:8] =
            model_line[slot][8*(int'(op.desc.offset)+i)+:8];
      end
    end

    // DRAIN on a line out of accumulate mode changes nothing, poisoned or not
    old = model_line[slot];
    poisoned = 1'b0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (op.operand.mask[b] && model_poison[slot][b/8] && (op.desc.opcode != OP_DRAIN)) begin
        poisoned = 1'b1;
      end
    end

    rsp.status = ST_OK;
    if (poisoned) begin
      rsp.status = ST_ERR_POISON;
    end else if (is_int_op(op.desc.opcode)) begin
      alu(op.desc.opcode, op.desc.size, op.desc.offset, old, op.operand, result, cas_fail);
      if (cas_fail) begin
        rsp.status = ST_CAS_FAIL;
      end else begin
        model_line[slot]  = result;
        model_dirty[slot] = 1'b1;
      end
    end

    rsp.epoch = model_epoch[slot];
    rsp.cidx = model_cidx[slot];
    model_cidx[slot] = model_cidx[slot] + 1'b1;

    returns_data = (op.desc.fetch && (op.desc.opcode != OP_DRAIN)) || (op.desc.opcode == OP_READ);
    if (returns_data) begin
      bytes = op.desc.vec ? LINE_BYTES : (1 << op.desc.size);
      rsp.beats = (bytes > BEAT_BYTES) ? 2'd2 : 2'd1;
      for (int unsigned i = 0; i < bytes; i++) begin
        rsp.data[8*i+:8] = old[8*(int'(op.desc.offset)+i)+:8];
      end
      for (int unsigned k = 0; k < (bytes + 7) / 8; k++) begin
        rsp.poison[k] = model_poison[slot][int'(op.desc.offset)/8+k];
      end
    end
    return rsp;
  endfunction

  // Output checks, made in the middle of each cycle
  task automatic check_outputs();
    // Nothing reserves a WB cycle beyond a long op's, so its cycle is free
    // whenever the pipeline takes issues
    if (lb_trk_wb_free_fp !== (lb_hif_rd_ready || acc_lb_inject_valid)) begin
      fail("long op WB cycle not offered");
    end

    // Opening pass in RD sees the line as the model has it
    if (expect_open.size() != 0 && expect_open[0].due == cycle_count) begin
      expect_open_t opened;
      opened = expect_open.pop_front();
      if (lb_acc_line !== opened.data) begin
        fail($sformatf(
             "opening read of slot %0d wrong\n  got %h\n  exp %h",
             opened.slot,
             lb_acc_line,
             opened.data
             ));
      end
    end

    // A tracker freed at WB may be issued again from the next cycle
    while (trk_free_later.size() != 0) begin
      trk_busy[trk_free_later.pop_front()] = 1'b0;
    end

    for (int s = 0; s < NUM_SLOT; s++) begin
      if (lb_hif_slot_busy[s] !== (model_inflight[s] != 0)) begin
        fail($sformatf(
             "slot %0d busy %b, model has %0d in flight", s, lb_hif_slot_busy[s], model_inflight[s]
             ));
      end
    end

    // Opening passes retire at WB without a response
    while (open_retire.size() != 0 && open_retire[0].due == cycle_count) begin
      model_inflight[open_retire[0].slot]--;
      void'(open_retire.pop_front());
    end

    if (lb_egr_rsp_valid === 1'b1) begin
      if (expect_rsp.size() == 0) begin
        fail("response with nothing in flight");
      end else begin
        expect_rsp_t expected;
        rsp_flit_t   got;
        expected = expect_rsp.pop_front();
        got = lb_egr_rsp.rsp;
        rsp_checked++;
        if (expected.due != cycle_count) begin
          fail($sformatf(
               "response of trk %0d at cycle %0d, due %0d", expected.trk, cycle_count, expected.due
               ));
        end
        if (got.kind !== RSP_COMP || got.rid !== expected.desc.rid ||
            got.txn !== expected.desc.txn || got.status !== expected.status ||
            got.flags !== '0 || got.epoch !== expected.epoch || got.cidx !== expected.cidx ||
            got.beats !== expected.beats || got.credit_grant !== 1'b0 ||
            got.sync_info !== '0) begin
          fail($sformatf(
               {
                 "rsp %s slot %0d: status %s epoch %0d cidx %0d beats %0d, ",
                 "expected %s epoch %0d cidx %0d beats %0d"
               },
               expected.desc.opcode.name(),
               expected.slot,
               got.status.name(),
               got.epoch,
               got.cidx,
               got.beats,
               expected.status.name(),
               expected.epoch,
               expected.cidx,
               expected.beats
               ));
        end
        if (expected.beats != 0 && (lb_egr_rsp.data !== expected.data ||
                                   lb_egr_rsp.poison !== expected.poison)) begin
          fail($sformatf(
               "rsp data %s size %0d offset %0d slot %0d\n  got %h/%b\n  exp %h/%b",
               expected.desc.opcode.name(),
               expected.desc.size,
               expected.desc.offset,
               expected.slot,
               lb_egr_rsp.data,
               lb_egr_rsp.poison,
               expected.data,
               expected.poison
               ));
        end
        if (lb_trk_free_valid !== 1'b1 || lb_trk_free !== expected.trk) begin
          fail($sformatf(
               "tracker free %b %0d, expected %0d", lb_trk_free_valid, lb_trk_free, expected.trk));
        end
        if (lb_csr_commit !== expected.on_line) begin
          fail("commit pulse does not match");
        end
        if (lb_mon_commit_valid !== (expected.on_line &&
                                     (expected.status inside {ST_OK, ST_CAS_FAIL})) ||
            (lb_mon_commit_valid && (lb_mon_commit_slot !== expected.slot ||
                                     lb_mon_commit_line !== expected.desc.line))) begin
          fail("monitor commit event does not match");
        end
        if (lb_csr_flags_valid !== 1'b0) begin
          fail("sticky flags from an integer op");
        end
        if (expected.status == ST_ERR_POISON) begin
          if (lb_csr_err.valid !== 1'b1 || lb_csr_err.code !== ERRC_POISON_LINE ||
              lb_csr_err.rid !== expected.desc.rid || lb_csr_err.txn !== expected.desc.txn ||
              lb_csr_err.line !== expected.desc.line) begin
            fail("poison error report missing or wrong");
          end
        end else if (lb_csr_err.valid !== 1'b0) begin
          fail("unexpected error report");
        end
        trk_free_later.push_back(expected.trk);
        if (expected.on_line) begin
          model_inflight[expected.slot]--;
        end
      end
    end else begin
      if (lb_trk_free_valid !== 1'b0 || lb_csr_commit !== 1'b0 || lb_csr_err.valid !== 1'b0 ||
          lb_mon_commit_valid !== 1'b0 || lb_csr_flags_valid !== 1'b0) begin
        fail("free, commit or error without a response");
      end
      if (expect_rsp.size() != 0 && expect_rsp[0].due <= cycle_count) begin
        fail($sformatf("response of trk %0d missing", expect_rsp[0].trk));
        void'(expect_rsp.pop_front());
      end
    end

    // Release data is due two cycles after its read, with no valid of its own
    if (expect_release.size() != 0 && expect_release[0].due == cycle_count) begin
      expect_release_t expected_read;
      expected_read = expect_release.pop_front();
      release_checked++;
      if (lb_hif_rd_data.slot !== expected_read.slot ||
          lb_hif_rd_data.data !== expected_read.data ||
          lb_hif_rd_data.poison !== expected_read.poison) begin
        fail($sformatf(
             "release of slot %0d wrong\n  got %h/%b\n  exp %h/%b",
             expected_read.slot,
             lb_hif_rd_data.data,
             lb_hif_rd_data.poison,
             expected_read.data,
             expected_read.poison
             ));
      end
    end
  endtask

  function automatic int free_tracker();
    int start;
    start = $urandom_range(0, NUM_TRK - 1);
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!trk_busy[(start+i)%NUM_TRK]) begin
        return (start + i) % NUM_TRK;
      end
    end
    return -1;
  endfunction

  // Drive one cycle of requests
  task automatic drive_inputs();
    int release_bank;
    int release_slot;

    trk_lb_issue_valid = 1'b0;
    trk_lb_issue = issue_t'({$urandom, $urandom, $urandom, $urandom});
    hif_lb_fill_valid = 1'b0;
    hif_lb_fill = '0;
    hif_lb_rd_valid = 1'b0;
    hif_lb_rd_slot = slot_idx_t'($urandom);
    acc_lb_inject_valid = 1'b0;
    acc_lb_inject = '0;
    trk_lb_operand.data = random_line();

    // The manager drives the lanes of its pass in F1, here with no element valid
    acc_lb_fp_valid = 1'b0;
    if (open_lanes.size() != 0 && open_lanes[0] == cycle_count) begin
      void'(open_lanes.pop_front());
      acc_lb_fp_valid = 1'b1;
    end
    trk_lb_operand.mask = {$urandom, $urandom};
    if (operand_pending) begin
      trk_lb_operand = operand_next;
    end
    operand_pending = 1'b0;

    for (int s = 0; s < NUM_SLOT; s++) begin
      if (owned_next[s]) begin
        owned[s] = 1'b1;
        owned_next[s] = 1'b0;
      end
    end

    // Release read candidate
    release_bank = -1;
    release_slot = -1;
    if (release_queue.size() != 0) begin
      slot_idx_t slot;
      slot = release_queue[0];
      stopped[slot] = 1'b1;
      if (owned[slot] && model_inflight[slot] == 0 && !lb_hif_slot_busy[slot]) begin
        release_slot = int'(slot);
      end
    end

    // Opening read of an idle slot, often in the bank of the release read
    if (open_percent != 0 && $urandom_range(0, 99) < open_percent) begin
      int candidates[$];
      int same_bank [$];
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (owned[s] && !stopped[s] && model_inflight[s] == 0 && !lb_hif_slot_busy[s]) begin
          candidates.push_back(s);
          if (release_slot >= 0 && (s % 2) == (release_slot % 2)) begin
            same_bank.push_back(s);
          end
        end
      end
      if (same_bank.size() != 0 && $urandom_range(0, 1) == 1) begin
        candidates = same_bank;
      end
      if (candidates.size() != 0) begin
        expect_open_t opened;
        opened.slot = slot_idx_t'(candidates[$urandom_range(0, candidates.size()-1)]);
        opened.due  = cycle_count + 1;
        opened.data = model_line[opened.slot];
        expect_open.push_back(opened);
        opened.due = cycle_count + longint'(FP_WB_DEPTH);
        open_retire.push_back(opened);
        open_lanes.push_back(cycle_count + 2);
        model_inflight[opened.slot]++;
        acc_lb_inject_valid = 1'b1;
        acc_lb_inject.slot = opened.slot;
        acc_lb_inject.read_line = 1'b1;
        open_count++;
      end
    end

    // Release read, which gives way to an opening read of its bank
    if (release_slot >= 0) begin
      slot_idx_t slot;
      logic ready_expected;
      slot = slot_idx_t'(release_slot);
      hif_lb_rd_valid = 1'b1;
      hif_lb_rd_slot = slot;
      #1;
      ready_expected = !(acc_lb_inject_valid && (acc_lb_inject.slot[0] == slot[0]));
      if (lb_hif_rd_ready !== ready_expected) begin
        fail($sformatf(
             "release read ready %b beside opening read, expected %b",
             lb_hif_rd_ready,
             ready_expected
             ));
      end
      if (lb_hif_rd_ready === 1'b1) begin
        expect_release_t expected_read;
        release_bank = int'(slot[0]);
        expected_read.due = cycle_count + 2;
        expected_read.slot = slot;
        expected_read.data = model_line[slot];
        expected_read.poison = model_poison[slot];
        expect_release.push_back(expected_read);
        if (lb_hif_slot_dirty[slot] !== model_dirty[slot]) begin
          fail($sformatf(
               "slot %0d dirty %b, expected %b", slot, lb_hif_slot_dirty[slot], model_dirty[slot]));
        end
        owned[slot] = 1'b0;
        void'(release_queue.pop_front());
        if (auto_refill) begin
          queue_fill(slot);
        end
      end else begin
        release_clash_count++;
      end
    end

    // Fill into a free slot
    if (fill_queue.size() != 0) begin
      fill_t fill;
      fill = fill_queue[0];
      if (!owned[fill.slot] && !owned_next[fill.slot] && model_inflight[fill.slot] == 0 &&
          !(release_bank >= 0 && hif_lb_rd_slot == fill.slot) &&
          lb_hif_bank_wr_free[fill.slot[0]] === 1'b1) begin
        void'(fill_queue.pop_front());
        next_epoch = next_epoch + 1'b1;
        fill.epoch = next_epoch;
        hif_lb_fill_valid = 1'b1;
        hif_lb_fill = fill;
        model_line[fill.slot] = fill.data;
        model_poison[fill.slot] = fill.poison;
        model_epoch[fill.slot] = fill.epoch;
        model_cidx[fill.slot] = '0;
        model_dirty[fill.slot] = 1'b0;
        model_addr[fill.slot] = line_addr_t'({$urandom, $urandom});
        owned_next[fill.slot] = 1'b1;
        stopped[fill.slot] = 1'b0;
      end
    end

    // Issue the next op once its gap has passed
    if (op_queue.size() != 0 && idle_cycles >= op_queue[0].gap && !acc_lb_inject_valid) begin
      op_t  op;
      int   trk;
      logic slot_ok;
      op = op_queue[0];
      trk = free_tracker();
      slot_ok = op.err_home || (owned[op.slot] && !stopped[op.slot] &&
                                release_bank != int'(op.slot[0]));
      if (slot_ok && trk >= 0 && lb_trk_wb_free_int === 1'b1) begin
        expect_rsp_t expected;
        void'(op_queue.pop_front());
        if (!op.err_home) begin
          op.desc.line = model_addr[op.slot];
        end
        expected = model_issue(op, trk_idx_t'(trk));
        expect_rsp.push_back(expected);
        trk_busy[trk] = 1'b1;
        if (!op.err_home) begin
          model_inflight[op.slot]++;
        end
        trk_lb_issue_valid = 1'b1;
        trk_lb_issue.trk = trk_idx_t'(trk);
        trk_lb_issue.slot = op.slot;
        trk_lb_issue.err_home = op.err_home;
        trk_lb_issue.desc = op.desc;
        operand_next = op.operand;
        operand_pending = 1'b1;
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
    end else begin
      idle_cycles++;
    end

    // Combinational outputs of this cycle
    #1;
    if (lb_hif_touch_valid !== (trk_lb_issue_valid && !trk_lb_issue.err_home) ||
        (lb_hif_touch_valid && lb_hif_touch_slot !== trk_lb_issue.slot)) begin
      fail("touch does not follow the issue");
    end
    for (int b = 0; b < NUM_BANK; b++) begin
      if (lb_trk_bank_block[b] !== (release_bank == b)) begin
        fail($sformatf("bank %0d block wrong", b));
      end
    end
  endtask

  // The simulator inlines a task at every call, so the checks and drives of
  // a cycle run in one process that step() triggers, to build them once.
  event step_request;
  event step_done;

  always @(step_request) begin
    if (!in_reset) begin
      check_outputs();
      drive_inputs();
    end
    ->step_done;
  end

  task automatic step();
    @(negedge clk);
    cycle_count++;
    if (cycle_count > longint'(WATCHDOG_CYCLES)) begin
      $display("TEST watchdog FAIL no progress after %0d cycles", cycle_count);
      $fatal(1, "watchdog");
    end
    ->step_request;
    @(step_done);
  endtask

  function automatic logic all_done();
    return op_queue.size() == 0 && fill_queue.size() == 0 && release_queue.size() == 0 &&
        expect_rsp.size() == 0 && expect_release.size() == 0 && expect_open.size() == 0 &&
        open_retire.size() == 0 && open_lanes.size() == 0;
  endfunction

  task automatic run_until_done();
    do begin
      step();
    end while (!all_done());
    repeat (3) step();
  endtask

  // Fill the given slots and wait until they are owned
  task automatic fill_slots(int unsigned first, int unsigned count);
    for (int unsigned s = first; s < first + count; s++) begin
      queue_fill(slot_idx_t'(s));
    end
    run_until_done();
  endtask

  // Release every owned slot and compare the final lines with the model
  task automatic release_all();
    logic saved_refill;
    saved_refill = auto_refill;
    auto_refill  = 1'b0;
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (owned[s] || owned_next[s]) begin
        release_queue.push_back(slot_idx_t'(s));
      end
    end
    run_until_done();
    auto_refill = saved_refill;
  endtask

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    in_reset = 1'b1;
    trk_lb_issue_valid = 1'b0;
    hif_lb_fill_valid = 1'b0;
    hif_lb_rd_valid = 1'b0;
    acc_lb_inject_valid = 1'b0;
    acc_lb_fp_valid = 1'b0;
    #1;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (lb_egr_rsp_valid !== 1'b0 || lb_hif_rd_ready !== 1'b0 ||
          lb_hif_bank_wr_free !== '0 || lb_hif_slot_busy !== '0 || lb_trk_free_valid !== 1'b0 ||
          lb_csr_commit !== 1'b0 || lb_csr_err.valid !== 1'b0 || lb_trk_wb_free_int !== 1'b0 ||
          lb_hif_slot_dirty !== '0) begin
        fail("outputs active in reset");
      end
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      owned[s] = 1'b0;
      owned_next[s] = 1'b0;
      stopped[s] = 1'b0;
      model_inflight[s] = 0;
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      trk_busy[t] = 1'b0;
    end
    op_queue.delete();
    trk_free_later.delete();
    fill_queue.delete();
    release_queue.delete();
    expect_rsp.delete();
    expect_release.delete();
    expect_open.delete();
    open_retire.delete();
    open_lanes.delete();
    operand_pending = 1'b0;
    idle_cycles = 0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Same-line sequences at every issue gap
  task automatic test_gap_sweep();
    fill_slots(0, 4);
    for (int unsigned gap = 0; gap <= MAX_GAP; gap++) begin
      slot_idx_t slot;
      slot = slot_idx_t'(gap % 4);
      for (int unsigned n = 0; n < 40; n++) begin
        op_queue.push_back(random_op(slot, (n == 0) ? 4 : gap, 1'b1));
      end
      run_until_done();
    end
    release_all();
    finish_test("gap_sweep");
  endtask

  // Same-line gaps with ops to other lines issued in between
  task automatic test_gap_interleaved();
    fill_slots(0, 8);
    for (int unsigned gap = 1; gap <= MAX_GAP; gap++) begin
      for (int unsigned n = 0; n < 60; n++) begin
        slot_idx_t slot;
        slot = (n % (gap + 1) == 0) ? slot_idx_t'(0) : slot_idx_t'($urandom_range(1, 7));
        op_queue.push_back(random_op(slot, 0, 1'b1));
      end
      run_until_done();
    end
    release_all();
    finish_test("gap_interleaved");
  endtask

  // Several slots in both banks at random gaps
  task automatic test_mixed_slots();
    fill_slots(0, 12);
    for (int unsigned n = 0; n < 2000; n++) begin
      op_queue.push_back(random_op(slot_idx_t'($urandom_range(0, 11)), $urandom_range(0, 2), 1'b1));
    end
    run_until_done();
    release_all();
    finish_test("mixed_slots");
  endtask

  // Poisoned lines
  task automatic test_poison();
    poison_fill_percent = 100;
    fill_slots(0, 6);
    poison_fill_percent = 0;
    fill_slots(6, 2);
    for (int unsigned n = 0; n < 1500; n++) begin
      op_queue.push_back(random_op(slot_idx_t'($urandom_range(0, 7)), $urandom_range(0, 3), 1'b1));
    end
    run_until_done();
    release_all();
    finish_test("poison");
  endtask

  // READ of every size at every aligned offset, right behind writes
  task automatic test_read();
    poison_fill_percent = 30;
    fill_slots(0, 8);
    for (int size = int'(SZ_1); size <= int'(SZ_64); size++) begin
      for (int unsigned first = 0; first < LINE_BYTES; first += (1 << size)) begin
        op_t op;
        slot_idx_t slot;
        slot = slot_idx_t'($urandom_range(0, 7));
        op_queue.push_back(random_op(slot, $urandom_range(0, 2), 1'b0));
        op = random_op(slot, $urandom_range(0, 3), 1'b0);
        op.desc.opcode = OP_READ;
        op.desc.vec = 1'b0;
        op.desc.fetch = 1'b0;
        op.desc.size = size_e'(size);
        op.desc.offset = line_offset_t'(first);
        op.operand.mask = '0;
        for (int unsigned i = 0; i < (1 << size); i++) begin
          op.operand.mask[first+i] = 1'b1;
        end
        op_queue.push_back(op);
      end
    end
    run_until_done();
    release_all();
    poison_fill_percent = 0;
    finish_test("read");
  endtask

  // Grant-error pass-through ops among hot-line traffic
  task automatic test_err_home();
    fill_slots(0, 4);
    for (int unsigned n = 0; n < 600; n++) begin
      if ($urandom_range(0, 3) == 0) begin
        op_queue.push_back(err_home_op($urandom_range(0, 1)));
      end else begin
        op_queue.push_back(random_op(slot_idx_t'($urandom_range(0, 3)), $urandom_range(0, 1), 1'b1
                           ));
      end
    end
    run_until_done();
    release_all();
    finish_test("err_home");
  endtask

  // Releases and refills between back-to-back ops
  task automatic test_release_interleave();
    auto_refill = 1'b1;
    poison_fill_percent = 20;
    fill_slots(0, 16);
    for (int unsigned n = 0; n < 3000; n++) begin
      op_queue.push_back(random_op(slot_idx_t'($urandom_range(0, 15)), 0, 1'b1));
      if (n % 7 == 3) begin
        release_queue.push_back(slot_idx_t'($urandom_range(0, 15)));
      end
    end
    run_until_done();
    auto_refill = 1'b0;
    release_all();
    poison_fill_percent = 0;
    finish_test("release_interleave");
  endtask

  // Everything at once, all 32 slots
  task automatic test_random();
    auto_refill = 1'b1;
    poison_fill_percent = 15;
    fill_slots(0, NUM_SLOT);
    for (int unsigned n = 0; n < 8000; n++) begin
      int unsigned gap;
      gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, MAX_GAP) : 0;
      if ($urandom_range(0, 15) == 0) begin
        op_queue.push_back(err_home_op(gap));
      end else begin
        slot_idx_t slot;
        slot = ($urandom_range(0, 1) == 1) ? slot_idx_t'($urandom_range(0, 3)) :
            slot_idx_t'($urandom_range(0, NUM_SLOT - 1));
        op_queue.push_back(random_op(slot, gap, 1'b1));
      end
      if ($urandom_range(0, 19) == 0) begin
        release_queue.push_back(slot_idx_t'($urandom_range(0, NUM_SLOT - 1)));
      end
    end
    run_until_done();
    auto_refill = 1'b0;
    release_all();
    poison_fill_percent = 0;
    finish_test("random");
  endtask

  // Opening reads of the accumulate manager beside release reads of the same
  // bank, with ops, fills and refills going on
  task automatic test_open_beside_release();
    int unsigned clashes_before;
    clashes_before = release_clash_count;
    auto_refill = 1'b1;
    poison_fill_percent = 20;
    fill_slots(0, 16);
    open_percent = 30;
    for (int unsigned n = 0; n < 2000; n++) begin
      op_queue.push_back(random_op(slot_idx_t'($urandom_range(0, 15)), $urandom_range(0, 2), 1'b1));
      if (n % 5 == 2) begin
        release_queue.push_back(slot_idx_t'($urandom_range(0, 15)));
      end
    end
    run_until_done();
    open_percent = 0;
    auto_refill  = 1'b0;
    release_all();
    poison_fill_percent = 0;
    $display("line_buffer: %0d opening reads, %0d release reads held by one", open_count,
             release_clash_count - clashes_before);
    if (release_clash_count == clashes_before) begin
      fail("no release read met an opening read of its bank");
    end
    finish_test("open_beside_release");
  endtask

  // Reset with ops in flight, then a fill and issue as early as allowed
  task automatic test_reset_mid();
    fill_slots(0, 4);
    for (int unsigned n = 0; n < 40; n++) begin
      op_queue.push_back(random_op(slot_idx_t'($urandom_range(0, 3)), 0, 1'b1));
    end
    repeat (20) step();
    if (expect_rsp.size() == 0) begin
      fail("no ops in flight at reset");
    end
    reset_dut(3);

    // First cycle out of reset
    @(negedge clk);
    cycle_count++;
    if (lb_hif_bank_wr_free !== '0 || lb_hif_rd_ready !== 1'b0 || lb_trk_wb_free_int !== 1'b0) begin
      fail("ports ready in the first cycle after reset");
    end
    if (lb_egr_rsp_valid !== 1'b0 || lb_hif_slot_busy !== '0) begin
      fail("state survived reset");
    end
    queue_fill(slot_idx_t'(0));
    for (int unsigned n = 0; n < 20; n++) begin
      op_queue.push_back(random_op(slot_idx_t'(0), 0, 1'b1));
    end
    run_until_done();
    release_all();
    finish_test("reset_mid");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    errors = 0;
    test_errors = 0;
    rsp_checked = 0;
    release_checked = 0;
    cycle_count = 0;
    idle_cycles = 0;
    operand_pending = 1'b0;
    auto_refill = 1'b0;
    poison_fill_percent = 0;
    open_percent = 0;
    open_count = 0;
    release_clash_count = 0;
    next_epoch = epoch_t'($urandom);
    for (int s = 0; s < NUM_SLOT; s++) begin
      owned[s] = 1'b0;
      owned_next[s] = 1'b0;
      stopped[s] = 1'b0;
      model_inflight[s] = 0;
      model_addr[s] = '0;
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      trk_busy[t] = 1'b0;
    end

    // Start high so that the asynchronous reset sees a falling edge
    in_reset = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    trk_lb_issue_valid = 1'b0;
    trk_lb_issue = '0;
    trk_lb_operand = '0;
    hif_lb_fill_valid = 1'b0;
    hif_lb_fill = '0;
    hif_lb_rd_valid = 1'b0;
    hif_lb_rd_slot = '0;
    acc_lb_inject_valid = 1'b0;
    acc_lb_inject = '0;
    acc_lb_fp_valid = 1'b0;
    acc_lb_fp_ctrl = '0;
    acc_lb_fp_ctrl.opcode = OP_FADD;
    acc_lb_fp_ctrl.fmt = FMT_FP64;
    acc_lb_fp_ctrl.narrow_fmt = FMT_FP32;
    acc_lb_fp_ctrl.rm = RM_RNE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    step();

    test_gap_sweep();
    test_gap_interleaved();
    test_mixed_slots();
    test_poison();
    test_read();
    test_err_home();
    test_release_interleave();
    test_random();
    test_open_beside_release();
    test_reset_mid();

    $display(
        "line_buffer: %0d responses and %0d release reads checked in %0d cycles, %0d errors (seed %0d)",
        rsp_checked, release_checked, cycle_count, errors, seed);
    if (errors != 0) begin
      $fatal(1, "line_buffer: %0d errors", errors);
    end
    $finish;
  end

endmodule
