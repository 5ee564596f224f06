// Assertion enables of a bound checker, active and reset_seen

// Assertions wait for the first reset, because in simulation the flops hold
// random values until their first reset edge. This flop starts from a
// declared value, which is fine outside the design.
/* verilator lint_off PROCASSINIT */
logic reset_seen = 1'b0;
/* verilator lint_on PROCASSINIT */
logic active;

always @(posedge clk_i) begin
  if (!rst_ni) begin
    reset_seen <= 1'b1;
  end
end

// Assertions are disabled through a flop rather than rst_ni itself,
// because Verilator reports a sampled asynchronous reset as SYNCASYNCNET.
always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    active <= 1'b0;
  end else begin
    active <= 1'b1;
  end
end
