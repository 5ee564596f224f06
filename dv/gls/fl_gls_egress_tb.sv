// Reset check of the fl_egress netlist from unknown state
`timescale 1ps / 1ps
module fl_gls_egress_tb;

  localparam int CLOCK_HALF_PS = 1250;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 2000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic rsp_valid;
  logic dato_valid;
  logic snp_valid;
  logic rsp_avail;
  logic ing_rsp_ready;
  logic ing_grant_ready;
  logic bar_wake_ready;
  logic mon_wake_ready;

  always #CLOCK_HALF_PS clk_i = ~clk_i;

  // Idle inputs and no fabric credits
  fl_egress u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .egr_fab_rsp_valid_o   (rsp_valid),
      .egr_fab_rsp_flit_o    (),
      .fab_egr_rsp_credit_i  (1'b0),
      .egr_fab_dato_valid_o  (dato_valid),
      .egr_fab_dato_flit_o   (),
      .fab_egr_dato_credit_i (1'b0),
      .egr_fab_snp_valid_o   (snp_valid),
      .egr_fab_snp_flit_o    (),
      .fab_egr_snp_credit_i  (1'b0),
      .egr_trk_rsp_avail_o   (rsp_avail),
      .trk_egr_reserve_i     (1'b0),
      .lb_egr_rsp_valid_i    (1'b0),
      .lb_egr_rsp_i          ('0),
      .lb_egr_release_i      (1'b0),
      .ing_egr_rsp_valid_i   (1'b0),
      .ing_egr_rsp_i         ('0),
      .egr_ing_rsp_ready_o   (ing_rsp_ready),
      .ing_egr_grant_valid_i (1'b0),
      .ing_egr_grant_rid_i   ('0),
      .egr_ing_grant_ready_o (ing_grant_ready),
      .bar_egr_wake_valid_i  (1'b0),
      .bar_egr_wake_i        ('0),
      .egr_bar_wake_ready_o  (bar_wake_ready),
      .mon_egr_wake_valid_i  (1'b0),
      .mon_egr_wake_i        ('0),
      .egr_mon_wake_ready_o  (mon_wake_ready)
  );

  wire [7:0] control = {
    rsp_valid,
    dato_valid,
    snp_valid,
    rsp_avail,
    ing_rsp_ready,
    ing_grant_ready,
    bar_wake_ready,
    mon_wake_ready
  };
  localparam string CONTROL_NAMES =
      "egr_fab_rsp_valid_o egr_fab_dato_valid_o egr_fab_snp_valid_o egr_trk_rsp_avail_o egr_ing_rsp_ready_o egr_ing_grant_ready_o egr_bar_wake_ready_o egr_mon_wake_ready_o";

  `include "fl_gls_reset_check.svh"

endmodule
