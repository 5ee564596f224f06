// Operand beat buffer of the DAT in link, popping up to two beats a cycle
//
// The beats sit in two banks: even places in bank 0 and odd places in bank
// 1. The two beats at the head always lie in different banks, so each bank
// is read once per cycle, and each bank is a plain single-read array of
// DEPTH / 2 beats.
module fl_ingress_beat_buffer
  import fl_pkg::*;
#(
    parameter  int unsigned DEPTH = DAT_CREDITS,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BANK_DEPTH = DEPTH / 2,
    localparam int unsigned ROW_W = PTR_W - 1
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

  dat_flit_t [BANK_DEPTH-1:0] even_q;
  dat_flit_t [BANK_DEPTH-1:0] odd_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] next_row;
  logic [CNT_W-1:0] count_q;
  logic push_en;
  dat_flit_t even_beat;
  dat_flit_t odd_beat;

  if ((2 ** PTR_W != DEPTH) || (DEPTH < 4)) begin : g_depth_check
    $error("fl_ingress_beat_buffer DEPTH must be a power of two of at least 4");
  end

  assign push_en = push_i && ((count_q != CNT_W'(DEPTH)) || (pop_count_i != 2'd0));
  assign count_o = count_q;

  // Head reads
  // The head's row is read in its own bank, and the beat after it lies in the
  // other bank, on the same row after an even head or the next row after an
  // odd one.
  assign rd_row = rd_ptr_q[PTR_W-1:1];
  assign next_row = rd_row + 1'b1;
  assign even_beat = even_q[rd_ptr_q[0] ? next_row : rd_row];
  assign odd_beat = odd_q[rd_row];
  assign first_beat_o = rd_ptr_q[0] ? odd_beat : even_beat;
  assign second_beat_o = rd_ptr_q[0] ? even_beat : odd_beat;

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
    if (push_en && !wr_ptr_q[0]) begin
      even_q[wr_ptr_q[PTR_W-1:1]] <= push_beat_i;
    end
    if (push_en && wr_ptr_q[0]) begin
      odd_q[wr_ptr_q[PTR_W-1:1]] <= push_beat_i;
    end
  end

endmodule
