// Bound checker of fl_csr: APB4 response rules and the error log
module fl_csr_chk
  import fl_pkg::*;
#(
    parameter bit HAS_FP = 1'b1,
    parameter logic [3:0] FEATURES = 4'b0000
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the checked unit
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [3:0] apb_pstrb_i,
    input logic [31:0] apb_prdata_o,
    input logic apb_pready_o,
    input logic apb_pslverr_o,
    input csr_cfg_t csr_cfg_o,
    input err_report_t ing_csr_err_i,
    input err_report_t lb_csr_err_i,
    input err_report_t hif_csr_err_i,
    input logic csr_irq_o,

    // Internal state
    input logic err_valid_q,
    input logic err_overflow_q,
    input err_code_e err_code_q,
    input req_id_t err_rid_q,
    input txn_id_t err_txn_q,
    input line_addr_t err_line_q,
    input logic [31:0] err_count_q,
    input logic irq_enable_q
);

  `include "fl_chk_enable.svh"
  logic access;
  logic write_done;
  logic mapped;
  logic read_only;
  logic expect_error;
  logic err_any;
  logic log_clear;
  err_report_t first;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  assign access = apb_psel_i && apb_penable_i && apb_pready_o;
  assign write_done = access && apb_pwrite_i && !apb_pslverr_o;
  assign err_any = first.valid;
  assign log_clear = write_done && (apb_paddr_i == REG_ERR_STATUS) && apb_pwdata_i[0];

  // Ingress first, then line buffer, then home interface
  always_comb begin
    first = hif_csr_err_i;
    if (lb_csr_err_i.valid) first = lb_csr_err_i;
    if (ing_csr_err_i.valid) first = ing_csr_err_i;
  end

  // Register map as software sees it
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    case (apb_paddr_i)
      12'h000, 12'h004, 12'h008, 12'h034, 12'h038, 12'h03C, 12'h040: read_only = 1'b1;
      12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094: read_only = 1'b1;
      12'h098, 12'h09C, 12'h0A0, 12'h0A4: read_only = 1'b1;
      12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h030, 12'h044: read_only = 1'b0;
      default: mapped = 1'b0;
    endcase
  end

  assign expect_error = !mapped || (apb_pwrite_i && (read_only || (apb_pstrb_i != 4'hF)));

  // APB master rules
  a_apb_enable_after_setup :
  assert property ($rose(apb_penable_i) |-> $past(apb_psel_i && !apb_penable_i));
  a_apb_setup_then_access :
  assert property (apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);
  a_apb_hold :
  assert property (apb_psel_i && !(apb_penable_i && apb_pready_o) |=> apb_psel_i && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ) && $stable(
      apb_pstrb_i
  ));

  // Slave response
  a_pready_high :
  assert property (apb_pready_o);
  a_pslverr_in_access :
  assert property (apb_pslverr_o |-> access);
  a_pslverr_rule :
  assert property (access |-> apb_pslverr_o == expect_error);
  a_id_value :
  assert property (access && !apb_pwrite_i && apb_paddr_i == 12'h000
                   |-> apb_prdata_o == 32'h464C_414D);
  a_features_value :
  assert property (access && !apb_pwrite_i && apb_paddr_i == 12'h008
                   |-> apb_prdata_o == {28'd0, FEATURES});

  // Reads return the state of their access cycle
  a_err_status_live :
  assert property (access && !apb_pwrite_i && apb_paddr_i == 12'h030
                   |-> apb_prdata_o == {30'd0, err_overflow_q, err_valid_q});
  a_err_count_live :
  assert property (access && !apb_pwrite_i && apb_paddr_i == 12'h040
                   |-> apb_prdata_o == err_count_q);

  // Configuration outputs
  a_ftz_write :
  assert property (write_done && apb_paddr_i == 12'h014 |=> csr_cfg_o.ftz == (HAS_FP ? $past(
      apb_pwdata_i[3:0]
  ) : 4'h0));
  a_fp_flags_variant_i :
  assert property (access && !apb_pwrite_i && !HAS_FP &&
                   (apb_paddr_i == 12'h018 || apb_paddr_i == 12'h024) |-> apb_prdata_o == '0);
  a_ctrl_write :
  assert property (write_done && apb_paddr_i == 12'h010 |=> csr_cfg_o.hold_window == $past(
      apb_pwdata_i[15:0]
  ));

  // Error log
  a_err_capture :
  assert property (err_any && (!err_valid_q || log_clear) |=> err_valid_q && err_code_q == $past(
      first.code
  ) && err_rid_q == $past(
      first.rid
  ) && err_txn_q == $past(
      first.txn
  ) && err_line_q == $past(
      first.line
  ));
  a_err_held :
  assert property (err_valid_q && !log_clear |=> err_valid_q && $stable(
      err_code_q
  ) && $stable(
      err_rid_q
  ) && $stable(
      err_txn_q
  ) && $stable(
      err_line_q
  ));
  a_err_overflow :
  assert property (err_valid_q && !log_clear && err_any |=> err_overflow_q);
  a_err_count_saturates :
  assert property (err_count_q == '1 && !log_clear |=> err_count_q == '1);
  a_err_count_step :
  assert property (!log_clear && err_count_q != '1 |=> err_count_q >= $past(err_count_q));
  a_irq :
  assert property (csr_irq_o == $past(irq_enable_q && err_valid_q));

endmodule
