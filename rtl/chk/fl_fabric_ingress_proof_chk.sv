// Concurrent twins of the ingress link credit proofs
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
    input logic rsp_fire,
    input logic dec_valid_q,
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_trk_alloc_valid_o |-> !rsp_fire);

endmodule
