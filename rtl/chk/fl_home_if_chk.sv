// Bound checker of the home interface
module fl_home_if_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hif_home_a_valid_o,
    input home_a_t hif_home_a_o,
    input logic home_hif_a_ready_i,
    input logic home_hif_b_valid_i,
    input home_b_t home_hif_b_i,
    input logic hif_home_b_ready_o,
    input logic hif_home_c_valid_o,
    input home_c_t hif_home_c_o,
    input logic home_hif_c_ready_i,
    input logic home_hif_d_valid_i,
    input home_d_t home_hif_d_i,
    input logic hif_home_d_ready_o,
    input logic hif_home_e_valid_o,
    input home_e_t hif_home_e_o,
    input logic home_hif_e_ready_i,
    input logic trk_hif_acq_valid_i,
    input home_a_t trk_hif_acq_i,
    input logic hif_trk_grant_valid_o,
    input grant_note_t hif_trk_grant_o,
    input req_id_t trk_hif_grant_rid_i,
    input txn_id_t trk_hif_grant_txn_i,
    input logic hif_trk_slot_lost_valid_o,
    input slot_idx_t hif_trk_slot_lost_o,
    input line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_o,
    input logic [NUM_SLOT-1:0] hif_trk_slot_owned_o,
    input logic [NUM_SLOT-1:0] hif_trk_slot_urgent_o,
    input logic [NUM_SLOT-1:0] trk_hif_slot_waiting_i,
    input logic hif_lb_fill_valid_o,
    input fill_t hif_lb_fill_o,
    input logic [NUM_BANK-1:0] lb_hif_bank_wr_free_i,
    input logic hif_lb_rd_valid_o,
    input slot_idx_t hif_lb_rd_slot_o,
    input logic lb_hif_rd_ready_i,
    input drain_data_t lb_hif_rd_data_i,
    input logic [NUM_SLOT-1:0] lb_hif_slot_busy_i,
    input logic [NUM_SLOT-1:0] lb_hif_slot_dirty_i,
    input logic lb_hif_touch_valid_i,
    input slot_idx_t lb_hif_touch_slot_i,
    input err_report_t hif_csr_err_o,
    input logic hif_csr_acquire_o,
    input logic hif_csr_recall_o,
    input logic hif_csr_eviction_o,
    input logic hif_csr_notice_o,
    input logic [NUM_SLOT-1:0] hif_acc_stop_o,
    input logic [NUM_SLOT-1:0] slot_drain,
    input logic [HOME_C_DEPTH-1:0] c_queue_used,
    input logic [HOME_C_DEPTH-1:0] c_queue_older[HOME_C_DEPTH],
    input line_addr_t c_queue_line[HOME_C_DEPTH],
    input logic [HOME_C_DEPTH-1:0] c_queue_ack,
    input logic [HOME_C_DEPTH-1:0] c_queue_evict,
    input logic [HOME_C_DEPTH-1:0] c_queue_head,
    input logic [HOME_C_DEPTH-1:0] c_queue_push,
    input logic c_queue_lock,
    input logic [HOME_C_STAGES-1:0] c_stage_evict
);

  // Cycles each other recall ack in the window may add
  localparam int unsigned RECALL_PER_ACK = 1;
  localparam int unsigned RECALL_ENTRIES = 64;
  localparam int unsigned AGE_W = 10;
  localparam int unsigned FIRST_OP_WAIT = 8;

  epoch_t epoch_q;
  logic [1:0] read_due_q;
  line_addr_t [NUM_TRK-1:0] acq_line_q;
  logic [NUM_TRK-1:0] acq_sent_q;
  logic [NUM_SLOT-1:0] held_q;
  line_addr_t [NUM_SLOT-1:0] held_line_q;

  logic a_fire;
  logic c_fire;
  logic d_fire;
  logic c_release;
  logic c_rack;
  logic recall_fire;
  line_addr_t fill_line;
  logic fill_line_dup;
  logic a_line_held;
  logic [NUM_SLOT-1:0] c_match;
  logic c_held;
  slot_idx_t c_slot;
  logic free_for_d;

  `include "fl_chk_enable.svh"

  assign a_fire = hif_home_a_valid_o && home_hif_a_ready_i;
  assign c_fire = hif_home_c_valid_o && home_hif_c_ready_i;
  assign d_fire = home_hif_d_valid_i && hif_home_d_ready_o;
  assign c_release = hif_home_c_o.kind != HC_RACK_NOTHELD;
  assign c_rack = hif_home_c_o.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD};
  assign recall_fire = home_hif_b_valid_i && hif_home_b_ready_o && (home_hif_b_i.kind == HB_RECALL);
  assign fill_line = acq_line_q[home_hif_d_i.id];

  // Shadow slot ownership
  always_comb begin
    fill_line_dup = 1'b0;
    a_line_held = 1'b0;
    c_slot = '0;
    free_for_d = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      fill_line_dup |= held_q[s] && (held_line_q[s] == fill_line);
      a_line_held |= held_q[s] && (held_line_q[s] == hif_home_a_o.line);
      c_match[s] = held_q[s] && (held_line_q[s] == hif_home_c_o.line);
      if (c_match[s]) begin
        c_slot = SLOT_W'(s);
      end
      free_for_d |= !held_q[s] && lb_hif_bank_wr_free_i[s%NUM_BANK];
    end
    c_held = (c_match != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      acq_sent_q <= '0;
      held_q <= '0;
    end else begin
      if (hif_lb_fill_valid_o) begin
        epoch_q <= epoch_q + 1'b1;
      end
      if (a_fire) begin
        acq_sent_q[hif_home_a_o.id] <= 1'b1;
      end
      if (d_fire) begin
        acq_sent_q[home_hif_d_i.id] <= 1'b0;
      end
      if (c_fire && c_release) begin
        held_q[c_slot] <= 1'b0;
      end
      if (hif_lb_fill_valid_o) begin
        held_q[hif_lb_fill_o.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire) begin
      acq_line_q[hif_home_a_o.id] <= hif_home_a_o.line;
    end
    if (hif_lb_fill_valid_o) begin
      held_line_q[hif_lb_fill_o.slot] <= fill_line;
    end
  end

  // First op since each grant, and the last line read for release
  logic [NUM_SLOT-1:0] first_q;
  logic [AGE_W-1:0] urgent_age_q[NUM_SLOT];
  line_data_t [NUM_SLOT-1:0] read_data_q;
  line_poison_t [NUM_SLOT-1:0] read_poison_q;
  logic [NUM_SLOT-1:0] insert_owned;
  logic [NUM_SLOT-1:0] expect_rack_q;
  logic [NUM_SLOT-1:0] recall_held;

  // A recall of a held line whose release is not yet valid on C
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      recall_held[s] = recall_fire && held_q[s] && (held_line_q[s] == home_hif_b_i.line) &&
          !(hif_home_c_valid_o && c_release && c_match[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_rack_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        if (recall_held[s]) begin
          expect_rack_q[s] <= 1'b1;
        end else if (c_fire && c_release && c_match[s]) begin
          expect_rack_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        urgent_age_q[s] <= '0;
      end
    end else begin
      if (lb_hif_touch_valid_i) begin
        first_q[lb_hif_touch_slot_i] <= 1'b0;
      end
      if (hif_lb_fill_valid_o) begin
        first_q[hif_lb_fill_o.slot] <= 1'b1;
      end
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        if (!hif_trk_slot_urgent_o[s]) begin
          urgent_age_q[s] <= '0;
        end else if (urgent_age_q[s] != '1) begin
          urgent_age_q[s] <= urgent_age_q[s] + 1'b1;
        end
      end
    end
  end

  // Release read data returns two cycles after the read is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_due_q <= '0;
    end else begin
      read_due_q <= {read_due_q[0], hif_lb_rd_valid_o && lb_hif_rd_ready_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_due_q[1]) begin
      read_data_q[lb_hif_rd_data_i.slot]   <= lb_hif_rd_data_i.data;
      read_poison_q[lb_hif_rd_data_i.slot] <= lb_hif_rd_data_i.poison;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      insert_owned[s] = hif_trk_slot_owned_o[s] && (hif_trk_slot_line_o[s] == trk_hif_acq_i.line);
    end
  end

  // Recall windows
  logic [RECALL_ENTRIES-1:0] rec_valid_q;
  line_addr_t [RECALL_ENTRIES-1:0] rec_line_q;
  logic [AGE_W-1:0] rec_age_q[RECALL_ENTRIES];
  logic [AGE_W-1:0] rec_limit_q[RECALL_ENTRIES];
  logic [RECALL_ENTRIES-1:0] rec_exempt_q;
  logic [AGE_W-1:0] b_wait_q;
  logic b_wait_stalled_q;
  logic [RECALL_ENTRIES-1:0] rec_close;
  logic [RECALL_ENTRIES-1:0] rec_open_line;
  logic rec_line_pending;
  logic rec_ack_pending;
  logic rec_full;
  logic [$clog2(RECALL_ENTRIES)-1:0] rec_free;
  logic [AGE_W-1:0] rec_others;
  logic stalled;

  assign stalled = (hif_home_c_valid_o && !home_hif_c_ready_i) ||
      (hif_lb_rd_valid_o && !lb_hif_rd_ready_i);

  always_comb begin
    rec_close = '0;
    rec_line_pending = 1'b0;
    rec_ack_pending = 1'b0;
    rec_full = 1'b1;
    rec_free = '0;
    rec_others = '0;
    for (int i = RECALL_ENTRIES - 1; i >= 0; i--) begin
      rec_open_line[i] = rec_valid_q[i] && (rec_line_q[i] == home_hif_b_i.line);
      rec_line_pending |= rec_open_line[i];
      if (!rec_valid_q[i]) begin
        rec_full = 1'b0;
        rec_free = $clog2(RECALL_ENTRIES)'(i);
      end
      rec_others += AGE_W'(rec_valid_q[i]);
    end
    for (int unsigned i = 0; i < RECALL_ENTRIES; i++) begin
      if (rec_valid_q[i] && (rec_line_q[i] == hif_home_c_o.line)) begin
        rec_ack_pending = 1'b1;
        if (c_fire && c_rack && (rec_close == '0)) begin
          rec_close[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_exempt_q <= '0;
      b_wait_q <= '0;
      b_wait_stalled_q <= 1'b0;
      for (int unsigned i = 0; i < RECALL_ENTRIES; i++) begin
        rec_age_q[i]   <= '0;
        rec_limit_q[i] <= '0;
      end
    end else begin
      // A recall held on B while C is held (the not-held queue is full) is
      // outside the bound as well, so the stall is carried into its entry.
      if (recall_fire) begin
        b_wait_q <= '0;
        b_wait_stalled_q <= 1'b0;
      end else if (home_hif_b_valid_i && (home_hif_b_i.kind == HB_RECALL)) begin
        b_wait_q <= b_wait_q + 1'b1;
        b_wait_stalled_q <= b_wait_stalled_q || stalled;
      end
      for (int unsigned i = 0; i < RECALL_ENTRIES; i++) begin
        if (rec_close[i]) begin
          rec_valid_q[i] <= 1'b0;
        end else if (rec_valid_q[i]) begin
          rec_age_q[i] <= rec_age_q[i] + 1'b1;
          rec_exempt_q[i] <= rec_exempt_q[i] || stalled;
          if (recall_fire) begin
            rec_limit_q[i] <= rec_limit_q[i] + AGE_W'(RECALL_PER_ACK);
          end
        end
      end
      if (recall_fire && !rec_full) begin
        rec_valid_q[rec_free] <= 1'b1;
        rec_line_q[rec_free] <= home_hif_b_i.line;
        rec_age_q[rec_free] <= b_wait_q + 1'b1;
        rec_limit_q[rec_free] <= AGE_W'(RECALL_BOUND) + AGE_W'(RECALL_PER_ACK) * rec_others;
        rec_exempt_q[rec_free] <= stalled || b_wait_stalled_q;
      end
    end
  end

  // Nothing moves in reset
  /* verilator lint_off SYNCASYNCNET */
  // Checked from the second cycle in reset, because the first edge can still
  // see random initial values in simulation
  a_reset_quiet :
  assert property (@(posedge clk_i)
    (!rst_ni ##1 !rst_ni) |-> !hif_home_a_valid_o && !hif_home_b_ready_o && !hif_home_c_valid_o &&
    !hif_home_d_ready_o && !hif_home_e_valid_o && !hif_lb_fill_valid_o &&
    !hif_trk_grant_valid_o && !hif_trk_slot_lost_valid_o && (hif_trk_slot_owned_o == '0));
  /* verilator lint_on SYNCASYNCNET */

  // Grants
  a_grant_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_fire |-> hif_home_e_valid_o && (hif_home_e_o.id == home_hif_d_i.id));
  a_ack_only_for_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hif_home_e_valid_o |-> d_fire);
  a_grant_acquired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_fire |-> acq_sent_q[home_hif_d_i.id]);
  a_grant_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_fire && !home_hif_d_i.err |-> hif_lb_fill_valid_o && hif_trk_grant_valid_o &&
    !hif_trk_grant_o.err && (hif_trk_grant_o.id == home_hif_d_i.id) &&
    (hif_trk_grant_o.slot == hif_lb_fill_o.slot) && !held_q[hif_lb_fill_o.slot] &&
    lb_hif_bank_wr_free_i[hif_lb_fill_o.slot[0]] && (hif_lb_fill_o.data == home_hif_d_i.data) &&
    (hif_lb_fill_o.poison == home_hif_d_i.poison) &&
    (hif_lb_fill_o.epoch == epoch_q + 1'b1));
  a_fill_only_for_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lb_fill_valid_o || hif_trk_grant_valid_o |-> d_fire);
  a_grant_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_fire && home_hif_d_i.err |-> hif_trk_grant_valid_o && hif_trk_grant_o.err &&
    !hif_lb_fill_valid_o ##1 hif_csr_err_o.valid && (hif_csr_err_o.code == ERRC_HOME_GRANT) &&
    (hif_csr_err_o.line == $past(
      fill_line
  )) && (hif_csr_err_o.rid == $past(
      trk_hif_grant_rid_i
  )) && (hif_csr_err_o.txn == $past(
      trk_hif_grant_txn_i
  )));
  a_error_only_for_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hif_csr_err_o.valid |-> $past(
      d_fire && home_hif_d_i.err
  ));
  a_one_slot_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hif_lb_fill_valid_o |-> !fill_line_dup);
  a_grant_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && reset_seen && home_hif_d_valid_i && home_hif_e_ready_i && (home_hif_d_i.err || free_for_d)
    |-> hif_home_d_ready_o);

  // Acquires
  a_acquire_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hif_home_a_valid_o |-> !a_line_held);
  a_acquire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_fire |-> !acq_sent_q[hif_home_a_o.id]);
  a_a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_a_valid_o && !home_hif_a_ready_i |=> hif_home_a_valid_o && $stable(
      hif_home_a_o
  ));

  // Home side holds
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    home_hif_b_valid_i && !hif_home_b_ready_o |=> home_hif_b_valid_i && $stable(
      home_hif_b_i
  ));
  a_d_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    home_hif_d_valid_i && !hif_home_d_ready_o |=> home_hif_d_valid_i && $stable(
      home_hif_d_i
  ));

  // Releases and recall acks
  a_c_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && !home_hif_c_ready_i |=> hif_home_c_valid_o && $stable(
      hif_home_c_o
  ));
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && c_release |-> c_held && $onehot(
      c_match
  ));
  a_release_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && c_release |-> !lb_hif_slot_busy_i[c_slot] &&
    !hif_trk_slot_owned_o[c_slot]);
  a_notheld_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && !c_release |-> !c_held);
  a_rack_for_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && c_rack |-> rec_ack_pending);
  a_release_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && c_release |->
    ((hif_home_c_o.kind inside {HC_WB_DIRTY, HC_RACK_DATA}) == lb_hif_slot_dirty_i[c_slot]));
  a_release_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && (hif_home_c_o.kind inside {HC_WB_DIRTY, HC_RACK_DATA}) |->
    (hif_home_c_o.data == read_data_q[c_slot]) && (hif_home_c_o.poison == read_poison_q[c_slot]));
  a_queued_release_converts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && c_release && expect_rack_q[c_slot] |->
    (hif_home_c_o.kind inside {HC_RACK_DATA, HC_RACK_CLEAN}));
  a_read_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lb_rd_valid_o |-> held_q[hif_lb_rd_slot_o] && !lb_hif_slot_busy_i[hif_lb_rd_slot_o] &&
    !hif_trk_slot_owned_o[hif_lb_rd_slot_o]);
  a_read_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lb_rd_valid_o && !lb_hif_rd_ready_i |=> hif_lb_rd_valid_o && $stable(
      hif_lb_rd_slot_o
  ));
  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lb_rd_valid_o && lb_hif_rd_ready_i |-> ##2 (lb_hif_rd_data_i.slot == $past(
      hif_lb_rd_slot_o, 2
  )));

  // C queue order
  logic [HOME_C_DEPTH-1:0] c_head_older;
  logic [HOME_C_DEPTH-1:0] c_same_line;
  int unsigned c_evict_count;
  int unsigned c_head_count;

  always_comb begin
    c_head_older  = '0;
    c_head_count  = 0;
    c_evict_count = 0;
    for (int unsigned i = 0; i < HOME_C_STAGES; i++) begin
      c_evict_count += c_stage_evict[i];
    end
    for (int unsigned i = 0; i < HOME_C_DEPTH; i++) begin
      c_head_count += c_queue_head[i];
      c_evict_count += c_queue_used[i] && c_queue_evict[i];
      if (c_queue_head[i]) begin
        c_head_older |= c_queue_older[i] & c_queue_used;
      end
      c_same_line[i] = c_queue_used[i] && (c_queue_line[i] == hif_home_c_o.line);
    end
  end

  a_c_head_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o |-> (c_head_count == 1) && ((c_queue_head & ~c_queue_used) == '0));
  a_c_push_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (c_queue_push & c_queue_used) == '0);
  // No message, recall acks included, passes an older one of its own line
  a_c_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o |-> (c_head_older & c_same_line) == '0);
  a_c_ack_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_home_c_valid_o && !c_queue_lock && (c_queue_ack != '0) |-> c_rack);
  a_c_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_evict_count < HOME_C_DEPTH);
  c_ack_passes :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    c_fire && c_rack && ((c_head_older & ~c_same_line) != '0));

  // Recalls and notices
  a_notice_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && reset_seen && home_hif_b_valid_i && (home_hif_b_i.kind == HB_NOTICE) |-> hif_home_b_ready_o);
  a_one_recall_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    recall_fire |-> !rec_line_pending && !rec_full);
  for (genvar i = 0; i < RECALL_ENTRIES; i++) begin : g_bound
    a_recall_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_q[i] && !rec_exempt_q[i] && !stalled |-> rec_age_q[i] <= rec_limit_q[i])
    else
      $error(
          "recall of line %0h open %0d cycles, limit %0d",
          rec_line_q[i],
          rec_age_q[i],
          rec_limit_q[i]
      );
  end

  // Tracker side
  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
    a_slot_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      hif_trk_slot_owned_o[s] |-> (hif_trk_slot_line_o[s] == held_line_q[s]));
  end
  a_first_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_trk_slot_lost_valid_o && first_q[hif_trk_slot_lost_o] &&
    trk_hif_slot_waiting_i[hif_trk_slot_lost_o] |->
    urgent_age_q[hif_trk_slot_lost_o] >= AGE_W'(FIRST_OP_WAIT));
  a_acquire_insert_not_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_hif_acq_valid_i |-> (insert_owned == '0));
  a_lost_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_trk_slot_lost_valid_o |-> hif_trk_slot_owned_o[hif_trk_slot_lost_o]);
  a_lost_drops_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_trk_slot_lost_valid_o |=> !hif_trk_slot_owned_o[$past(
      hif_trk_slot_lost_o
  )]);
  a_owned_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hif_trk_slot_owned_o & ~held_q) == '0);
  a_urgent_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hif_trk_slot_urgent_o & ~hif_trk_slot_owned_o) == '0);
  // Status pulses
  a_count_acquire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 hif_csr_acquire_o == $past(a_fire));
  a_count_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 hif_csr_recall_o == $past(
      recall_fire
  ));
  a_count_notice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 hif_csr_notice_o == $past(
      home_hif_b_valid_i && hif_home_b_ready_o && (home_hif_b_i.kind == HB_NOTICE)
  ));
  a_count_eviction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 hif_csr_eviction_o == $past(
      c_fire && (hif_home_c_o.kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN})
  ));
  a_acquire_insert_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_hif_acq_valid_i |-> !acq_sent_q[trk_hif_acq_i.id]);

  // The stop flop is a copy of the drain state
  a_stop_is_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hif_acc_stop_o == slot_drain);

endmodule
