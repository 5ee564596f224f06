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
  logic credit_q;
  logic send;

  // The counter leaves reset full, so the whole buffer is handed out
  // one pulse per cycle once reset is released. The pulse is a flop to
  // keep it low during reset.
  assign send = (pending_q != '0) || (freed_i != 2'd0);
  assign credit_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= CNT_W'(CREDITS);
      credit_q  <= 1'b0;
    end else begin
      pending_q <= pending_q + CNT_W'(freed_i) - CNT_W'(send);
      credit_q  <= send;
    end
  end

endmodule
