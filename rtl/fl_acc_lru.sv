// Least recently used order of the accumulate slots, kept as an age matrix
module fl_acc_lru
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Uses, the second one counts as the more recent
    input logic     first_touch_valid_i,
    input acc_idx_t first_touch_i,
    input logic     second_touch_valid_i,
    input acc_idx_t second_touch_i,

    // Victim among the candidates
    input  logic     [NUM_ACC-1:0] candidate_i,
    output acc_idx_t               victim_o
);

  // Row i holds the slots used after slot i
  logic [NUM_ACC-1:0] newer_q[NUM_ACC];
  logic [NUM_ACC-1:0] newer_d[NUM_ACC];
  logic [NUM_ACC-1:0] first_onehot;
  logic [NUM_ACC-1:0] second_onehot;
  logic [NUM_ACC-1:0] oldest;

  assign first_onehot  = first_touch_valid_i ? (NUM_ACC'(1) << first_touch_i) : '0;
  assign second_onehot = second_touch_valid_i ? (NUM_ACC'(1) << second_touch_i) : '0;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      newer_d[i] = newer_q[i];
      if (first_onehot[i]) begin
        newer_d[i] = '0;
      end else begin
        newer_d[i] = newer_d[i] | first_onehot;
      end
    end
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      if (second_onehot[i]) begin
        newer_d[i] = '0;
      end else begin
        newer_d[i] = newer_d[i] | second_onehot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NUM_ACC; i++) begin
        newer_q[i] <= ~(NUM_ACC'(1) << i) & ~((NUM_ACC'(1) << i) - 1'b1);
      end
    end else begin
      newer_q <= newer_d;
    end
  end

  // A candidate is the victim when every other candidate is newer
  always_comb begin
    victim_o = '0;
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      oldest[i] = candidate_i[i] && ((candidate_i & ~newer_q[i] & ~(NUM_ACC'(1) << i)) == '0);
      if (oldest[i]) begin
        victim_o = ACC_W'(i);
      end
    end
  end

endmodule
