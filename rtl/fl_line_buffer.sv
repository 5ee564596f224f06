// The line buffer holds the owned lines and runs the execute pipeline on them.
// An op issued by the trackers (IS) reads its line from the data RAM into RD.
// Integer ops and READ go through the ALU in EX and write back three cycles
// after issue, and FP ops run F1 to F4 in place of EX and write back after six.
// We forward whole line images by slot tag from the WB register into EX and F1,
// and from the WB write data or the write that landed during the RAM read into
// RD. Barrier and monitor requests take the long path without a line, and
// passes injected by the accumulate manager take it without a request, with
// their lane inputs coming from the manager at F1.
module fl_line_buffer
  import fl_pkg::*;
  import fl_acc_pkg::*;
#(
    parameter bit HAS_FP = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue from the trackers
    input logic trk_lb_pick_valid_i,
    input logic trk_lb_issue_valid_i,
    input issue_t trk_lb_issue_i,
    input operand_t trk_lb_operand_i,
    output logic lb_trk_free_valid_o,
    output trk_idx_t lb_trk_free_o,
    output logic lb_trk_rearm_valid_o,
    output logic [NUM_BANK-1:0] lb_trk_bank_block_o,
    output logic lb_trk_wb_free_int_o,
    output logic lb_trk_wb_free_fp_o,

    // Home interface
    input logic hif_lb_fill_valid_i,
    input fill_t hif_lb_fill_i,
    output logic [NUM_BANK-1:0] lb_hif_bank_wr_free_o,
    input logic hif_lb_rd_valid_i,
    input slot_idx_t hif_lb_rd_slot_i,
    output logic lb_hif_rd_ready_o,
    output drain_data_t lb_hif_rd_data_o,
    output logic [NUM_SLOT-1:0] lb_hif_slot_busy_o,
    output logic [NUM_SLOT-1:0] lb_hif_slot_dirty_o,
    output logic lb_hif_touch_valid_o,
    output slot_idx_t lb_hif_touch_slot_o,
    input line_addr_t [NUM_SLOT-1:0] hif_lb_slot_line_i,

    // Accumulate manager
    input logic acc_lb_inject_valid_i,
    input acc_inject_t acc_lb_inject_i,
    output line_data_t lb_acc_line_o,
    output logic lb_acc_poisoned_o,
    output logic [NUM_SLOT-1:0] lb_acc_slot_busy_o,
    input logic [NUM_FP_LANE-1:0] acc_lb_fp_valid_i,
    input fp_ctrl_t [NUM_FP_LANE-1:0] acc_lb_fp_ctrl_i,
    input line_data_t acc_lb_fp_a_i,
    input line_data_t acc_lb_fp_b_i,
    input byte_mask_t acc_lb_fp_a_valid_i,
    input byte_mask_t acc_lb_fp_b_valid_i,
    output logic lb_acc_fp_valid_o,
    output line_data_t lb_acc_fp_result_o,
    output fp_flags_t lb_acc_fp_flags_o,
    input acc_wb_t acc_lb_wb_i,

    // Barrier outcome and monitor commits
    input logic bar_lb_rsp_valid_i,
    input status_e bar_lb_rsp_status_i,
    input bar_info_t bar_lb_rsp_info_i,
    input logic bar_lb_rsp_rearm_i,
    output logic lb_mon_commit_valid_o,
    output slot_idx_t lb_mon_commit_slot_o,
    output line_addr_t lb_mon_commit_line_o,

    // Responses
    output logic lb_egr_rsp_valid_o,
    output pipe_rsp_t lb_egr_rsp_o,
    output logic lb_egr_release_o,

    // Registers
    input logic [FTZ_W-1:0] csr_lb_ftz_i,
    output err_report_t lb_csr_err_o,
    output logic lb_csr_commit_o,
    output logic lb_csr_flags_valid_o,
    output req_id_t lb_csr_flags_rid_o,
    output fp_flags_t lb_csr_flags_o
);

  localparam int unsigned CHUNK_BYTES = CHUNK_W / 8;

  // Op in RD. An injected pass has no request, and the request of a
  // two-pass accumulate add rides with its second pass.
  typedef struct packed {
    logic      injected;
    logic      second;
    logic      on_line;
    logic      err_home;
    logic      long_op;
    trk_idx_t  trk;
    slot_idx_t slot;
    req_desc_t desc;
  } rd_stage_t;

  // Op in EX or F1
  typedef struct packed {
    logic         acc_pass;
    logic         acc_add;
    logic         on_line;
    logic         err_home;
    logic         long_op;
    logic         fp_op;
    logic         forward_wb;
    logic         poisoned;
    opcode_e      alu_opcode;
    trk_idx_t     trk;
    slot_idx_t    slot;
    req_desc_t    desc;
    line_poison_t poison;
    operand_t     operand;
  } ex_stage_t;

  function automatic logic is_acc_add(opcode_e opcode, logic acc);
    return acc && (opcode == OP_FADD);
  endfunction

  logic port_ready_q;

  // Per-slot state
  line_poison_t [NUM_SLOT-1:0] slot_poison;
  epoch_t [NUM_SLOT-1:0] slot_epoch;
  cidx_t [NUM_SLOT-1:0] slot_cidx;

  // WB slot reservations
  logic [FP_WB_DEPTH:1] wb_reserved_q;
  logic [FP_WB_DEPTH:1] wb_reserved_d;
  logic issue_short_is;
  logic issue_long_is;

  // Data RAM
  line_data_t [NUM_BANK-1:0] ram_rd_data;

  // IS
  logic issue_on_line_is;
  logic issue_read_is;
  logic issue_sync_is;
  logic inject_is;
  logic inject_read_is;
  logic busy_issue_is;
  slot_idx_t busy_slot_is;

  // RD
  logic rd_valid_q;
  rd_stage_t rd_q;
  logic wb_hit_rd;
  logic landed_hit_rd;
  line_data_t line_rd;
  line_poison_t poison_rd;
  logic [LINE_POISON_W-1:0] chunk_touched_rd;
  logic poisoned_rd;
  logic forward_wb_rd;
  logic split_rd;
  operand_t operand_rd;
  operand_t held_operand_q;
  logic held_poisoned_q;
  ex_stage_t ex_d;

  // EX and F1
  logic ex_valid_q;
  ex_stage_t ex_q;
  line_data_t ex_line_q;
  line_data_t line_ex;
  logic short_ex;
  logic long_f1;
  byte_mask_t fp_mask_f1;
  // F1 lane inputs
  logic [NUM_FP_LANE-1:0] lane_valid_f1;
  fp_ctrl_t [NUM_FP_LANE-1:0] lane_ctrl_f1;
  line_data_t lane_a_f1;
  line_data_t lane_b_f1;
  byte_mask_t lane_a_mask_f1;
  byte_mask_t lane_b_mask_f1;
  line_data_t alu_result_ex;
  logic alu_cas_fail_ex;
  line_data_t rsp_data_ex;
  lb_wb_t wb_ex;

  // F4
  logic long_valid_f4;
  lb_wb_t long_wb_f4;
  line_data_t long_line_f4;
  line_data_t long_data_f4;

  // WB
  logic wb_forward;
  slot_idx_t wb_slot;
  line_data_t wb_line_q;
  logic write_wb;
  slot_idx_t write_slot_wb;
  line_data_t write_data_wb;
  byte_mask_t write_mask_wb;
  logic retire_wb;
  logic cidx_step_wb;
  slot_idx_t cidx_slot_wb;

  // Last landed write
  logic landed_valid_q;
  slot_idx_t landed_slot_q;
  line_data_t landed_line_q;

  // Port readiness
  // Ready and free indications stay low until the first cycle out of reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ready_q <= 1'b0;
    end else begin
      port_ready_q <= 1'b1;
    end
  end

  // Injected passes
  assign inject_is = acc_lb_inject_valid_i;
  assign inject_read_is = inject_is && acc_lb_inject_i.read_line;

  // Issue
  assign issue_sync_is = is_sync_op(trk_lb_issue_i.desc.opcode);
  assign issue_on_line_is = trk_lb_issue_valid_i && !trk_lb_issue_i.err_home && !issue_sync_is;
  assign lb_hif_touch_valid_o = issue_on_line_is;
  assign lb_hif_touch_slot_o = trk_lb_issue_i.slot;

  // The line read starts from the pick. A pick that the bank block stops
  // finds its bank already read by the release, which takes the row.
  assign issue_read_is = trk_lb_pick_valid_i && !trk_lb_issue_i.err_home && !issue_sync_is;

  // WB slot reservations
  // Short ops never collide with each other and nothing reserves a cycle
  // beyond a long op's, so only a long op can hold the cycle a short op needs.
  assign issue_long_is = (trk_lb_issue_valid_i && is_long_op(
      trk_lb_issue_i.desc.opcode
  )) || inject_is;
  assign issue_short_is = trk_lb_issue_valid_i && !is_long_op(trk_lb_issue_i.desc.opcode);

  // Injected passes count in the slot busy bit like tracker issues
  assign busy_issue_is = issue_on_line_is || inject_is;
  assign busy_slot_is = inject_is ? acc_lb_inject_i.slot : trk_lb_issue_i.slot;

  always_comb begin
    for (int k = 1; k < FP_WB_DEPTH; k++) begin
      wb_reserved_d[k] = wb_reserved_q[k+1];
    end
    wb_reserved_d[FP_WB_DEPTH] = 1'b0;
    wb_reserved_d[INT_WB_DEPTH-1] = wb_reserved_d[INT_WB_DEPTH-1] | issue_short_is;
    wb_reserved_d[FP_WB_DEPTH-1] = wb_reserved_d[FP_WB_DEPTH-1] | issue_long_is;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_reserved_q <= '0;
    end else begin
      wb_reserved_q <= wb_reserved_d;
    end
  end

  assign lb_trk_wb_free_int_o = port_ready_q && !wb_reserved_q[INT_WB_DEPTH];
  assign lb_trk_wb_free_fp_o  = port_ready_q && !wb_reserved_q[FP_WB_DEPTH];

  // Data RAM and release reads
  fl_lb_data_ram u_data_ram (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .port_ready_i         (port_ready_q),
      .issue_valid_i        (issue_read_is),
      .issue_slot_i         (trk_lb_issue_i.slot),
      .open_valid_i         (inject_read_is),
      .open_slot_i          (acc_lb_inject_i.slot),
      .rd_data_o            (ram_rd_data),
      .hif_lb_rd_valid_i    (hif_lb_rd_valid_i),
      .hif_lb_rd_slot_i     (hif_lb_rd_slot_i),
      .lb_hif_rd_ready_o    (lb_hif_rd_ready_o),
      .lb_hif_rd_data_o     (lb_hif_rd_data_o),
      .lb_trk_bank_block_o  (lb_trk_bank_block_o),
      .slot_poison_i        (slot_poison),
      .write_valid_i        (write_wb),
      .write_slot_i         (write_slot_wb),
      .write_data_i         (write_data_wb),
      .write_mask_i         (write_mask_wb),
      .hif_lb_fill_valid_i  (hif_lb_fill_valid_i),
      .hif_lb_fill_slot_i   (hif_lb_fill_i.slot),
      .hif_lb_fill_data_i   (hif_lb_fill_i.data),
      .lb_hif_bank_wr_free_o(lb_hif_bank_wr_free_o)
  );

  // IS to RD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= trk_lb_issue_valid_i || inject_is;
    end
  end

  // The second pass of a two-pass add finds its request still in RD and
  // keeps it there for one more cycle.
  always_ff @(posedge clk_i) begin
    if (inject_is) begin
      rd_q.injected <= !acc_lb_inject_i.second_half;
      rd_q.second   <= acc_lb_inject_i.second_half;
      if (!acc_lb_inject_i.second_half) begin
        rd_q.on_line <= 1'b0;
        rd_q.err_home <= 1'b0;
        rd_q.long_op <= 1'b1;
        rd_q.slot <= acc_lb_inject_i.slot;
      end
    end else if (trk_lb_issue_valid_i) begin
      rd_q.injected <= 1'b0;
      rd_q.second <= 1'b0;
      rd_q.on_line <= !trk_lb_issue_i.err_home && !issue_sync_is;
      rd_q.err_home <= trk_lb_issue_i.err_home;
      rd_q.long_op <= is_long_op(trk_lb_issue_i.desc.opcode);
      rd_q.trk <= trk_lb_issue_i.trk;
      rd_q.slot <= trk_lb_issue_i.slot;
      rd_q.desc <= trk_lb_issue_i.desc;
    end
  end

  // RD line select
  // The RAM returns old data when it is written in the cycle it is read, so
  // the WB of the previous cycle is taken from the landed register instead.
  assign wb_hit_rd = wb_forward && rd_q.on_line && (wb_slot == rd_q.slot);
  assign landed_hit_rd = landed_valid_q && rd_q.on_line && (landed_slot_q == rd_q.slot);

  always_comb begin
    if (wb_hit_rd) begin
      line_rd = wb_line_q;
    end else if (landed_hit_rd) begin
      line_rd = landed_line_q;
    end else begin
      line_rd = ram_rd_data[rd_q.slot[0]];
    end
  end

  // RD poison check
  assign operand_rd = rd_q.second ? held_operand_q : trk_lb_operand_i;
  assign poison_rd  = slot_poison[rd_q.slot];

  always_comb begin
    for (int c = 0; c < LINE_POISON_W; c++) begin
      chunk_touched_rd[c] = |operand_rd.mask[CHUNK_BYTES*c+:CHUNK_BYTES];
    end
  end

  // DRAIN has no target bytes, whatever its nominal mask says. It
  // writes only touched elements, and those never lie in a poisoned chunk.
  assign poisoned_rd = rd_q.second ? held_poisoned_q :
      (rd_q.on_line && (rd_q.desc.opcode != OP_DRAIN) && |(chunk_touched_rd & poison_rd));

  // Two-pass accumulate add: the first pass goes on alone
  assign split_rd = rd_valid_q && rd_q.on_line && !rd_q.second && is_acc_add(
      rd_q.desc.opcode, rd_q.desc.acc
  ) && rd_q.desc.vec && (|operand_rd.mask[LINE_BYTES/2-1:0]) &&
      (|operand_rd.mask[LINE_BYTES-1:LINE_BYTES/2]);

  always_ff @(posedge clk_i) begin
    if (split_rd) begin
      held_operand_q  <= operand_rd;
      held_poisoned_q <= poisoned_rd;
    end
  end

  // Accumulate manager view of RD
  assign lb_acc_line_o = ram_rd_data[rd_q.slot[0]];
  assign lb_acc_poisoned_o = rd_valid_q && poisoned_rd;

  // EX and F1 forwarding select
  // The op that enters WB in the next cycle is either the short op now in EX
  // or the long op now in F4, never both. It is the youngest older op of the
  // line whenever it is on our slot, so the compare is made here and EX sees
  // only a flop on its mux select.
  assign forward_wb_rd = rd_q.on_line &&
      ((short_ex && ex_q.on_line && (ex_q.slot == rd_q.slot)) ||
       (long_valid_f4 && long_wb_f4.on_line && !long_wb_f4.acc_add &&
        (long_wb_f4.slot == rd_q.slot)));

  // Ops that must leave the line alone enter the ALU as READ, which passes
  // the line through. This keeps the poison decision off the EX path.
  always_comb begin
    ex_d.acc_pass = rd_q.injected || split_rd;
    ex_d.acc_add = rd_q.on_line && is_acc_add(rd_q.desc.opcode, rd_q.desc.acc);
    ex_d.on_line = rd_q.on_line && !split_rd;
    ex_d.err_home = rd_q.err_home;
    ex_d.long_op = rd_q.long_op;
    ex_d.fp_op = rd_q.on_line && is_fp_op(rd_q.desc.opcode);
    ex_d.forward_wb = forward_wb_rd;
    ex_d.poisoned = poisoned_rd;
    ex_d.alu_opcode = OP_READ;
    if (rd_q.on_line && !poisoned_rd && is_int_op(rd_q.desc.opcode)) begin
      ex_d.alu_opcode = rd_q.desc.opcode;
    end
    ex_d.trk = rd_q.trk;
    ex_d.slot = rd_q.slot;
    ex_d.desc = rd_q.desc;
    ex_d.poison = poison_rd;
    ex_d.operand = operand_rd;
  end

  // RD to EX
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
    end else begin
      ex_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      ex_q <= ex_d;
      ex_line_q <= line_rd;
    end
  end

  // EX and F1 line select
  assign line_ex  = ex_q.forward_wb ? wb_line_q : ex_line_q;
  assign short_ex = ex_valid_q && !ex_q.long_op;
  assign long_f1  = ex_valid_q && ex_q.long_op;

  // ALU
  fl_int_alu u_int_alu (
      .alu_opcode_i  (ex_q.alu_opcode),
      .alu_size_i    (ex_q.desc.size),
      .alu_offset_i  (ex_q.desc.offset),
      .alu_line_i    (line_ex),
      .alu_operand_i (ex_q.operand),
      .alu_result_o  (alu_result_ex),
      .alu_cas_fail_o(alu_cas_fail_ex)
  );

  // Response and WB record
  fl_lb_response u_response (
      .ex_on_line_i     (ex_q.on_line),
      .ex_err_home_i    (ex_q.err_home),
      .ex_acc_pass_i    (ex_q.acc_pass),
      .ex_acc_add_i     (ex_q.acc_add),
      .ex_fp_op_i       (ex_q.fp_op),
      .ex_poisoned_i    (ex_q.poisoned),
      .ex_alu_opcode_i  (ex_q.alu_opcode),
      .ex_trk_i         (ex_q.trk),
      .ex_slot_i        (ex_q.slot),
      .ex_desc_i        (ex_q.desc),
      .ex_poison_i      (ex_q.poison),
      .ex_line_i        (line_ex),
      .ex_alu_cas_fail_i(alu_cas_fail_ex),
      .ex_rsp_data_o    (rsp_data_ex),
      .ex_wb_o          (wb_ex)
  );

  // F1 to F4
  // A poisoned FP op enters the lanes with empty masks, so its result is the
  // line bit for bit and forwarding still sees the right image.
  assign fp_mask_f1 = ex_q.poisoned ? '0 : ex_q.operand.mask;

  // Lane valid and control, one copy per lane
  // The FP datapath takes a separate valid and control for every lane, so
  // that no net has to reach all eight lane blocks. Each copy is loaded with
  // ex_q into flops of its own.
  if (HAS_FP) begin : g_fp_ctrl
    typedef struct packed {
      opcode_e     opcode;
      fp_fmt_e     fmt;
      round_mode_e rm;
    } lane_op_t;

    logic op_valid_ex;
    lane_op_t op_ex;

    assign op_valid_ex = rd_valid_q && ex_d.long_op && ex_d.fp_op && !ex_d.acc_add;
    assign op_ex = '{opcode: ex_d.desc.opcode, fmt: ex_d.desc.fmt, rm: ex_d.desc.rm};

    // Accumulate passes and adds run on the manager's lane inputs
    for (genvar lane = 0; lane < NUM_FP_LANE; lane++) begin : g_lane
      logic op_valid_q;
      lane_op_t op_q;
      fp_ctrl_t op_ctrl;

      fl_keep_reg u_valid_copy (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .reg_en_i(1'b1),
          .reg_d_i (op_valid_ex),
          .reg_q_o (op_valid_q)
      );

      fl_keep_reg #(
          .WIDTH($bits(lane_op_t))
      ) u_op_copy (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .reg_en_i(rd_valid_q),
          .reg_d_i (op_ex),
          .reg_q_o (op_q)
      );

      always_comb begin
        op_ctrl = '0;
        op_ctrl.opcode = op_q.opcode;
        op_ctrl.fmt = op_q.fmt;
        op_ctrl.narrow_fmt = op_q.fmt;
        op_ctrl.rm = op_q.rm;
        op_ctrl.ftz_in = csr_lb_ftz_i[op_q.fmt];
        op_ctrl.ftz_out = csr_lb_ftz_i[op_q.fmt];
      end

      assign lane_valid_f1[lane] = acc_lb_fp_valid_i[lane] || op_valid_q;
      assign lane_ctrl_f1[lane]  = acc_lb_fp_valid_i[lane] ? acc_lb_fp_ctrl_i[lane] : op_ctrl;
    end
  end else begin : g_no_fp_ctrl
    // Variant I refuses FP ops at ingress and has no accumulate manager
    logic unused_fp_ctrl;
    assign unused_fp_ctrl = ^{acc_lb_fp_ctrl_i, csr_lb_ftz_i};
    assign lane_valid_f1  = '0;
    assign lane_ctrl_f1   = '0;
  end

  // Lane operands, switched to the manager's per lane
  always_comb begin
    for (int lane = 0; lane < NUM_FP_LANE; lane++) begin
      lane_a_f1[lane*FP_LANE_W+:FP_LANE_W] = line_ex[lane*FP_LANE_W+:FP_LANE_W];
      lane_b_f1[lane*FP_LANE_W+:FP_LANE_W] = ex_q.operand.data[lane*FP_LANE_W+:FP_LANE_W];
      lane_a_mask_f1[lane*FP_LANE_BYTES+:FP_LANE_BYTES] =
          fp_mask_f1[lane*FP_LANE_BYTES+:FP_LANE_BYTES];
      lane_b_mask_f1[lane*FP_LANE_BYTES+:FP_LANE_BYTES] =
          fp_mask_f1[lane*FP_LANE_BYTES+:FP_LANE_BYTES];
      if (acc_lb_fp_valid_i[lane]) begin
        lane_a_f1[lane*FP_LANE_W+:FP_LANE_W] = acc_lb_fp_a_i[lane*FP_LANE_W+:FP_LANE_W];
        lane_b_f1[lane*FP_LANE_W+:FP_LANE_W] = acc_lb_fp_b_i[lane*FP_LANE_W+:FP_LANE_W];
        lane_a_mask_f1[lane*FP_LANE_BYTES+:FP_LANE_BYTES] =
            acc_lb_fp_a_valid_i[lane*FP_LANE_BYTES+:FP_LANE_BYTES];
        lane_b_mask_f1[lane*FP_LANE_BYTES+:FP_LANE_BYTES] =
            acc_lb_fp_b_valid_i[lane*FP_LANE_BYTES+:FP_LANE_BYTES];
      end
    end
  end

  fl_lb_long_pipe #(
      .HAS_FP(HAS_FP)
  ) u_long_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .f1_valid_i         (long_f1),
      .f1_fp_i            (ex_q.fp_op || ex_q.acc_pass),
      .f1_barrier_i       (is_barrier_op(ex_q.desc.opcode) && !ex_q.acc_pass),
      .f1_fetch_i         (ex_q.desc.fetch),
      .f1_wb_i            (wb_ex),
      .f1_rsp_data_i      (rsp_data_ex),
      .f1_lane_valid_i    (lane_valid_f1),
      .f1_fp_ctrl_i       (lane_ctrl_f1),
      .f1_a_i             (lane_a_f1),
      .f1_b_i             (lane_b_f1),
      .f1_a_mask_i        (lane_a_mask_f1),
      .f1_b_mask_i        (lane_b_mask_f1),
      .bar_lb_rsp_valid_i (bar_lb_rsp_valid_i),
      .bar_lb_rsp_status_i(bar_lb_rsp_status_i),
      .bar_lb_rsp_info_i  (bar_lb_rsp_info_i),
      .bar_lb_rsp_rearm_i (bar_lb_rsp_rearm_i),
      .f4_valid_o         (long_valid_f4),
      .f4_wb_o            (long_wb_f4),
      .f4_line_o          (long_line_f4),
      .f4_rsp_data_o      (long_data_f4),
      .f4_lane_valid_o    (lb_acc_fp_valid_o),
      .f4_lane_flags_o    (lb_acc_fp_flags_o)
  );

  assign lb_acc_fp_result_o = long_line_f4;

  // WB
  fl_lb_wb u_wb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .short_ex_i           (short_ex),
      .short_wb_i           (wb_ex),
      .short_line_i         (alu_result_ex),
      .short_data_i         (rsp_data_ex),
      .long_f4_i            (long_valid_f4),
      .long_wb_i            (long_wb_f4),
      .long_line_i          (long_line_f4),
      .long_data_i          (long_data_f4),
      .acc_lb_wb_i          (acc_lb_wb_i),
      .slot_epoch_i         (slot_epoch),
      .slot_cidx_i          (slot_cidx),
      .hif_lb_slot_line_i   (hif_lb_slot_line_i),
      .wb_forward_o         (wb_forward),
      .wb_slot_o            (wb_slot),
      .wb_line_o            (wb_line_q),
      .landed_valid_o       (landed_valid_q),
      .landed_slot_o        (landed_slot_q),
      .landed_line_o        (landed_line_q),
      .write_valid_o        (write_wb),
      .write_slot_o         (write_slot_wb),
      .write_data_o         (write_data_wb),
      .write_mask_o         (write_mask_wb),
      .retire_valid_o       (retire_wb),
      .cidx_step_o          (cidx_step_wb),
      .cidx_slot_o          (cidx_slot_wb),
      .lb_egr_rsp_valid_o   (lb_egr_rsp_valid_o),
      .lb_egr_rsp_o         (lb_egr_rsp_o),
      .lb_trk_free_valid_o  (lb_trk_free_valid_o),
      .lb_trk_free_o        (lb_trk_free_o),
      .lb_trk_rearm_valid_o (lb_trk_rearm_valid_o),
      .lb_egr_release_o     (lb_egr_release_o),
      .lb_csr_err_o         (lb_csr_err_o),
      .lb_csr_commit_o      (lb_csr_commit_o),
      .lb_csr_flags_valid_o (lb_csr_flags_valid_o),
      .lb_csr_flags_rid_o   (lb_csr_flags_rid_o),
      .lb_csr_flags_o       (lb_csr_flags_o),
      .lb_mon_commit_valid_o(lb_mon_commit_valid_o),
      .lb_mon_commit_slot_o (lb_mon_commit_slot_o),
      .lb_mon_commit_line_o (lb_mon_commit_line_o)
  );

  // Per-slot state
  fl_lb_slot_state u_slot_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fill_valid_i  (hif_lb_fill_valid_i),
      .fill_slot_i   (hif_lb_fill_i.slot),
      .fill_poison_i (hif_lb_fill_i.poison),
      .fill_epoch_i  (hif_lb_fill_i.epoch),
      .issue_valid_i (busy_issue_is),
      .issue_slot_i  (busy_slot_is),
      .retire_valid_i(retire_wb),
      .retire_slot_i (wb_slot),
      .commit_valid_i(cidx_step_wb),
      .commit_slot_i (cidx_slot_wb),
      .write_valid_i (write_wb),
      .write_slot_i  (write_slot_wb),
      .slot_poison_o (slot_poison),
      .slot_epoch_o  (slot_epoch),
      .slot_cidx_o   (slot_cidx),
      .slot_dirty_o  (lb_hif_slot_dirty_o),
      .slot_busy_o   (lb_hif_slot_busy_o)
  );

  assign lb_acc_slot_busy_o = lb_hif_slot_busy_o;

endmodule
