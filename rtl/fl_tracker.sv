module fl_tracker
  import fl_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Allocation from ingress
  input  logic ing_trk_alloc_valid_i,
  input  alloc_t ing_trk_alloc_i,
  output logic [TRK_W:0] trk_ing_free_count_o,

  // Line ownership from the home interface
  input  line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_i,
  input  logic [NUM_SLOT-1:0] hif_trk_slot_owned_i,
  input  logic [NUM_SLOT-1:0] hif_trk_slot_urgent_i,
  output logic [NUM_SLOT-1:0] trk_hif_slot_waiting_o,
  output logic trk_hif_acq_valid_o,
  output home_a_t trk_hif_acq_o,
  input  logic hif_trk_grant_valid_i,
  input  grant_note_t hif_trk_grant_i,
  input  logic hif_trk_slot_lost_valid_i,
  input  slot_idx_t hif_trk_slot_lost_i,

  // Issue gating
  input  logic [NUM_BANK-1:0] lb_trk_bank_block_i,
  input  logic lb_trk_wb_free_int_i,
  input  logic lb_trk_wb_free_fp_i,
  input  logic egr_trk_rsp_avail_i,

  // Issue to the execute pipeline
  output logic trk_lb_issue_valid_o,
  output issue_t trk_lb_issue_o,
  output operand_t trk_lb_operand_o,

  // Release at WB
  input  logic lb_trk_free_valid_i,
  input  trk_idx_t lb_trk_free_i
);
endmodule
