// Frame engine of the accumulate manager. A frame is decided two cycles
// before its first pass and is placed six cycles after the previous one, or
// nine and more, which keeps the passes of two frames out of each other's IS
// cycles. We register the pass of the next IS cycle and whether the one after
// it is taken, so the trackers only see flops.
module fl_acc_frames
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decision
    input  logic       frame_start_i,
    input  acc_frame_t frame_i,
    output logic       frame_legal_next_o,

    // IS
    output logic      inject_valid_o,
    output acc_pass_t inject_o,
    output logic      next_busy_o,

    // Line slots of earlier open frames that adds must still keep out of
    output logic [NUM_SLOT-1:0] opening_slots_o
);

  acc_frame_t [1:0] frame_q;
  acc_frame_t [1:0] frame_d;
  logic latest_q;
  logic latest_d;
  logic inject_valid_q;
  acc_pass_t inject_q;
  logic next_busy_q;

  // Pass pattern. The caller turns the frame count into the offset.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic frame_pass(acc_frame_t frame, int offset, output acc_pass_t pass);
    /* verilator lint_on UNUSEDSIGNAL */
    logic hit;
    pass = '0;
    pass.acc = frame.acc;
    pass.slot = frame.slot;
    pass.ending = frame.ending;
    hit = 1'b0;
    if (frame.valid) begin
      unique case (frame.kind)
        FRAME_COMBINE: begin
          // A line with only half 1 touched runs it in the slots of half 0,
          // which ends its frame three cycles sooner.
          logic both;
          logic lead_half;
          both = (frame.halves == 2'b11);
          lead_half = !frame.halves[0];
          pass.kind = PASS_INNER;
          unique case (offset)
            0, 1: begin
              hit = (frame.halves != '0);
              pass.half = lead_half;
              pass.partial = (offset == 1) ? 2'd2 : 2'd0;
            end
            3, 4: begin
              hit = both;
              pass.half = 1'b1;
              pass.partial = (offset == 4) ? 2'd2 : 2'd0;
            end
            5: begin
              hit = (frame.halves != '0);
              pass.kind = PASS_OUTER;
              pass.half = lead_half;
              pass.last = !both;
            end
            8: begin
              hit = both;
              pass.kind = PASS_OUTER;
              pass.half = 1'b1;
              pass.last = 1'b1;
            end
            default: hit = 1'b0;
          endcase
        end
        FRAME_OPEN: begin
          pass.kind = PASS_OPEN;
          hit = (offset == 0) || (offset == 1);
          pass.half = (offset == 1);
          pass.last = (offset == 1);
        end
        FRAME_COMMIT: begin
          pass.kind = PASS_COMMIT;
          hit = (offset == 0);
          pass.last = 1'b1;
        end
        default: hit = 1'b0;
      endcase
    end
    return hit;
  endfunction

  // Frame spacing: six cycles after the latest frame or nine and more
  // The picker registers its requests, so it asks whether a frame may start
  // in the next cycle, given that none starts in this one.
  assign frame_legal_next_o = !frame_q[latest_q].valid ||
      (frame_q[latest_q].count == FRAME_CNT_W'(FRAME_SPACING - 1)) ||
      (frame_q[latest_q].count >= FRAME_CNT_W'(FRAME_CLEAR - 1));

  // Frames age; a new one replaces the older of the two
  always_comb begin
    frame_d  = frame_q;
    latest_d = latest_q;
    for (int unsigned f = 0; f < 2; f++) begin
      if (frame_q[f].valid) begin
        if (frame_q[f].count > FRAME_CNT_W'(FRAME_LEAD + FRAME_LAST)) begin
          frame_d[f].valid = 1'b0;
        end else begin
          frame_d[f].count = frame_q[f].count + 1'b1;
        end
      end
    end
    if (frame_start_i) begin
      frame_d[!latest_q] = frame_i;
      latest_d = !latest_q;
    end
  end

  // Open frames still ahead of the partial forwarding, counted for the next
  // cycle. A frame decided now is not in the list before the next cycle,
  // and its line slot is held by the opening request until then. A new
  // frame only ever replaces a frame past the opening window, so the list
  // does not look at the decision.
  always_comb begin
    opening_slots_o = '0;
    for (int unsigned f = 0; f < 2; f++) begin
      if (frame_q[f].valid && (frame_q[f].kind == FRAME_OPEN) &&
          (frame_q[f].count < FRAME_CNT_W'(FRAME_OPEN_READY - 1))) begin
        opening_slots_o[frame_q[f].slot] = 1'b1;
      end
    end
  end

  // Passes of the next two IS cycles
  logic inject_valid_d;
  acc_pass_t inject_d;
  logic next_busy_d;

  always_comb begin
    acc_pass_t pass;
    inject_valid_d = 1'b0;
    inject_d = '0;
    next_busy_d = 1'b0;
    for (int unsigned f = 0; f < 2; f++) begin
      if (frame_pass(frame_q[f], int'(frame_q[f].count) - 1, pass)) begin
        inject_valid_d = 1'b1;
        inject_d = pass;
      end
      if (frame_pass(frame_q[f], int'(frame_q[f].count), pass)) begin
        next_busy_d = 1'b1;
      end
    end
    if (frame_pass(frame_i, 0, pass)) begin
      next_busy_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      latest_q <= 1'b0;
      inject_valid_q <= 1'b0;
      inject_q <= '0;
      next_busy_q <= 1'b0;
    end else begin
      frame_q <= frame_d;
      latest_q <= latest_d;
      inject_valid_q <= inject_valid_d;
      inject_q <= inject_d;
      next_busy_q <= next_busy_d;
    end
  end

  assign inject_valid_o = inject_valid_q;
  assign inject_o = inject_q;
  assign next_busy_o = next_busy_q;

endmodule
