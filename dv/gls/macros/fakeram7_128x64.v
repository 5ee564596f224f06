// Simulation model of the ASAP7 fakeram7_128x64 macro for gate-level runs
`timescale 1ps / 1ps
module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);

  fl_gls_fakeram #(
      .WORDS(128),
      .BITS(64),
      .ADDR_BITS(7)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
