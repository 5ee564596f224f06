// Reset check of the fl_amo netlist from unknown state
`timescale 1ps / 1ps
module fl_gls_top_tb;

  localparam int CLOCK_HALF_PS = 1250;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 2000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic req_credit;
  logic dat_credit;
  logic rsp_valid;
  logic dato_valid;
  logic snp_valid;
  logic home_a_valid;
  logic home_b_ready;
  logic home_c_valid;
  logic home_d_ready;
  logic home_e_valid;
  logic pready;
  logic pslverr;
  logic irq;

  always #CLOCK_HALF_PS clk_i = ~clk_i;

  // Idle fabric, home and APB, no credits
  fl_amo u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fab_req_valid_i  (1'b0),
      .fab_req_flit_i   ('0),
      .fab_req_credit_o (req_credit),
      .fab_dat_valid_i  (1'b0),
      .fab_dat_flit_i   ('0),
      .fab_dat_credit_o (dat_credit),
      .fab_rsp_valid_o  (rsp_valid),
      .fab_rsp_flit_o   (),
      .fab_rsp_credit_i (1'b0),
      .fab_dato_valid_o (dato_valid),
      .fab_dato_flit_o  (),
      .fab_dato_credit_i(1'b0),
      .fab_snp_valid_o  (snp_valid),
      .fab_snp_flit_o   (),
      .fab_snp_credit_i (1'b0),
      .home_a_valid_o   (home_a_valid),
      .home_a_o         (),
      .home_a_ready_i   (1'b1),
      .home_b_valid_i   (1'b0),
      .home_b_i         ('0),
      .home_b_ready_o   (home_b_ready),
      .home_c_valid_o   (home_c_valid),
      .home_c_o         (),
      .home_c_ready_i   (1'b1),
      .home_d_valid_i   (1'b0),
      .home_d_i         ('0),
      .home_d_ready_o   (home_d_ready),
      .home_e_valid_o   (home_e_valid),
      .home_e_o         (),
      .home_e_ready_i   (1'b1),
      .apb_psel_i       (1'b0),
      .apb_penable_i    (1'b0),
      .apb_pwrite_i     (1'b0),
      .apb_paddr_i      ('0),
      .apb_pwdata_i     ('0),
      .apb_pstrb_i      ('0),
      .apb_pprot_i      ('0),
      .apb_prdata_o     (),
      .apb_pready_o     (pready),
      .apb_pslverr_o    (pslverr),
      .irq_o            (irq)
  );

  wire [12:0] control = {
    req_credit,
    dat_credit,
    rsp_valid,
    dato_valid,
    snp_valid,
    home_a_valid,
    home_b_ready,
    home_c_valid,
    home_d_ready,
    home_e_valid,
    pready,
    pslverr,
    irq
  };
  localparam string CONTROL_NAMES =
      "fab_req_credit_o fab_dat_credit_o fab_rsp_valid_o fab_dato_valid_o fab_snp_valid_o home_a_valid_o home_b_ready_o home_c_valid_o home_d_ready_o home_e_valid_o apb_pready_o apb_pslverr_o irq_o";

  `include "fl_gls_reset_check.svh"

endmodule
