// Home interface. We hold the ownership state of the 32 buffer slots and
// run the five home channels: acquires wait in a table until no release of
// their line is pending and leave on A, grants are written into a free slot
// and acknowledged on E in the cycle D is taken, and recalls and evictions
// stop a slot, let its ops commit and leave through one ordered C queue
// (fl_home_release).
module fl_home_if
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Home channels
    output logic hif_home_a_valid_o,
    output home_a_t hif_home_a_o,
    input logic home_hif_a_ready_i,
    input logic home_hif_b_valid_i,
    input home_b_t home_hif_b_i,
    output logic hif_home_b_ready_o,
    output logic hif_home_c_valid_o,
    output home_c_t hif_home_c_o,
    input logic home_hif_c_ready_i,
    input logic home_hif_d_valid_i,
    input home_d_t home_hif_d_i,
    output logic hif_home_d_ready_o,
    output logic hif_home_e_valid_o,
    output home_e_t hif_home_e_o,
    input logic home_hif_e_ready_i,

    // Trackers
    input logic trk_hif_acq_valid_i,
    input home_a_t trk_hif_acq_i,
    output logic hif_trk_grant_valid_o,
    output grant_note_t hif_trk_grant_o,
    input req_id_t trk_hif_grant_rid_i,
    input txn_id_t trk_hif_grant_txn_i,
    output logic hif_trk_slot_lost_valid_o,
    output slot_idx_t hif_trk_slot_lost_o,
    output line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_o,
    output logic [NUM_SLOT-1:0] hif_trk_slot_owned_o,
    output logic [NUM_SLOT-1:0] hif_trk_slot_urgent_o,
    input logic [NUM_SLOT-1:0] trk_hif_slot_waiting_i,

    // Line buffer
    output logic hif_lb_fill_valid_o,
    output fill_t hif_lb_fill_o,
    input logic [NUM_BANK-1:0] lb_hif_bank_wr_free_i,
    output logic hif_lb_rd_valid_o,
    output slot_idx_t hif_lb_rd_slot_o,
    input logic lb_hif_rd_ready_i,
    input drain_data_t lb_hif_rd_data_i,
    input logic [NUM_SLOT-1:0] lb_hif_slot_busy_i,
    input logic [NUM_SLOT-1:0] lb_hif_slot_dirty_i,
    input logic lb_hif_touch_valid_i,
    input slot_idx_t lb_hif_touch_slot_i,

    // Accumulate manager
    output logic [NUM_SLOT-1:0] hif_acc_stop_o,
    output logic [NUM_SLOT-1:0] hif_acc_recall_o,
    input  logic [NUM_SLOT-1:0] acc_hif_slot_hold_i,

    // Monitor unit
    output logic hif_mon_fill_valid_o,
    output slot_idx_t hif_mon_fill_slot_o,
    output line_addr_t hif_mon_fill_line_o,
    output line_addr_t [NUM_SLOT-1:0] hif_mon_slot_line_o,
    output logic [NUM_SLOT-1:0] hif_mon_slot_owned_o,
    output logic hif_mon_notice_valid_o,
    output line_addr_t hif_mon_notice_line_o,

    // Registers
    output err_report_t hif_csr_err_o,
    output logic hif_csr_acquire_o,
    output logic hif_csr_recall_o,
    output logic hif_csr_eviction_o,
    output logic hif_csr_notice_o
);

  // Cycles a recall waits for the first op after a grant before it goes
  // ahead anyway. Without the limit an egress stall would leave the recall
  // unbounded. Evictions wait as long as it takes.
  localparam int unsigned FIRST_OP_WAIT = 8;
  localparam int unsigned WAIT_W = $clog2(FIRST_OP_WAIT + 1);

  localparam int unsigned COUNT_W = $clog2(NUM_SLOT + 1);

  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_OWNED = 3'd1,
    SLOT_STOP  = 3'd2,
    SLOT_DRAIN = 3'd3,
    SLOT_SEND  = 3'd4
  } slot_state_e;

  slot_state_e slot_state_q[NUM_SLOT];
  slot_state_e slot_state_d[NUM_SLOT];
  logic [NUM_SLOT-1:0] acc_stop_q;
  line_addr_t [NUM_SLOT-1:0] slot_line_q;
  logic [NUM_SLOT-1:0] slot_recall_q;
  logic [NUM_SLOT-1:0] slot_recall_d;
  logic [NUM_SLOT-1:0] slot_first_q;
  logic [NUM_SLOT-1:0] slot_fresh_q;
  logic [NUM_SLOT-1:0] slot_owned_q;
  logic [WAIT_W-1:0] slot_wait_q[NUM_SLOT];
  logic active_q;
  epoch_t epoch_q;

  logic [NUM_SLOT-1:0] is_free;
  logic [NUM_SLOT-1:0] is_owned;
  logic [NUM_SLOT-1:0] is_stop;
  logic [NUM_SLOT-1:0] is_drain;
  logic [NUM_SLOT-1:0] bank_odd;

  // Slot state decode
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      is_free[s]  = (slot_state_q[s] == SLOT_FREE);
      is_owned[s] = (slot_state_q[s] == SLOT_OWNED);
      is_stop[s]  = (slot_state_q[s] == SLOT_STOP);
      is_drain[s] = (slot_state_q[s] == SLOT_DRAIN);
      bank_odd[s] = s[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Acquires

  logic [NUM_SLOT-1:0] acq_hit;
  logic acq_blocked;
  slot_idx_t acq_slot;
  logic c_release;
  slot_idx_t c_release_slot;
  logic d_fire;
  line_addr_t grant_line;
  logic [TRK_W:0] acq_outstanding;

  // Line match against every slot not yet free
  always_comb begin
    acq_slot = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      acq_hit[s] = !is_free[s] && (slot_line_q[s] == trk_hif_acq_i.line);
      if (acq_hit[s]) begin
        acq_slot = SLOT_W'(s);
      end
    end
    acq_blocked = (acq_hit != '0);
  end

  fl_home_acq u_acq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .insert_valid_i  (trk_hif_acq_valid_i),
      .insert_i        (trk_hif_acq_i),
      .insert_blocked_i(acq_blocked),
      .insert_slot_i   (acq_slot),
      .release_valid_i (c_release),
      .release_slot_i  (c_release_slot),
      .grant_valid_i   (d_fire),
      .grant_id_i      (home_hif_d_i.id),
      .grant_line_o    (grant_line),
      .outstanding_o   (acq_outstanding),
      .a_valid_o       (hif_home_a_valid_o),
      .a_o             (hif_home_a_o),
      .a_ready_i       (home_hif_a_ready_i)
  );

  // Grants

  logic [NUM_SLOT-1:0] fill_candidate;
  logic fill_avail;
  slot_idx_t fill_slot;
  logic grant_ok;
  logic grant_err;
  epoch_t epoch_next;

  // Lowest free slot in a bank whose write port is free
  always_comb begin
    fill_avail = 1'b0;
    fill_slot  = '0;
    for (int s = NUM_SLOT - 1; s >= 0; s--) begin
      fill_candidate[s] = is_free[s] && lb_hif_bank_wr_free_i[bank_odd[s]];
      if (fill_candidate[s]) begin
        fill_avail = 1'b1;
        fill_slot  = SLOT_W'(s);
      end
    end
  end

  assign hif_home_d_ready_o = active_q && home_hif_e_ready_i && (home_hif_d_i.err || fill_avail);
  assign d_fire = home_hif_d_valid_i && hif_home_d_ready_o;
  assign grant_ok = d_fire && !home_hif_d_i.err;
  assign grant_err = d_fire && home_hif_d_i.err;
  // Epoch 0 marks responses that never reached a line, so the count skips it
  assign epoch_next = (epoch_q == '1) ? epoch_t'(1) : epoch_q + 1'b1;

  assign hif_home_e_valid_o = d_fire;
  assign hif_home_e_o.id = home_hif_d_i.id;

  assign hif_lb_fill_valid_o = grant_ok;
  assign hif_lb_fill_o.slot = fill_slot;
  assign hif_lb_fill_o.data = home_hif_d_i.data;
  assign hif_lb_fill_o.poison = home_hif_d_i.poison;
  assign hif_lb_fill_o.epoch = epoch_next;

  assign hif_trk_grant_valid_o = d_fire;
  assign hif_trk_grant_o.id = home_hif_d_i.id;
  assign hif_trk_grant_o.slot = grant_err ? '0 : fill_slot;
  assign hif_trk_grant_o.err = home_hif_d_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (grant_ok) begin
      epoch_q <= epoch_next;
    end
  end

  // Recalls and releases

  logic recall_fire;
  logic notice_fire;
  logic [NUM_SLOT-1:0] recall_take;
  logic send_valid;
  slot_idx_t send_slot;
  logic evict_sent;
  logic [NUM_SLOT-1:0] stop_onehot;
  logic stop_fire;
  slot_idx_t stop_slot;

  fl_home_release u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .b_valid_i      (home_hif_b_valid_i),
      .b_i            (home_hif_b_i),
      .b_ready_o      (hif_home_b_ready_o),
      .recall_fire_o  (recall_fire),
      .notice_fire_o  (notice_fire),
      .c_valid_o      (hif_home_c_valid_o),
      .c_o            (hif_home_c_o),
      .c_ready_i      (home_hif_c_ready_i),
      .evict_sent_o   (evict_sent),
      .slot_free_i    (is_free),
      .slot_stop_i    (is_stop),
      .slot_drain_i   (is_drain),
      .slot_recall_i  (slot_recall_q),
      .slot_line_i    (slot_line_q),
      .stop_onehot_i  (stop_onehot),
      .stop_valid_i   (stop_fire),
      .stop_slot_i    (stop_slot),
      .recall_take_o  (recall_take),
      .send_valid_o   (send_valid),
      .send_slot_o    (send_slot),
      .release_valid_o(c_release),
      .release_slot_o (c_release_slot),
      .slot_busy_i    (lb_hif_slot_busy_i),
      .slot_dirty_i   (lb_hif_slot_dirty_i),
      .slot_hold_i    (acc_hif_slot_hold_i),
      .rd_valid_o     (hif_lb_rd_valid_o),
      .rd_slot_o      (hif_lb_rd_slot_o),
      .rd_ready_i     (lb_hif_rd_ready_i),
      .rd_data_i      (lb_hif_rd_data_i)
  );

  // Evictions

  logic [NUM_SLOT-1:0] protect;
  logic [NUM_SLOT-1:0] evict_candidate;
  logic [NUM_SLOT-1:0] evict_pool;
  logic [NUM_SLOT-1:0] leaving;
  logic [COUNT_W-1:0] leaving_count;
  logic [TRK_W:0] slots_needed;
  logic [NUM_BANK-1:0] bank_short;
  logic [NUM_SLOT-1:0] pool_even;
  logic [NUM_SLOT-1:0] pool_odd;
  logic evict_start;
  slot_idx_t evict_slot;

  // A slot whose first op since the grant can issue is protected from
  // eviction until that op has issued, so every grant makes progress. The
  // cycle after the grant counts as waiting because the trackers see the
  // grant one cycle late.
  assign protect = slot_first_q & (trk_hif_slot_waiting_i | slot_fresh_q);
  assign evict_candidate = is_owned & ~lb_hif_slot_busy_i & ~protect;
  assign leaving = ~is_owned;

  always_comb begin
    leaving_count = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      leaving_count += COUNT_W'(leaving[s]);
    end
  end

  // Keep as many slots free or on their way out as there are acquires
  // outstanding, and one in each bank so a busy write port cannot hold D.
  assign slots_needed = (acq_outstanding > (TRK_W + 1)'(NUM_SLOT)) ?
      (TRK_W + 1)'(NUM_SLOT) : acq_outstanding;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANK; b++) begin
      bank_short[b] = (acq_outstanding != '0) &&
          ((leaving & ((b == 0) ? ~bank_odd : bank_odd)) == '0);
    end
  end

  assign pool_even = evict_candidate & ~bank_odd;
  assign pool_odd  = evict_candidate & bank_odd;

  always_comb begin
    if (bank_short[0] && (pool_even != '0)) begin
      evict_pool = pool_even;
    end else if (bank_short[1] && (pool_odd != '0)) begin
      evict_pool = pool_odd;
    end else if ((TRK_W + 1)'(leaving_count) < slots_needed) begin
      evict_pool = evict_candidate;
    end else begin
      evict_pool = '0;
    end
  end

  fl_home_lru u_lru (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .touch_valid_i (lb_hif_touch_valid_i),
      .touch_slot_i  (lb_hif_touch_slot_i),
      .fill_valid_i  (grant_ok),
      .fill_slot_i   (fill_slot),
      .candidate_i   (evict_pool),
      .victim_valid_o(evict_start),
      .victim_slot_o (evict_slot)
  );

  // Stop issue

  logic [NUM_SLOT-1:0] wait_expired;
  logic [NUM_SLOT-1:0] stop_ready;
  logic [NUM_SLOT-1:0] stop_request;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      wait_expired[s] = (slot_wait_q[s] == WAIT_W'(FIRST_OP_WAIT));
    end
  end

  assign stop_ready = is_stop & (~protect | (wait_expired & slot_recall_q));
  assign stop_request = ((stop_ready & slot_recall_q) != '0) ? (stop_ready & slot_recall_q) :
      stop_ready;

  fl_arb_rr #(
      .N(NUM_SLOT)
  ) u_stop_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (stop_request),
      .advance_i    (1'b1),
      .grant_o      (stop_onehot),
      .grant_idx_o  (stop_slot),
      .grant_valid_o(stop_fire)
  );

  assign hif_trk_slot_lost_valid_o = stop_fire;
  assign hif_trk_slot_lost_o = stop_slot;

  // Slot state

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      slot_state_d[s]  = slot_state_q[s];
      slot_recall_d[s] = slot_recall_q[s] || recall_take[s];
      unique case (slot_state_q[s])
        SLOT_FREE: begin
          if (grant_ok && (fill_slot == SLOT_W'(s))) begin
            slot_state_d[s]  = SLOT_OWNED;
            slot_recall_d[s] = 1'b0;
          end
        end
        SLOT_OWNED: begin
          if (recall_take[s] || (evict_start && (evict_slot == SLOT_W'(s)))) begin
            slot_state_d[s] = SLOT_STOP;
          end
        end
        SLOT_STOP: begin
          if (stop_onehot[s]) begin
            slot_state_d[s] = SLOT_DRAIN;
          end
        end
        SLOT_DRAIN: begin
          if (send_valid && (send_slot == SLOT_W'(s))) begin
            slot_state_d[s] = SLOT_SEND;
          end
        end
        SLOT_SEND: begin
          if (c_release && (c_release_slot == SLOT_W'(s))) begin
            slot_state_d[s] = SLOT_FREE;
          end
        end
        default: begin
          slot_state_d[s] = SLOT_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        slot_state_q[s] <= SLOT_FREE;
        slot_wait_q[s]  <= '0;
      end
      slot_recall_q <= '0;
      slot_first_q  <= '0;
      slot_fresh_q  <= '0;
      slot_owned_q  <= '0;
      acc_stop_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        slot_state_q[s]  <= slot_state_d[s];
        slot_recall_q[s] <= slot_recall_d[s];
        slot_owned_q[s]  <= (slot_state_d[s] == SLOT_OWNED) || (slot_state_d[s] == SLOT_STOP);
        acc_stop_q[s]    <= (slot_state_d[s] == SLOT_DRAIN);
        slot_fresh_q[s]  <= grant_ok && (fill_slot == SLOT_W'(s));

        // First op since the grant
        if (grant_ok && (fill_slot == SLOT_W'(s))) begin
          slot_first_q[s] <= 1'b1;
        end else if (lb_hif_touch_valid_i && (lb_hif_touch_slot_i == SLOT_W'(s))) begin
          slot_first_q[s] <= 1'b0;
        end

        // Cycles spent waiting for it
        if (!is_stop[s]) begin
          slot_wait_q[s] <= '0;
        end else if (!wait_expired[s]) begin
          slot_wait_q[s] <= slot_wait_q[s] + 1'b1;
        end
      end
    end
  end

  // Slot tags
  always_ff @(posedge clk_i) begin
    if (grant_ok) begin
      slot_line_q[fill_slot] <= grant_line;
    end
  end

  assign hif_trk_slot_line_o   = slot_line_q;
  assign hif_trk_slot_owned_o  = slot_owned_q;
  assign hif_trk_slot_urgent_o = is_stop & slot_first_q;

  // A stopped slot is drained by the accumulate manager before its release.
  // The stop comes from a flop of its own that always equals is_drain, so
  // that the port sees no decode and no load of the slot state; the manager
  // spends nearly the whole cycle after it.
  assign hif_acc_stop_o = acc_stop_q;
  assign hif_acc_recall_o = slot_recall_q;

  // Grants, slot tags and notices for the monitor unit
  assign hif_mon_fill_valid_o   = grant_ok;
  assign hif_mon_fill_slot_o    = fill_slot;
  assign hif_mon_fill_line_o    = grant_line;
  assign hif_mon_slot_line_o    = slot_line_q;
  assign hif_mon_slot_owned_o   = slot_owned_q;
  assign hif_mon_notice_valid_o = notice_fire;
  assign hif_mon_notice_line_o  = home_hif_b_i.line;

  // Error log and counters

  err_report_t err_q;
  logic acquire_q;
  logic recall_q;
  logic eviction_q;
  logic notice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      acquire_q <= 1'b0;
      recall_q <= 1'b0;
      eviction_q <= 1'b0;
      notice_q <= 1'b0;
    end else begin
      err_q.valid <= grant_err;
      err_q.code <= grant_err ? ERRC_HOME_GRANT : ERRC_NONE;
      err_q.rid <= grant_err ? trk_hif_grant_rid_i : '0;
      err_q.txn <= grant_err ? trk_hif_grant_txn_i : '0;
      err_q.line <= grant_err ? grant_line : '0;
      acquire_q <= hif_home_a_valid_o && home_hif_a_ready_i;
      recall_q <= recall_fire;
      eviction_q <= evict_sent;
      notice_q <= notice_fire;
    end
  end

  assign hif_csr_err_o = err_q;
  assign hif_csr_acquire_o = acquire_q;
  assign hif_csr_recall_o = recall_q;
  assign hif_csr_eviction_o = eviction_q;
  assign hif_csr_notice_o = notice_q;

endmodule
