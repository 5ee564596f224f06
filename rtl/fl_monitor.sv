// Address monitors. ARMs and DISARMs, a cycle after the tracker sends them,
// and lookups enter one queue in order, and the table behind it applies them
// to 256 sets of four ways. We keep a watched bit per line slot so that
// commits on lines nobody watches cost nothing, and a count of queued ARMs
// per set so that a set stays occupied from the moment an ARM enters the
// queue.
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
  // The tracker's request is the end of a long path through its pick, so we
  // register it and enqueue it in the next cycle. Ready keeps an entry for
  // it, and everything below sees the request from the register.
  typedef struct packed {
    logic       arm;
    line_addr_t line;
    req_id_t    rid;
  } mon_request_t;

  logic request_valid_q;
  mon_request_t request_q;
  logic request_in;
  logic arm_in;
  mon_set_t arm_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= trk_mon_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_mon_valid_i) begin
      request_q.arm  <= (trk_mon_opcode_i == OP_MON_ARM);
      request_q.line <= trk_mon_line_i;
      request_q.rid  <= trk_mon_rid_i;
    end
  end

  assign request_in = request_valid_q;
  assign arm_in = request_valid_q && request_q.arm;
  assign arm_set = monitor_set(request_q.line);

  // Set occupancy
  // An ARM entering the queue in this cycle already counts, so a fill or a
  // notice in the same cycle sees its set occupied.
  mon_arm_cnt_t arm_count_q[MON_SETS];
  logic [MON_SETS-1:0] set_stored;
  logic [MON_SETS-1:0] set_occupied;
  logic arm_fill_set;
  logic arm_notice_set;
  logic notice_found;
  logic arm_done;
  mon_set_t arm_done_set;
  mon_set_t fill_set;
  mon_set_t notice_set;
  logic fill_watch;

  for (genvar s = 0; s < MON_SETS; s++) begin : g_set
    logic inc;
    logic dec;

    assign inc = arm_in && (arm_set == mon_set_t'(s));
    assign dec = arm_done && (arm_done_set == mon_set_t'(s));
    assign set_occupied[s] = set_stored[s] || (arm_count_q[s] != '0);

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
  assign arm_fill_set = arm_in && (arm_set == fill_set);
  assign arm_notice_set = arm_in && (arm_set == notice_set);
  assign fill_watch = set_occupied[fill_set] || arm_fill_set;
  assign notice_found = hif_mon_notice_valid_i && (set_occupied[notice_set] || arm_notice_set);

  // Watched bits of the line slots
  // An ARM setting the bit wins over a commit clearing it in the same cycle.
  // A commit in the cycle an ARM for its line enters the queue looks up as
  // well, because the ARM was taken a cycle before it counts.
  logic [NUM_SLOT-1:0] watched_q;
  logic [NUM_SLOT-1:0] arm_hit;
  logic commit_lookup;

  assign commit_lookup = lb_mon_commit_valid_i &&
      (watched_q[lb_mon_commit_slot_i] || arm_hit[lb_mon_commit_slot_i]);

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
    logic fill;
    logic clear;

    assign arm_hit[s] = arm_in && hif_mon_slot_owned_i[s] && (hif_mon_slot_line_i[s] == request_q.line);
    assign fill = hif_mon_fill_valid_i && (hif_mon_fill_slot_i == slot_idx_t'(s));
    assign clear = commit_lookup && (lb_mon_commit_slot_i == slot_idx_t'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watched_q[s] <= 1'b0;
      end else if (fill) begin
        watched_q[s] <= fill_watch;
      end else if (arm_hit[s] || clear) begin
        watched_q[s] <= arm_hit[s];
      end
    end
  end

  // Enqueue
  // A lookup that finds no room sets the pending broadcast, and we drop
  // lookups while it is pending because the broadcast covers them. The
  // registered request goes first. While ready is high, one more entry is
  // kept for a request the tracker may send in this cycle, which enters the
  // queue in the next. Ready also holds one entry for the pending broadcast.
  typedef struct packed {
    logic commit_push;
    logic notice_push;
    logic broadcast_push;
    logic broadcast_pending;
    logic ready;
  } enqueue_plan_t;

  mon_queue_cnt_t queue_count;
  mon_queue_cnt_t queue_kept;
  mon_queue_cnt_t queue_room;
  mon_queue_cnt_t queue_next;
  logic [MON_QUEUE_PUSHES-1:0] queue_push;
  mon_op_t [MON_QUEUE_PUSHES-1:0] queue_push_op;
  logic queue_pop;
  logic head_valid;
  mon_op_t head;
  logic broadcast_pending_q;
  logic ready_q;
  enqueue_plan_t plan;

  assign queue_kept = mon_queue_cnt_t'(request_in) + mon_queue_cnt_t'(ready_q);
  assign queue_room = mon_queue_cnt_t'(MON_QUEUE_DEPTH) - queue_count - queue_kept;

  always_comb begin
    plan = '0;
    if (broadcast_pending_q) begin
      plan.broadcast_push = (queue_room != '0);
      plan.broadcast_pending = !plan.broadcast_push;
    end else begin
      plan.commit_push = commit_lookup && (queue_room != '0);
      plan.notice_push = notice_found && (queue_room > mon_queue_cnt_t'(plan.commit_push));
      plan.broadcast_pending = (commit_lookup && !plan.commit_push) ||
          (notice_found && !plan.notice_push);
    end

    queue_next = queue_count - mon_queue_cnt_t'(queue_pop) + mon_queue_cnt_t'(request_in) +
        mon_queue_cnt_t'(plan.commit_push) +
        mon_queue_cnt_t'(plan.notice_push || plan.broadcast_push);
    plan.ready = (queue_next + mon_queue_cnt_t'(ready_q) +
        mon_queue_cnt_t'(plan.broadcast_pending)) < mon_queue_cnt_t'(MON_QUEUE_DEPTH);
  end

  always_comb begin
    queue_push = '0;
    queue_push[PUSH_REQUEST] = request_in;
    queue_push[PUSH_COMMIT] = plan.commit_push;
    queue_push[PUSH_NOTICE] = plan.notice_push || plan.broadcast_push;

    queue_push_op[PUSH_REQUEST].kind = request_q.arm ? MON_ARM : MON_DISARM;
    queue_push_op[PUSH_REQUEST].line = request_q.line;
    queue_push_op[PUSH_REQUEST].rid = request_q.rid;
    queue_push_op[PUSH_COMMIT].kind = MON_LOOKUP;
    queue_push_op[PUSH_COMMIT].line = lb_mon_commit_line_i;
    queue_push_op[PUSH_COMMIT].rid = '0;
    queue_push_op[PUSH_NOTICE].kind = plan.broadcast_push ? MON_BROADCAST : MON_LOOKUP;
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_pending_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      broadcast_pending_q <= plan.broadcast_pending;
      ready_q <= plan.ready;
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
