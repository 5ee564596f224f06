// Proof harness of the ingress link credits and header outcomes
module fl_fabric_ingress_fv
  import fl_pkg::*;
(
    input logic clk_i,
    input logic fab_ing_req_valid_i,
    input req_flit_t fab_ing_req_flit_i,
    input logic fab_ing_dat_valid_i,
    input dat_flit_t fab_ing_dat_flit_i,
    input logic [TRK_W:0] trk_ing_free_count_i,
    input logic egr_ing_rsp_ready_i,
    input logic egr_ing_grant_ready_i,
    input csr_cfg_t csr_ing_cfg_i
);

  localparam int unsigned MODEL_W = 8;

  logic rst_ni;
  logic init_q = 1'b1;

  logic req_credit;
  logic dat_credit;
  logic alloc_valid;
  alloc_t alloc;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic grant_valid;
  req_id_t grant_rid;
  err_report_t err;
  logic retry_pulse;

  // Credits held by the fabric and headers inside the unit
  logic [MODEL_W-1:0] req_held_q;
  logic [MODEL_W-1:0] dat_held_q;
  logic [MODEL_W-1:0] headers_q;
  logic [MODEL_W-1:0] req_total;
  logic [MODEL_W-1:0] dat_total;
  logic [MODEL_W-1:0] headers_inside;
  logic newcomer_alloc;
  logic early_retry;
  logic window_stuck;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  fl_fabric_ingress u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .fab_ing_req_valid_i  (fab_ing_req_valid_i),
      .fab_ing_req_flit_i   (fab_ing_req_flit_i),
      .ing_fab_req_credit_o (req_credit),
      .fab_ing_dat_valid_i  (fab_ing_dat_valid_i),
      .fab_ing_dat_flit_i   (fab_ing_dat_flit_i),
      .ing_fab_dat_credit_o (dat_credit),
      .ing_trk_alloc_valid_o(alloc_valid),
      .ing_trk_alloc_o      (alloc),
      .trk_ing_free_count_i (trk_ing_free_count_i),
      .ing_egr_rsp_valid_o  (rsp_valid),
      .ing_egr_rsp_o        (rsp),
      .egr_ing_rsp_ready_i  (egr_ing_rsp_ready_i),
      .ing_egr_grant_valid_o(grant_valid),
      .ing_egr_grant_rid_o  (grant_rid),
      .egr_ing_grant_ready_i(egr_ing_grant_ready_i),
      .csr_ing_cfg_i        (csr_ing_cfg_i),
      .ing_csr_err_o        (err),
      .ing_csr_retry_o      (retry_pulse)
  );

  // The fabric sends only on a credit it holds
  always_comb begin
    assume (!fab_ing_req_valid_i || (req_held_q != '0));
    assume (!fab_ing_dat_valid_i || (dat_held_q != '0));
    assume (trk_ing_free_count_i <= (TRK_W + 1)'(NUM_TRK));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_held_q <= '0;
      dat_held_q <= '0;
      headers_q  <= '0;
    end else begin
      req_held_q <= req_held_q + MODEL_W'(req_credit) - MODEL_W'(fab_ing_req_valid_i);
      dat_held_q <= dat_held_q + MODEL_W'(dat_credit) - MODEL_W'(fab_ing_dat_valid_i);
      headers_q <= headers_q + MODEL_W'(fab_ing_req_valid_i) - MODEL_W'(alloc_valid) -
          MODEL_W'(u_dut.rsp_fire);
    end
  end

  // Every credit is with the fabric, in a buffer or waiting to be returned
  assign req_total = req_held_q + MODEL_W'(u_dut.hdr_count) + MODEL_W'(u_dut.u_req_credit.pending_q);
  assign dat_total = dat_held_q + MODEL_W'(u_dut.beat_count) + MODEL_W'(u_dut.u_dat_credit.pending_q);
  assign headers_inside = MODEL_W'(u_dut.hdr_count) + MODEL_W'(u_dut.dec_valid_q);

  // Header outcomes under the retry rules
  assign newcomer_alloc = alloc_valid && !u_dut.dec_credit_q;
  assign early_retry = u_dut.retry_fire &&
                       (u_dut.dec_hold_q < csr_ing_cfg_i.hold_window) &&
                       !(u_dut.dec_alloc_q.desc.ordered && u_dut.lookup_retried);
  assign window_stuck = u_dut.dec_valid_q && (u_dut.dec_hold_q >= csr_ing_cfg_i.hold_window) &&
                        !u_dut.rsp_full && !alloc_valid && !u_dut.rsp_fire;

  // Properties
  always_comb begin
    if (rst_ni) begin
      ingress_req_held : assert (req_held_q <= MODEL_W'(REQ_CREDITS));
      ingress_dat_held : assert (dat_held_q <= MODEL_W'(DAT_CREDITS));
      ingress_req_credits : assert (req_total == MODEL_W'(REQ_CREDITS));
      ingress_dat_credits : assert (dat_total == MODEL_W'(DAT_CREDITS));
      ingress_headers : assert (headers_q == headers_inside);
      ingress_one_outcome : assert (!(alloc_valid && u_dut.rsp_fire));
      ingress_newcomer_room :
      assert (!newcomer_alloc || (!u_dut.owed_any && (trk_ing_free_count_i > u_dut.reserved)));
      ingress_held_until_window : assert (!early_retry);
      ingress_window_end : assert (!window_stuck);
      ingress_head_bytes :
      assert (u_dut.hdr_empty || u_dut.dec_unsupported || (u_dut.dec_alloc.operand.mask != '0));
    end
  end

endmodule
