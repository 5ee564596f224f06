module fl_fabric_ingress
  import fl_pkg::*;
#(
  parameter bit HAS_FP = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Fabric REQ and DAT in
  input  logic fab_ing_req_valid_i,
  input  req_flit_t fab_ing_req_flit_i,
  output logic ing_fab_req_credit_o,
  input  logic fab_ing_dat_valid_i,
  input  dat_flit_t fab_ing_dat_flit_i,
  output logic ing_fab_dat_credit_o,

  // Tracker allocation
  output logic ing_trk_alloc_valid_o,
  output alloc_t ing_trk_alloc_o,
  input  logic [TRK_W:0] trk_ing_free_count_i,

  // Direct responses and credit grants
  output logic ing_egr_rsp_valid_o,
  output rsp_flit_t ing_egr_rsp_o,
  input  logic egr_ing_rsp_ready_i,
  output logic ing_egr_grant_valid_o,
  output req_id_t ing_egr_grant_rid_o,
  input  logic egr_ing_grant_ready_i,

  // Registers
  input  csr_cfg_t csr_ing_cfg_i,
  output err_report_t ing_csr_err_o,
  output logic ing_csr_retry_o
);
endmodule
