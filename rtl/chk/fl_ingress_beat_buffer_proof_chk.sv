// Concurrent twins of the beat buffer proof
module fl_ingress_beat_buffer_proof_chk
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
    input dat_flit_t first_beat_o,
    input dat_flit_t second_beat_o,
    input logic [CNT_W-1:0] count_o
);

  // Queue model
  dat_flit_t queue_q[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic push_taken;

  assign push_taken = push_i && ((count_q != CNT_W'(DEPTH)) || (pop_count_i != 2'd0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop_count_i);
      tail_q  <= tail_q + PTR_W'(push_taken);
      count_q <= count_q + CNT_W'(push_taken) - CNT_W'(pop_count_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && push_taken) begin
      queue_q[tail_q] <= push_beat_i;
    end
  end

  // Properties
  a_beats_pop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pop_count_i != 2'd3) && (CNT_W'(pop_count_i) <= count_q));
  a_beats_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == count_q);
  a_beats_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q != '0) |-> (first_beat_o == queue_q[head_q]));
  a_beats_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q >= CNT_W'(2)) |-> (second_beat_o == queue_q[head_q+1'b1]));

endmodule
