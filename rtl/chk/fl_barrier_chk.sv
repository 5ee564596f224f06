// Assertions on the barrier unit's ports, its RAM port schedule and its wakes
module fl_barrier_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic bar_trk_ready_o,
    input logic bar_trk_room_o,
    input logic trk_bar_valid_i,
    input opcode_e trk_bar_opcode_i,
    input logic bar_lb_rsp_valid_o,
    input status_e bar_lb_rsp_status_o,
    input bar_info_t bar_lb_rsp_info_o,
    input logic bar_lb_rsp_rearm_o,
    input logic bar_egr_wake_valid_o,
    input wake_t bar_egr_wake_o,
    input logic egr_bar_wake_ready_i,
    input logic bar_csr_wake_o,

    // Internal state
    input logic clearing_q,
    input logic [1:0] phase_q,
    input logic sweep_rd,
    input logic rd_valid,
    input logic [BAR_W-1:0] rd_barrier,
    input logic cmp_valid_q,
    input logic [BAR_W-1:0] cmp_barrier,
    input logic cmp_rsp,
    input logic cmp_init,
    input logic cmp_entry_open,
    input logic cmp_entry_last,
    input logic cmp_entry_initialized,
    input logic cmp_generation_match,
    input logic cmp_close,
    input logic cmp_write,
    input logic cmp_rearm,
    input logic wake_room,
    input logic port_write,
    input logic wake_push,
    input logic wake_pop,
    input logic wake_full
);

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  // Generation of the next wake of each barrier
  // Every barrier starts at generation 0 and each close sends one wake, so the
  // wakes of one barrier must name consecutive generations.
  logic [15:0] next_wake_gen_q[NUM_BAR];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_wake_gen_q <= '{default: '0};
    end else if (wake_pop) begin
      next_wake_gen_q[bar_egr_wake_o.barrier] <= bar_egr_wake_o.generation + 1'b1;
    end
  end

  // Issue
  a_issue_ready :
  assert property (trk_bar_valid_i |-> bar_trk_ready_o);

  a_issue_opcode :
  assert property (trk_bar_valid_i |-> trk_bar_opcode_i inside {OP_BAR_INIT, OP_BAR_ARRIVE});

  a_ready_after_clear :
  assert property (bar_trk_ready_o |-> !clearing_q);

  // Results
  a_rsp_after_issue :
  assert property (trk_bar_valid_i |-> ##5 bar_lb_rsp_valid_o);

  a_rsp_has_issue :
  assert property (bar_lb_rsp_valid_o |-> $past(trk_bar_valid_i, 5));

  a_rsp_known :
  assert property (bar_lb_rsp_valid_o |-> !$isunknown({bar_lb_rsp_status_o, bar_lb_rsp_info_o}));

  a_rsp_status :
  assert property (bar_lb_rsp_valid_o |->
                   bar_lb_rsp_status_o inside {ST_OK, ST_BAR_STALE, ST_ERR_UNSUPPORTED});

  a_rsp_reserved_zero :
  assert property (bar_lb_rsp_valid_o |-> bar_lb_rsp_info_o.reserved == '0);

  a_rsp_rearm_known :
  assert property (bar_lb_rsp_valid_o |-> !$isunknown(bar_lb_rsp_rearm_o));

  a_room_known :
  assert property (!$isunknown(bar_trk_room_o));

  // Closes and requests sent back
  // Only a request that would close a generation while the wake queue is full
  // goes back to its tracker, and it leaves the entry untouched. Every other
  // request is answered from this compare.
  logic cmp_would_close;

  assign cmp_would_close = cmp_init ? cmp_entry_open :
      (cmp_entry_initialized && cmp_generation_match && cmp_entry_last);

  a_close_with_room :
  assert property (cmp_valid_q && cmp_close |-> wake_room);

  a_rearm_only_full_close :
  assert property (cmp_rsp && cmp_rearm |-> cmp_would_close && !wake_room);

  a_close_or_rearm :
  assert property (cmp_rsp && cmp_would_close |-> cmp_close != cmp_rearm);

  a_rearm_writes_nothing :
  assert property (cmp_rsp && cmp_rearm |-> !cmp_write && !cmp_close);

  c_close_sent_back :
  cover property (cmp_rsp && cmp_rearm);

  // RAM port
  a_port_one_access :
  assert property (!(rd_valid && port_write) && !(clearing_q && (rd_valid || port_write)));

  // DR-11: no entry is read between the read and the write of another access
  a_entry_interlock :
  assert property (rd_valid && cmp_valid_q |-> rd_barrier != cmp_barrier);

  // The sweeper reads every frame unless the entry it waits on is held
  a_sweep_slot :
  assert property ((phase_q == 2'd0) && !clearing_q |-> sweep_rd || cmp_valid_q);

  // Wakes
  a_wake_no_overflow :
  assert property (wake_push |-> !wake_full || wake_pop);

  a_wake_known :
  assert property (bar_egr_wake_valid_o |-> !$isunknown(bar_egr_wake_o));

  a_wake_kind :
  assert property (bar_egr_wake_valid_o |->
                   (bar_egr_wake_o.kind == WAKE_BARRIER) && (bar_egr_wake_o.line == '0) &&
                   (bar_egr_wake_o.targets != '0));

  a_wake_stable :
  assert property (bar_egr_wake_valid_o && !egr_bar_wake_ready_i |=>
                   bar_egr_wake_valid_o && $stable(
      bar_egr_wake_o
  ));

  a_wake_counted :
  assert property (bar_csr_wake_o == (bar_egr_wake_valid_o && egr_bar_wake_ready_i));

  a_wake_once_per_generation :
  assert property (wake_pop |->
                   bar_egr_wake_o.generation == next_wake_gen_q[bar_egr_wake_o.barrier]);

endmodule
