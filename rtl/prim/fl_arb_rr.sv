// Round-robin arbiter. The grant is combinational from the requests,
// and the priority pointer moves past the winner when advance_i is set.
module fl_arb_rr #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic [N-1:0] req_i,
  input  logic advance_i,
  output logic [N-1:0] grant_o,
  output logic [IDX_W-1:0] grant_idx_o,
  output logic grant_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_req;

  assign masked_req = req_i & mask_q;
  assign pick_req = (masked_req != '0) ? masked_req : req_i;
  assign grant_valid_o = (req_i != '0);

  // Lowest set bit of the chosen request vector
  // We take the grant from a subtract and the index from an OR per bit,
  // because a first-match loop synthesizes to a ripple chain N cells long.
  assign grant_o = pick_req & ~(pick_req - 1'b1);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_idx_o |= grant_o[i] ? IDX_W'(i) : '0;
    end
  end

  // Priority pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      mask_q <= ~((grant_o << 1) - 1'b1) & ~grant_o;
    end
  end

endmodule
