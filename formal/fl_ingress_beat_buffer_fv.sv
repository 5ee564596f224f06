// Proof harness of the ingress beat buffer against a plain queue
module fl_ingress_beat_buffer_fv
  import fl_pkg::*;
#(
    localparam int unsigned DEPTH = DAT_CREDITS,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned SYMBOL_W = 1
) (
    input logic clk_i,
    input logic push_i,
    input logic [SYMBOL_W-1:0] push_symbol_i,
    input logic [1:0] pop_count_i
);

  // Narrow payload
  // Each beat is one free bit repeated over all 260 bits. The buffer never
  // looks inside a beat, so a beat taken from the wrong place shows as soon
  // as the two places hold different bits. The script folds the repeated
  // storage bits into one flop per beat, and the proof runs at the full depth
  // of 16 beats with 16 data flops instead of 4,160.
  localparam int unsigned REPEAT = $bits(dat_flit_t) / SYMBOL_W;

  logic rst_ni;
  logic init_q = 1'b1;

  dat_flit_t push_beat;
  dat_flit_t first_beat;
  dat_flit_t second_beat;
  logic [CNT_W-1:0] count;

  // Queue model
  logic [SYMBOL_W-1:0] queue_q[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic push_taken;

  // Reset in the first cycle only
  // Storage has no reset and starts free, so a later reset would only lead
  // back to a state the first one already covers.
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  assign push_beat = {REPEAT{push_symbol_i}};

  fl_ingress_beat_buffer #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i),
      .push_beat_i  (push_beat),
      .pop_count_i  (pop_count_i),
      .first_beat_o (first_beat),
      .second_beat_o(second_beat),
      .count_o      (count)
  );

  // Ingress pops only beats that are held, two at most
  always_comb begin
    if (rst_ni) begin
      assume (pop_count_i != 2'd3);
      assume (CNT_W'(pop_count_i) <= count_q);
    end
  end

  // Model update
  // A full buffer takes a push only in a cycle that also pops.
  assign push_taken = push_i && ((count_q != CNT_W'(DEPTH)) || (pop_count_i != 2'd0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop_count_i);
      tail_q  <= tail_q + PTR_W'(push_taken);
      count_q <= count_q + CNT_W'(push_taken) - CNT_W'(pop_count_i);
    end
    if (push_taken) begin
      queue_q[tail_q] <= push_symbol_i;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      beats_count : assert (count == count_q);
      beats_first : assert ((count_q == '0) || (first_beat == {REPEAT{queue_q[head_q]}}));
      beats_second :
      assert ((count_q < CNT_W'(2)) || (second_beat == {REPEAT{queue_q[head_q+1'b1]}}));
    end
  end

  // Covers
  always_comb begin
    if (rst_ni) begin
      beats_cover_full : cover (count_q == CNT_W'(DEPTH));
      beats_cover_full_push_pop :
      cover ((count_q == CNT_W'(DEPTH)) && push_i && (pop_count_i == 2'd1));
      beats_cover_odd_pair : cover (head_q[0] && (pop_count_i == 2'd2) && (count_q > CNT_W'(2)));
      beats_cover_wrap_pair : cover ((head_q == PTR_W'(DEPTH - 1)) && (pop_count_i == 2'd2));
    end
  end

endmodule
