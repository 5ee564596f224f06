// Link credit return for one ingress channel
module fl_ingress_credit_return #(
    parameter  int unsigned CREDITS = 8,
    localparam int unsigned CNT_W   = $clog2(CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] freed_i,
    output logic credit_o
);

  logic [CNT_W-1:0] pending_q;
  logic send;

  // The counter leaves reset full, so the whole buffer is handed out one
  // pulse per cycle from the first cycle after reset. The pulse is gated
  // with the synchronized reset instead of registered, so the first credit
  // is not a cycle late and the output still stays low in reset.
  assign send = (pending_q != '0);
  assign credit_o = rst_ni && send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= CNT_W'(CREDITS);
    end else if (send || (freed_i != 2'd0)) begin
      pending_q <= pending_q + CNT_W'(freed_i) - CNT_W'(send);
    end
  end

endmodule
