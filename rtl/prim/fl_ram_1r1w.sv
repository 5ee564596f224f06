// One-read one-write RAM with a one-cycle read and a bit write mask.
// A read of the row being written returns the old data. With
// FL_ASAP7_MACROS defined, arrays over 4,096 bits are built from the
// fakeregfile_64x64 macro (depth up to 64) and smaller ones stay in flops.
// A larger array deeper than 64 rows is an elaboration error.
module fl_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic clk_i,
  input  logic rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0] rd_data_o,
  input  logic wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0] wr_data_i,
  input  logic [WIDTH-1:0] wr_mask_i
);

`ifdef FL_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096) && (DEPTH <= 64);

  if ((WIDTH * DEPTH > 4096) && (DEPTH > 64)) begin : g_too_deep
    $error("fl_ram_1r1w: no fakeregfile macro is deep enough for %0d rows", DEPTH);
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_W = 64;
    localparam int unsigned MACRO_ADDR_W = 6;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_W;

    logic [PADDED_W-1:0] rd_data_padded;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [PADDED_W-1:0] wr_mask_padded;
    logic [MACRO_ADDR_W-1:0] rd_addr_macro;
    logic [MACRO_ADDR_W-1:0] wr_addr_macro;

    assign wr_data_padded = PADDED_W'(wr_data_i);
    assign wr_mask_padded = PADDED_W'(wr_mask_i);
    assign rd_addr_macro = MACRO_ADDR_W'(rd_addr_i);
    assign wr_addr_macro = MACRO_ADDR_W'(wr_addr_i);
    assign rd_data_o = rd_data_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_macro),
        .rdata_out(rd_data_padded[column*MACRO_W+:MACRO_W]),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_macro),
        .wdata_in (wr_data_padded[column*MACRO_W+:MACRO_W]),
        .wmask_in (wr_mask_padded[column*MACRO_W+:MACRO_W])
      );
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end
  end

endmodule
