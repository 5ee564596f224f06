// Response and WB record of the op in EX or F1. Short ops take them to WB
// three cycles after issue, and long ops carry them down the long pipe.
module fl_lb_response
  import fl_pkg::*;
(
    input logic         ex_on_line_i,
    input logic         ex_err_home_i,
    input logic         ex_acc_pass_i,
    input logic         ex_acc_add_i,
    input logic         ex_fp_op_i,
    input logic         ex_poisoned_i,
    input opcode_e      ex_alu_opcode_i,
    input trk_idx_t     ex_trk_i,
    input slot_idx_t    ex_slot_i,
    input req_desc_t    ex_desc_i,
    input line_poison_t ex_poison_i,
    input line_data_t   ex_line_i,
    input logic         ex_alu_cas_fail_i,

    output line_data_t ex_rsp_data_o,
    output lb_wb_t     ex_wb_o
);

  localparam int unsigned CHUNK_BYTES = CHUNK_W / 8;

  logic [OFFSET_W:0] rsp_bytes;
  logic returns_data;
  byte_mask_t rsp_byte_keep;
  line_poison_t rsp_chunk_keep;
  line_data_t rsp_bits_keep;
  line_poison_t rsp_poison;

  // Response data
  // Scalars and short READs come back shifted down to byte 0. Whole-line
  // results keep their place, so beat 0 holds line bytes 0 to 31.
  assign rsp_bytes = ex_desc_i.vec ? (OFFSET_W + 1)'(LINE_BYTES) :
      (OFFSET_W + 1)'(1) << ex_desc_i.size;
  // DRAIN ignores its fetch bit and never returns data
  assign returns_data = ex_on_line_i && !ex_acc_pass_i &&
      ((ex_desc_i.fetch && (ex_desc_i.opcode != OP_DRAIN)) || (ex_desc_i.opcode == OP_READ));

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      rsp_byte_keep[b] = returns_data && ((OFFSET_W + 1)'(b) < rsp_bytes);
      rsp_bits_keep[8*b+:8] = {8{rsp_byte_keep[b]}};
    end
    for (int c = 0; c < LINE_POISON_W; c++) begin
      rsp_chunk_keep[c] = rsp_byte_keep[CHUNK_BYTES*c];
    end
  end

  assign ex_rsp_data_o = (ex_line_i >> {ex_desc_i.offset, 3'b000}) & rsp_bits_keep;
  assign rsp_poison = (ex_poison_i >> ex_desc_i.offset[OFFSET_W-1:3]) & rsp_chunk_keep;

  // Status and WB record
  // An FP op writes its line unless it is poisoned. Barrier results are
  // filled in at F4.
  always_comb begin
    ex_wb_o = '0;
    ex_wb_o.acc_pass = ex_acc_pass_i;
    ex_wb_o.acc_add = ex_acc_add_i;
    ex_wb_o.on_line = ex_on_line_i;
    ex_wb_o.write = ex_on_line_i && !ex_acc_add_i &&
        (is_int_op(ex_alu_opcode_i) ? !ex_alu_cas_fail_i : (ex_fp_op_i && !ex_poisoned_i));
    ex_wb_o.slot = ex_slot_i;
    ex_wb_o.trk = ex_trk_i;
    ex_wb_o.rid = ex_desc_i.rid;
    ex_wb_o.txn = ex_desc_i.txn;
    ex_wb_o.line = ex_desc_i.line;
    ex_wb_o.poison = rsp_poison;
    ex_wb_o.beats = 2'd0;
    if (returns_data) begin
      ex_wb_o.beats = (rsp_bytes > (OFFSET_W + 1)'(BEAT_BYTES)) ? 2'd2 : 2'd1;
    end
    if (ex_err_home_i) begin
      ex_wb_o.status = ST_ERR_HOME;
    end else if (ex_poisoned_i) begin
      ex_wb_o.status = ST_ERR_POISON;
    end else if (ex_alu_cas_fail_i) begin
      ex_wb_o.status = ST_CAS_FAIL;
    end else begin
      ex_wb_o.status = ST_OK;
    end
  end

endmodule
