// Bound checker of fl_monitor
module fl_monitor_chk
  import fl_pkg::*;
  import fl_monitor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of the checked unit
    input logic mon_trk_ready_o,
    input logic trk_mon_valid_i,
    input opcode_e trk_mon_opcode_i,
    input logic mon_egr_wake_valid_o,
    input wake_t mon_egr_wake_o,
    input logic egr_mon_wake_ready_i,
    input logic mon_csr_wake_o,
    input logic mon_csr_broadcast_o,

    // Internal state
    input mon_queue_cnt_t queue_count,
    input mon_queue_cnt_t queue_kept,
    input logic [MON_QUEUE_PUSHES-1:0] queue_push,
    input logic queue_pop,
    input logic head_valid,
    input logic broadcast_pending_q,
    input mon_arm_cnt_t arm_count_q[MON_SETS],
    input logic arm_in,
    input mon_set_t arm_set,
    input logic arm_done,
    input mon_set_t arm_done_set,
    input logic wake_push,
    input mon_wake_cnt_t wake_used
);

  localparam mon_arm_cnt_t ARM_COUNT_MAX = '1;

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  // Requests from the tracker
  a_request_ready :
  assert property (trk_mon_valid_i |-> mon_trk_ready_o);
  a_request_opcode :
  assert property (trk_mon_valid_i |->
      (trk_mon_opcode_i == OP_MON_ARM) || (trk_mon_opcode_i == OP_MON_DISARM));

  // Monitor queue
  a_queue_count_range :
  assert property (queue_count <= mon_queue_cnt_t'(MON_QUEUE_DEPTH));
  a_queue_kept_fits :
  assert property ((MON_QUEUE_CNT_W + 1)'(queue_count) + (MON_QUEUE_CNT_W + 1)'(queue_kept)
      <= (MON_QUEUE_CNT_W + 1)'(MON_QUEUE_DEPTH));
  a_queue_push_fits :
  assert property ((MON_QUEUE_CNT_W + 2)'(queue_count) + (MON_QUEUE_CNT_W + 2)'($countones(
      queue_push
  )) <= (MON_QUEUE_CNT_W + 2)'(MON_QUEUE_DEPTH));
  a_queue_pop_valid :
  assert property (queue_pop |-> head_valid);
  a_pending_needs_full :
  assert property ($rose(
      broadcast_pending_q
  ) |-> $past(
      queue_count
  ) + $past(
      queue_kept
  ) >= mon_queue_cnt_t'(MON_QUEUE_DEPTH - 1));

  // Queued ARM counts
  a_arm_count_underflow :
  assert property (arm_done && !(arm_in && (arm_set == arm_done_set))
      |-> arm_count_q[arm_done_set] != '0);
  a_arm_count_overflow :
  assert property (arm_in && !(arm_done && (arm_set == arm_done_set))
      |-> arm_count_q[arm_set] != ARM_COUNT_MAX);

  // Wake queue
  a_wake_push_fits :
  assert property (wake_push |-> wake_used < mon_wake_cnt_t'(MON_WAKE_DEPTH));

  // Wake handshake
  a_wake_hold :
  assert property (mon_egr_wake_valid_o && !egr_mon_wake_ready_i |=> mon_egr_wake_valid_o);
  a_wake_stable :
  assert property (mon_egr_wake_valid_o && !egr_mon_wake_ready_i |=> $stable(mon_egr_wake_o));
  a_wake_kind :
  assert property (mon_egr_wake_valid_o |->
      (mon_egr_wake_o.kind == WAKE_MONITOR) || (mon_egr_wake_o.kind == WAKE_BROADCAST));
  a_wake_targets :
  assert property (mon_egr_wake_valid_o && (mon_egr_wake_o.kind == WAKE_MONITOR)
      |-> mon_egr_wake_o.targets != '0);
  a_broadcast_targets :
  assert property (mon_egr_wake_valid_o && (mon_egr_wake_o.kind == WAKE_BROADCAST)
      |-> &mon_egr_wake_o.targets);

  // Counter events
  a_csr_events :
  assert property ((mon_csr_wake_o || mon_csr_broadcast_o)
      == (mon_egr_wake_valid_o && egr_mon_wake_ready_i));
  a_csr_one_event :
  assert property (!(mon_csr_wake_o && mon_csr_broadcast_o));

endmodule
