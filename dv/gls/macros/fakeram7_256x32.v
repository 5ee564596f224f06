// Simulation model of the ASAP7 fakeram7_256x32 macro for gate-level runs
`timescale 1ps / 1ps
module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output reg [31:0] rd_out
);

  reg [31:0] mem[0:255];
  integer row;

  // Unknown controls or addresses spoil what they could have touched. A
  // write leaves rd_out unknown, as the wrappers assume.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= {32{1'bx}};
      end
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= wd_in;
      end else if (we_in !== 1'b0) begin
        for (row = 0; row < 256; row = row + 1) begin
          mem[row] <= {32{1'bx}};
        end
      end
    end
  end

endmodule
