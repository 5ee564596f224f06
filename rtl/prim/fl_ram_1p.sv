// Single-port RAM with a one-cycle read and no write mask. With
// FL_ASAP7_MACROS defined, arrays over 4,096 bits are built from fakeram7
// macros and smaller ones stay in flops. Callers must not rely on read data
// holding through a write, because the macro leaves its output unspecified then.
module fl_ram_1p #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic clk_i,
  input  logic en_i,
  input  logic wr_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0] wr_data_i,
  output logic [WIDTH-1:0] rd_data_o
);

`ifdef FL_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Macro shape
    // Shallow arrays take the 64- and 128-word macros and deeper ones the
    // 256-word macros. A 256-bit wide macro is used only when the width is a
    // multiple of 256.
    localparam bit WIDE = (WIDTH % 256) == 0;
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64 && WIDE) ? 64 : (DEPTH <= 128) ? 128 : 256;
    localparam int unsigned MACRO_W = (MACRO_DEPTH == 64) ? 256 :
        (MACRO_DEPTH == 128) ? 64 : (WIDE ? 256 : 32);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_W;

    logic [PADDED_W-1:0] rd_data_padded;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [MACRO_ADDR_W-1:0] addr_macro;

    if (DEPTH > 256) begin : g_too_deep
      $error("fl_ram_1p: no fakeram7 macro is deep enough for %0d rows", DEPTH);
    end

    assign wr_data_padded = PADDED_W'(wr_data_i);
    assign addr_macro = MACRO_ADDR_W'(addr_i);
    assign rd_data_o = rd_data_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (wr_i),
          .addr_in(addr_macro),
          .wd_in  (wr_data_padded[column*MACRO_W+:MACRO_W]),
          .rd_out (rd_data_padded[column*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (wr_i),
          .addr_in(addr_macro),
          .wd_in  (wr_data_padded[column*MACRO_W+:MACRO_W]),
          .rd_out (rd_data_padded[column*MACRO_W+:MACRO_W])
        );
      end else if (WIDE) begin : g_256x256
        fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (wr_i),
          .addr_in(addr_macro),
          .wd_in  (wr_data_padded[column*MACRO_W+:MACRO_W]),
          .rd_out (rd_data_padded[column*MACRO_W+:MACRO_W])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (wr_i),
          .addr_in(addr_macro),
          .wd_in  (wr_data_padded[column*MACRO_W+:MACRO_W]),
          .rd_out (rd_data_padded[column*MACRO_W+:MACRO_W])
        );
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (wr_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
