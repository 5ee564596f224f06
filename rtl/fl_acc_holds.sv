// Line slot holds of the accumulate manager towards the trackers and the home interface
module fl_acc_holds
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Next line slot records, before the action of this cycle
    input logic [NUM_SLOT-1:0] mode_i,
    input logic [NUM_SLOT-1:0] carry_i,
    input logic [NUM_SLOT-1:0] prep_valid_i,

    // Open frames decided in earlier cycles
    input logic [NUM_SLOT-1:0] opening_slots_i,

    // Next accumulate slot records, before the action, on the line slot each is bound to
    input slot_idx_t [NUM_ACC-1:0] line_i,
    input logic      [NUM_ACC-1:0] acc_hold_i,
    input logic      [NUM_ACC-1:0] acc_busy_i,

    output logic [NUM_SLOT-1:0] acc_trk_slot_hold_o,
    output logic [NUM_SLOT-1:0] acc_hif_slot_hold_o
);

  logic [NUM_SLOT-1:0] hold_q;
  logic [NUM_SLOT-1:0] hold_d;
  logic [NUM_SLOT-1:0] hif_hold_q;
  logic [NUM_SLOT-1:0] hif_hold_d;

  // Holds, from every change of this cycle but the action of the pick
  // Leaving the action out keeps the pick and the holds in separate cycles.
  // The action reaches the holds a cycle later through the records, so a hold
  // it ends drops a cycle later. A hold it starts is already up through the
  // request behind it, except on the line slot of a new victim (see the pick).
  // A request of the trackers may have come in while the slot waited for
  // its first op after a grant. The release waits until we have cleared
  // it, or we would open accumulate mode on a slot that is no longer owned.
  always_comb begin
    hold_d = prep_valid_i | opening_slots_i;
    hif_hold_d = mode_i | carry_i | prep_valid_i;
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      if (acc_hold_i[a]) begin
        hold_d[line_i[a]] = 1'b1;
      end
      if (acc_busy_i[a]) begin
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
