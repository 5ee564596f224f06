module fl_csr
  import fl_pkg::*;
#(
  parameter bit HAS_FP = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // APB4
  input  logic apb_psel_i,
  input  logic apb_penable_i,
  input  logic apb_pwrite_i,
  input  logic [11:0] apb_paddr_i,
  input  logic [31:0] apb_pwdata_i,
  input  logic [3:0] apb_pstrb_i,
  input  logic [2:0] apb_pprot_i,
  output logic [31:0] apb_prdata_o,
  output logic apb_pready_o,
  output logic apb_pslverr_o,

  // Unit side
  output csr_cfg_t csr_cfg_o,
  input  err_report_t ing_csr_err_i,
  input  err_report_t lb_csr_err_i,
  input  err_report_t hif_csr_err_i,
  input  csr_events_t csr_events_i,
  output logic csr_irq_o
);
endmodule
