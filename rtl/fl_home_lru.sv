// Least recently used order of the buffer slots, kept as an age matrix
module fl_home_lru
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slots that become most recent
    input logic touch_valid_i,
    input slot_idx_t touch_slot_i,
    input logic fill_valid_i,
    input slot_idx_t fill_slot_i,

    // Oldest of the candidates
    input logic [NUM_SLOT-1:0] candidate_i,
    output logic victim_valid_o,
    output slot_idx_t victim_slot_o
);

  logic touch_valid_q;
  slot_idx_t touch_slot_q;
  logic [NUM_SLOT-1:0] fill_last_q;
  logic [NUM_SLOT-1:0] touch_onehot;
  logic [NUM_SLOT-1:0] fill_onehot;
  logic [NUM_SLOT-1:0] older[NUM_SLOT];
  logic [NUM_SLOT-1:0] victim;

  // Touches land one cycle late, which keeps the issue off the enables of
  // the matrix. The touched slot is busy in that cycle and cannot be a
  // victim, and a fill of the cycle before stays the more recent of the two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= 1'b0;
      touch_slot_q  <= '0;
      fill_last_q   <= '0;
    end else begin
      touch_valid_q <= touch_valid_i;
      touch_slot_q  <= touch_slot_i;
      fill_last_q   <= fill_onehot;
    end
  end

  assign touch_onehot = touch_valid_q ? (NUM_SLOT'(1) << touch_slot_q) : '0;
  assign fill_onehot  = fill_valid_i ? (NUM_SLOT'(1) << fill_slot_i) : '0;

  // Only the upper triangle is stored. older[i][j] is set when slot i was
  // used less recently than slot j. A fill lands after a touch in the same
  // cycle, so the fill is the most recent.
  for (genvar i = 0; i < NUM_SLOT; i++) begin : g_row
    assign older[i][i] = 1'b1;
    for (genvar j = i + 1; j < NUM_SLOT; j++) begin : g_col
      logic older_q;
      logic touch_pair;
      logic update;
      logic older_d;

      assign touch_pair = (touch_onehot[i] && !fill_last_q[j]) ||
          (touch_onehot[j] && !fill_last_q[i]);
      assign update = fill_onehot[i] || fill_onehot[j] || touch_pair;
      assign older_d = fill_onehot[j] || (!fill_onehot[i] && touch_onehot[j]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          older_q <= 1'b0;
        end else if (update) begin
          older_q <= older_d;
        end
      end

      assign older[i][j] = older_q;
      assign older[j][i] = !older_q;
    end
  end

  // Victim
  always_comb begin
    victim_valid_o = 1'b0;
    victim_slot_o  = '0;
    for (int unsigned i = 0; i < NUM_SLOT; i++) begin
      victim[i] = candidate_i[i] && ((older[i] | ~candidate_i) == '1);
      if (victim[i]) begin
        victim_valid_o = 1'b1;
        victim_slot_o  = SLOT_W'(i);
      end
    end
  end

endmodule
