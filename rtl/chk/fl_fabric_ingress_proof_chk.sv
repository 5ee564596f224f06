// Concurrent twins of the ingress link credit and header outcome proofs
module fl_fabric_ingress_proof_chk
  import fl_pkg::*;
#(
    localparam int unsigned HDR_CNT_W  = $clog2(REQ_CREDITS + 1),
    localparam int unsigned BEAT_CNT_W = $clog2(DAT_CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fab_ing_req_valid_i,
    input logic ing_fab_req_credit_o,
    input logic fab_ing_dat_valid_i,
    input logic ing_fab_dat_credit_o,
    input logic ing_trk_alloc_valid_o,
    input logic [TRK_W:0] trk_ing_free_count_i,
    input logic [HOLD_W-1:0] hold_window,
    input logic rsp_fire,
    input logic retry_fire,
    input logic rsp_full,
    input logic dec_valid_q,
    input logic dec_credit_q,
    input logic dec_ordered,
    input logic [HOLD_W-1:0] dec_hold_q,
    input logic lookup_retried,
    input logic owed_any,
    input logic [TRK_W:0] reserved,
    input logic [HDR_CNT_W-1:0] hdr_count,
    input logic [BEAT_CNT_W-1:0] beat_count,
    input logic [HDR_CNT_W-1:0] req_pending,
    input logic [BEAT_CNT_W-1:0] dat_pending
);

  // Credits with the fabric and headers inside
  int req_held_q;
  int dat_held_q;
  int headers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 0;
      dat_held_q <= 0;
      headers_q  <= 0;
    end else begin
      req_held_q <= req_held_q + int'(ing_fab_req_credit_o) - int'(fab_ing_req_valid_i);
      dat_held_q <= dat_held_q + int'(ing_fab_dat_credit_o) - int'(fab_ing_dat_valid_i);
      headers_q <= headers_q + int'(fab_ing_req_valid_i) - int'(ing_trk_alloc_valid_o) -
          int'(rsp_fire);
    end
  end

  // Link credits
  a_ingress_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (req_held_q >= 0) && (req_held_q <= int'(REQ_CREDITS)));

  a_ingress_dat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dat_held_q >= 0) && (dat_held_q <= int'(DAT_CREDITS)));

  a_ingress_req_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_held_q + int'(hdr_count) + int'(req_pending) == int'(REQ_CREDITS));

  a_ingress_dat_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dat_held_q + int'(beat_count) + int'(dat_pending) == int'(DAT_CREDITS));

  // Every header leaves once
  a_ingress_headers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   headers_q == int'(hdr_count) + int'(dec_valid_q));

  a_ingress_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_trk_alloc_valid_o |-> !rsp_fire);

  // Retry rules
  a_ingress_newcomer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_trk_alloc_valid_o && !dec_credit_q |->
                   !owed_any && (trk_ing_free_count_i > reserved));

  a_ingress_held_until_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_fire && !(dec_ordered && lookup_retried) |->
                   dec_hold_q >= hold_window);

  a_ingress_window_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && (dec_hold_q >= hold_window) && !rsp_full |->
                   ing_trk_alloc_valid_o || rsp_fire);

endmodule
