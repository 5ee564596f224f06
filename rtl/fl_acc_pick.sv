// Action picker of the accumulate manager. Every line slot works out what it
// wants from its stop, victim and tracker request, and we grant one action a
// cycle, recalls first, evictions next and the rest last. Within a stop class
// the line recalled or stopped first goes first, and the rest is round robin.
// A lower class frame waits while a higher class one is blocked, so recall
// drains keep their bound. The requests are registered, so an action is
// granted one cycle after the records it was worked out from.
module fl_acc_pick
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line slot records
    input logic      [NUM_SLOT-1:0] mode_i,
    input logic      [NUM_SLOT-1:0] carry_i,
    input logic      [NUM_SLOT-1:0] snap_i,
    input acc_idx_t  [NUM_SLOT-1:0] slot_acc_i,
    input acc_key_t  [NUM_SLOT-1:0] line_key_i,
    input logic      [NUM_SLOT-1:0] prep_valid_i,
    input logic      [NUM_SLOT-1:0] add_slot_rd_i,
    input acc_prep_e [NUM_SLOT-1:0] prep_kind_i,
    input acc_key_t  [NUM_SLOT-1:0] prep_key_i,

    // Accumulate slot records
    input acc_state_e  [NUM_ACC-1:0] state_i,
    input slot_idx_t   [NUM_ACC-1:0] line_i,
    input logic        [NUM_ACC-1:0] live_i,
    input logic        [NUM_ACC-1:0] victim_i,
    input line_units_t [NUM_ACC-1:0] touched_i,

    // Uses for the LRU order
    input logic     touch_valid_i,
    input acc_idx_t touch_acc_i,

    // Stops and recalls as the home interface raises them, for their age
    // order, and one cycle later for everything else
    input logic [NUM_SLOT-1:0] stop_next_i,
    input logic [NUM_SLOT-1:0] recall_next_i,
    input logic [NUM_SLOT-1:0] stop_i,
    input logic [NUM_SLOT-1:0] recall_i,
    input logic [NUM_SLOT-1:0] lb_acc_slot_busy_i,
    input logic                frame_legal_next_i,

    // Registered holds towards the trackers
    input logic [NUM_SLOT-1:0] hold_i,

    // Decision, by line slot and as one action
    output logic        [NUM_SLOT-1:0] pick_grant_o,
    output acc_action_e [NUM_SLOT-1:0] want_o,
    output slot_idx_t                  pick_slot_o,
    output acc_idx_t                   free_idx_o,
    output acc_idx_t                   victim_idx_o,
    output logic                       frame_start_o,
    output acc_frame_t                 frame_o
);

  logic [NUM_ACC-1:0] acc_free;
  logic free_any;
  acc_idx_t free_idx;
  logic [NUM_ACC-1:0] victim_candidate;
  logic victim_valid;
  acc_action_e [NUM_SLOT-1:0] want;
  acc_end_e [NUM_SLOT-1:0] want_end;
  logic [NUM_SLOT-1:0] want_frame;
  logic [NUM_SLOT-1:0] class0;
  logic [NUM_SLOT-1:0] class1;
  logic [NUM_SLOT-1:0] exec0;
  logic [NUM_SLOT-1:0] exec1;
  logic [NUM_SLOT-1:0] exec2;
  logic [NUM_SLOT-1:0] first0;
  logic [NUM_SLOT-1:0] first1;
  logic [NUM_SLOT-1:0][1:0] slot_halves;
  logic [NUM_SLOT-1:0] pick_grant;
  acc_action_e [NUM_SLOT-1:0] want_now;
  logic [NUM_SLOT-1:0] first2;
  slot_idx_t pick_slot;
  acc_idx_t pick_acc;
  acc_action_e pick_action;
  acc_end_e pick_end;
  logic [1:0] pick_halves;
  logic pick_open;

  // Free slot and victim
  // A victim must not have a request, a stop or an add in RD on its line. We
  // test those through a decoded line rather than a mux on the line index,
  // because the victim feeds the action pick.
  always_comb begin
    logic [NUM_SLOT-1:0] line_blocked;
    line_blocked = prep_valid_i | stop_i | add_slot_rd_i;
    free_idx = '0;
    for (int i = NUM_ACC - 1; i >= 0; i--) begin
      acc_free[i] = (state_i[i] == ACC_FREE);
      if (acc_free[i]) begin
        free_idx = ACC_W'(i);
      end
      victim_candidate[i] = (state_i[i] == ACC_RUN) && !victim_i[i] &&
          ((line_blocked & (NUM_SLOT'(1) << line_i[i])) == '0);
    end
    free_any = (acc_free != '0);
  end

  fl_acc_lru u_lru (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .first_touch_valid_i (touch_valid_i),
      .first_touch_i       (touch_acc_i),
      .second_touch_valid_i(pick_open),
      .second_touch_i      (free_idx),
      .candidate_i         (victim_candidate),
      .victim_o            (victim_idx_o)
  );

  // The age matrix is a total order, so there is an oldest candidate
  // whenever there is a candidate at all. Testing the candidates directly
  // keeps the matrix off the path into the pick.
  assign victim_valid = (victim_candidate != '0);

  // What each line slot wants
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      acc_idx_t a;
      logic settled;
      a = slot_acc_i[s];
      settled = mode_i[s] && (state_i[a] == ACC_RUN) && !add_slot_rd_i[s];
      want[s] = ACT_NONE;
      want_end[s] = END_OWN;
      if (stop_i[s]) begin
        if (carry_i[s] && (state_i[a] == ACC_CARRY)) begin
          want[s] = ACT_COMMIT;
        end else if (settled) begin
          want[s] = live_i[a] ? ACT_COMBINE : ACT_DISCARD;
        end else if (prep_valid_i[s]) begin
          want[s] = ACT_CLEAR;
        end
      end else if (mode_i[s] && victim_i[a]) begin
        // The hold of a victim's line slot comes up two cycles after the
        // choice, so an add can still issue to it in the cycle between. We
        // drain the victim only once the hold is up and that add has left RD.
        if (settled && hold_i[s]) begin
          want[s] = live_i[a] ? ACT_COMBINE : ACT_DISCARD;
        end
      end else if (prep_valid_i[s]) begin
        unique case (prep_kind_i[s])
          PREP_OPEN: begin
            if (mode_i[s]) begin
              if (line_key_i[s] == prep_key_i[s]) begin
                want[s] = ACT_CLEAR;
              end else if (settled) begin
                want[s] = live_i[a] ? ACT_COMBINE : ACT_DISCARD;
              end
            end else if (!carry_i[s]) begin
              if (free_any) begin
                want[s] = ACT_OPEN;
              end else if ((victim_i == '0) && victim_valid) begin
                want[s] = ACT_VICTIM;
              end
            end
          end
          PREP_SNAP: begin
            if (!mode_i[s] || snap_i[s]) begin
              want[s] = ACT_CLEAR;
            end else if (settled) begin
              want[s] = live_i[a] ? ACT_COMBINE : ACT_DISCARD;
              want_end[s] = END_SNAP;
            end
          end
          PREP_CARRY: begin
            if (!mode_i[s]) begin
              want[s] = ACT_CLEAR;
            end else if (settled) begin
              want[s] = live_i[a] ? ACT_COMBINE : ACT_DISCARD;
              want_end[s] = END_CARRY;
            end
          end
          default: begin
            if (!mode_i[s]) begin
              want[s] = ACT_CLEAR;
            end else if (settled) begin
              want[s] = live_i[a] ? ACT_COMBINE : ACT_DISCARD;
            end
          end
        endcase
      end
      want_frame[s] = want[s] inside {ACT_COMBINE, ACT_COMMIT, ACT_OPEN};
      slot_halves[s] = {
        touched_i[a][LINE_UNITS-1:HALF_UNITS] != '0, touched_i[a][HALF_UNITS-1:0] != '0
      };
      class0[s] = stop_i[s] && recall_i[s];
      class1[s] = stop_i[s] && !recall_i[s];
    end
  end

  // A frame waits while a frame of a higher class waits. An opening also
  // needs its line quiet, because the open passes read the line RAM at IS.
  // These requests are granted in the next cycle, so they take the frame
  // spacing of that cycle, counting a frame that starts now. A line slot
  // granted now asks for nothing, because its records do not show the
  // action yet.
  always_comb begin
    logic frame0;
    logic frame1;
    logic frame_ok;
    frame0   = ((want_frame & class0) != '0);
    frame1   = ((want_frame & class1) != '0);
    frame_ok = frame_legal_next_i && !frame_start_o;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      logic go;
      go = (want[s] != ACT_NONE) && (!want_frame[s] || frame_ok) &&
          !((want[s] == ACT_OPEN) && lb_acc_slot_busy_i[s]) && !pick_grant[s];
      exec0[s] = go && class0[s];
      exec1[s] = go && class1[s] && !(want_frame[s] && frame0);
      exec2[s] = go && !class0[s] && !class1[s] && !(want_frame[s] && (frame0 || frame1));
    end
  end

  // Age order of recalls and stops
  // One bit per pair of line slots, set when the lower slot came first. A
  // slot enters as the youngest when its recall or stop rises, whichever is
  // first. We go by the recall because the home interface grants stops
  // round robin, so a line recalled first can be stopped last.
  localparam int unsigned PAIRS = NUM_SLOT * (NUM_SLOT - 1) / 2;

  function automatic int unsigned pair_bit(int unsigned low, int unsigned high);
    return low * NUM_SLOT - low * (low + 1) / 2 + high - low - 1;
  endfunction

  logic [PAIRS-1:0] stop_older_q;
  logic [NUM_SLOT-1:0] stop_new;

  assign stop_new = (stop_next_i | recall_next_i) & ~(stop_i | recall_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_SLOT; i++) begin
        for (int unsigned j = i + 1; j < NUM_SLOT; j++) begin
          if (stop_new[i] || stop_new[j]) begin
            stop_older_q[pair_bit(i, j)] <= stop_new[j];
          end
        end
      end
    end
  end

  // Oldest first in classes 0 and 1
  always_comb begin
    for (int unsigned i = 0; i < NUM_SLOT; i++) begin
      logic [NUM_SLOT-1:0] older;
      for (int unsigned j = 0; j < NUM_SLOT; j++) begin
        if (j < i) begin
          older[j] = stop_older_q[pair_bit(j, i)];
        end else if (j > i) begin
          older[j] = !stop_older_q[pair_bit(i, j)];
        end else begin
          older[j] = 1'b0;
        end
      end
      first0[i] = exec0[i] && ((exec0 & older) == '0);
      first1[i] = exec1[i] && ((exec1 & older) == '0);
    end
  end

  // Round robin in the last class
  fl_arb_rr #(
      .N(NUM_SLOT)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (exec2),
      .advance_i    (1'b1),
      .grant_o      (first2),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_idx_o  (),
      .grant_valid_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Registered requests
  // Every class has at most one request, its oldest or the round robin's
  // choice, so the grant only picks the class. What each line slot asked
  // for is kept with its request.
  logic [NUM_SLOT-1:0] first0_q;
  logic [NUM_SLOT-1:0] first1_q;
  logic [NUM_SLOT-1:0] first2_q;
  logic class0_any_q;
  logic class1_any_q;
  acc_action_e [NUM_SLOT-1:0] want_q;
  acc_end_e [NUM_SLOT-1:0] want_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first0_q <= '0;
      first1_q <= '0;
      first2_q <= '0;
      class0_any_q <= 1'b0;
      class1_any_q <= 1'b0;
      want_q <= '0;
      want_end_q <= '0;
    end else begin
      first0_q <= first0;
      first1_q <= first1;
      first2_q <= first2;
      class0_any_q <= (exec0 != '0);
      class1_any_q <= (exec1 != '0);
      want_q <= want;
      want_end_q <= want_end;
    end
  end

  // What the registered requests still allow
  // A drain asked for last cycle waits when an add issued then is in RD now,
  // and a request of the last class is dropped when a stop came up since.
  // These requests are then lost for one cycle. An opening that finds no
  // free accumulate slot, or a victim choice that finds a victim already
  // chosen, no candidate or a free slot, is granted with no effect, and the
  // line slot asks again.
  logic [NUM_SLOT-1:0] request_late;
  logic [NUM_SLOT-1:0] open_asked;
  logic [NUM_SLOT-1:0] frame_asked;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      request_late[s] = (add_slot_rd_i[s] && (want_q[s] inside {ACT_COMBINE, ACT_DISCARD})) ||
          (first2_q[s] && stop_i[s]);
      open_asked[s] = (want_q[s] == ACT_OPEN) && free_any;
      frame_asked[s] = (want_q[s] inside {ACT_COMBINE, ACT_COMMIT}) || open_asked[s];
      want_now[s] = want_q[s];
      if (((want_q[s] == ACT_OPEN) && !free_any) ||
          ((want_q[s] == ACT_VICTIM) && ((victim_i != '0) || !victim_valid || free_any))) begin
        want_now[s] = ACT_NONE;
      end
    end
  end

  // Grant
  assign pick_grant = ~request_late &
      (class0_any_q ? first0_q : (class1_any_q ? first1_q : first2_q));

  always_comb begin
    pick_slot = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      pick_slot |= pick_grant[s] ? SLOT_W'(s) : '0;
    end
  end

  // Granted action
  // Everything after the grant is an AND-OR over the one-hot grant of
  // values each line slot worked out beforehand, to keep the pick short.
  always_comb begin
    logic [2:0] action_bits;
    logic [1:0] end_bits;
    action_bits = '0;
    end_bits = '0;
    pick_acc = '0;
    pick_halves = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (pick_grant[s]) begin
        action_bits |= want_q[s];
        end_bits |= want_end_q[s];
        pick_acc |= slot_acc_i[s];
        pick_halves |= slot_halves[s];
      end
    end
    pick_action = acc_action_e'(action_bits);
    pick_end = acc_end_e'(end_bits);
  end

  assign pick_open = ((pick_grant & open_asked) != '0);
  assign frame_start_o = ((pick_grant & frame_asked) != '0);

  // New frame
  always_comb begin
    frame_o = '0;
    frame_o.valid = frame_start_o;
    frame_o.slot = pick_slot;
    frame_o.acc = pick_acc;
    frame_o.ending = pick_end;
    frame_o.halves = pick_halves;
    frame_o.count = FRAME_CNT_W'(1);
    unique case (pick_action)
      ACT_COMMIT: frame_o.kind = FRAME_COMMIT;
      ACT_OPEN: begin
        frame_o.kind = FRAME_OPEN;
        frame_o.acc  = free_idx;
      end
      default: frame_o.kind = FRAME_COMBINE;
    endcase
  end

  assign pick_grant_o = pick_grant;
  assign want_o = want_now;
  assign pick_slot_o = pick_slot;
  assign free_idx_o = free_idx;

endmodule
