// Data side of the accumulate manager. Passes read the partial RAM and widen
// the operand or line in RD, take the RAM row or a forwarded one at F1 on the
// way into the FP lanes, and come back at F4 into our WB register, which
// writes the partial RAM and the landed register. Inner results are never
// stored. The frame schedule puts them in the WB and landed registers exactly
// when the outer pass needs them.
module fl_acc_datapath
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RD
    input logic       rd_valid_i,
    input acc_pass_t  rd_pass_i,
    input operand_t   trk_acc_operand_i,
    input line_data_t lb_acc_line_i,
    input logic       lb_acc_poisoned_i,

    // Slot state
    input acc_key_t    [NUM_ACC-1:0]                  slot_key_i,
    input logic        [NUM_ACC-1:0]                  slot_ftz_i,
    input line_units_t [NUM_ACC-1:0][NUM_PARTIAL-1:1] slot_valid_i,
    input line_units_t [NUM_ACC-1:0]                  slot_touched_i,

    // F1
    output logic       [NUM_FP_LANE-1:0] acc_lb_fp_valid_o,
    output fp_ctrl_t   [NUM_FP_LANE-1:0] acc_lb_fp_ctrl_o,
    output line_data_t                   acc_lb_fp_a_o,
    output line_data_t                   acc_lb_fp_b_o,
    output byte_mask_t                   acc_lb_fp_a_valid_o,
    output byte_mask_t                   acc_lb_fp_b_valid_o,

    // F4
    input logic       fp_acc_valid_i,
    input line_data_t fp_acc_result_i,
    input fp_flags_t  fp_acc_flags_i,

    // WB
    output logic       wb_valid_o,
    output acc_pass_t  wb_pass_o,
    output logic       wb_poisoned_o,
    output fp_flags_t  wb_flags_o,
    output logic       wb_line_write_o,
    output line_data_t wb_line_data_o,
    output byte_mask_t wb_line_mask_o
);

  typedef struct packed {
    partial_idx_t bank;
    part_row_t    row;
  } part_tag_t;

  // Pass state after RD
  typedef struct packed {
    acc_pass_t   pass;
    logic        poisoned;
    half_units_t out_units;
  } pass_state_t;

  // Where a lane input comes from at F1
  typedef enum logic [1:0] {
    SRC_HELD   = 2'd0,
    SRC_RAM    = 2'd1,
    SRC_WB     = 2'd2,
    SRC_LANDED = 2'd3
  } f1_source_e;

  typedef struct packed {
    pass_state_t  state;
    byte_mask_t   a_valid;
    byte_mask_t   b_valid;
    f1_source_e   a_source;
    f1_source_e   b_source;
    partial_idx_t a_bank;
    partial_idx_t b_bank;
  } f1_stage_t;

  // Lane control fields that vary, since every pass is an add without input FTZ
  typedef struct packed {
    fp_fmt_e     fmt;
    logic        narrow;
    fp_fmt_e     narrow_fmt;
    round_mode_e rm;
    logic        ftz_out;
  } pass_ctrl_t;

  function automatic logic writes_partial(acc_pass_e kind, logic poisoned);
    return ((kind == PASS_ADD) && !poisoned) || (kind == PASS_OPEN);
  endfunction

  function automatic part_tag_t write_tag(acc_pass_e kind, partial_idx_t partial, acc_idx_t acc,
                                          logic half);
    part_tag_t tag;
    tag.bank = (kind == PASS_ADD) ? partial : '0;
    tag.row  = {acc, half};
    return tag;
  endfunction

  // Partial RAM ports
  logic        [NUM_PARTIAL-1:0] ram_rd_en;
  part_row_t                     ram_rd_row;
  line_data_t  [NUM_PARTIAL-1:0] ram_rd_data;
  logic        [NUM_PARTIAL-1:0] ram_wr_en;
  part_row_t                     ram_wr_row;

  // Stages
  logic                          f1_valid_q;
  f1_stage_t                     f1_q;
  logic        [NUM_FP_LANE-1:0] f1_lane_valid_q;
  pass_ctrl_t  [NUM_FP_LANE-1:0] f1_lane_ctrl_q;
  line_data_t                    f1_held_q;
  logic        [            2:0] late_valid_q;
  pass_state_t [            2:0] late_q;
  logic                          wb_valid_q;
  pass_state_t                   wb_q;
  line_data_t                    wb_data_q;
  fp_flags_t                     wb_flags_q;
  line_data_t                    landed_data_q;

  // Second half of a two-pass add, kept from the first pass's RD
  beat_data_t                    held_beat_q;
  half_units_t                   held_units_q;
  logic                          held_poisoned_q;

  // RD: read the rows the pass adds into or combines
  always_comb begin
    ram_rd_row = {rd_pass_i.acc, rd_pass_i.half};
    for (int unsigned k = 0; k < NUM_PARTIAL; k++) begin
      ram_rd_en[k] = rd_valid_i &&
          (((rd_pass_i.kind == PASS_ADD) && (rd_pass_i.partial == PARTIAL_W'(k))) ||
           ((rd_pass_i.kind == PASS_INNER) && (rd_pass_i.partial[1] == k[1])));
    end
  end

  for (genvar k = 0; k < NUM_PARTIAL; k++) begin : g_bank
    fl_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(PART_ROWS)
    ) u_partial_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en[k]),
        .rd_addr_i(ram_rd_row),
        .rd_data_o(ram_rd_data[k]),
        .wr_en_i  (ram_wr_en[k]),
        .wr_addr_i(ram_wr_row),
        .wr_data_i(wb_data_q),
        .wr_mask_i('1)
    );
  end

  // RD
  acc_key_t key_rd;
  logic ftz_rd;
  half_units_t touched_rd;
  half_units_t [NUM_PARTIAL-1:1] valid_rd;
  half_units_t operand_units_rd;
  half_units_t operand_units_high_rd;
  logic poisoned_rd;
  part_tag_t tag_a_rd;
  part_tag_t tag_b_rd;
  beat_data_t widen_in_rd;
  line_data_t widen_out_rd;
  f1_stage_t f1_d;
  pass_ctrl_t ctrl_rd;

  assign key_rd = slot_key_i[rd_pass_i.acc];
  assign ftz_rd = slot_ftz_i[rd_pass_i.acc];
  assign touched_rd = slot_touched_i[rd_pass_i.acc][HALF_UNITS*rd_pass_i.half+:HALF_UNITS];

  always_comb begin
    for (int unsigned k = 1; k < NUM_PARTIAL; k++) begin
      valid_rd[k] = slot_valid_i[rd_pass_i.acc][k][HALF_UNITS*rd_pass_i.half+:HALF_UNITS];
    end
  end

  assign operand_units_high_rd = acc_half_units(trk_acc_operand_i.mask, 1'b1);
  assign operand_units_rd = acc_operand_units(
      trk_acc_operand_i.mask, rd_pass_i.half, rd_pass_i.second_of_two, held_units_q
  );

  assign poisoned_rd = rd_pass_i.second_of_two ? held_poisoned_q : lb_acc_poisoned_i;

  // Source of a partial row at F1, by tag against the passes now in F4 and
  // WB. The one in F4 will be in the WB register at F1, and the one in WB
  // writes the row while we read it, so F1 takes it from the landed register.
  function automatic f1_source_e partial_source(part_tag_t tag);
    if (late_valid_q[2] && writes_partial(
            late_q[2].pass.kind, late_q[2].poisoned
        ) && (write_tag(
            late_q[2].pass.kind, late_q[2].pass.partial, late_q[2].pass.acc, late_q[2].pass.half
        ) == tag)) begin
      return SRC_WB;
    end else if (wb_valid_q && writes_partial(
            wb_q.pass.kind, wb_q.poisoned
        ) && (write_tag(
            wb_q.pass.kind, wb_q.pass.partial, wb_q.pass.acc, wb_q.pass.half
        ) == tag)) begin
      return SRC_LANDED;
    end
    return SRC_RAM;
  endfunction

  always_comb begin
    tag_a_rd.bank = (rd_pass_i.kind == PASS_ADD) ? rd_pass_i.partial : {rd_pass_i.partial[1], 1'b0};
    tag_a_rd.row = {rd_pass_i.acc, rd_pass_i.half};
    tag_b_rd.bank = {rd_pass_i.partial[1], 1'b1};
    tag_b_rd.row = tag_a_rd.row;
  end

  // Widening of the operand half, or of the line half for an opening pass
  always_comb begin
    if (rd_pass_i.kind == PASS_OPEN) begin
      widen_in_rd = lb_acc_line_i[BEAT_W*rd_pass_i.half+:BEAT_W];
    end else if (rd_pass_i.second_of_two) begin
      widen_in_rd = held_beat_q;
    end else begin
      widen_in_rd = trk_acc_operand_i.data[BEAT_W*rd_pass_i.half+:BEAT_W];
    end
  end

  fl_fp_widen u_widen (
      .widen_fmt_i   (key_rd.fmt),
      .widen_ftz_i   (ftz_rd),
      .widen_narrow_i(widen_in_rd),
      .widen_wide_o  (widen_out_rd)
  );

  // Lane inputs by pass kind
  always_comb begin
    half_units_t a_units;
    half_units_t b_units;
    a_units = '0;
    b_units = '0;
    f1_d = '0;
    f1_d.a_bank = tag_a_rd.bank;
    f1_d.b_bank = tag_b_rd.bank;
    unique case (rd_pass_i.kind)
      PASS_ADD: begin
        a_units = (rd_pass_i.partial == '0) ? '1 : valid_rd[rd_pass_i.partial];
        b_units = operand_units_rd;
        f1_d.a_source = partial_source(tag_a_rd);
      end
      PASS_OPEN: begin
        a_units = '1;
      end
      PASS_INNER: begin
        a_units = rd_pass_i.partial[1] ? (valid_rd[2] & touched_rd) : touched_rd;
        b_units = (rd_pass_i.partial[1] ? valid_rd[3] : valid_rd[1]) & touched_rd;
        f1_d.a_source = partial_source(tag_a_rd);
        f1_d.b_source = partial_source(tag_b_rd);
      end
      PASS_OUTER: begin
        // P0 + P1 of this half is in WB now and lands for F1, where P2 + P3
        // is in WB
        a_units = touched_rd;
        b_units = (valid_rd[2] | valid_rd[3]) & touched_rd;
        f1_d.a_source = SRC_LANDED;
        f1_d.b_source = SRC_WB;
      end
      default: begin
      end
    endcase

    f1_d.state.pass = rd_pass_i;
    f1_d.state.poisoned = (rd_pass_i.kind == PASS_ADD) && poisoned_rd;
    f1_d.state.out_units = touched_rd;
    f1_d.a_valid = acc_units_to_wide(a_units);
    f1_d.b_valid = acc_units_to_wide(b_units);
    ctrl_rd.fmt = acc_wide_fmt(key_rd.fmt);
    ctrl_rd.narrow = (rd_pass_i.kind == PASS_OUTER);
    ctrl_rd.narrow_fmt = key_rd.fmt;
    ctrl_rd.rm = (rd_pass_i.kind == PASS_OUTER) ? key_rd.rm : RM_RNE;
    ctrl_rd.ftz_out = (rd_pass_i.kind == PASS_OUTER) && ftz_rd;
  end

  // Half 1 of a two-pass add waits here for its own RD
  always_ff @(posedge clk_i) begin
    if (rd_valid_i && rd_pass_i.first_of_two) begin
      held_beat_q <= trk_acc_operand_i.data[LINE_W-1:BEAT_W];
      held_units_q <= operand_units_high_rd;
      held_poisoned_q <= lb_acc_poisoned_i;
    end
  end

  // RD to F1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= rd_valid_i;
    end
  end

  // Lane valid and control, one copy per FP lane
  // The FP datapath takes a separate valid and control for every lane, so
  // that no net has to reach all eight lane blocks.
  for (genvar lane = 0; lane < NUM_FP_LANE; lane++) begin : g_lane_copy
    fl_keep_reg u_valid_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .reg_en_i(1'b1),
        .reg_d_i (rd_valid_i),
        .reg_q_o (f1_lane_valid_q[lane])
    );

    fl_keep_reg #(
        .WIDTH($bits(pass_ctrl_t))
    ) u_ctrl_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .reg_en_i(rd_valid_i),
        .reg_d_i (ctrl_rd),
        .reg_q_o (f1_lane_ctrl_q[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      f1_q <= f1_d;
      f1_held_q <= widen_out_rd;
    end
  end

  // F1 outputs, on flop selects
  function automatic line_data_t f1_input(f1_source_e source, partial_idx_t bank);
    unique case (source)
      SRC_RAM: return ram_rd_data[bank];
      SRC_WB: return wb_data_q;
      SRC_LANDED: return landed_data_q;
      default: return f1_held_q;
    endcase
  endfunction

  assign acc_lb_fp_valid_o = f1_lane_valid_q;
  always_comb begin
    for (int lane = 0; lane < NUM_FP_LANE; lane++) begin
      acc_lb_fp_ctrl_o[lane] = '0;
      acc_lb_fp_ctrl_o[lane].opcode = OP_FADD;
      acc_lb_fp_ctrl_o[lane].fmt = f1_lane_ctrl_q[lane].fmt;
      acc_lb_fp_ctrl_o[lane].narrow = f1_lane_ctrl_q[lane].narrow;
      acc_lb_fp_ctrl_o[lane].narrow_fmt = f1_lane_ctrl_q[lane].narrow_fmt;
      acc_lb_fp_ctrl_o[lane].rm = f1_lane_ctrl_q[lane].rm;
      acc_lb_fp_ctrl_o[lane].ftz_out = f1_lane_ctrl_q[lane].ftz_out;
    end
  end
  assign acc_lb_fp_a_o = f1_input(f1_q.a_source, f1_q.a_bank);
  assign acc_lb_fp_b_o = f1_input(f1_q.b_source, f1_q.b_bank);
  assign acc_lb_fp_a_valid_o = f1_q.a_valid;
  assign acc_lb_fp_b_valid_o = f1_q.b_valid;

  // F2 to F4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= '0;
    end else begin
      late_valid_q <= {late_valid_q[1:0], f1_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_valid_q) begin
      late_q[0] <= f1_q.state;
    end
    if (late_valid_q[0]) begin
      late_q[1] <= late_q[0];
    end
    if (late_valid_q[1]) begin
      late_q[2] <= late_q[1];
    end
  end

  // F4 to WB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= late_valid_q[2] && fp_acc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_valid_q[2]) begin
      wb_q <= late_q[2];
      wb_data_q <= fp_acc_result_i;
      wb_flags_q <= fp_acc_flags_i;
    end
  end

  // WB: partial write, landed copy, line write of an outer pass
  always_comb begin
    part_tag_t tag;
    tag = write_tag(wb_q.pass.kind, wb_q.pass.partial, wb_q.pass.acc, wb_q.pass.half);
    ram_wr_row = tag.row;
    for (int unsigned k = 0; k < NUM_PARTIAL; k++) begin
      ram_wr_en[k] = wb_valid_q && writes_partial(wb_q.pass.kind, wb_q.poisoned) &&
          (tag.bank == PARTIAL_W'(k));
    end
  end

  // Every WB result lands, inner sums included, for the outer pass
  always_ff @(posedge clk_i) begin
    if (wb_valid_q) begin
      landed_data_q <= wb_data_q;
    end
  end

  always_comb begin
    line_units_t unit_bits;
    unit_bits = '0;
    unit_bits[HALF_UNITS*wb_q.pass.half+:HALF_UNITS] = wb_q.out_units;
    wb_line_write_o = wb_valid_q && (wb_q.pass.kind == PASS_OUTER) && (wb_q.out_units != '0);
    wb_line_data_o = {2{wb_data_q[BEAT_W-1:0]}};
    wb_line_mask_o = acc_units_to_bytes(unit_bits);
  end

  assign wb_valid_o = wb_valid_q;
  assign wb_pass_o = wb_q.pass;
  assign wb_poisoned_o = wb_q.poisoned;
  assign wb_flags_o = wb_flags_q;

endmodule
