// Simulation model of the ASAP7 fakeregfile_64x64 macro for gate-level runs
`timescale 1ps / 1ps
module fakeregfile_64x64 (
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  reg [63:0] mem[0:63];
  integer row;

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

  // An unknown enable or address spoils every row it could have written.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < 64; row = row + 1) begin
        mem[row] <= {64{1'bx}};
      end
    end
  end

endmodule
