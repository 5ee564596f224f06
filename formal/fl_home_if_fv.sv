// Proof harness of line ownership and recall answers in the home interface
module fl_home_if_fv
  import fl_pkg::*;
(
    input logic clk_i,

    // Home
    input logic a_ready_i,
    input logic b_valid_i,
    input home_b_t b_i,
    input logic c_ready_i,
    input logic d_valid_i,
    input home_d_t d_i,
    input logic e_ready_i,

    // Trackers
    input logic acq_valid_i,
    input home_a_t acq_i,
    input logic [NUM_SLOT-1:0] slot_waiting_i,

    // Line buffer and accumulate manager
    input logic [NUM_BANK-1:0] bank_wr_free_i,
    input logic rd_ready_i,
    input drain_data_t rd_data_i,
    input logic [NUM_SLOT-1:0] slot_busy_i,
    input logic [NUM_SLOT-1:0] slot_dirty_i,
    input logic touch_valid_i,
    input slot_idx_t touch_slot_i,
    input logic [NUM_SLOT-1:0] acc_hold_i,

    // Line whose recalls are timed
    input line_addr_t watch_line_i
);

  localparam int unsigned NUM_LINE = 2 ** LINE_ADDR_W;
  localparam int unsigned AGE_W = 5;

  // With FL_RECALL_BOUND the line buffer has no op in flight, no accumulate
  // drain holds a slot and C is always ready, so only the interface's own
  // waits remain. RECALL_LIMIT is the bound proved for them.
  localparam int unsigned RECALL_LIMIT = 24;
  localparam int unsigned FIRST_OP_WAIT = 8;

  logic rst_ni;
  logic init_q = 1'b1;

  logic a_valid;
  home_a_t a;
  logic b_ready;
  logic c_valid;
  home_c_t c;
  logic d_ready;
  logic e_valid;
  home_e_t e;
  logic grant_valid;
  grant_note_t grant;
  logic lost_valid;
  slot_idx_t lost_slot;
  line_addr_t [NUM_SLOT-1:0] slot_line;
  logic [NUM_SLOT-1:0] slot_owned;
  logic [NUM_SLOT-1:0] slot_urgent;
  logic fill_valid;
  fill_t fill;
  logic rd_valid;
  slot_idx_t rd_slot;
  logic [NUM_SLOT-1:0] acc_stop;
  logic [NUM_SLOT-1:0] acc_recall;
  logic mon_fill_valid;
  slot_idx_t mon_fill_slot;
  line_addr_t mon_fill_line;
  line_addr_t [NUM_SLOT-1:0] mon_slot_line;
  logic [NUM_SLOT-1:0] mon_slot_owned;
  logic mon_notice_valid;
  line_addr_t mon_notice_line;
  err_report_t err;
  logic count_acquire;
  logic count_recall;
  logic count_eviction;
  logic count_notice;

  // Read data two cycles after the read
  slot_idx_t rd_data_slot_q[2];
  drain_data_t rd_data;

  // Home and tracker model
  logic [NUM_TRK-1:0] acq_open_q;
  line_addr_t acq_line_q[NUM_TRK];
  logic [NUM_TRK-1:0] a_sent_q;
  logic [NUM_LINE-1:0] granted_q;
  logic [NUM_LINE-1:0] recall_open_q;
  line_addr_t watch_line_q;
  logic [AGE_W-1:0] recall_age_q;
  logic acq_line_open;
  logic acq_line_owned;
  logic c_fire;
  logic c_release;
  logic c_rack;
  logic b_fire;
  logic d_fire;
  logic [NUM_SLOT-1:0] held;
  logic two_holders;
  logic stray_holder;
  logic recall_late;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  fl_home_if u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .hif_home_a_valid_o       (a_valid),
      .hif_home_a_o             (a),
      .home_hif_a_ready_i       (a_ready_i),
      .home_hif_b_valid_i       (b_valid_i),
      .home_hif_b_i             (b_i),
      .hif_home_b_ready_o       (b_ready),
      .hif_home_c_valid_o       (c_valid),
      .hif_home_c_o             (c),
      .home_hif_c_ready_i       (c_ready_i),
      .home_hif_d_valid_i       (d_valid_i),
      .home_hif_d_i             (d_i),
      .hif_home_d_ready_o       (d_ready),
      .hif_home_e_valid_o       (e_valid),
      .hif_home_e_o             (e),
      .home_hif_e_ready_i       (e_ready_i),
      .trk_hif_acq_valid_i      (acq_valid_i),
      .trk_hif_acq_i            (acq_i),
      .hif_trk_grant_valid_o    (grant_valid),
      .hif_trk_grant_o          (grant),
      .trk_hif_grant_rid_i      ('0),
      .trk_hif_grant_txn_i      ('0),
      .hif_trk_slot_lost_valid_o(lost_valid),
      .hif_trk_slot_lost_o      (lost_slot),
      .hif_trk_slot_line_o      (slot_line),
      .hif_trk_slot_owned_o     (slot_owned),
      .hif_trk_slot_urgent_o    (slot_urgent),
      .trk_hif_slot_waiting_i   (slot_waiting_i),
      .hif_lb_fill_valid_o      (fill_valid),
      .hif_lb_fill_o            (fill),
      .lb_hif_bank_wr_free_i    (bank_wr_free_i),
      .hif_lb_rd_valid_o        (rd_valid),
      .hif_lb_rd_slot_o         (rd_slot),
      .lb_hif_rd_ready_i        (rd_ready_i),
      .lb_hif_rd_data_i         (rd_data),
      .lb_hif_slot_busy_i       (slot_busy_i),
      .lb_hif_slot_dirty_i      (slot_dirty_i),
      .lb_hif_touch_valid_i     (touch_valid_i),
      .lb_hif_touch_slot_i      (touch_slot_i),
      .hif_acc_stop_o           (acc_stop),
      .hif_acc_recall_o         (acc_recall),
      .acc_hif_slot_hold_i      (acc_hold_i),
      .hif_mon_fill_valid_o     (mon_fill_valid),
      .hif_mon_fill_slot_o      (mon_fill_slot),
      .hif_mon_fill_line_o      (mon_fill_line),
      .hif_mon_slot_line_o      (mon_slot_line),
      .hif_mon_slot_owned_o     (mon_slot_owned),
      .hif_mon_notice_valid_o   (mon_notice_valid),
      .hif_mon_notice_line_o    (mon_notice_line),
      .hif_csr_err_o            (err),
      .hif_csr_acquire_o        (count_acquire),
      .hif_csr_recall_o         (count_recall),
      .hif_csr_eviction_o       (count_eviction),
      .hif_csr_notice_o         (count_notice)
  );

  always_comb begin
    rd_data = rd_data_i;
    rd_data.slot = rd_data_slot_q[1];
  end

  always_ff @(posedge clk_i) begin
    rd_data_slot_q[0] <= rd_slot;
    rd_data_slot_q[1] <= rd_data_slot_q[0];
  end

  // Handshakes seen by the model
  assign b_fire = b_valid_i && b_ready;
  assign d_fire = d_valid_i && d_ready;
  assign c_fire = c_valid && c_ready_i;
  assign c_release = c_fire && (c.kind != HC_RACK_NOTHELD);
  assign c_rack = c_fire && (c.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD});

  always_comb begin
    acq_line_open = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (acq_open_q[i] && (acq_line_q[i] == acq_i.line)) begin
        acq_line_open = 1'b1;
      end
    end
    acq_line_owned = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (slot_owned[s] && (slot_line[s] == acq_i.line)) begin
        acq_line_owned = 1'b1;
      end
    end
  end

  // Cycles since an op last touched each slot. An op is in flight from
  // its touch at IS until its WB at most FP_WB_DEPTH cycles later.
  localparam int unsigned TOUCH_AGE_W = 3;
  logic [TOUCH_AGE_W-1:0] touch_age_q[NUM_SLOT];

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (!rst_ni) begin
        touch_age_q[s] <= '1;
      end else if (touch_valid_i && (touch_slot_i == slot_idx_t'(s))) begin
        touch_age_q[s] <= '0;
      end else if (touch_age_q[s] != '1) begin
        touch_age_q[s] <= touch_age_q[s] + 1'b1;
      end
    end
  end

  // Environment
  // Trackers send one acquire per id and per line and none for a line they
  // own. The home grants only what it received on A and recalls only a line
  // it granted and has not seen released, once until the ack.
  always_comb begin
    assume (!acq_valid_i || (!acq_open_q[acq_i.id] && !acq_line_open && !acq_line_owned));
    assume (!d_valid_i || a_sent_q[d_i.id]);
    assume (!b_valid_i || (b_i.kind == HB_NOTICE) ||
            (granted_q[b_i.line] && !recall_open_q[b_i.line]));
    assume (!touch_valid_i || slot_owned[touch_slot_i]);
    assume (init_q || (watch_line_i == watch_line_q));
`ifdef FL_RECALL_BOUND
    assume (c_ready_i && rd_ready_i);
    assume (acc_hold_i == '0);
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      assume (!slot_busy_i[s] || (touch_age_q[s] < TOUCH_AGE_W'(FP_WB_DEPTH)));
    end
`endif
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acq_open_q <= '0;
      a_sent_q <= '0;
      granted_q <= '0;
      recall_open_q <= '0;
    end else begin
      if (acq_valid_i) begin
        acq_open_q[acq_i.id] <= 1'b1;
        acq_line_q[acq_i.id] <= acq_i.line;
      end
      if (a_valid && a_ready_i) begin
        a_sent_q[a.id] <= 1'b1;
      end
      if (d_fire) begin
        acq_open_q[d_i.id] <= 1'b0;
        a_sent_q[d_i.id] <= 1'b0;
      end
      if (c_release) begin
        granted_q[c.line] <= 1'b0;
      end
      if (d_fire && !d_i.err) begin
        granted_q[acq_line_q[d_i.id]] <= 1'b1;
      end
      if (c_rack) begin
        recall_open_q[c.line] <= 1'b0;
      end
      if (b_fire && (b_i.kind == HB_RECALL)) begin
        recall_open_q[b_i.line] <= 1'b1;
      end
    end
  end

  // Cycles since the open recall of the watched line was taken
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_line_q <= watch_line_i;
    end
    if (!rst_ni || !recall_open_q[watch_line_q]) begin
      recall_age_q <= '0;
    end else if (recall_age_q != '1) begin
      recall_age_q <= recall_age_q + 1'b1;
    end
  end

  // Ownership as held in the slot table
  always_comb begin
    two_holders = 1'b0;
    stray_holder = 1'b0;
    recall_late = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      held[s] = !u_dut.is_free[s];
      if (held[s] && !granted_q[u_dut.slot_line_q[s]]) begin
        stray_holder = 1'b1;
      end
      for (int unsigned t = s + 1; t < NUM_SLOT; t++) begin
        if (held[s] && held[t] && (u_dut.slot_line_q[s] == u_dut.slot_line_q[t])) begin
          two_holders = 1'b1;
        end
      end
    end
    recall_late = (recall_age_q > AGE_W'(RECALL_LIMIT));
  end

  // C queue order. The head has no older entry of its own line, and a head
  // newly presented is a recall ack whenever one is queued.
  localparam int unsigned C_DEPTH = HOME_C_DEPTH;
  logic [C_DEPTH-1:0] c_head_older;
  logic c_line_passed;
  logic c_ack_passed;

  always_comb begin
    c_head_older  = '0;
    c_line_passed = 1'b0;
    for (int unsigned i = 0; i < C_DEPTH; i++) begin
      if (u_dut.u_release.c_head_onehot[i]) begin
        c_head_older |= u_dut.u_release.c_older_q[i] & u_dut.u_release.c_used_q;
      end
    end
    for (int unsigned i = 0; i < C_DEPTH; i++) begin
      if (c_valid && c_head_older[i] && (u_dut.u_release.c_line_q[i] == c.line)) begin
        c_line_passed = 1'b1;
      end
    end
    c_ack_passed = c_valid && !u_dut.u_release.c_lock_q && (u_dut.u_release.c_ack != '0) &&
        !(c.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD});
  end

  // Events the depth must reach
  // One pass of the watched line through acquire, grant, recall and
  // release, each cover on the cycle of its event. A second acquire of the
  // line comes at step 13 at the earliest, beyond the depth of the proof.
  typedef enum logic [2:0] {
    TRIP_IDLE     = 3'd0,
    TRIP_ACQUIRED = 3'd1,
    TRIP_GRANTED  = 3'd2,
    TRIP_RECALLED = 3'd3,
    TRIP_RELEASED = 3'd4
  } trip_e;

  trip_e trip_q;
  trip_e trip_next;
  logic  a_watch;
  logic  d_watch;
  logic  b_watch;
  logic  c_watch;

  assign a_watch = a_valid && a_ready_i && (a.line == watch_line_q);
  assign d_watch = d_fire && !d_i.err && (acq_line_q[d_i.id] == watch_line_q);
  assign b_watch = b_fire && (b_i.kind == HB_RECALL) && (b_i.line == watch_line_q);
  assign c_watch = c_release && (c.line == watch_line_q);

  always_comb begin
    trip_next = trip_q;
    unique case (trip_q)
      TRIP_IDLE: begin
        if (a_watch) begin
          trip_next = TRIP_ACQUIRED;
        end
      end
      TRIP_ACQUIRED: begin
        if (d_watch) begin
          trip_next = TRIP_GRANTED;
        end
      end
      TRIP_GRANTED: begin
        if (b_watch) begin
          trip_next = TRIP_RECALLED;
        end
      end
      TRIP_RECALLED: begin
        if (c_watch) begin
          trip_next = TRIP_RELEASED;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trip_q <= TRIP_IDLE;
    end else begin
      trip_q <= trip_next;
    end
  end

  // Slots filled and not yet touched by an op
  logic [NUM_SLOT-1:0] untouched_q;
  logic recall_first_op;
  logic recall_in_flight;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      untouched_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        if (fill_valid && (fill.slot == slot_idx_t'(s))) begin
          untouched_q[s] <= 1'b1;
        end else if (touch_valid_i && (touch_slot_i == slot_idx_t'(s))) begin
          untouched_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    recall_in_flight = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (b_fire && (b_i.kind == HB_RECALL) && slot_owned[s] && (slot_line[s] == b_i.line) &&
          slot_busy_i[s]) begin
        recall_in_flight = 1'b1;
      end
    end
  end

  always_comb begin
    recall_first_op = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (b_fire && (b_i.kind == HB_RECALL) && slot_owned[s] && (slot_line[s] == b_i.line) &&
          untouched_q[s] && slot_waiting_i[s]) begin
        recall_first_op = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef FL_RECALL_BOUND
      home_cover_recall_first_op : cover (recall_first_op);
      home_cover_recall_in_flight : cover (recall_in_flight);
      home_cover_recall_late_ack :
      cover (c_rack && (c.line == watch_line_q) && (recall_age_q >= AGE_W'(FIRST_OP_WAIT)));
`else
      home_cover_acquire : cover ((trip_q == TRIP_IDLE) && (trip_next == TRIP_ACQUIRED));
      home_cover_grant : cover ((trip_q == TRIP_ACQUIRED) && (trip_next == TRIP_GRANTED));
      home_cover_recall : cover ((trip_q == TRIP_GRANTED) && (trip_next == TRIP_RECALLED));
      home_cover_release : cover ((trip_q == TRIP_RECALLED) && (trip_next == TRIP_RELEASED));
`endif
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
`ifdef FL_STOP_DRAIN
      home_stop_is_drain : assert (acc_stop == u_dut.is_drain);
`elsif FL_RECALL_BOUND
      home_recall_bound : assert (!recall_late);
`else
      home_one_holder : assert (!two_holders);
      home_held_granted : assert (!stray_holder);
      home_c_line_order : assert (!c_line_passed);
      home_c_ack_first : assert (!c_ack_passed);
`endif
    end
  end

endmodule
