// Sizes and formats private to the monitor unit
package fl_monitor_pkg;
  import fl_pkg::*;

  // Sizes
  localparam int unsigned MON_SET_W = $clog2(MON_SETS);
  localparam int unsigned MON_QUEUE_DEPTH = 16;
  localparam int unsigned MON_QUEUE_PTR_W = $clog2(MON_QUEUE_DEPTH);
  localparam int unsigned MON_QUEUE_CNT_W = MON_QUEUE_PTR_W + 1;
  localparam int unsigned MON_QUEUE_PUSHES = 3;
  localparam int unsigned MON_WAKE_DEPTH = 4;
  localparam int unsigned MON_WAKE_CNT_W = $clog2(MON_WAKE_DEPTH + 1);
  localparam int unsigned MON_RAM_W = 256;

  // An ARM is counted from its enqueue until it is applied in the update
  // stage, so the count covers the queue and the two stages behind it.
  localparam int unsigned MON_ARM_CNT_W = $clog2(MON_QUEUE_DEPTH + 3);

  typedef logic [MON_SET_W-1:0] mon_set_t;
  typedef logic [MON_WAYS-1:0] mon_way_mask_t;
  typedef logic [MON_QUEUE_CNT_W-1:0] mon_queue_cnt_t;
  typedef logic [MON_WAKE_CNT_W-1:0] mon_wake_cnt_t;
  typedef logic [MON_ARM_CNT_W-1:0] mon_arm_cnt_t;

  typedef enum logic [1:0] {
    MON_LOOKUP    = 2'd0,
    MON_ARM       = 2'd1,
    MON_DISARM    = 2'd2,
    MON_BROADCAST = 2'd3
  } mon_kind_e;

  // Monitor queue entry
  typedef struct packed {
    mon_kind_e  kind;
    line_addr_t line;
    req_id_t    rid;
  } mon_op_t;

  // One way of a monitor RAM row
  typedef struct packed {
    line_addr_t line;
    req_id_t    rid;
  } mon_way_t;

  typedef mon_way_t [MON_WAYS-1:0] mon_row_t;

  // Wake waiting for egress. Targets are kept as the hit ways and decoded
  // when the wake leaves.
  typedef struct packed {
    logic                   broadcast;
    line_addr_t             line;
    mon_way_mask_t          hit;
    req_id_t [MON_WAYS-1:0] rid;
  } mon_wake_entry_t;

endpackage
