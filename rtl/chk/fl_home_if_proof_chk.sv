// Concurrent twins of the home interface ownership proofs
module fl_home_if_proof_chk
  import fl_pkg::*;
(
    // Whole structs are taken and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input logic home_hif_b_valid_i,
    input home_b_t home_hif_b_i,
    input logic hif_home_b_ready_o,
    input logic hif_home_c_valid_o,
    input home_c_t hif_home_c_o,
    input logic home_hif_c_ready_i,
    input logic home_hif_d_valid_i,
    input home_d_t home_hif_d_i,
    input logic hif_home_d_ready_o,
    input logic trk_hif_acq_valid_i,
    input home_a_t trk_hif_acq_i,
    input line_addr_t [NUM_SLOT-1:0] slot_line_q,
    input logic [NUM_SLOT-1:0] is_free,
    input logic lb_hif_rd_ready_i,
    input logic [NUM_SLOT-1:0] lb_hif_slot_busy_i,
    input logic lb_hif_touch_valid_i,
    input slot_idx_t lb_hif_touch_slot_i,
    input logic [NUM_SLOT-1:0] acc_hif_slot_hold_i,
    input logic [HOME_C_DEPTH-1:0] c_queue_used,
    input logic [HOME_C_DEPTH-1:0] c_queue_older[HOME_C_DEPTH],
    input line_addr_t c_queue_line[HOME_C_DEPTH],
    input logic [HOME_C_DEPTH-1:0] c_queue_ack,
    input logic [HOME_C_DEPTH-1:0] c_queue_head,
    input logic c_queue_lock
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The recall bound proved for a home interface whose C and release read
  // are always ready and whose slots no accumulate drain holds. A slot may
  // be busy only with ops that touched it at most FP_WB_DEPTH cycles ago.
  localparam int unsigned RECALL_CLEAR_LIMIT = 24;

  // Each recall ack of another line taken on C during the wait adds one
  // cycle, as in the specification's recall bound. The two-slot proof sees
  // few acks ahead, but at full size two dozen can wait behind a drain that
  // ended just before the recall, and they leave one per cycle.
  localparam int unsigned RECALL_CLEAR_PER_ACK = 1;

  // Lines the home has granted and not yet seen released, and open recalls
  // with their age, the acks of other lines taken since, and whether any
  // cycle of their wait was held up
  line_addr_t acq_line_q[NUM_TRK];
  bit granted_q[line_addr_t];
  bit recall_q[line_addr_t];
  int recall_age_q[line_addr_t];
  int recall_ahead_q[line_addr_t];
  bit recall_held_q[line_addr_t];

  logic d_fire;
  logic b_recall;
  logic c_fire;
  logic c_release;
  logic c_rack;
  logic two_holders;
  logic stray_holder;
  logic clear;
  logic recall_late;
  int touch_age_q[NUM_SLOT];
  logic [NUM_SLOT-1:0] slot_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        touch_age_q[s] <= FP_WB_DEPTH;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        if (lb_hif_touch_valid_i && (lb_hif_touch_slot_i == slot_idx_t'(s))) begin
          touch_age_q[s] <= 0;
        end else if (touch_age_q[s] < FP_WB_DEPTH) begin
          touch_age_q[s] <= touch_age_q[s] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      slot_clear[s] = !lb_hif_slot_busy_i[s] || (touch_age_q[s] < FP_WB_DEPTH);
    end
  end

  assign clear = home_hif_c_ready_i && lb_hif_rd_ready_i && (slot_clear == '1) &&
      (acc_hif_slot_hold_i == '0);

  assign d_fire = home_hif_d_valid_i && hif_home_d_ready_o;
  assign b_recall = home_hif_b_valid_i && hif_home_b_ready_o && (home_hif_b_i.kind == HB_RECALL);
  assign c_fire = hif_home_c_valid_o && home_hif_c_ready_i;
  assign c_release = c_fire && (hif_home_c_o.kind != HC_RACK_NOTHELD);
  assign c_rack = c_fire &&
      (hif_home_c_o.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD});

  // The sets are associative arrays, which take no nonblocking write
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q.delete();
      recall_q.delete();
      recall_age_q.delete();
      recall_ahead_q.delete();
      recall_held_q.delete();
      recall_late = 1'b0;
    end else begin
      recall_late = 1'b0;
      foreach (recall_age_q[line]) begin
        recall_held_q[line] = recall_held_q[line] || !clear;
        if (c_rack && (hif_home_c_o.line != line)) begin
          recall_ahead_q[line] = recall_ahead_q[line] + RECALL_CLEAR_PER_ACK;
        end
        if (!recall_held_q[line] &&
            (recall_age_q[line] > RECALL_CLEAR_LIMIT + recall_ahead_q[line])) begin
          recall_late = 1'b1;
        end
        recall_age_q[line] = recall_age_q[line] + 1;
      end
      if (trk_hif_acq_valid_i) begin
        acq_line_q[trk_hif_acq_i.id] <= trk_hif_acq_i.line;
      end
      if (c_release) begin
        granted_q.delete(hif_home_c_o.line);
      end
      if (d_fire && !home_hif_d_i.err) begin
        granted_q[acq_line_q[home_hif_d_i.id]] = 1'b1;
      end
      if (c_rack) begin
        recall_q.delete(hif_home_c_o.line);
        recall_age_q.delete(hif_home_c_o.line);
        recall_ahead_q.delete(hif_home_c_o.line);
        recall_held_q.delete(hif_home_c_o.line);
      end
      if (b_recall) begin
        recall_q[home_hif_b_i.line] = 1'b1;
        recall_age_q[home_hif_b_i.line] = 0;
        recall_ahead_q[home_hif_b_i.line] = 0;
        recall_held_q[home_hif_b_i.line] = !clear;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    two_holders  = 1'b0;
    stray_holder = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (!is_free[s] && !granted_q.exists(slot_line_q[s])) begin
        stray_holder = 1'b1;
      end
      for (int unsigned t = s + 1; t < NUM_SLOT; t++) begin
        if (!is_free[s] && !is_free[t] && (slot_line_q[s] == slot_line_q[t])) begin
          two_holders = 1'b1;
        end
      end
    end
  end

  // One slot per line, and only while the home counts it granted
  a_home_one_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !two_holders);

  a_home_held_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stray_holder);

  // Recall bound while nothing holds the interface up, plus acks ahead
  a_home_recall_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !recall_late);

  // C queue order
  logic c_line_passed;
  logic c_ack_passed;

  always_comb begin
    c_line_passed = 1'b0;
    for (int unsigned i = 0; i < HOME_C_DEPTH; i++) begin
      for (int unsigned j = 0; j < HOME_C_DEPTH; j++) begin
        if (hif_home_c_valid_o && c_queue_head[i] && c_queue_older[i][j] && c_queue_used[j] &&
            (c_queue_line[j] == hif_home_c_o.line)) begin
          c_line_passed = 1'b1;
        end
      end
    end
    c_ack_passed = hif_home_c_valid_o && !c_queue_lock && (c_queue_ack != '0) &&
        !(hif_home_c_o.kind inside {HC_RACK_DATA, HC_RACK_CLEAN, HC_RACK_NOTHELD});
  end

  a_home_c_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !c_line_passed);

  a_home_c_ack_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !c_ack_passed);

  // Every recall ack answers an open recall
  a_home_rack_for_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_rack |-> recall_q.exists(hif_home_c_o.line));

endmodule
