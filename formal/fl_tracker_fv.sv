// Proof harness of the tracker issue order and slot use
module fl_tracker_fv
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,

    // Allocation
    input logic alloc_valid_i,
    input alloc_t alloc_i,

    // Home interface choices
    input logic grant_valid_i,
    input trk_idx_t grant_id_i,
    input slot_idx_t grant_slot_i,
    input logic grant_err_i,
    input logic lost_valid_i,
    input slot_idx_t lost_slot_i,
    input logic release_valid_i,
    input slot_idx_t release_slot_i,
    input logic [NUM_SLOT-1:0] urgent_i,

    // Pipeline and unit gates
    input logic [NUM_BANK-1:0] bank_block_i,
    input logic rsp_avail_i,
    input logic bar_ready_i,
    input logic bar_room_i,
    input logic mon_ready_i,
    input logic [NUM_SLOT-1:0] acc_slot_mode_i,
    input acc_key_t [NUM_SLOT-1:0] acc_slot_key_i,
    input logic [NUM_SLOT-1:0] acc_slot_snap_i,
    input logic [NUM_SLOT-1:0] acc_slot_hold_i,
    input logic acc_is_busy_i,
    input logic acc_next_busy_i,

    // Barrier requests sent back at WB
    input logic rearm_i
);

  // Slot model states, as the home interface moves them
  typedef enum logic [1:0] {
    MODEL_FREE    = 2'd0,
    MODEL_OWNED   = 2'd1,
    MODEL_LEAVING = 2'd2
  } model_slot_e;

  logic rst_ni;
  logic init_q = 1'b1;

  logic [TRK_W:0] free_count;
  logic [NUM_SLOT-1:0] slot_waiting;
  logic acq_valid;
  home_a_t acq;
  req_id_t grant_rid;
  txn_id_t grant_txn;
  logic prep_valid;
  acc_prep_t prep;
  logic issue_valid;
  issue_t issue;
  operand_t issue_operand;
  logic [1:0] issue_halves;
  logic bar_valid;
  opcode_e bar_opcode;
  logic [ARG_W-1:0] bar_arg;
  req_id_t bar_rid;
  logic mon_valid;
  opcode_e mon_opcode;
  line_addr_t mon_line;
  req_id_t mon_rid;

  grant_note_t grant_note;
  logic wb_free_int;
  logic wb_free_fp;
  logic free_valid;
  logic rearm_valid;
  trk_idx_t free_idx;
  trk_idx_t alloc_idx;
  trk_idx_t issue_idx;

  // Home interface model
  model_slot_e slot_state_q[NUM_SLOT];
  line_addr_t [NUM_SLOT-1:0] slot_line_q;
  logic [NUM_SLOT-1:0] slot_owned;
  logic [NUM_TRK-1:0] pending_q;
  line_addr_t pending_line_q[NUM_TRK];
  logic grant_line_held;

  // Tracker model
  logic [NUM_TRK-1:0] valid_q;
  logic [NUM_TRK-1:0] issued_q;
  logic [NUM_TRK-1:0] lineless_q;
  logic [NUM_TRK-1:0] ordered_q;
  line_addr_t line_q[NUM_TRK];
  req_id_t rid_q[NUM_TRK];
  logic [NUM_TRK-1:0] older_q[NUM_TRK];
  logic line_order_bad;
  logic stream_order_bad;
  logic issue_slot_bad;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      slot_owned[s] = (slot_state_q[s] == MODEL_OWNED);
    end
  end

  assign grant_note.id = grant_id_i;
  assign grant_note.slot = grant_err_i ? '0 : grant_slot_i;
  assign grant_note.err = grant_err_i;

  fl_tracker u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ing_trk_alloc_valid_i  (alloc_valid_i),
      .ing_trk_alloc_i        (alloc_i),
      .trk_ing_free_count_o   (free_count),
      .hif_trk_slot_line_i    (slot_line_q),
      .hif_trk_slot_owned_i   (slot_owned),
      .hif_trk_slot_urgent_i  (urgent_i & slot_owned),
      .trk_hif_slot_waiting_o (slot_waiting),
      .trk_hif_acq_valid_o    (acq_valid),
      .trk_hif_acq_o          (acq),
      .hif_trk_grant_valid_i  (grant_valid_i),
      .hif_trk_grant_i        (grant_note),
      .trk_hif_grant_rid_o    (grant_rid),
      .trk_hif_grant_txn_o    (grant_txn),
      .hif_trk_slot_lost_valid_i(lost_valid_i),
      .hif_trk_slot_lost_i    (lost_slot_i),
      .lb_trk_bank_block_i    (bank_block_i),
      .lb_trk_wb_free_int_i   (wb_free_int),
      .lb_trk_wb_free_fp_i    (wb_free_fp),
      .egr_trk_rsp_avail_i    (rsp_avail_i),
      .bar_trk_ready_i        (bar_ready_i),
      .bar_trk_room_i         (bar_room_i),
      .mon_trk_ready_i        (mon_ready_i),
      .acc_trk_slot_mode_i    (acc_slot_mode_i),
      .acc_trk_slot_key_i     (acc_slot_key_i),
      .acc_trk_slot_snap_i    (acc_slot_snap_i),
      .acc_trk_slot_hold_i    (acc_slot_hold_i),
      .acc_trk_slot_refused_i ('0),
      .acc_trk_is_busy_i      (acc_is_busy_i),
      .acc_trk_next_busy_i    (acc_next_busy_i),
      .trk_acc_prep_valid_o   (prep_valid),
      .trk_acc_prep_o         (prep),
      .trk_lb_pick_valid_o    (),
      .trk_lb_issue_valid_o   (issue_valid),
      .trk_lb_issue_o         (issue),
      .trk_lb_operand_o       (issue_operand),
      .trk_acc_issue_halves_o (issue_halves),
      .trk_bar_valid_o        (bar_valid),
      .trk_bar_opcode_o       (bar_opcode),
      .trk_bar_arg_o          (bar_arg),
      .trk_bar_rid_o          (bar_rid),
      .trk_mon_valid_o        (mon_valid),
      .trk_mon_opcode_o       (mon_opcode),
      .trk_mon_line_o         (mon_line),
      .trk_mon_rid_o          (mon_rid),
      .lb_trk_free_valid_i  (free_valid),
      .lb_trk_free_i          (free_idx),
      .lb_trk_rearm_valid_i   (rearm_valid)
  );

  assign alloc_idx = u_dut.alloc_idx;
  assign issue_idx = issue.trk;

  // Environment
  // Only the home interface's slot rules are kept: a grant fills a free slot for a
  // pending acquire whose line no slot holds, a slot is lost only while
  // owned and becomes free some time later. One short op, one long op and
  // one op without a line cover the issue classes. Accumulate mode is left
  // out, so no op takes two passes and no pass is injected.
  always_comb begin
    grant_line_held = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if ((slot_state_q[s] != MODEL_FREE) && (slot_line_q[s] == pending_line_q[grant_id_i])) begin
        grant_line_held = 1'b1;
      end
    end
  end

  always_comb begin
    assume (alloc_i.desc.opcode inside {OP_ADD, OP_FADD, OP_BAR_INIT});
    assume ((acc_slot_mode_i == '0) && (acc_slot_hold_i == '0) && !acc_is_busy_i &&
            !acc_next_busy_i);
    assume (!alloc_valid_i || (free_count != '0));
    assume (!grant_valid_i || pending_q[grant_id_i]);
    assume (!grant_valid_i || grant_err_i ||
            ((slot_state_q[grant_slot_i] == MODEL_FREE) && !grant_line_held));
    assume (!lost_valid_i || (slot_state_q[lost_slot_i] == MODEL_OWNED));
    assume (!release_valid_i || (slot_state_q[release_slot_i] == MODEL_LEAVING));
    assume (!(grant_valid_i && release_valid_i && (grant_slot_i == release_slot_i)));
    assume (!alloc_i.desc.acc);
  end

  // Home interface model
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        slot_state_q[s] <= MODEL_FREE;
        slot_line_q[s]  <= '0;
      end
      pending_q <= '0;
    end else begin
      if (release_valid_i) begin
        slot_state_q[release_slot_i] <= MODEL_FREE;
      end
      if (lost_valid_i) begin
        slot_state_q[lost_slot_i] <= MODEL_LEAVING;
      end
      if (grant_valid_i && !grant_err_i) begin
        slot_state_q[grant_slot_i] <= MODEL_OWNED;
        slot_line_q[grant_slot_i]  <= pending_line_q[grant_id_i];
      end
      if (grant_valid_i) begin
        pending_q[grant_id_i] <= 1'b0;
      end
      if (acq_valid) begin
        pending_q[acq.id] <= 1'b1;
        pending_line_q[acq.id] <= acq.line;
      end
    end
  end

  // WB cycles reserved at IS, and the tracker each one frees. An injected
  // accumulate pass reserves a long cycle and frees nothing. A barrier
  // request may be sent back at WB instead of being freed.
  logic [FP_WB_DEPTH:1] wb_reserved_q;
  logic [FP_WB_DEPTH:1] wb_free_q;
  logic [FP_WB_DEPTH:1] wb_barrier_q;
  trk_idx_t wb_trk_q[FP_WB_DEPTH+1];
  logic issue_long;
  logic wb_rearm;
  logic free_valid_q;
  logic rearm_valid_q;
  trk_idx_t free_idx_q;

  assign issue_long = is_long_op(issue.desc.opcode);
  assign wb_free_int = !wb_reserved_q[INT_WB_DEPTH];
  assign wb_free_fp = !wb_reserved_q[FP_WB_DEPTH];
  assign wb_rearm = wb_free_q[1] && wb_barrier_q[1] && rearm_i;
  assign free_valid = free_valid_q;
  assign rearm_valid = rearm_valid_q;
  assign free_idx = free_idx_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_reserved_q <= '0;
      wb_free_q <= '0;
      wb_barrier_q <= '0;
      free_valid_q <= 1'b0;
      rearm_valid_q <= 1'b0;
    end else begin
      free_valid_q <= wb_free_q[1] && !wb_rearm;
      rearm_valid_q <= wb_rearm;
      free_idx_q <= wb_trk_q[1];
      for (int k = 1; k < FP_WB_DEPTH; k++) begin
        wb_reserved_q[k] <= wb_reserved_q[k+1];
        wb_free_q[k] <= wb_free_q[k+1];
        wb_barrier_q[k] <= wb_barrier_q[k+1];
        wb_trk_q[k] <= wb_trk_q[k+1];
      end
      wb_reserved_q[FP_WB_DEPTH] <= 1'b0;
      wb_free_q[FP_WB_DEPTH] <= 1'b0;
      wb_barrier_q[FP_WB_DEPTH] <= 1'b0;
      if (issue_valid && !issue_long) begin
        wb_reserved_q[INT_WB_DEPTH-1] <= 1'b1;
        wb_free_q[INT_WB_DEPTH-1] <= 1'b1;
        wb_barrier_q[INT_WB_DEPTH-1] <= 1'b0;
        wb_trk_q[INT_WB_DEPTH-1] <= issue_idx;
      end
      if ((issue_valid && issue_long) || acc_is_busy_i) begin
        wb_reserved_q[FP_WB_DEPTH-1] <= 1'b1;
        wb_free_q[FP_WB_DEPTH-1] <= issue_valid && issue_long;
        wb_barrier_q[FP_WB_DEPTH-1] <= issue_valid && is_barrier_op(issue.desc.opcode);
        wb_trk_q[FP_WB_DEPTH-1] <= issue_idx;
      end
    end
  end

  // Tracker model with an age matrix
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      issued_q <= '0;
    end else begin
      if (issue_valid) begin
        issued_q[issue_idx] <= 1'b1;
      end
      if (free_valid) begin
        valid_q[free_idx] <= 1'b0;
      end
      if (rearm_valid) begin
        issued_q[free_idx] <= 1'b0;
      end
      if (alloc_valid_i) begin
        valid_q[alloc_idx]    <= 1'b1;
        issued_q[alloc_idx]   <= 1'b0;
        lineless_q[alloc_idx] <= is_sync_op(alloc_i.desc.opcode);
        ordered_q[alloc_idx]  <= alloc_i.desc.ordered;
        line_q[alloc_idx]     <= alloc_i.desc.line;
        rid_q[alloc_idx]      <= alloc_i.desc.rid;
        for (int unsigned j = 0; j < NUM_TRK; j++) begin
          older_q[alloc_idx][j] <= valid_q[j] && !(free_valid && (free_idx == trk_idx_t'(j)));
          older_q[j][alloc_idx] <= 1'b0;
        end
      end
    end
  end

  // Checks at issue
  always_comb begin
    line_order_bad   = 1'b0;
    stream_order_bad = 1'b0;
    for (int unsigned j = 0; j < NUM_TRK; j++) begin
      if (valid_q[j] && older_q[issue_idx][j]) begin
        if (!issued_q[j] && !lineless_q[j] && !lineless_q[issue_idx] &&
            (line_q[j] == line_q[issue_idx])) begin
          line_order_bad = 1'b1;
        end
        if (ordered_q[j] && ordered_q[issue_idx] && (rid_q[j] == rid_q[issue_idx]) &&
            (!issued_q[j] || lineless_q[j] || lineless_q[issue_idx])) begin
          stream_order_bad = 1'b1;
        end
      end
    end
    issue_slot_bad = !issue.err_home && !lineless_q[issue_idx] &&
        (!slot_owned[issue.slot] || (slot_line_q[issue.slot] != line_q[issue_idx]));
  end

  // Events the depth must reach
  // A tracker records that an older tracker of its line, or of its ordered
  // stream, was freed while it waited, so freeing it completes the pair.
  logic [NUM_TRK-1:0] line_pred_freed_q;
  logic [NUM_TRK-1:0] stream_pred_freed_q;
  logic [NUM_TRK-1:0] freed_once_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_pred_freed_q <= '0;
      stream_pred_freed_q <= '0;
      freed_once_q <= '0;
    end else begin
      if (free_valid) begin
        freed_once_q[free_idx] <= 1'b1;
        for (int unsigned b = 0; b < NUM_TRK; b++) begin
          if (valid_q[b] && older_q[b][free_idx] && (trk_idx_t'(b) != free_idx)) begin
            if (!lineless_q[b] && !lineless_q[free_idx] && (line_q[b] == line_q[free_idx])) begin
              line_pred_freed_q[b] <= 1'b1;
            end
            if (ordered_q[b] && ordered_q[free_idx] && (rid_q[b] == rid_q[free_idx])) begin
              stream_pred_freed_q[b] <= 1'b1;
            end
          end
        end
      end
      if (alloc_valid_i) begin
        line_pred_freed_q[alloc_idx]   <= 1'b0;
        stream_pred_freed_q[alloc_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      tracker_cover_line_pair : cover (free_valid && line_pred_freed_q[free_idx]);
      tracker_cover_stream_pair : cover (free_valid && stream_pred_freed_q[free_idx]);
      tracker_cover_realloc : cover (alloc_valid_i && freed_once_q[alloc_idx]);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      tracker_issue_once : assert (!issue_valid || (valid_q[issue_idx] && !issued_q[issue_idx]));
      tracker_line_order : assert (!issue_valid || !line_order_bad);
      tracker_stream_order : assert (!issue_valid || !stream_order_bad);
      tracker_issue_owned : assert (!issue_valid || !issue_slot_bad);
      tracker_issue_line : assert (!issue_valid || (issue.desc.line == line_q[issue_idx]));
      tracker_free_count :
      assert (free_count == (TRK_W + 1)'(NUM_TRK) - (TRK_W + 1)'($countones(valid_q)));
    end
  end

endmodule
