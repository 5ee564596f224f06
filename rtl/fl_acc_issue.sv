// Tracker issue and the passes in RD of the accumulate manager. We register
// the tracker issue at IS and look its line slot up only in RD, where it takes
// its accumulate slot and partial. The half 1 pass of a two-pass add is
// injected at IS right behind its first pass and reuses what that pass found.
module fl_acc_issue
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracker issue at IS
    input logic            trk_acc_issue_valid_i,
    input slot_idx_t       trk_acc_issue_slot_i,
    input opcode_e         trk_acc_issue_opcode_i,
    input logic            trk_acc_issue_acc_i,
    input logic      [1:0] trk_acc_issue_halves_i,

    // Frame pass at IS
    input logic      frame_inject_valid_i,
    input acc_pass_t frame_inject_i,

    // Line slot records
    input acc_idx_t     [NUM_SLOT-1:0] slot_acc_i,
    input partial_idx_t [NUM_SLOT-1:0] partial_i,

    // Pass injected at IS
    output logic      inject_valid_o,
    output acc_pass_t inject_pass_o,

    // Pass in RD
    output logic      rd_valid_o,
    output acc_pass_t rd_pass_o,

    // Tracker issue in RD, by line slot
    output logic                    add_rd_o,
    output acc_idx_t                acc_rd_o,
    output logic     [NUM_SLOT-1:0] add_slot_rd_o,
    output logic     [NUM_SLOT-1:0] read_slot_rd_o,
    output logic     [NUM_SLOT-1:0] drain_slot_rd_o
);

  logic issue_add;
  logic issue_two;
  logic add_rd_q;
  logic two_rd_q;
  slot_idx_t slot_rd_q;
  logic half_rd_q;
  logic [NUM_SLOT-1:0] add_slot_rd_q;
  logic [NUM_SLOT-1:0] read_slot_rd_q;
  logic [NUM_SLOT-1:0] drain_slot_rd_q;
  logic second_is_q;
  logic frame_rd_valid_q;
  acc_pass_t frame_rd_q;
  logic second_rd_q;
  acc_pass_t first_pass_q;
  acc_idx_t acc_rd;
  acc_pass_t trk_pass_rd;

  // Tracker issue at IS
  // The pick is the deepest logic of the unit, so its issue goes straight
  // into flops here and every lookup waits for RD. An accumulate add only
  // issues to a line in accumulate mode with its key, so the opcode alone
  // marks it.
  assign issue_add = trk_acc_issue_valid_i && trk_acc_issue_acc_i &&
      (trk_acc_issue_opcode_i == OP_FADD);
  assign issue_two = issue_add && (trk_acc_issue_halves_i == 2'b11);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_rd_q <= 1'b0;
      two_rd_q <= 1'b0;
      slot_rd_q <= '0;
      half_rd_q <= 1'b0;
      add_slot_rd_q <= '0;
      read_slot_rd_q <= '0;
      drain_slot_rd_q <= '0;
      second_is_q <= 1'b0;
    end else begin
      add_rd_q <= issue_add;
      two_rd_q <= issue_two;
      if (trk_acc_issue_valid_i) begin
        slot_rd_q <= trk_acc_issue_slot_i;
        half_rd_q <= !trk_acc_issue_halves_i[0];
      end
      // The half 1 pass keeps the line slot of its first pass
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        add_slot_rd_q[s] <= (issue_add && (trk_acc_issue_slot_i == SLOT_W'(s))) ||
            (second_is_q && (slot_rd_q == SLOT_W'(s)));
        read_slot_rd_q[s] <= trk_acc_issue_valid_i && (trk_acc_issue_opcode_i == OP_READ) &&
            (trk_acc_issue_slot_i == SLOT_W'(s));
        drain_slot_rd_q[s] <= trk_acc_issue_valid_i && (trk_acc_issue_opcode_i == OP_DRAIN) &&
            (trk_acc_issue_slot_i == SLOT_W'(s));
      end
      second_is_q <= issue_two;
    end
  end

  // Injection at IS: a frame pass, or half 1 of the two-pass add issued last cycle
  assign inject_valid_o = frame_inject_valid_i || second_is_q;

  always_comb begin
    inject_pass_o = frame_inject_i;
    if (second_is_q) begin
      inject_pass_o = '0;
      inject_pass_o.kind = PASS_ADD;
      inject_pass_o.slot = slot_rd_q;
      inject_pass_o.half = 1'b1;
      inject_pass_o.second_of_two = 1'b1;
    end
  end

  // IS to RD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_rd_valid_q <= 1'b0;
      frame_rd_q <= '0;
      second_rd_q <= 1'b0;
    end else begin
      frame_rd_valid_q <= frame_inject_valid_i;
      if (frame_inject_valid_i) begin
        frame_rd_q <= frame_inject_i;
      end
      second_rd_q <= second_is_q;
    end
  end

  // RD: the registered issue takes its accumulate slot and partial
  assign acc_rd = slot_acc_i[slot_rd_q];

  always_comb begin
    trk_pass_rd = '0;
    trk_pass_rd.kind = PASS_ADD;
    trk_pass_rd.acc = acc_rd;
    trk_pass_rd.slot = slot_rd_q;
    trk_pass_rd.half = half_rd_q;
    trk_pass_rd.partial = partial_i[slot_rd_q];
    trk_pass_rd.first_of_two = two_rd_q;
  end

  // Half 1 of a two-pass add keeps what its first pass resolved
  always_ff @(posedge clk_i) begin
    if (add_rd_q) begin
      first_pass_q <= trk_pass_rd;
    end
  end

  always_comb begin
    rd_valid_o = frame_rd_valid_q || second_rd_q || add_rd_q;
    rd_pass_o  = trk_pass_rd;
    if (frame_rd_valid_q) begin
      rd_pass_o = frame_rd_q;
    end else if (second_rd_q) begin
      rd_pass_o = first_pass_q;
      rd_pass_o.half = 1'b1;
      rd_pass_o.first_of_two = 1'b0;
      rd_pass_o.second_of_two = 1'b1;
    end
  end

  assign add_rd_o = add_rd_q;
  assign acc_rd_o = acc_rd;
  assign add_slot_rd_o = add_slot_rd_q;
  assign read_slot_rd_o = read_slot_rd_q;
  assign drain_slot_rd_o = drain_slot_rd_q;

endmodule
