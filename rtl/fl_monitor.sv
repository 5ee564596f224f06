// Address monitors. ARMs, DISARMs and lookups enter one queue in order and the
// table behind it applies them to 256 sets of four ways. We keep a watched bit
// per line slot so that commits on lines nobody watches cost nothing, and a
// count of queued ARMs per set so that a set stays occupied from the moment
// an ARM enters the queue.
module fl_monitor
  import fl_pkg::*;
  import fl_monitor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ARM and DISARM at IS
    output logic mon_trk_ready_o,
    input logic trk_mon_valid_i,
    input opcode_e trk_mon_opcode_i,
    input line_addr_t trk_mon_line_i,
    input req_id_t trk_mon_rid_i,

    // Owned lines
    input logic hif_mon_fill_valid_i,
    input slot_idx_t hif_mon_fill_slot_i,
    input line_addr_t hif_mon_fill_line_i,
    input line_addr_t [NUM_SLOT-1:0] hif_mon_slot_line_i,
    input logic [NUM_SLOT-1:0] hif_mon_slot_owned_i,

    // Commits at WB
    input logic lb_mon_commit_valid_i,
    input slot_idx_t lb_mon_commit_slot_i,
    input line_addr_t lb_mon_commit_line_i,

    // Home-write notices
    input logic hif_mon_notice_valid_i,
    input line_addr_t hif_mon_notice_line_i,

    // Wakes
    output logic  mon_egr_wake_valid_o,
    output wake_t mon_egr_wake_o,
    input  logic  egr_mon_wake_ready_i,

    // Status counter events
    output logic mon_csr_wake_o,
    output logic mon_csr_broadcast_o
);

  localparam int unsigned PUSH_REQUEST = 0;
  localparam int unsigned PUSH_COMMIT = 1;
  localparam int unsigned PUSH_NOTICE = 2;

  // Requests from the tracker
  logic request_in;
  logic arm_in;
  mon_set_t arm_set;

  assign request_in = trk_mon_valid_i;
  assign arm_in = trk_mon_valid_i && (trk_mon_opcode_i == OP_MON_ARM);
  assign arm_set = monitor_set(trk_mon_line_i);

  // Set occupancy
  // An ARM entering the queue in this cycle already counts, so a fill or a
  // notice in the same cycle sees its set occupied.
  mon_arm_cnt_t arm_count_q[MON_SETS];
  logic [MON_SETS-1:0] set_stored;
  logic [MON_SETS-1:0] set_occupied;
  logic arm_done;
  mon_set_t arm_done_set;
  mon_set_t fill_set;
  mon_set_t notice_set;
  logic fill_watch;
  logic notice_lookup;

  for (genvar s = 0; s < MON_SETS; s++) begin : g_set
    logic inc;
    logic dec;

    assign inc = arm_in && (arm_set == mon_set_t'(s));
    assign dec = arm_done && (arm_done_set == mon_set_t'(s));
    assign set_occupied[s] = set_stored[s] || (arm_count_q[s] != '0) || inc;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arm_count_q[s] <= '0;
      end else if (inc != dec) begin
        arm_count_q[s] <= inc ? arm_count_q[s] + 1'b1 : arm_count_q[s] - 1'b1;
      end
    end
  end

  assign fill_set = monitor_set(hif_mon_fill_line_i);
  assign notice_set = monitor_set(hif_mon_notice_line_i);
  assign fill_watch = set_occupied[fill_set];
  assign notice_lookup = hif_mon_notice_valid_i && set_occupied[notice_set];

  // Watched bits of the line slots
  // An ARM setting the bit wins over a commit clearing it in the same cycle.
  logic [NUM_SLOT-1:0] watched_q;
  logic commit_lookup;

  assign commit_lookup = lb_mon_commit_valid_i && watched_q[lb_mon_commit_slot_i];

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
    logic arm_hit;
    logic fill;
    logic clear;

    assign arm_hit = arm_in && hif_mon_slot_owned_i[s] && (hif_mon_slot_line_i[s] == trk_mon_line_i);
    assign fill = hif_mon_fill_valid_i && (hif_mon_fill_slot_i == slot_idx_t'(s));
    assign clear = commit_lookup && (lb_mon_commit_slot_i == slot_idx_t'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watched_q[s] <= 1'b0;
      end else if (fill) begin
        watched_q[s] <= fill_watch;
      end else if (arm_hit || clear) begin
        watched_q[s] <= arm_hit;
      end
    end
  end

  // Enqueue
  // A lookup that finds no room sets the pending broadcast, and we drop
  // lookups while it is pending because the broadcast covers them. Ready
  // holds one entry for the ARM or DISARM and one for the pending broadcast.
  mon_queue_cnt_t queue_count;
  mon_queue_cnt_t queue_room;
  logic [MON_QUEUE_PUSHES-1:0] queue_push;
  mon_op_t [MON_QUEUE_PUSHES-1:0] queue_push_op;
  logic queue_pop;
  logic head_valid;
  mon_op_t head;
  logic broadcast_pending_q;
  logic broadcast_pending_d;
  logic broadcast_push;
  logic commit_push;
  logic notice_push;
  mon_queue_cnt_t queue_count_next;
  logic ready_q;

  assign queue_room = mon_queue_cnt_t'(MON_QUEUE_DEPTH) - queue_count
      - mon_queue_cnt_t'(request_in);

  always_comb begin
    broadcast_push = 1'b0;
    commit_push = 1'b0;
    notice_push = 1'b0;
    broadcast_pending_d = broadcast_pending_q;
    if (broadcast_pending_q) begin
      broadcast_push = (queue_room != '0);
      broadcast_pending_d = !broadcast_push;
    end else begin
      commit_push = commit_lookup && (queue_room != '0);
      notice_push = notice_lookup && (queue_room > mon_queue_cnt_t'(commit_push));
      broadcast_pending_d = (commit_lookup && !commit_push) || (notice_lookup && !notice_push);
    end
  end

  always_comb begin
    queue_push = '0;
    queue_push[PUSH_REQUEST] = request_in;
    queue_push[PUSH_COMMIT] = commit_push;
    queue_push[PUSH_NOTICE] = notice_push || broadcast_push;

    queue_push_op[PUSH_REQUEST].kind = arm_in ? MON_ARM : MON_DISARM;
    queue_push_op[PUSH_REQUEST].line = trk_mon_line_i;
    queue_push_op[PUSH_REQUEST].rid = trk_mon_rid_i;
    queue_push_op[PUSH_COMMIT].kind = MON_LOOKUP;
    queue_push_op[PUSH_COMMIT].line = lb_mon_commit_line_i;
    queue_push_op[PUSH_COMMIT].rid = '0;
    queue_push_op[PUSH_NOTICE].kind = broadcast_push ? MON_BROADCAST : MON_LOOKUP;
    queue_push_op[PUSH_NOTICE].line = hif_mon_notice_line_i;
    queue_push_op[PUSH_NOTICE].rid = '0;
  end

  fl_monitor_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (queue_push),
      .push_op_i   (queue_push_op),
      .pop_i       (queue_pop),
      .head_valid_o(head_valid),
      .head_o      (head),
      .count_o     (queue_count)
  );

  // Ready for the next cycle
  always_comb begin
    queue_count_next = queue_count - mon_queue_cnt_t'(queue_pop);
    for (int unsigned k = 0; k < MON_QUEUE_PUSHES; k++) begin
      queue_count_next = queue_count_next + mon_queue_cnt_t'(queue_push[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_pending_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      broadcast_pending_q <= broadcast_pending_d;
      ready_q <= (queue_count_next + mon_queue_cnt_t'(broadcast_pending_d))
          < mon_queue_cnt_t'(MON_QUEUE_DEPTH);
    end
  end

  assign mon_trk_ready_o = ready_q;

  // Table
  mon_wake_cnt_t wake_used;
  logic wake_push;
  mon_wake_entry_t wake_entry;

  fl_monitor_table u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .head_valid_i  (head_valid),
      .head_i        (head),
      .head_pop_o    (queue_pop),
      .wake_used_i   (wake_used),
      .wake_push_o   (wake_push),
      .wake_o        (wake_entry),
      .arm_done_o    (arm_done),
      .arm_done_set_o(arm_done_set),
      .set_stored_o  (set_stored)
  );

  // Wakes to egress
  logic wake_empty;
  mon_wake_entry_t wake_head;
  logic wake_handover;

  /* verilator lint_off PINCONNECTEMPTY */
  fl_fifo #(
      .WIDTH($bits(mon_wake_entry_t)),
      .DEPTH(MON_WAKE_DEPTH)
  ) u_wake_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wake_push),
      .push_data_i(wake_entry),
      .pop_i      (wake_handover),
      .head_o     (wake_head),
      .empty_o    (wake_empty),
      .full_o     (),
      .count_o    (wake_used)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign mon_egr_wake_valid_o = !wake_empty;
  assign wake_handover = mon_egr_wake_valid_o && egr_mon_wake_ready_i;

  always_comb begin
    mon_egr_wake_o = '0;
    mon_egr_wake_o.kind = wake_head.broadcast ? WAKE_BROADCAST : WAKE_MONITOR;
    mon_egr_wake_o.line = wake_head.line;
    if (wake_head.broadcast) begin
      mon_egr_wake_o.targets = '1;
    end else begin
      for (int unsigned w = 0; w < MON_WAYS; w++) begin
        if (wake_head.hit[w]) begin
          mon_egr_wake_o.targets[wake_head.rid[w]] = 1'b1;
        end
      end
    end
  end

  assign mon_csr_wake_o = wake_handover && !wake_head.broadcast;
  assign mon_csr_broadcast_o = wake_handover && wake_head.broadcast;

endmodule
