// Tracker and ordering table. Every accepted request waits in a tracker, linked behind
// the youngest unissued tracker of its line and behind the youngest live ordered tracker
// of its requester. A line chain head without a slot acquires the line, and each cycle the
// oldest ready tracker issues, trackers on urgent slots first. The issued head hands its
// slot to its line successor, so a hot line issues every cycle. Barrier and monitor
// requests need no line and are handed to their units at issue.
module fl_tracker
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation from ingress
    input logic ing_trk_alloc_valid_i,
    input alloc_t ing_trk_alloc_i,
    output logic [TRK_W:0] trk_ing_free_count_o,

    // Line ownership from the home interface
    input line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_i,
    input logic [NUM_SLOT-1:0] hif_trk_slot_owned_i,
    input logic [NUM_SLOT-1:0] hif_trk_slot_urgent_i,
    output logic [NUM_SLOT-1:0] trk_hif_slot_waiting_o,
    output logic trk_hif_acq_valid_o,
    output home_a_t trk_hif_acq_o,
    input logic hif_trk_grant_valid_i,
    input grant_note_t hif_trk_grant_i,
    output req_id_t trk_hif_grant_rid_o,
    output txn_id_t trk_hif_grant_txn_o,
    input logic hif_trk_slot_lost_valid_i,
    input slot_idx_t hif_trk_slot_lost_i,

    // Issue gating
    input logic [NUM_BANK-1:0] lb_trk_bank_block_i,
    input logic lb_trk_wb_free_int_i,
    input logic lb_trk_wb_free_fp_i,
    input logic egr_trk_rsp_avail_i,
    input logic bar_trk_ready_i,
    input logic bar_trk_room_i,
    input logic mon_trk_ready_i,

    // Accumulate manager
    input logic [NUM_SLOT-1:0] acc_trk_slot_mode_i,
    input acc_key_t [NUM_SLOT-1:0] acc_trk_slot_key_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_snap_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_hold_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_refused_i,
    input logic acc_trk_is_busy_i,
    input logic acc_trk_next_busy_i,
    output logic trk_acc_prep_valid_o,
    output acc_prep_t trk_acc_prep_o,

    // Issue to the execute pipeline
    output logic trk_lb_pick_valid_o,
    output logic trk_lb_issue_valid_o,
    output issue_t trk_lb_issue_o,
    output operand_t trk_lb_operand_o,
    output logic [1:0] trk_acc_issue_halves_o,

    // Issue to the barrier and monitor units
    output logic trk_bar_valid_o,
    output opcode_e trk_bar_opcode_o,
    output logic [ARG_W-1:0] trk_bar_arg_o,
    output req_id_t trk_bar_rid_o,
    output logic trk_mon_valid_o,
    output opcode_e trk_mon_opcode_o,
    output line_addr_t trk_mon_line_o,
    output req_id_t trk_mon_rid_o,

    // Release at WB, or a barrier request sent back
    input logic lb_trk_free_valid_i,
    input trk_idx_t lb_trk_free_i,
    input logic lb_trk_rearm_valid_i
);

  // Tracker state
  req_desc_t [NUM_TRK-1:0] desc_q;
  logic [NUM_TRK-1:0] valid_q;
  logic [NUM_TRK-1:0] issued_q;
  logic [NUM_TRK-1:0] lineless_q;
  logic [NUM_TRK-1:0] long_q;
  logic [ARG_W-1:0] arg_q[NUM_TRK];
  logic [1:0] halves_q[NUM_TRK];
  line_poison_t chunks_q[NUM_TRK];
  logic [NUM_TRK-1:0] chain_wait_q;
  trk_idx_t chain_pred_q[NUM_TRK];
  logic [NUM_TRK-1:0] chain_tail_q;
  logic [NUM_TRK-1:0] stream_wait_q;
  trk_idx_t stream_pred_q[NUM_TRK];
  logic [NUM_TRK-1:0] stream_pred_issued_q;
  logic [NUM_TRK-1:0] stream_commit_q;
  logic [NUM_TRK-1:0] stream_tail_q;
  logic [NUM_TRK-1:0] slot_valid_q;
  slot_idx_t slot_q[NUM_TRK];
  logic [NUM_TRK-1:0] acquiring_q;
  logic [NUM_TRK-1:0] err_home_q;
  logic [NUM_TRK-1:0] rearmed_q;
  logic [TRK_W:0] free_count_q;
  logic lost_valid_q;
  slot_idx_t lost_slot_q;

  logic [NUM_TRK-1:0] valid_d;
  logic [NUM_TRK-1:0] issued_d;
  logic [NUM_TRK-1:0] lineless_d;
  logic [NUM_TRK-1:0] long_d;
  logic [NUM_TRK-1:0] chain_wait_d;
  trk_idx_t chain_pred_d[NUM_TRK];
  logic [NUM_TRK-1:0] chain_tail_d;
  logic [NUM_TRK-1:0] stream_wait_d;
  trk_idx_t stream_pred_d[NUM_TRK];
  logic [NUM_TRK-1:0] stream_pred_issued_d;
  logic [NUM_TRK-1:0] stream_commit_d;
  logic [NUM_TRK-1:0] stream_tail_d;
  logic [NUM_TRK-1:0] slot_valid_d;
  slot_idx_t slot_d[NUM_TRK];
  logic [NUM_TRK-1:0] acquiring_d;
  logic [NUM_TRK-1:0] err_home_d;
  logic [NUM_TRK-1:0] rearmed_d;

  // Allocation
  req_desc_t alloc_desc;
  logic alloc_lineless;
  logic alloc_long;
  logic [NUM_TRK-1:0] free_first;
  trk_idx_t alloc_idx;
  logic [NUM_TRK-1:0] alloc_onehot;
  logic [1:0] alloc_halves;
  logic [NUM_TRK-1:0] chain_hit;
  logic chain_hit_any;
  trk_idx_t chain_hit_idx;
  logic [NUM_TRK-1:0] stream_hit;
  logic stream_hit_any;
  trk_idx_t stream_hit_idx;
  logic slot_hit_any;
  slot_idx_t slot_hit_idx;
  logic [NUM_TRK-1:0] err_hit;

  // Readiness and issue
  logic [NUM_TRK-1:0] head;
  logic [NUM_TRK-1:0] stream_hold;
  logic pick_valid;
  logic [NUM_TRK-1:0] pick_onehot;
  logic issue_fire;
  trk_idx_t issue_idx;
  logic issue_slot_valid;
  slot_idx_t issue_slot;
  logic [NUM_TRK-1:0] acquire_onehot;

  // Link events, found through the stored pointers
  logic [NUM_TRK-1:0] free_onehot;
  logic [NUM_TRK-1:0] rearm_onehot;
  logic [NUM_TRK-1:0] chain_pred_issue;
  logic [NUM_TRK-1:0] stream_pred_issue;
  logic [NUM_TRK-1:0] stream_pred_free;
  logic tail_issue;
  logic tail_slot_valid;
  slot_idx_t tail_slot;
  logic stream_hit_issued;
  logic stream_hit_free;
  logic stream_hit_lineless;

  // Allocation
  assign alloc_desc = ing_trk_alloc_i.desc;
  assign alloc_lineless = is_sync_op(alloc_desc.opcode);
  assign alloc_long = is_long_op(alloc_desc.opcode);
  assign alloc_onehot = ing_trk_alloc_valid_i ? free_first : '0;

  // Line halves an accumulate add covers
  assign alloc_halves = alloc_desc.vec ?
      {|ing_trk_alloc_i.operand.mask[LINE_BYTES-1:LINE_BYTES/2],
       |ing_trk_alloc_i.operand.mask[LINE_BYTES/2-1:0]} :
      {alloc_desc.offset[OFFSET_W-1], !alloc_desc.offset[OFFSET_W-1]};

  fl_trk_search u_search (
      .alloc_line_i    (alloc_desc.line),
      .alloc_rid_i     (alloc_desc.rid),
      .slot_line_i     (hif_trk_slot_line_i),
      .slot_owned_i    (hif_trk_slot_owned_i),
      .grant_id_i      (hif_trk_grant_i.id),
      .desc_i          (desc_q),
      .valid_i         (valid_q),
      .issued_i        (issued_q),
      .lineless_i      (lineless_q),
      .chain_tail_i    (chain_tail_q),
      .stream_tail_i   (stream_tail_q),
      .free_onehot_o   (free_first),
      .free_idx_o      (alloc_idx),
      .chain_hit_o     (chain_hit),
      .chain_hit_idx_o (chain_hit_idx),
      .stream_hit_o    (stream_hit),
      .stream_hit_idx_o(stream_hit_idx),
      .slot_hit_any_o  (slot_hit_any),
      .slot_hit_idx_o  (slot_hit_idx),
      .err_hit_o       (err_hit)
  );

  assign chain_hit_any  = (chain_hit != '0);
  assign stream_hit_any = (stream_hit != '0);

  // Chain heads
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      head[i] = valid_q[i] && !issued_q[i] && !chain_wait_q[i];
      stream_hold[i] = stream_wait_q[i] && (!stream_pred_issued_q[i] || stream_commit_q[i]);
    end
  end

  // Issue rules and pick
  fl_trk_pick u_pick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (ing_trk_alloc_valid_i),
      .alloc_onehot_i    (alloc_onehot),
      .desc_i            (desc_q),
      .head_i            (head),
      .stream_hold_i     (stream_hold),
      .lineless_i        (lineless_q),
      .long_i            (long_q),
      .stream_wait_i     (stream_wait_q),
      .stream_pred_i     (stream_pred_q),
      .slot_valid_i      (slot_valid_q),
      .slot_i            (slot_q),
      .err_home_i        (err_home_q),
      .halves_i          (halves_q),
      .chunks_i          (chunks_q),
      .arg_i             (arg_q),
      .slot_owned_i      (hif_trk_slot_owned_i),
      .slot_urgent_i     (hif_trk_slot_urgent_i),
      .bank_block_i      (lb_trk_bank_block_i),
      .wb_free_int_i     (lb_trk_wb_free_int_i),
      .wb_free_fp_i      (lb_trk_wb_free_fp_i),
      .rsp_avail_i       (egr_trk_rsp_avail_i),
      .bar_ready_i       (bar_trk_ready_i),
      .bar_room_i        (bar_trk_room_i),
      .rearmed_i         (rearmed_q),
      .mon_ready_i       (mon_trk_ready_i),
      .acc_slot_mode_i   (acc_trk_slot_mode_i),
      .acc_slot_key_i    (acc_trk_slot_key_i),
      .acc_slot_snap_i   (acc_trk_slot_snap_i),
      .acc_slot_hold_i   (acc_trk_slot_hold_i),
      .acc_slot_refused_i(acc_trk_slot_refused_i),
      .acc_is_busy_i     (acc_trk_is_busy_i),
      .acc_next_busy_i   (acc_trk_next_busy_i),
      .prep_valid_o      (trk_acc_prep_valid_o),
      .prep_o            (trk_acc_prep_o),
      .pick_valid_o      (pick_valid),
      .pick_onehot_o     (pick_onehot),
      .issue_fire_o      (issue_fire),
      .issue_idx_o       (issue_idx),
      .issue_slot_valid_o(issue_slot_valid),
      .issue_slot_o      (issue_slot),
      .issue_o           (trk_lb_issue_o),
      .issue_halves_o    (trk_acc_issue_halves_o),
      .bar_valid_o       (trk_bar_valid_o),
      .bar_opcode_o      (trk_bar_opcode_o),
      .bar_arg_o         (trk_bar_arg_o),
      .bar_rid_o         (trk_bar_rid_o),
      .mon_valid_o       (trk_mon_valid_o),
      .mon_opcode_o      (trk_mon_opcode_o),
      .mon_line_o        (trk_mon_line_o),
      .mon_rid_o         (trk_mon_rid_o)
  );

  assign trk_lb_pick_valid_o  = pick_valid;
  assign trk_lb_issue_valid_o = issue_fire;

  // Operand RAM
  // The read starts from the pick, because a pick that the bank block stops
  // leaves nothing in RD to use the data.
  fl_ram_1r1w #(
      .WIDTH($bits(operand_t)),
      .DEPTH(NUM_TRK)
  ) u_operand_ram (
      .clk_i    (clk_i),
      .rd_en_i  (pick_valid),
      .rd_addr_i(issue_idx),
      .rd_data_o(trk_lb_operand_o),
      .wr_en_i  (ing_trk_alloc_valid_i),
      .wr_addr_i(alloc_idx),
      .wr_data_i(ing_trk_alloc_i.operand),
      .wr_mask_i('1)
  );

  // Acquires and waiting slots
  fl_trk_acquire u_acquire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_i        (desc_q),
      .head_i        (head),
      .stream_hold_i (stream_hold),
      .lineless_i    (lineless_q),
      .slot_valid_i  (slot_valid_q),
      .slot_i        (slot_q),
      .acquiring_i   (acquiring_q),
      .err_home_i    (err_home_q),
      .acq_valid_o   (trk_hif_acq_valid_o),
      .acq_o         (trk_hif_acq_o),
      .acq_onehot_o  (acquire_onehot),
      .slot_waiting_o(trk_hif_slot_waiting_o)
  );

  // Link events
  assign free_onehot  = lb_trk_free_valid_i ? (NUM_TRK'(1) << lb_trk_free_i) : '0;
  assign rearm_onehot = lb_trk_rearm_valid_i ? (NUM_TRK'(1) << lb_trk_free_i) : '0;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      chain_pred_issue[i] = chain_wait_q[i] && pick_onehot[chain_pred_q[i]] && issue_fire;
      stream_pred_issue[i] = stream_wait_q[i] && pick_onehot[stream_pred_q[i]] && issue_fire;
      stream_pred_free[i] = stream_wait_q[i] && lb_trk_free_valid_i &&
          (stream_pred_q[i] == lb_trk_free_i);
    end
  end

  assign tail_issue = ((chain_hit & pick_onehot) != '0) && issue_fire;
  assign stream_hit_issued = ((stream_hit & issued_q) != '0) ||
      (((stream_hit & pick_onehot) != '0) && issue_fire);
  assign stream_hit_free = (stream_hit & free_onehot) != '0;
  assign stream_hit_lineless = (stream_hit & lineless_q) != '0;

  assign tail_slot_valid = (chain_hit & slot_valid_q) != '0;

  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = chain_hit[i] && slot_q[i][b];
      end
      tail_slot[b] = |column;
    end
  end

  // Next tracker state
  always_comb begin
    valid_d = valid_q;
    issued_d = issued_q;
    lineless_d = lineless_q;
    long_d = long_q;
    chain_wait_d = chain_wait_q;
    chain_pred_d = chain_pred_q;
    chain_tail_d = chain_tail_q;
    stream_wait_d = stream_wait_q;
    stream_pred_d = stream_pred_q;
    stream_pred_issued_d = stream_pred_issued_q;
    stream_commit_d = stream_commit_q;
    stream_tail_d = stream_tail_q;
    slot_valid_d = slot_valid_q;
    slot_d = slot_q;
    acquiring_d = acquiring_q;
    err_home_d = err_home_q;
    rearmed_d = rearmed_q;

    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      // Issue
      if (pick_onehot[i] && issue_fire) begin
        issued_d[i] = 1'b1;
        slot_valid_d[i] = 1'b0;
        rearmed_d[i] = 1'b0;
      end

      // Line successor becomes head and takes the slot
      if (chain_pred_issue[i]) begin
        chain_wait_d[i] = 1'b0;
        slot_valid_d[i] = issue_slot_valid;
        slot_d[i] = issue_slot;
      end

      // Ordered predecessor progress
      if (stream_pred_issue[i]) begin
        stream_pred_issued_d[i] = 1'b1;
      end
      if (stream_pred_free[i]) begin
        stream_wait_d[i] = 1'b0;
      end

      // Slot loss, one cycle late
      if (lost_valid_q && slot_valid_q[i] && (slot_q[i] == lost_slot_q)) begin
        slot_valid_d[i] = 1'b0;
      end

      // Grant notes
      if (hif_trk_grant_valid_i && (hif_trk_grant_i.id == trk_idx_t'(i))) begin
        acquiring_d[i] = 1'b0;
        if (!hif_trk_grant_i.err) begin
          slot_valid_d[i] = 1'b1;
          slot_d[i] = hif_trk_grant_i.slot;
        end
      end
      if (hif_trk_grant_valid_i && hif_trk_grant_i.err && err_hit[i]) begin
        err_home_d[i] = 1'b1;
      end

      // Acquire sent
      if (trk_hif_acq_valid_o && acquire_onehot[i]) begin
        acquiring_d[i] = 1'b1;
      end

      // Tails move to the newcomer
      if (ing_trk_alloc_valid_i && !alloc_lineless && chain_hit[i]) begin
        chain_tail_d[i] = 1'b0;
      end
      if (ing_trk_alloc_valid_i && alloc_desc.ordered && stream_hit[i]) begin
        stream_tail_d[i] = 1'b0;
      end

      // Release at WB
      if (free_onehot[i]) begin
        valid_d[i] = 1'b0;
      end

      // A barrier request sent back for want of wake room waits as not issued.
      // Its ordered successors still wait for it to commit.
      if (rearm_onehot[i]) begin
        issued_d[i]  = 1'b0;
        rearmed_d[i] = 1'b1;
      end

      // Allocation
      if (alloc_onehot[i]) begin
        valid_d[i] = 1'b1;
        issued_d[i] = 1'b0;
        lineless_d[i] = alloc_lineless;
        long_d[i] = alloc_long;
        acquiring_d[i] = 1'b0;
        err_home_d[i] = 1'b0;
        rearmed_d[i] = 1'b0;

        chain_tail_d[i] = !alloc_lineless;
        chain_wait_d[i] = 1'b0;
        chain_pred_d[i] = chain_hit_idx;
        slot_valid_d[i] = 1'b0;
        slot_d[i] = '0;
        if (!alloc_lineless && chain_hit_any) begin
          // A tail that issues in this very cycle hands its slot straight to the newcomer
          if (tail_issue) begin
            slot_valid_d[i] = tail_slot_valid;
            slot_d[i] = tail_slot;
          end else begin
            chain_wait_d[i] = 1'b1;
          end
        end else if (!alloc_lineless && slot_hit_any) begin
          slot_valid_d[i] = 1'b1;
          slot_d[i] = slot_hit_idx;
        end

        stream_tail_d[i] = alloc_desc.ordered;
        stream_pred_d[i] = stream_hit_idx;
        stream_wait_d[i] = alloc_desc.ordered && stream_hit_any && !stream_hit_free;
        stream_pred_issued_d[i] = stream_hit_issued;
        stream_commit_d[i] = alloc_lineless || stream_hit_lineless;
      end
    end
  end

  // Tracker flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      issued_q <= '0;
      lineless_q <= '0;
      long_q <= '0;
      chain_wait_q <= '0;
      chain_pred_q <= '{default: '0};
      chain_tail_q <= '0;
      stream_wait_q <= '0;
      stream_pred_q <= '{default: '0};
      stream_pred_issued_q <= '0;
      stream_commit_q <= '0;
      stream_tail_q <= '0;
      slot_valid_q <= '0;
      slot_q <= '{default: '0};
      acquiring_q <= '0;
      err_home_q <= '0;
      rearmed_q <= '0;
    end else begin
      valid_q <= valid_d;
      issued_q <= issued_d;
      lineless_q <= lineless_d;
      long_q <= long_d;
      chain_wait_q <= chain_wait_d;
      chain_pred_q <= chain_pred_d;
      chain_tail_q <= chain_tail_d;
      stream_wait_q <= stream_wait_d;
      stream_pred_q <= stream_pred_d;
      stream_pred_issued_q <= stream_pred_issued_d;
      stream_commit_q <= stream_commit_d;
      stream_tail_q <= stream_tail_d;
      slot_valid_q <= slot_valid_d;
      slot_q <= slot_d;
      acquiring_q <= acquiring_d;
      err_home_q <= err_home_d;
      rearmed_q <= rearmed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ing_trk_alloc_valid_i) begin
      desc_q[alloc_idx] <= alloc_desc;
      arg_q[alloc_idx] <= ing_trk_alloc_i.arg;
      halves_q[alloc_idx] <= alloc_halves;
      chunks_q[alloc_idx] <= acc_chunks(ing_trk_alloc_i.operand.mask);
    end
  end

  // Slot loss
  // We clear the holder of a lost slot one cycle late, which keeps the home
  // interface's stop arbiter out of every tracker's next state. The slot reads as
  // not owned in that cycle, so nothing issues to it, but it may still show as waiting.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_q <= 1'b0;
      lost_slot_q  <= '0;
    end else begin
      lost_valid_q <= hif_trk_slot_lost_valid_i;
      if (hif_trk_slot_lost_valid_i) begin
        lost_slot_q <= hif_trk_slot_lost_i;
      end
    end
  end

  // Free tracker count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= (TRK_W + 1)'(NUM_TRK);
    end else if (ing_trk_alloc_valid_i != lb_trk_free_valid_i) begin
      free_count_q <= ing_trk_alloc_valid_i ? free_count_q - 1'b1 : free_count_q + 1'b1;
    end
  end

  assign trk_ing_free_count_o = free_count_q;

  // Requester of a grant's acquire, for the error log
  assign trk_hif_grant_rid_o  = desc_q[hif_trk_grant_i.id].rid;
  assign trk_hif_grant_txn_o  = desc_q[hif_trk_grant_i.id].txn;

endmodule
