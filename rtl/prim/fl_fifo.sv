// Synchronous FIFO in flops, one push and one pop per cycle
module fl_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic push_i,
  input  logic [WIDTH-1:0] push_data_i,
  input  logic pop_i,
  output logic [WIDTH-1:0] head_o,
  output logic empty_o,
  output logic full_o,
  output logic [CNT_W-1:0] count_o
);

  logic [WIDTH-1:0] entries_q [DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push_en;
  logic pop_en;

  assign push_en = push_i && (!full_o || pop_i);
  assign pop_en = pop_i && !empty_o;
  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CNT_W'(DEPTH));
  assign count_o = count_q;
  assign head_o = entries_q[rd_ptr_q];

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_en) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_en) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push_en != pop_en) begin
        count_q <= push_en ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_en) begin
      entries_q[wr_ptr_q] <= push_data_i;
    end
  end

endmodule
