module fl_line_buffer
  import fl_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Issue from the trackers
  input  logic trk_lb_issue_valid_i,
  input  issue_t trk_lb_issue_i,
  input  operand_t trk_lb_operand_i,
  output logic lb_trk_free_valid_o,
  output trk_idx_t lb_trk_free_o,
  output logic [NUM_BANK-1:0] lb_trk_bank_block_o,
  output logic lb_trk_wb_free_int_o,
  output logic lb_trk_wb_free_fp_o,

  // Home interface
  input  logic hif_lb_fill_valid_i,
  input  fill_t hif_lb_fill_i,
  output logic [NUM_BANK-1:0] lb_hif_bank_wr_free_o,
  input  logic hif_lb_rd_valid_i,
  input  slot_idx_t hif_lb_rd_slot_i,
  output logic lb_hif_rd_ready_o,
  output logic lb_hif_rd_data_valid_o,
  output drain_data_t lb_hif_rd_data_o,
  output logic [NUM_SLOT-1:0] lb_hif_slot_busy_o,
  output logic [NUM_SLOT-1:0] lb_hif_slot_dirty_o,
  output logic lb_hif_touch_valid_o,
  output slot_idx_t lb_hif_touch_slot_o,

  // Responses
  output logic lb_egr_rsp_valid_o,
  output pipe_rsp_t lb_egr_rsp_o,

  // Registers
  output err_report_t lb_csr_err_o,
  output logic lb_csr_commit_o
);
endmodule
