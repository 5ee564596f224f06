module fl_egress
  import fl_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Fabric RSP, DAT out and SNP
  output logic egr_fab_rsp_valid_o,
  output rsp_flit_t egr_fab_rsp_flit_o,
  input  logic fab_egr_rsp_credit_i,
  output logic egr_fab_dato_valid_o,
  output dato_flit_t egr_fab_dato_flit_o,
  input  logic fab_egr_dato_credit_i,
  output logic egr_fab_snp_valid_o,
  output snp_flit_t egr_fab_snp_flit_o,
  input  logic fab_egr_snp_credit_i,

  // Reserved entries for issued ops
  output logic egr_trk_rsp_avail_o,
  input  logic trk_egr_reserve_i,
  input  logic lb_egr_rsp_valid_i,
  input  pipe_rsp_t lb_egr_rsp_i,

  // Ingress responses and credit grants
  input  logic ing_egr_rsp_valid_i,
  input  rsp_flit_t ing_egr_rsp_i,
  output logic egr_ing_rsp_ready_o,
  input  logic ing_egr_grant_valid_i,
  input  req_id_t ing_egr_grant_rid_i,
  output logic egr_ing_grant_ready_o,

  // Wakes
  input  logic bar_egr_wake_valid_i,
  input  wake_t bar_egr_wake_i,
  output logic egr_bar_wake_ready_o,
  input  logic mon_egr_wake_valid_i,
  input  wake_t mon_egr_wake_i,
  output logic egr_mon_wake_ready_o
);
endmodule
