// Assertions for fl_fabric_ingress. The retry counters and the owed queue
// are rebuilt here from the outcomes, so the design state is compared
// with a separate model rather than with itself.
module fl_fabric_ingress_chk
  import fl_pkg::*;
#(
    localparam int unsigned HDR_CNT_W  = $clog2(REQ_CREDITS + 1),
    localparam int unsigned BEAT_CNT_W = $clog2(DAT_CREDITS + 1),
    localparam int unsigned RETRY_MAX  = 2 ** RETRY_CNT_W - 1
) (
    // Whole structs are taken and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic fab_ing_req_valid_i,
    input logic ing_fab_req_credit_o,
    input logic fab_ing_dat_valid_i,
    input logic ing_fab_dat_credit_o,
    input logic ing_trk_alloc_valid_o,
    input alloc_t ing_trk_alloc_o,
    input logic [TRK_W:0] trk_ing_free_count_i,
    input logic ing_egr_rsp_valid_o,
    input rsp_flit_t ing_egr_rsp_o,
    input logic egr_ing_rsp_ready_i,
    input logic ing_egr_grant_valid_o,
    input req_id_t ing_egr_grant_rid_o,
    input logic egr_ing_grant_ready_i,
    input csr_cfg_t csr_ing_cfg_i,
    input err_report_t ing_csr_err_o,
    input logic ing_csr_retry_o,

    // Internal state
    input logic hdr_full,
    input logic [HDR_CNT_W-1:0] hdr_count,
    input logic [BEAT_CNT_W-1:0] beat_count,
    input logic [1:0] beat_pop_count,
    input logic advance,
    input logic dec_valid_q,
    input logic dec_credit_q,
    input alloc_t dec_alloc_q,
    input logic [HOLD_W-1:0] dec_hold_q,
    input logic failed,
    input logic rsp_fire,
    input logic retry_fire,
    input logic consume,
    input logic grant,
    input req_id_t grant_rid,
    input logic grant_full,
    input logic [TRK_W:0] reserved,
    input logic lookup_granted
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Model of the link, the headers in flight and the retry state
  int req_held_q;
  int dat_held_q;
  int headers_q;
  int owed_q[NUM_REQ];
  int unsent_q[NUM_REQ];
  int granted_total_q;
  req_id_t owed_fifo_q[$];
  int owed_fifo_size;
  req_id_t owed_fifo_head;

  req_id_t dec_rid;
  logic dec_ordered;
  int owed_lookup;
  int unsent_lookup;
  logic model_granted;
  logic model_owed_any;
  logic model_ordered_block;
  logic model_consume;
  logic model_window_done;

  assign dec_rid = dec_alloc_q.desc.rid;
  assign dec_ordered = dec_alloc_q.desc.ordered;
  assign owed_lookup = owed_q[dec_rid];
  assign unsent_lookup = unsent_q[dec_rid];
  assign model_granted = (unsent_lookup > owed_lookup);
  assign model_owed_any = (owed_fifo_size != 0);
  assign model_ordered_block = dec_ordered && (unsent_lookup != 0);
  assign model_consume = dec_valid_q && dec_credit_q && model_granted &&
                         (ing_trk_alloc_valid_o || rsp_fire);
  assign model_window_done = (dec_hold_q >= csr_ing_cfg_i.hold_window);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 0;
      dat_held_q <= 0;
      headers_q <= 0;
      granted_total_q <= 0;
      for (int r = 0; r < NUM_REQ; r++) begin
        owed_q[r]   <= 0;
        unsent_q[r] <= 0;
      end
      owed_fifo_q.delete();
      owed_fifo_size <= 0;
      owed_fifo_head <= '0;
    end else begin
      req_held_q <= req_held_q + int'(ing_fab_req_credit_o) - int'(fab_ing_req_valid_i);
      dat_held_q <= dat_held_q + int'(ing_fab_dat_credit_o) - int'(fab_ing_dat_valid_i);
      headers_q <= headers_q + int'(fab_ing_req_valid_i) - int'(ing_trk_alloc_valid_o) -
                   int'(rsp_fire);
      granted_total_q <= granted_total_q + int'(grant) - int'(model_consume);

      // Owed queue, with the granted requester re-entering ahead of a
      // newcomer retried in the same cycle
      if (grant) begin
        if (owed_fifo_q.size() != 0) begin
          void'(owed_fifo_q.pop_front());
        end
        if ((owed_q[grant_rid] > 1) || (retry_fire && (dec_rid == grant_rid))) begin
          owed_fifo_q.push_back(grant_rid);
        end
      end
      if (retry_fire && (owed_q[dec_rid] == 0)) begin
        owed_fifo_q.push_back(dec_rid);
      end
      if (grant) begin
        owed_q[grant_rid] <= owed_q[grant_rid] - 1;
      end
      if (retry_fire) begin
        owed_q[dec_rid]   <= owed_q[dec_rid] + 1 - int'(grant && (grant_rid == dec_rid));
        unsent_q[dec_rid] <= unsent_q[dec_rid] + 1;
      end
      if (model_consume) begin
        unsent_q[dec_rid] <= unsent_q[dec_rid] - 1;
      end
      owed_fifo_size <= owed_fifo_q.size();
      owed_fifo_head <= (owed_fifo_q.size() != 0) ? owed_fifo_q[0] : '0;
    end
  end

  // Quiet in reset. This check samples the reset as data on purpose, so
  // the mixed use of rst_ni is waived here.
  /* verilator lint_off SYNCASYNCNET */
  // Checked from the second cycle in reset, because the first edge can still
  // see random initial values in simulation
  a_reset_quiet :
  assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni) |->
                   !ing_fab_req_credit_o && !ing_fab_dat_credit_o && !ing_trk_alloc_valid_o &&
                   !ing_egr_rsp_valid_o && !ing_egr_grant_valid_o && !ing_csr_err_o.valid &&
                   !ing_csr_retry_o);

  // Both credit pulses start in the first cycle after reset. Two cycles in
  // reset are required first, for the same reason as above.
  a_credit_first_cycle :
  assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni ##1 rst_ni) |->
                   ing_fab_req_credit_o && ing_fab_dat_credit_o);
  /* verilator lint_on SYNCASYNCNET */

  // Link credits and buffers
  a_req_sent_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_ing_req_valid_i |-> (req_held_q > 0));

  a_dat_sent_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_ing_dat_valid_i |-> (dat_held_q > 0));

  a_req_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (req_held_q >= 0) && (req_held_q + int'(hdr_count) <= int'(REQ_CREDITS)));

  a_dat_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dat_held_q >= 0) && (dat_held_q + int'(beat_count) <= int'(DAT_CREDITS)));

  a_req_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fab_ing_req_valid_i |-> !hdr_full || advance);

  a_dat_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fab_ing_dat_valid_i |-> (beat_count < BEAT_CNT_W'(DAT_CREDITS)) ||
                   (beat_pop_count != 2'd0));

  a_dat_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   BEAT_CNT_W'(beat_pop_count) <= beat_count);

  // One outcome per header
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ing_trk_alloc_valid_o && rsp_fire));

  a_outcome_needs_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ing_trk_alloc_valid_o || rsp_fire) |-> dec_valid_q);

  a_headers_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   headers_q == int'(hdr_count) + int'(dec_valid_q));

  a_decide_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && !ing_trk_alloc_valid_o && !rsp_fire |=>
                   dec_valid_q && $stable(
      dec_alloc_q
  ) && $stable(
      dec_credit_q
  ));

  // Credits and retries
  a_credit_never_retried :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_fire |-> !dec_credit_q);

  a_consume_matches_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume == model_consume);

  a_lookup_matches_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q |-> lookup_granted == model_granted);

  a_resend_allocated_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && dec_credit_q && model_granted && !failed |->
                   ing_trk_alloc_valid_o);

  a_newcomer_behind_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && !dec_credit_q && (model_owed_any || model_ordered_block) |->
                   !ing_trk_alloc_valid_o);

  a_newcomer_takes_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && !dec_credit_q && !failed && !model_owed_any &&
                   !model_ordered_block && (trk_ing_free_count_i > reserved) |->
                   ing_trk_alloc_valid_o);

  // A newcomer behind an owed credit is held like one that finds no tracker
  a_retry_after_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_fire && !model_ordered_block |->
                   model_window_done && (model_owed_any || (trk_ing_free_count_i <= reserved)));

  a_retry_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_fire |-> unsent_lookup < int'(RETRY_MAX));

  a_reserved_matches_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(reserved) == granted_total_q);

  a_reserved_within_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved <= trk_ing_free_count_i);

  // Grants
  a_grant_first_come :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant |-> model_owed_any && (grant_rid == owed_fifo_head));

  a_grant_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant |-> trk_ing_free_count_i > reserved);

  a_grant_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   model_owed_any && (trk_ing_free_count_i > reserved) && !grant_full |-> grant);

  // Egress handshakes
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_egr_rsp_valid_o && !egr_ing_rsp_ready_i |=>
                   ing_egr_rsp_valid_o && $stable(
      ing_egr_rsp_o
  ));

  a_grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_egr_grant_valid_o && !egr_ing_grant_ready_i |=>
                   ing_egr_grant_valid_o && $stable(
      ing_egr_grant_rid_o
  ));

  a_rsp_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_egr_rsp_valid_o |->
                   (ing_egr_rsp_o.beats == 2'd0) && !ing_egr_rsp_o.credit_grant &&
                   (ing_egr_rsp_o.epoch == '0) && (ing_egr_rsp_o.cidx == '0) &&
                   (((ing_egr_rsp_o.kind == RSP_RETRY) && (ing_egr_rsp_o.status == ST_OK)) ||
                    ((ing_egr_rsp_o.kind == RSP_COMP) &&
                     (ing_egr_rsp_o.status inside {ST_ERR_UNSUPPORTED, ST_ERR_POISON}))));

  // Allocation content
  a_alloc_touches_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_trk_alloc_valid_o |-> ing_trk_alloc_o.operand.mask != '0);

  // Register pulses
  a_err_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_csr_err_o.valid |->
                   ing_csr_err_o.code inside {ERRC_UNSUPPORTED, ERRC_POISON_OPERAND, ERRC_CREDIT});

  a_err_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_csr_err_o.valid == $past(
      rsp_fire && failed
  ));

  a_retry_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_csr_retry_o == $past(retry_fire));

  // Coverage
  c_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant);

  c_retry_after_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  retry_fire && !model_owed_any && !model_ordered_block);

  c_retry_behind_owed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  retry_fire && model_owed_any && !model_ordered_block);

  c_held_behind_owed_takes_tracker :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  dec_valid_q && !dec_credit_q && model_owed_any && !ing_trk_alloc_valid_o &&
                  !rsp_fire ##1 ing_trk_alloc_valid_o && !dec_credit_q);

  c_ordered_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  retry_fire && !model_owed_any && model_ordered_block);

  c_resend :
  cover property (@(posedge clk_i) disable iff (!rst_ni) model_consume && ing_trk_alloc_valid_o);

  c_resend_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) model_consume && rsp_fire);

  c_retry_and_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  grant && retry_fire && (grant_rid != dec_rid));

  c_reenter_with_newcomer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  grant && retry_fire && (owed_fifo_size == 1) && (owed_q[grant_rid] > 1) &&
                  (owed_lookup == 0));

  c_grant_without_free_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant && $stable(trk_ing_free_count_i));

endmodule
