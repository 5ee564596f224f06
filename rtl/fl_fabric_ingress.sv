// Fabric ingress. A header waits in the link FIFO until all its operand
// beats are in, then we check it and place its operand at its line position
// (cycle 0). In cycle 1 the registered request gets a tracker, an error
// response or a RETRY, or waits up to the hold window for a tracker.
// Retried requesters are owed credits, which we grant in first-come order
// whenever a tracker is free beyond those already reserved, and a newcomer
// waits at the head until no credit is owed.
module fl_fabric_ingress
  import fl_pkg::*;
#(
    parameter bit HAS_FP = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Fabric REQ and DAT in
    input logic fab_ing_req_valid_i,
    input req_flit_t fab_ing_req_flit_i,
    output logic ing_fab_req_credit_o,
    input logic fab_ing_dat_valid_i,
    input dat_flit_t fab_ing_dat_flit_i,
    output logic ing_fab_dat_credit_o,

    // Tracker allocation
    output logic ing_trk_alloc_valid_o,
    output alloc_t ing_trk_alloc_o,
    input logic [TRK_W:0] trk_ing_free_count_i,

    // Direct responses and credit grants
    output logic ing_egr_rsp_valid_o,
    output rsp_flit_t ing_egr_rsp_o,
    input logic egr_ing_rsp_ready_i,
    output logic ing_egr_grant_valid_o,
    output req_id_t ing_egr_grant_rid_o,
    input logic egr_ing_grant_ready_i,

    // Registers
    // Only the hold window is used here, the flush-to-zero bits belong to
    // the FP datapath.
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t csr_ing_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output err_report_t ing_csr_err_o,
    output logic ing_csr_retry_o
);

  localparam int unsigned HDR_CNT_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned BEAT_CNT_W = $clog2(DAT_CREDITS + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // Link buffers
  req_flit_t hdr_head;
  logic hdr_empty;
  dat_flit_t beat_first;
  dat_flit_t beat_second;
  logic [BEAT_CNT_W-1:0] beat_count;

  // Check stage
  logic [1:0] dec_beats;
  logic dec_unsupported;
  logic dec_poisoned;
  alloc_t dec_alloc;
  logic dec_ready;
  logic advance;
  logic [1:0] beat_pop_count;

  // Decide stage
  logic dec_valid_q;
  alloc_t dec_alloc_q;
  logic dec_unsupported_q;
  logic dec_poisoned_q;
  logic dec_credit_q;
  logic [HOLD_W-1:0] dec_hold_q;

  // Decision
  logic lookup_retried;
  logic lookup_granted;
  logic owed_any;
  logic [TRK_W:0] reserved;
  logic bad_credit;
  logic resend;
  logic refuse;
  logic failed;
  logic retry_at_once;
  logic tracker_free;
  logic newcomer_room;
  logic window_done;
  logic want_alloc;
  logic want_retry;
  logic waiting;
  logic alloc_fire;
  logic rsp_fire;
  logic retry_fire;
  logic consume;
  logic dec_done;
  rsp_flit_t rsp_flit;
  err_code_e err_code;

  // Error log and retry pulses
  logic err_valid_q;
  err_code_e err_code_q;
  req_id_t err_rid_q;
  txn_id_t err_txn_q;
  line_addr_t err_line_q;
  logic retry_pulse_q;

  // Outputs to egress
  logic rsp_empty;
  logic rsp_full;
  logic grant;
  req_id_t grant_rid;
  logic grant_empty;
  logic grant_full;

  // Buffer status read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic hdr_full;
  logic [HDR_CNT_W-1:0] hdr_count;
  logic [OUT_CNT_W-1:0] rsp_count;
  logic [OUT_CNT_W-1:0] grant_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header FIFO
  fl_fifo #(
      .WIDTH($bits(req_flit_t)),
      .DEPTH(REQ_CREDITS)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fab_ing_req_valid_i),
      .push_data_i(fab_ing_req_flit_i),
      .pop_i      (advance),
      .head_o     (hdr_head),
      .empty_o    (hdr_empty),
      .full_o     (hdr_full),
      .count_o    (hdr_count)
  );

  // Operand beat buffer
  fl_ingress_beat_buffer #(
      .DEPTH(DAT_CREDITS)
  ) u_beat_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (fab_ing_dat_valid_i),
      .push_beat_i  (fab_ing_dat_flit_i),
      .pop_count_i  (beat_pop_count),
      .first_beat_o (beat_first),
      .second_beat_o(beat_second),
      .count_o      (beat_count)
  );

  // Link credits
  fl_ingress_credit_return #(
      .CREDITS(REQ_CREDITS)
  ) u_req_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .freed_i ({1'b0, advance}),
      .credit_o(ing_fab_req_credit_o)
  );

  fl_ingress_credit_return #(
      .CREDITS(DAT_CREDITS)
  ) u_dat_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .freed_i (beat_pop_count),
      .credit_o(ing_fab_dat_credit_o)
  );

  // Checks and operand placement
  fl_ingress_decode #(
      .HAS_FP(HAS_FP)
  ) u_decode (
      .req_i        (hdr_head),
      .first_beat_i (beat_first),
      .second_beat_i(beat_second),
      .beats_o      (dec_beats),
      .unsupported_o(dec_unsupported),
      .poisoned_o   (dec_poisoned),
      .alloc_o      (dec_alloc)
  );

  assign dec_ready = !hdr_empty && (beat_count >= BEAT_CNT_W'(dec_beats));
  assign advance = dec_ready && (!dec_valid_q || dec_done);
  assign beat_pop_count = advance ? dec_beats : 2'd0;

  // Decide stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else if (advance || dec_done) begin
      dec_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      dec_alloc_q <= dec_alloc;
      dec_unsupported_q <= dec_unsupported;
      dec_poisoned_q <= dec_poisoned;
      dec_credit_q <= hdr_head.credit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_hold_q <= '0;
    end else if (advance) begin
      dec_hold_q <= '0;
    end else if (waiting) begin
      dec_hold_q <= dec_hold_q + 1'b1;
    end
  end

  // Retry credit bookkeeping
  fl_ingress_retry u_retry (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .prefetch_i      (advance),
      .prefetch_rid_i  (hdr_head.rid),
      .lookup_rid_i    (dec_alloc_q.desc.rid),
      .lookup_retried_o(lookup_retried),
      .lookup_granted_o(lookup_granted),
      .retry_i         (retry_fire),
      .consume_i       (consume),
      .owed_any_o      (owed_any),
      .reserved_o      (reserved),
      .free_count_i    (trk_ing_free_count_i),
      .grant_room_i    (!grant_full),
      .grant_valid_o   (grant),
      .grant_rid_o     (grant_rid)
  );

  // Outcome. Format errors come first, then a credit the requester does
  // not hold, then poison. A resend with a granted credit gives up its
  // reservation whatever its outcome, so an error cannot leak a tracker.
  assign bad_credit = dec_credit_q && !lookup_granted;
  assign resend = dec_credit_q && lookup_granted;
  assign refuse = dec_unsupported_q || bad_credit;
  assign failed = refuse || dec_poisoned_q;
  assign retry_at_once = !dec_credit_q && dec_alloc_q.desc.ordered && lookup_retried;
  assign tracker_free = (trk_ing_free_count_i > reserved);
  assign window_done = (dec_hold_q >= csr_ing_cfg_i.hold_window);

  // owed_any is the registered grant candidate, so a newcomer takes a tracker
  // only from the cycle after the last owed credit was granted. A grant and a
  // newcomer therefore never meet on the last free tracker.
  assign newcomer_room = !owed_any && tracker_free;

  assign want_alloc = !failed && (resend || (!retry_at_once && newcomer_room));
  assign want_retry = !failed && !resend && (retry_at_once || (!newcomer_room && window_done));
  assign waiting = dec_valid_q && !failed && !resend && !retry_at_once && !newcomer_room &&
                   !window_done;

  assign alloc_fire = dec_valid_q && want_alloc;
  assign rsp_fire = dec_valid_q && (failed || want_retry) && !rsp_full;
  assign retry_fire = rsp_fire && !failed;
  assign consume = resend && (alloc_fire || rsp_fire);
  assign dec_done = alloc_fire || rsp_fire;

  assign ing_trk_alloc_valid_o = alloc_fire;
  assign ing_trk_alloc_o = dec_alloc_q;

  // Error and retry responses
  always_comb begin
    rsp_flit = '0;
    rsp_flit.kind = failed ? RSP_COMP : RSP_RETRY;
    rsp_flit.rid = dec_alloc_q.desc.rid;
    rsp_flit.txn = dec_alloc_q.desc.txn;
    rsp_flit.status = ST_OK;
    if (refuse) begin
      rsp_flit.status = ST_ERR_UNSUPPORTED;
    end else if (dec_poisoned_q) begin
      rsp_flit.status = ST_ERR_POISON;
    end
  end

  fl_fifo #(
      .WIDTH($bits(rsp_flit_t)),
      .DEPTH(OUT_DEPTH)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rsp_fire),
      .push_data_i(rsp_flit),
      .pop_i      (egr_ing_rsp_ready_i),
      .head_o     (ing_egr_rsp_o),
      .empty_o    (rsp_empty),
      .full_o     (rsp_full),
      .count_o    (rsp_count)
  );

  assign ing_egr_rsp_valid_o = !rsp_empty;

  // Credit grants
  fl_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(OUT_DEPTH)
  ) u_grant_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (grant),
      .push_data_i(grant_rid),
      .pop_i      (egr_ing_grant_ready_i),
      .head_o     (ing_egr_grant_rid_o),
      .empty_o    (grant_empty),
      .full_o     (grant_full),
      .count_o    (grant_count)
  );

  assign ing_egr_grant_valid_o = !grant_empty;

  // Error log and retry count
  always_comb begin
    err_code = ERRC_POISON_OPERAND;
    if (dec_unsupported_q) begin
      err_code = ERRC_UNSUPPORTED;
    end else if (bad_credit) begin
      err_code = ERRC_CREDIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q   <= 1'b0;
      retry_pulse_q <= 1'b0;
    end else begin
      err_valid_q   <= rsp_fire && failed;
      retry_pulse_q <= retry_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire && failed) begin
      err_code_q <= err_code;
      err_rid_q  <= dec_alloc_q.desc.rid;
      err_txn_q  <= dec_alloc_q.desc.txn;
      err_line_q <= dec_alloc_q.desc.line;
    end
  end

  always_comb begin
    ing_csr_err_o.valid = err_valid_q;
    ing_csr_err_o.code  = err_code_q;
    ing_csr_err_o.rid   = err_rid_q;
    ing_csr_err_o.txn   = err_txn_q;
    ing_csr_err_o.line  = err_line_q;
  end

  assign ing_csr_retry_o = retry_pulse_q;

endmodule
