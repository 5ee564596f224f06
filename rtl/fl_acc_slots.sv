// Control of the accumulate slots. We keep the binding of line slots to
// accumulate slots, register the tracker issue at IS and pick the partial of
// every add in RD, decide one action per cycle among the requests of stopped
// slots, trackers and opening victims, and run the frames that inject opening,
// combine and commit passes at IS two cycles after their decision. The ends of
// frames and adds come back from WB.
module fl_acc_slots
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [3:0] csr_acc_ftz_i,

    // Trackers
    output logic      [NUM_SLOT-1:0] acc_trk_slot_mode_o,
    output acc_key_t  [NUM_SLOT-1:0] acc_trk_slot_key_o,
    output logic      [NUM_SLOT-1:0] acc_trk_slot_snap_o,
    output logic      [NUM_SLOT-1:0] acc_trk_slot_hold_o,
    output logic                     acc_trk_is_busy_o,
    output logic                     acc_trk_next_busy_o,
    input  logic                     trk_acc_prep_valid_i,
    input  acc_prep_t                trk_acc_prep_i,
    input  logic                     trk_acc_issue_valid_i,
    input  slot_idx_t                trk_acc_issue_slot_i,
    input  opcode_e                  trk_acc_issue_opcode_i,
    input  logic                     trk_acc_issue_acc_i,
    input  logic      [         1:0] trk_acc_issue_halves_i,

    // Line buffer state
    input logic [NUM_SLOT-1:0] lb_acc_slot_busy_i,
    input logic                lb_acc_poisoned_i,

    // Home interface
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

    // RD and WB events from the datapath. WB reads only some fields of the
    // pass record.
    input line_units_t rd_units_i,
    input logic        rd_poisoned_i,
    input logic        wb_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_pass_t   wb_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        wb_poisoned_i,
    input fp_flags_t   wb_flags_i,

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
  logic [NUM_SLOT-1:0] hold_q;
  logic [NUM_SLOT-1:0] hold_d;
  logic [NUM_SLOT-1:0] hif_hold_q;
  logic [NUM_SLOT-1:0] hif_hold_d;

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

  // Tracker issue, registered at IS
  logic issue_add;
  logic issue_two;
  logic add_rd_q;
  logic two_rd_q;
  logic read_rd_q;
  logic drain_rd_q;
  slot_idx_t slot_rd_q;
  logic half_rd_q;
  logic [NUM_SLOT-1:0] read_slot_rd_q;
  logic [NUM_SLOT-1:0] drain_slot_rd_q;
  logic second_is_q;

  // Passes in RD
  logic frame_rd_valid_q;
  acc_pass_t frame_rd_q;
  logic second_rd_q;
  acc_pass_t first_pass_q;
  acc_idx_t acc_rd;
  acc_pass_t trk_pass_rd;
  logic rd_add;
  logic issue_read;
  logic issue_drain;
  logic [NUM_ACC-1:0] add_in_rd;

  // Decision
  logic frame_legal;
  acc_action_e pick_action;
  slot_idx_t pick_slot;
  acc_idx_t pick_acc;
  acc_idx_t free_idx;
  acc_idx_t victim_idx;
  logic frame_start;
  acc_frame_t frame_new;
  logic opening_valid;
  slot_idx_t opening_slot;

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
      read_rd_q <= 1'b0;
      drain_rd_q <= 1'b0;
      slot_rd_q <= '0;
      half_rd_q <= 1'b0;
      read_slot_rd_q <= '0;
      drain_slot_rd_q <= '0;
      second_is_q <= 1'b0;
    end else begin
      add_rd_q   <= issue_add;
      two_rd_q   <= issue_two;
      read_rd_q  <= trk_acc_issue_valid_i && (trk_acc_issue_opcode_i == OP_READ);
      drain_rd_q <= trk_acc_issue_valid_i && (trk_acc_issue_opcode_i == OP_DRAIN);
      if (trk_acc_issue_valid_i) begin
        slot_rd_q <= trk_acc_issue_slot_i;
        half_rd_q <= !trk_acc_issue_halves_i[0];
      end
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        read_slot_rd_q[s] <= trk_acc_issue_valid_i && (trk_acc_issue_opcode_i == OP_READ) &&
            (trk_acc_issue_slot_i == SLOT_W'(s));
        drain_slot_rd_q[s] <= trk_acc_issue_valid_i && (trk_acc_issue_opcode_i == OP_DRAIN) &&
            (trk_acc_issue_slot_i == SLOT_W'(s));
      end
      second_is_q <= issue_two;
    end
  end

  // Injection at IS: a frame pass, or half 1 of the two-pass add issued last cycle
  assign inject_valid_o = frame_inject_valid_q || second_is_q;

  always_comb begin
    inject_pass_o = frame_inject_q;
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
      frame_rd_valid_q <= frame_inject_valid_q;
      if (frame_inject_valid_q) begin
        frame_rd_q <= frame_inject_q;
      end
      second_rd_q <= second_is_q;
    end
  end

  // RD: the registered issue takes its accumulate slot and partial
  assign acc_rd = slot_acc_q[slot_rd_q];

  always_comb begin
    trk_pass_rd = '0;
    trk_pass_rd.kind = PASS_ADD;
    trk_pass_rd.acc = acc_rd;
    trk_pass_rd.slot = slot_rd_q;
    trk_pass_rd.half = half_rd_q;
    trk_pass_rd.partial = partial_q[slot_rd_q];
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

  assign rd_add = rd_valid_o && (rd_pass_o.kind == PASS_ADD);
  assign issue_read = read_rd_q && snap_q[slot_rd_q];
  assign issue_drain = drain_rd_q && carry_q[slot_rd_q];

  always_comb begin
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      add_in_rd[a] = rd_add && (rd_pass_o.acc == ACC_W'(a));
    end
  end

  fl_acc_pick u_pick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_q),
      .carry_i           (carry_q & ~drain_slot_rd_q),
      .snap_i            (snap_q & ~read_slot_rd_q),
      .slot_acc_i        (slot_acc_q),
      .line_key_i        (line_key_q),
      .prep_valid_i      (prep_valid_q),
      .prep_kind_i       (prep_kind_q),
      .prep_key_i        (prep_key_q),
      .state_i           (state_q),
      .line_i            (line_q),
      .live_i            (live_q),
      .victim_i          (victim_q),
      .add_in_rd_i       (add_in_rd),
      .touched_i         (touched_q),
      .touch_valid_i     (add_rd_q),
      .touch_acc_i       (acc_rd),
      .hif_acc_stop_i    (hif_acc_stop_i),
      .hif_acc_recall_i  (hif_acc_recall_i),
      .lb_acc_slot_busy_i(lb_acc_slot_busy_i),
      .frame_legal_i     (frame_legal),
      .pick_action_o     (pick_action),
      .pick_slot_o       (pick_slot),
      .pick_acc_o        (pick_acc),
      .free_idx_o        (free_idx),
      .victim_idx_o      (victim_idx),
      .frame_start_o     (frame_start),
      .frame_o           (frame_new)
  );

  fl_acc_frames u_frames (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start),
      .frame_i        (frame_new),
      .frame_legal_o  (frame_legal),
      .inject_valid_o (frame_inject_valid_q),
      .inject_o       (frame_inject_q),
      .next_busy_o    (acc_trk_next_busy_o),
      .opening_valid_o(opening_valid),
      .opening_slot_o (opening_slot)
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

  // Next state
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
    if (rd_add && !rd_poisoned_i) begin
      if (!rd_pass_o.second_of_two) begin
        partial_d[rd_pass_o.slot] = partial_q[rd_pass_o.slot] + 1'b1;
      end
      live_d[rd_pass_o.acc] = 1'b1;
      touched_d[rd_pass_o.acc] = touched_q[rd_pass_o.acc] | rd_units_i;
      if (rd_pass_o.partial != '0) begin
        valid_d[rd_pass_o.acc][rd_pass_o.partial] =
            valid_q[rd_pass_o.acc][rd_pass_o.partial] | rd_units_i;
      end
    end

    // Carriers in RD
    if (issue_read) begin
      snap_d[slot_rd_q] = 1'b0;
    end
    if (issue_drain) begin
      carry_d[slot_rd_q] = 1'b0;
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

    // New requests from the trackers
    if (trk_acc_prep_valid_i) begin
      prep_valid_d[trk_acc_prep_i.slot] = 1'b1;
      prep_kind_d[trk_acc_prep_i.slot]  = trk_acc_prep_i.kind;
      prep_key_d[trk_acc_prep_i.slot]   = trk_acc_prep_i.key;
    end

    // The action of this cycle
    unique case (pick_action)
      ACT_COMBINE, ACT_COMMIT: begin
        state_d[pick_acc] = ACC_COMBINE;
        combine_flags_d[pick_acc] = '0;
        if (!(prep_valid_q[pick_slot] && (prep_kind_q[pick_slot] == PREP_OPEN) &&
              !hif_acc_stop_i[pick_slot])) begin
          prep_valid_d[pick_slot] = 1'b0;
        end
      end
      ACT_DISCARD: begin
        state_d[pick_acc]  = ACC_FREE;
        mode_d[pick_slot]  = 1'b0;
        snap_d[pick_slot]  = 1'b0;
        victim_d[pick_acc] = 1'b0;
        if (!(prep_valid_q[pick_slot] && (prep_kind_q[pick_slot] == PREP_OPEN) &&
              !hif_acc_stop_i[pick_slot])) begin
          prep_valid_d[pick_slot] = 1'b0;
        end
      end
      ACT_OPEN: begin
        state_d[free_idx] = ACC_OPEN;
        line_d[free_idx] = pick_slot;
        key_d[free_idx] = prep_key_q[pick_slot];
        ftz_d[free_idx] = csr_acc_ftz_i[prep_key_q[pick_slot].fmt];
        live_d[free_idx] = 1'b0;
        victim_d[free_idx] = 1'b0;
        valid_d[free_idx] = '0;
        touched_d[free_idx] = '0;
        mode_d[pick_slot] = 1'b1;
        snap_d[pick_slot] = 1'b0;
        slot_acc_d[pick_slot] = free_idx;
        line_key_d[pick_slot] = prep_key_q[pick_slot];
        partial_d[pick_slot] = '0;
        prep_valid_d[pick_slot] = 1'b0;
      end
      ACT_VICTIM: begin
        victim_d[victim_idx] = 1'b1;
      end
      ACT_CLEAR: begin
        prep_valid_d[pick_slot] = 1'b0;
      end
      default: begin
      end
    endcase
  end

  // Holds, from the next state so that they start in the cycle after the cause
  always_comb begin
    // A request of the trackers may have come in while the slot waited for
    // its first op after a grant. The release waits until we have cleared
    // it, or we would open accumulate mode on a slot that is no longer owned.
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      hold_d[s] = prep_valid_d[s];
      hif_hold_d[s] = mode_d[s] || carry_d[s] || prep_valid_d[s];
    end
    if (opening_valid) begin
      hold_d[opening_slot] = 1'b1;
    end
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      if ((state_d[a] == ACC_COMBINE) || victim_d[a]) begin
        hold_d[line_d[a]] = 1'b1;
      end
      if (state_d[a] != ACC_FREE) begin
        hif_hold_d[line_d[a]] = 1'b1;
      end
    end
  end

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
      hold_q <= '0;
      hif_hold_q <= '0;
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
      hold_q <= hold_d;
      hif_hold_q <= hif_hold_d;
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

  assign acc_trk_slot_mode_o = mode_q;
  assign acc_trk_slot_key_o = line_key_q;
  assign acc_trk_slot_snap_o = snap_q & ~read_slot_rd_q;
  assign acc_trk_slot_hold_o = hold_q;
  assign acc_hif_slot_hold_o = hif_hold_q;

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
