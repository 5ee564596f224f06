// Single-port RAM with a one-cycle read, no write mask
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

  logic [WIDTH-1:0] mem_q [DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (wr_i) begin
        mem_q[addr_i] <= wr_data_i;
      end else begin
        rd_data_o <= mem_q[addr_i];
      end
    end
  end

endmodule
