// Control of the accumulate slots. We keep the binding of line slots to
// accumulate slots and their records, grant one action per cycle among the
// requests of stopped slots, trackers and opening victims, a cycle after the
// request, and run the frames that inject opening, combine and commit passes
// at IS two cycles after their grant. An opening whose add touches a poisoned
// chunk of the line is refused when it comes in and opens nothing. The
// tracker issue and the passes in RD, and the holds, are in their own
// modules. The ends of frames and adds come back from WB.
module fl_acc_slots
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [FTZ_W-1:0] csr_acc_ftz_i,

    // Trackers
    output logic       [NUM_SLOT-1:0] acc_trk_slot_mode_o,
    output acc_key_t   [NUM_SLOT-1:0] acc_trk_slot_key_o,
    output logic       [NUM_SLOT-1:0] acc_trk_slot_snap_o,
    output logic       [NUM_SLOT-1:0] acc_trk_slot_hold_o,
    output logic       [NUM_SLOT-1:0] acc_trk_slot_refused_o,
    output logic                      acc_trk_is_busy_o,
    output logic                      acc_trk_next_busy_o,
    input  logic                      trk_acc_prep_valid_i,
    input  acc_prep_t                 trk_acc_prep_i,
    input  logic                      trk_acc_issue_valid_i,
    input  slot_idx_t                 trk_acc_issue_slot_i,
    input  opcode_e                   trk_acc_issue_opcode_i,
    input  logic                      trk_acc_issue_acc_i,
    input  logic       [         1:0] trk_acc_issue_halves_i,
    input  byte_mask_t                trk_acc_operand_mask_i,

    // Line buffer state
    input logic [NUM_SLOT-1:0] lb_acc_slot_busy_i,
    input logic                lb_acc_poisoned_i,

    // Home interface
    input  logic                hif_acc_fill_valid_i,
    input  slot_idx_t           hif_acc_fill_slot_i,
    input  line_poison_t        hif_acc_fill_poison_i,
    input  logic [NUM_SLOT-1:0] hif_acc_stop_i,
    input  logic [NUM_SLOT-1:0] hif_acc_recall_i,
    output logic [NUM_SLOT-1:0] acc_hif_slot_hold_o,

    // Pass injected at IS, and the pass in RD
    output logic      inject_valid_o,
    output acc_pass_t inject_pass_o,
    output logic      rd_valid_o,
    output acc_pass_t rd_pass_o,

    // Per slot state for the datapath
    output acc_key_t    [NUM_ACC-1:0]                  slot_key_o,
    output logic        [NUM_ACC-1:0]                  slot_ftz_o,
    output line_units_t [NUM_ACC-1:0][NUM_PARTIAL-1:1] slot_valid_o,
    output line_units_t [NUM_ACC-1:0]                  slot_touched_o,

    // WB events from the datapath. WB reads only some fields of the pass
    // record.
    input logic      wb_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_pass_t wb_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      wb_poisoned_i,
    input fp_flags_t wb_flags_i,

    // WB results
    output logic      wb_drain_commit_o,
    output logic      wb_flags_valid_o,
    output fp_flags_t wb_flags_o,

    // Registers
    output logic      acc_csr_drain_flags_valid_o,
    output fp_flags_t acc_csr_drain_flags_o,
    output logic      acc_csr_drain_o
);

  // Flags of a READ or DRAIN on their way from IS to WB
  typedef struct packed {
    logic      valid;
    logic      poisoned;
    fp_flags_t flags;
  } carrier_t;

  // Line slot records
  logic [NUM_SLOT-1:0] mode_q;
  logic [NUM_SLOT-1:0] mode_d;
  logic [NUM_SLOT-1:0] carry_q;
  logic [NUM_SLOT-1:0] carry_d;
  logic [NUM_SLOT-1:0] snap_q;
  logic [NUM_SLOT-1:0] snap_d;
  acc_idx_t [NUM_SLOT-1:0] slot_acc_q;
  acc_idx_t [NUM_SLOT-1:0] slot_acc_d;
  acc_key_t [NUM_SLOT-1:0] line_key_q;
  acc_key_t [NUM_SLOT-1:0] line_key_d;
  partial_idx_t [NUM_SLOT-1:0] partial_q;
  partial_idx_t [NUM_SLOT-1:0] partial_d;
  logic [NUM_SLOT-1:0] prep_valid_q;
  logic [NUM_SLOT-1:0] prep_valid_d;
  acc_prep_e [NUM_SLOT-1:0] prep_kind_q;
  acc_prep_e [NUM_SLOT-1:0] prep_kind_d;
  acc_key_t [NUM_SLOT-1:0] prep_key_q;
  acc_key_t [NUM_SLOT-1:0] prep_key_d;
  line_poison_t [NUM_SLOT-1:0] poison_q;
  logic fill_valid_q;
  slot_idx_t fill_slot_q;
  line_poison_t fill_poison_q;
  logic issue_valid_q;
  slot_idx_t issue_slot_q;
  line_poison_t [NUM_SLOT-1:0] slot_poison;
  logic [NUM_SLOT-1:0] prep_refused;
  logic [NUM_SLOT-1:0] refused_q;
  logic [NUM_SLOT-1:0] refused_d;

  // Accumulate slot records
  acc_state_e [NUM_ACC-1:0] state_q;
  acc_state_e [NUM_ACC-1:0] state_d;
  slot_idx_t [NUM_ACC-1:0] line_q;
  slot_idx_t [NUM_ACC-1:0] line_d;
  acc_key_t [NUM_ACC-1:0] key_q;
  acc_key_t [NUM_ACC-1:0] key_d;
  logic [NUM_ACC-1:0] ftz_q;
  logic [NUM_ACC-1:0] ftz_d;
  logic [NUM_ACC-1:0] live_q;
  logic [NUM_ACC-1:0] live_d;
  logic [NUM_ACC-1:0] victim_q;
  logic [NUM_ACC-1:0] victim_d;
  line_units_t [NUM_ACC-1:0][NUM_PARTIAL-1:1] valid_q;
  line_units_t [NUM_ACC-1:0][NUM_PARTIAL-1:1] valid_d;
  line_units_t [NUM_ACC-1:0] touched_q;
  line_units_t [NUM_ACC-1:0] touched_d;
  fp_flags_t [NUM_ACC-1:0] combine_flags_q;
  fp_flags_t [NUM_ACC-1:0] combine_flags_d;
  fp_flags_t [NUM_ACC-1:0] kept_flags_q;
  fp_flags_t [NUM_ACC-1:0] kept_flags_d;

  // Frames, injection and the carrier pipe
  logic frame_inject_valid_q;
  acc_pass_t frame_inject_q;
  carrier_t carrier_ex_q, carrier_wb_q;
  fp_flags_t add_flags_q;

  // Tracker issue and passes in RD
  logic add_rd;
  acc_idx_t acc_rd;
  logic [NUM_SLOT-1:0] add_slot_rd;
  logic [NUM_SLOT-1:0] read_slot_rd;
  logic [NUM_SLOT-1:0] drain_slot_rd;
  logic [NUM_SLOT-1:0] read_taken;
  logic [NUM_SLOT-1:0] drain_taken;
  logic rd_add;
  logic issue_read;
  logic issue_drain;

  // Decision
  logic frame_legal_next;
  logic [NUM_SLOT-1:0] pick_grant;
  acc_action_e [NUM_SLOT-1:0] want;
  slot_idx_t pick_slot;
  acc_idx_t free_idx;
  acc_idx_t victim_idx;
  logic frame_start;
  acc_frame_t frame_new;
  logic [NUM_SLOT-1:0] opening_slots;

  // Stops of the home interface, registered
  // The pick takes most of the cycle, so every decision acts on the stop one
  // cycle after the home interface raises it. The hold towards the home
  // interface needs no term for that first cycle, because a line slot whose
  // hold is low then has nothing left for us to do.
  logic [NUM_SLOT-1:0] hif_acc_stop_q;
  logic [NUM_SLOT-1:0] hif_acc_recall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hif_acc_stop_q   <= '0;
      hif_acc_recall_q <= '0;
    end else begin
      hif_acc_stop_q   <= hif_acc_stop_i;
      hif_acc_recall_q <= hif_acc_recall_i;
    end
  end

  fl_acc_issue u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .trk_acc_issue_valid_i (trk_acc_issue_valid_i),
      .trk_acc_issue_slot_i  (trk_acc_issue_slot_i),
      .trk_acc_issue_opcode_i(trk_acc_issue_opcode_i),
      .trk_acc_issue_acc_i   (trk_acc_issue_acc_i),
      .trk_acc_issue_halves_i(trk_acc_issue_halves_i),
      .frame_inject_valid_i  (frame_inject_valid_q),
      .frame_inject_i        (frame_inject_q),
      .slot_acc_i            (slot_acc_q),
      .partial_i             (partial_q),
      .inject_valid_o        (inject_valid_o),
      .inject_pass_o         (inject_pass_o),
      .rd_valid_o            (rd_valid_o),
      .rd_pass_o             (rd_pass_o),
      .add_rd_o              (add_rd),
      .acc_rd_o              (acc_rd),
      .add_slot_rd_o         (add_slot_rd),
      .read_slot_rd_o        (read_slot_rd),
      .drain_slot_rd_o       (drain_slot_rd)
  );

  // READ and DRAIN in RD take the snapshot and the kept flags of their slot
  assign rd_add = rd_valid_o && (rd_pass_o.kind == PASS_ADD);
  assign read_taken = read_slot_rd & snap_q;
  assign drain_taken = drain_slot_rd & carry_q;
  assign issue_read = (read_taken != '0);
  assign issue_drain = (drain_taken != '0);

  // Units and poison of an add in RD
  // We work these out from the operand mask and the line buffer's poison bit
  // here, with our own copy of what the datapath holds for a two-pass add,
  // so that the bits set in RD do not wait for a trip through the datapath.
  half_units_t operand_units_rd;
  line_units_t add_units_rd;
  logic poisoned_rd;
  half_units_t held_units_q;
  logic held_poisoned_q;

  assign operand_units_rd = acc_operand_units(
      trk_acc_operand_mask_i, rd_pass_o.half, rd_pass_o.second_of_two, held_units_q
  );
  assign poisoned_rd = rd_pass_o.second_of_two ? held_poisoned_q : lb_acc_poisoned_i;

  always_comb begin
    add_units_rd = '0;
    add_units_rd[HALF_UNITS*rd_pass_o.half+:HALF_UNITS] = operand_units_rd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_units_q <= '0;
      held_poisoned_q <= 1'b0;
    end else if (rd_valid_o && rd_pass_o.first_of_two) begin
      held_units_q <= acc_half_units(trk_acc_operand_mask_i, 1'b1);
      held_poisoned_q <= lb_acc_poisoned_i;
    end
  end

  fl_acc_pick u_pick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_q),
      .carry_i           (carry_q & ~drain_slot_rd),
      .snap_i            (snap_q & ~read_slot_rd),
      .slot_acc_i        (slot_acc_q),
      .line_key_i        (line_key_q),
      .prep_valid_i      (prep_valid_q),
      .prep_kind_i       (prep_kind_q),
      .prep_key_i        (prep_key_q),
      .state_i           (state_q),
      .line_i            (line_q),
      .live_i            (live_q),
      .victim_i          (victim_q),
      .add_slot_rd_i     (add_slot_rd),
      .touched_i         (touched_q),
      .touch_valid_i     (add_rd),
      .touch_acc_i       (acc_rd),
      .stop_next_i       (hif_acc_stop_i),
      .recall_next_i     (hif_acc_recall_i),
      .stop_i            (hif_acc_stop_q),
      .recall_i          (hif_acc_recall_q),
      .lb_acc_slot_busy_i(lb_acc_slot_busy_i),
      .frame_legal_next_i(frame_legal_next),
      .hold_i            (acc_trk_slot_hold_o),
      .pick_grant_o      (pick_grant),
      .want_o            (want),
      .pick_slot_o       (pick_slot),
      .free_idx_o        (free_idx),
      .victim_idx_o      (victim_idx),
      .frame_start_o     (frame_start),
      .frame_o           (frame_new)
  );

  fl_acc_frames u_frames (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_start_i     (frame_start),
      .frame_i           (frame_new),
      .frame_legal_next_o(frame_legal_next),
      .inject_valid_o    (frame_inject_valid_q),
      .inject_o          (frame_inject_q),
      .next_busy_o       (acc_trk_next_busy_o),
      .opening_slots_o   (opening_slots)
  );

  assign acc_trk_is_busy_o = inject_valid_o;

  // WB ends
  logic wb_add;
  logic wb_combine;
  logic wb_last;
  acc_idx_t wb_acc;
  fp_flags_t wb_total;

  assign wb_add = wb_valid_i && (wb_pass_i.kind == PASS_ADD);
  assign wb_combine = wb_valid_i && (wb_pass_i.kind inside {PASS_INNER, PASS_OUTER});
  assign wb_last = wb_valid_i && wb_pass_i.last;
  assign wb_acc = wb_pass_i.acc;
  assign wb_total = combine_flags_q[wb_acc] | wb_flags_i;

  // The action of this cycle, by line slot and by accumulate slot
  logic [NUM_SLOT-1:0] grant_combine;
  logic [NUM_SLOT-1:0] grant_discard;
  logic [NUM_SLOT-1:0] grant_open;
  logic [NUM_SLOT-1:0] grant_victim;
  logic [NUM_SLOT-1:0] prep_keep;
  logic [NUM_ACC-1:0] combine_acc;
  logic [NUM_ACC-1:0] discard_acc;
  logic [NUM_ACC-1:0] open_acc;
  logic [NUM_ACC-1:0] victim_acc;
  acc_key_t pick_key;

  always_comb begin
    combine_acc = '0;
    discard_acc = '0;
    pick_key = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      grant_combine[s] = pick_grant[s] && (want[s] inside {ACT_COMBINE, ACT_COMMIT});
      grant_discard[s] = pick_grant[s] && (want[s] == ACT_DISCARD);
      grant_open[s] = pick_grant[s] && (want[s] == ACT_OPEN);
      grant_victim[s] = pick_grant[s] && (want[s] == ACT_VICTIM);
      prep_keep[s] = prep_valid_q[s] && (prep_kind_q[s] == PREP_OPEN) && !hif_acc_stop_q[s];
      for (int unsigned a = 0; a < NUM_ACC; a++) begin
        combine_acc[a] |= grant_combine[s] && (slot_acc_q[s] == ACC_W'(a));
        discard_acc[a] |= grant_discard[s] && (slot_acc_q[s] == ACC_W'(a));
      end
      if (pick_grant[s]) begin
        pick_key |= prep_key_q[s];
      end
    end
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      open_acc[a]   = (grant_open != '0) && (free_idx == ACC_W'(a));
      victim_acc[a] = (grant_victim != '0) && (victim_idx == ACC_W'(a));
    end
  end

  // Next state
  logic [NUM_SLOT-1:0] mode_base;
  logic [NUM_SLOT-1:0] carry_base;
  logic [NUM_SLOT-1:0] prep_valid_base;
  acc_state_e [NUM_ACC-1:0] state_base;
  logic [NUM_ACC-1:0] victim_base;

  always_comb begin
    mode_d = mode_q;
    carry_d = carry_q;
    snap_d = snap_q;
    slot_acc_d = slot_acc_q;
    line_key_d = line_key_q;
    partial_d = partial_q;
    prep_valid_d = prep_valid_q;
    prep_kind_d = prep_kind_q;
    prep_key_d = prep_key_q;
    refused_d = refused_q;
    state_d = state_q;
    line_d = line_q;
    key_d = key_q;
    ftz_d = ftz_q;
    live_d = live_q;
    victim_d = victim_q;
    valid_d = valid_q;
    touched_d = touched_q;
    combine_flags_d = combine_flags_q;
    kept_flags_d = kept_flags_q;

    // Adds take the next partial in RD, where the poison check is known. Each
    // add pass sets the bits of its own half, so the second pass of a two-pass
    // add still sees the valid bits from before the add.
    if (rd_add && !poisoned_rd) begin
      if (!rd_pass_o.second_of_two) begin
        partial_d[rd_pass_o.slot] = partial_q[rd_pass_o.slot] + 1'b1;
      end
      live_d[rd_pass_o.acc] = 1'b1;
      touched_d[rd_pass_o.acc] = touched_q[rd_pass_o.acc] | add_units_rd;
      if (rd_pass_o.partial != '0) begin
        valid_d[rd_pass_o.acc][rd_pass_o.partial] =
            valid_q[rd_pass_o.acc][rd_pass_o.partial] | add_units_rd;
      end
    end

    // Carriers in RD
    snap_d  = snap_d & ~read_taken;
    carry_d = carry_d & ~drain_taken;
    if (issue_drain) begin
      state_d[acc_rd] = ACC_FREE;
    end

    // Combine flags and frame ends at WB
    if (wb_combine) begin
      combine_flags_d[wb_acc] = wb_total;
    end
    if (wb_last) begin
      unique case (wb_pass_i.kind)
        PASS_OPEN: state_d[wb_acc] = ACC_RUN;
        PASS_COMMIT: begin
          state_d[wb_acc] = ACC_FREE;
          carry_d[wb_pass_i.slot] = 1'b0;
        end
        default: begin
          unique case (wb_pass_i.ending)
            END_SNAP: begin
              state_d[wb_acc] = ACC_RUN;
              kept_flags_d[wb_acc] = wb_total;
              snap_d[wb_pass_i.slot] = 1'b1;
            end
            END_CARRY: begin
              state_d[wb_acc] = ACC_CARRY;
              kept_flags_d[wb_acc] = wb_total;
              mode_d[wb_pass_i.slot] = 1'b0;
              carry_d[wb_pass_i.slot] = 1'b1;
              snap_d[wb_pass_i.slot] = 1'b0;
            end
            default: begin
              state_d[wb_acc] = ACC_FREE;
              victim_d[wb_acc] = 1'b0;
              mode_d[wb_pass_i.slot] = 1'b0;
              snap_d[wb_pass_i.slot] = 1'b0;
            end
          endcase
        end
      endcase
    end

    // The mark goes a cycle after the refused add issues, and with the line.
    // Taking the issue from a flop keeps the tracker pick out of the mark,
    // and the stale cycle is harmless, because the next head of the line
    // waits out the gap behind an FP op anyway.
    if (issue_valid_q) begin
      refused_d[issue_slot_q] = 1'b0;
    end
    refused_d &= ~hif_acc_stop_i;

    // New requests from the trackers
    // An opening for an add that touches a poisoned chunk only drains the
    // line if another key has it open, and marks the line slot refused. The
    // add then issues as an ordinary FP add and is answered ST_ERR_POISON.
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (trk_acc_prep_valid_i && (trk_acc_prep_i.slot == SLOT_W'(s))) begin
        prep_valid_d[s] = 1'b1;
        prep_kind_d[s] = prep_refused[s] ? PREP_DRAIN : trk_acc_prep_i.kind;
        prep_key_d[s] = trk_acc_prep_i.key;
        refused_d[s] = prep_refused[s];
      end
    end

    // Records for the holds, before the action
    mode_base = mode_d;
    carry_base = carry_d;
    prep_valid_base = prep_valid_d;
    state_base = state_d;
    victim_base = victim_d;

    // The action of this cycle goes last and wins
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if ((grant_combine[s] || grant_discard[s]) && !prep_keep[s]) begin
        prep_valid_d[s] = 1'b0;
      end
      if (grant_discard[s]) begin
        mode_d[s] = 1'b0;
        snap_d[s] = 1'b0;
      end
      if (grant_open[s]) begin
        mode_d[s] = 1'b1;
        snap_d[s] = 1'b0;
        slot_acc_d[s] = free_idx;
        line_key_d[s] = prep_key_q[s];
        partial_d[s] = '0;
        prep_valid_d[s] = 1'b0;
      end
      if (pick_grant[s] && (want[s] == ACT_CLEAR)) begin
        prep_valid_d[s] = 1'b0;
      end
    end
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      if (combine_acc[a]) begin
        state_d[a] = ACC_COMBINE;
        combine_flags_d[a] = '0;
      end
      if (discard_acc[a]) begin
        state_d[a]  = ACC_FREE;
        victim_d[a] = 1'b0;
      end
      if (open_acc[a]) begin
        state_d[a] = ACC_OPEN;
        line_d[a] = pick_slot;
        key_d[a] = pick_key;
        ftz_d[a] = csr_acc_ftz_i[pick_key.fmt];
        live_d[a] = 1'b0;
        victim_d[a] = 1'b0;
        valid_d[a] = '0;
        touched_d[a] = '0;
      end
      if (victim_acc[a]) begin
        victim_d[a] = 1'b1;
      end
    end
  end

  // Holds
  logic [NUM_ACC-1:0] acc_hold;
  logic [NUM_ACC-1:0] acc_busy;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      acc_hold[a] = (state_base[a] == ACC_COMBINE) || victim_base[a];
      acc_busy[a] = (state_base[a] != ACC_FREE);
    end
  end

  fl_acc_holds u_holds (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mode_i             (mode_base),
      .carry_i            (carry_base),
      .prep_valid_i       (prep_valid_base),
      .opening_slots_i    (opening_slots),
      .line_i             (line_q),
      .acc_hold_i         (acc_hold),
      .acc_busy_i         (acc_busy),
      .acc_trk_slot_hold_o(acc_trk_slot_hold_o),
      .acc_hif_slot_hold_o(acc_hif_slot_hold_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= '0;
      carry_q <= '0;
      snap_q <= '0;
      slot_acc_q <= '0;
      line_key_q <= '0;
      partial_q <= '0;
      prep_valid_q <= '0;
      prep_kind_q <= '0;
      prep_key_q <= '0;
      refused_q <= '0;
      state_q <= '0;
      line_q <= '0;
      key_q <= '0;
      ftz_q <= '0;
      live_q <= '0;
      victim_q <= '0;
      valid_q <= '0;
      touched_q <= '0;
      combine_flags_q <= '0;
      kept_flags_q <= '0;
    end else begin
      mode_q <= mode_d;
      carry_q <= carry_d;
      snap_q <= snap_d;
      slot_acc_q <= slot_acc_d;
      line_key_q <= line_key_d;
      partial_q <= partial_d;
      prep_valid_q <= prep_valid_d;
      prep_kind_q <= prep_kind_d;
      prep_key_q <= prep_key_d;
      refused_q <= refused_d;
      state_q <= state_d;
      line_q <= line_d;
      key_q <= key_d;
      ftz_q <= ftz_d;
      live_q <= live_d;
      victim_q <= victim_d;
      valid_q <= valid_d;
      touched_q <= touched_d;
      combine_flags_q <= combine_flags_d;
      kept_flags_q <= kept_flags_d;
    end
  end

  // Poison of each owned line, as granted
  // The fill comes late in the cycle, so we register it first and pass it
  // on for a request that comes in the cycle after the grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_slot_q <= '0;
      fill_poison_q <= '0;
      poison_q <= '0;
      issue_valid_q <= 1'b0;
      issue_slot_q <= '0;
    end else begin
      fill_valid_q <= hif_acc_fill_valid_i;
      if (hif_acc_fill_valid_i) begin
        fill_slot_q   <= hif_acc_fill_slot_i;
        fill_poison_q <= hif_acc_fill_poison_i;
      end
      if (fill_valid_q) begin
        poison_q[fill_slot_q] <= fill_poison_q;
      end
      issue_valid_q <= trk_acc_issue_valid_i;
      issue_slot_q  <= trk_acc_issue_slot_i;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      slot_poison[s] = (fill_valid_q && (fill_slot_q == SLOT_W'(s))) ? fill_poison_q : poison_q[s];
      prep_refused[s] = (trk_acc_prep_i.kind == PREP_OPEN) &&
          ((trk_acc_prep_i.chunks & slot_poison[s]) != '0);
    end
  end

  assign acc_trk_slot_mode_o = mode_q;
  assign acc_trk_slot_refused_o = refused_q;
  assign acc_trk_slot_key_o = line_key_q;
  assign acc_trk_slot_snap_o = snap_q & ~read_slot_rd;

  assign slot_key_o = key_q;
  assign slot_ftz_o = ftz_q;
  assign slot_valid_o = valid_q;
  assign slot_touched_o = touched_q;

  // Carrier flags travel with READ and DRAIN to their WB at t + 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_ex_q <= '0;
      carrier_wb_q <= '0;
      add_flags_q  <= '0;
    end else begin
      carrier_ex_q.valid <= issue_read || issue_drain;
      carrier_ex_q.poisoned <= (issue_read || issue_drain) && lb_acc_poisoned_i;
      carrier_ex_q.flags <= kept_flags_q[acc_rd];
      carrier_wb_q <= carrier_ex_q;
      if (wb_add && wb_pass_i.first_of_two) begin
        add_flags_q <= wb_poisoned_i ? '0 : wb_flags_i;
      end
    end
  end

  // WB results
  logic commit_end;
  logic own_end;

  assign commit_end = wb_last && (wb_pass_i.kind == PASS_COMMIT);
  assign own_end = wb_last && (wb_pass_i.kind == PASS_OUTER) && (wb_pass_i.ending == END_OWN);

  assign wb_drain_commit_o = commit_end || own_end;

  always_comb begin
    wb_flags_valid_o = 1'b0;
    wb_flags_o = '0;
    if (wb_add && !wb_pass_i.first_of_two) begin
      wb_flags_valid_o = 1'b1;
      wb_flags_o = wb_poisoned_i ? '0 : (wb_flags_i | (wb_pass_i.second_of_two ? add_flags_q : '0));
    end
    if (carrier_wb_q.valid) begin
      wb_flags_valid_o = 1'b1;
      wb_flags_o = carrier_wb_q.poisoned ? '0 : carrier_wb_q.flags;
    end
  end

  always_comb begin
    acc_csr_drain_flags_valid_o = 1'b0;
    acc_csr_drain_flags_o = '0;
    if (own_end) begin
      acc_csr_drain_flags_valid_o = 1'b1;
      acc_csr_drain_flags_o = wb_total;
    end else if (commit_end) begin
      acc_csr_drain_flags_valid_o = 1'b1;
      acc_csr_drain_flags_o = kept_flags_q[wb_acc];
    end else if (carrier_wb_q.valid && carrier_wb_q.poisoned) begin
      acc_csr_drain_flags_valid_o = 1'b1;
      acc_csr_drain_flags_o = carrier_wb_q.flags;
    end
  end

  assign acc_csr_drain_o = own_end ||
      (wb_last && (wb_pass_i.kind == PASS_OUTER) && (wb_pass_i.ending == END_CARRY));

endmodule
