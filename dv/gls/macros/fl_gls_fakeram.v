// Single-port ASAP7 fakeram7 macro for gate-level runs, sized by parameters
`timescale 1ps / 1ps
module fl_gls_fakeram #(
    parameter integer WORDS = 128,
    parameter integer BITS = 64,
    parameter integer ADDR_BITS = 7
) (
    input clk,
    input ce_in,
    input we_in,
    input [ADDR_BITS-1:0] addr_in,
    input [BITS-1:0] wd_in,
    output reg [BITS-1:0] rd_out
);

  reg [BITS-1:0] mem[0:WORDS-1];
  integer row;

  // Unknown controls or addresses spoil what they could have touched. A
  // write leaves rd_out unknown, as the wrappers assume.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= {BITS{1'bx}};
      end
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= wd_in;
      end else if (we_in !== 1'b0) begin
        for (row = 0; row < WORDS; row = row + 1) begin
          mem[row] <= {BITS{1'bx}};
        end
      end
    end
  end

endmodule
