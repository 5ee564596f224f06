module fl_home_if
  import fl_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Home channels
  output logic hif_home_a_valid_o,
  output home_a_t hif_home_a_o,
  input  logic home_hif_a_ready_i,
  input  logic home_hif_b_valid_i,
  input  home_b_t home_hif_b_i,
  output logic hif_home_b_ready_o,
  output logic hif_home_c_valid_o,
  output home_c_t hif_home_c_o,
  input  logic home_hif_c_ready_i,
  input  logic home_hif_d_valid_i,
  input  home_d_t home_hif_d_i,
  output logic hif_home_d_ready_o,
  output logic hif_home_e_valid_o,
  output home_e_t hif_home_e_o,
  input  logic home_hif_e_ready_i,

  // Trackers
  input  logic trk_hif_acq_valid_i,
  input  home_a_t trk_hif_acq_i,
  output logic hif_trk_grant_valid_o,
  output grant_note_t hif_trk_grant_o,
  output logic hif_trk_slot_lost_valid_o,
  output slot_idx_t hif_trk_slot_lost_o,
  output line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_o,
  output logic [NUM_SLOT-1:0] hif_trk_slot_owned_o,
  output logic [NUM_SLOT-1:0] hif_trk_slot_urgent_o,
  input  logic [NUM_SLOT-1:0] trk_hif_slot_waiting_i,

  // Line buffer
  output logic hif_lb_fill_valid_o,
  output fill_t hif_lb_fill_o,
  input  logic [NUM_BANK-1:0] lb_hif_bank_wr_free_i,
  output logic hif_lb_rd_valid_o,
  output slot_idx_t hif_lb_rd_slot_o,
  input  logic lb_hif_rd_ready_i,
  input  logic lb_hif_rd_data_valid_i,
  input  drain_data_t lb_hif_rd_data_i,
  input  logic [NUM_SLOT-1:0] lb_hif_slot_busy_i,
  input  logic [NUM_SLOT-1:0] lb_hif_slot_dirty_i,
  input  logic lb_hif_touch_valid_i,
  input  slot_idx_t lb_hif_touch_slot_i,

  // Registers
  output err_report_t hif_csr_err_o,
  output logic hif_csr_acquire_o,
  output logic hif_csr_recall_o,
  output logic hif_csr_eviction_o,
  output logic hif_csr_notice_o
);
endmodule
