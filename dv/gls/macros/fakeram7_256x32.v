// Simulation model of the ASAP7 fakeram7_256x32 macro for gate-level runs
`timescale 1ps / 1ps
module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output [31:0] rd_out
);

  fl_gls_fakeram #(
      .WORDS(256),
      .BITS(32),
      .ADDR_BITS(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
