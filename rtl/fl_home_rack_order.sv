// Recall acks of the home interface in the order they became due
module fl_home_rack_order
  import fl_pkg::*;
#(
    parameter  int unsigned DEPTH   = NUM_SLOT + 4,
    localparam int unsigned ENTRY_W = SLOT_W + 1,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Up to two new acks a cycle, the first one ahead
    input logic first_valid_i,
    input logic [ENTRY_W-1:0] first_i,
    input logic second_valid_i,
    input logic [ENTRY_W-1:0] second_i,

    input logic pop_i,
    output logic head_valid_o,
    output logic [ENTRY_W-1:0] head_o
);

  logic [ENTRY_W-1:0] entries_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic [PTR_W-1:0] wr_next;
  logic [PTR_W-1:0] wr_after;
  logic pop;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wr_next = next_ptr(wr_ptr_q);
  assign wr_after = next_ptr(wr_next);
  assign pop = pop_i && head_valid_o;
  assign head_valid_o = (count_q != '0);
  assign head_o = entries_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (first_valid_i || second_valid_i) begin
        wr_ptr_q <= (first_valid_i && second_valid_i) ? wr_after : wr_next;
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (first_valid_i || second_valid_i || pop) begin
        count_q <= count_q + CNT_W'(first_valid_i) + CNT_W'(second_valid_i) - CNT_W'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_valid_i) begin
      entries_q[wr_ptr_q] <= first_i;
    end
    if (second_valid_i) begin
      entries_q[first_valid_i?wr_next : wr_ptr_q] <= second_i;
    end
  end

endmodule
