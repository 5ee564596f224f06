// Line slot holds of the accumulate manager towards the trackers and the home interface
module fl_acc_holds
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Next line slot records
    input logic [NUM_SLOT-1:0] mode_d_i,
    input logic [NUM_SLOT-1:0] carry_d_i,
    input logic [NUM_SLOT-1:0] prep_valid_d_i,

    // Open frames, earlier ones and the one decided now
    input logic [NUM_SLOT-1:0] opening_slots_i,
    input logic [NUM_SLOT-1:0] open_slots_i,

    // Next accumulate slot records, on the line slot each was bound to
    input slot_idx_t [NUM_ACC-1:0] line_i,
    input logic      [NUM_ACC-1:0] acc_hold_d_i,
    input logic      [NUM_ACC-1:0] acc_busy_d_i,

    output logic [NUM_SLOT-1:0] acc_trk_slot_hold_o,
    output logic [NUM_SLOT-1:0] acc_hif_slot_hold_o
);

  logic [NUM_SLOT-1:0] hold_q;
  logic [NUM_SLOT-1:0] hold_d;
  logic [NUM_SLOT-1:0] hif_hold_q;
  logic [NUM_SLOT-1:0] hif_hold_d;

  // Holds, from the next state so that they start in the cycle after the cause
  // A request of the trackers may have come in while the slot waited for
  // its first op after a grant. The release waits until we have cleared
  // it, or we would open accumulate mode on a slot that is no longer owned.
  // An accumulate slot opened in this cycle still shows its old line here,
  // so the caller leaves it out of the busy bits and the line slot is held
  // through its mode bit instead.
  always_comb begin
    hold_d = prep_valid_d_i | opening_slots_i | open_slots_i;
    hif_hold_d = mode_d_i | carry_d_i | prep_valid_d_i;
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      if (acc_hold_d_i[a]) begin
        hold_d[line_i[a]] = 1'b1;
      end
      if (acc_busy_d_i[a]) begin
        hif_hold_d[line_i[a]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      hif_hold_q <= '0;
    end else begin
      hold_q <= hold_d;
      hif_hold_q <= hif_hold_d;
    end
  end

  assign acc_trk_slot_hold_o = hold_q;
  assign acc_hif_slot_hold_o = hif_hold_q;

endmodule
