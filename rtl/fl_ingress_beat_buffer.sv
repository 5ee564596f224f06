// Operand beat buffer of the DAT in link, popping up to two beats a cycle
module fl_ingress_beat_buffer
  import fl_pkg::*;
#(
    parameter  int unsigned DEPTH = DAT_CREDITS,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input dat_flit_t push_beat_i,
    input logic [1:0] pop_count_i,
    output dat_flit_t first_beat_o,
    output dat_flit_t second_beat_o,
    output logic [CNT_W-1:0] count_o
);

  dat_flit_t [DEPTH-1:0] beats_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push_en;

  if (2 ** PTR_W != DEPTH) begin : g_depth_check
    $error("fl_ingress_beat_buffer DEPTH must be a power of two");
  end

  assign push_en = push_i && ((count_q != CNT_W'(DEPTH)) || (pop_count_i != 2'd0));
  assign first_beat_o = beats_q[rd_ptr_q];
  assign second_beat_o = beats_q[rd_ptr_q+1'b1];
  assign count_o = count_q;

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_count_i != 2'd0) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(pop_count_i);
      end
      if (push_en || (pop_count_i != 2'd0)) begin
        count_q <= count_q + CNT_W'(push_en) - CNT_W'(pop_count_i);
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_en) begin
      beats_q[wr_ptr_q] <= push_beat_i;
    end
  end

endmodule
