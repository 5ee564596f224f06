// Reset check of the fl_tracker netlist from unknown state
`timescale 1ps / 1ps
module fl_gls_tracker_tb;

  localparam int CLOCK_HALF_PS = 1250;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 2000;

  // The tracker is laid out at the reduced sizes of fl_pkg, and the netlist
  // has lost the package, so its widths are given here.
  localparam int NUM_SLOT = 4;
  localparam int TRK_W = 3;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [TRK_W:0] free_count;
  logic [NUM_SLOT-1:0] slot_waiting;
  logic acq_valid;
  logic acc_prep_valid;
  logic lb_pick_valid;
  logic lb_issue_valid;
  logic bar_valid;
  logic mon_valid;

  always #CLOCK_HALF_PS clk_i = ~clk_i;

  // No allocations, grants or releases, and every unit ready to take an issue
  fl_tracker u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ing_trk_alloc_valid_i    (1'b0),
      .ing_trk_alloc_i          ('0),
      .trk_ing_free_count_o     (free_count),
      .hif_trk_slot_line_i      ('0),
      .hif_trk_slot_owned_i     ('0),
      .hif_trk_slot_urgent_i    ('0),
      .trk_hif_slot_waiting_o   (slot_waiting),
      .trk_hif_acq_valid_o      (acq_valid),
      .trk_hif_acq_o            (),
      .hif_trk_grant_valid_i    (1'b0),
      .hif_trk_grant_i          ('0),
      .trk_hif_grant_rid_o      (),
      .trk_hif_grant_txn_o      (),
      .hif_trk_slot_lost_valid_i(1'b0),
      .hif_trk_slot_lost_i      ('0),
      .lb_trk_bank_block_i      ('0),
      .lb_trk_wb_free_int_i     (1'b1),
      .lb_trk_wb_free_fp_i      (1'b1),
      .egr_trk_rsp_avail_i      (1'b1),
      .bar_trk_ready_i          (1'b1),
      .bar_trk_room_i           (1'b1),
      .mon_trk_ready_i          (1'b1),
      .acc_trk_slot_mode_i      ('0),
      .acc_trk_slot_key_i       ('0),
      .acc_trk_slot_snap_i      ('0),
      .acc_trk_slot_hold_i      ('0),
      .acc_trk_slot_refused_i   ('0),
      .acc_trk_is_busy_i        (1'b0),
      .acc_trk_next_busy_i      (1'b0),
      .trk_acc_prep_valid_o     (acc_prep_valid),
      .trk_acc_prep_o           (),
      .trk_lb_pick_valid_o      (lb_pick_valid),
      .trk_lb_issue_valid_o     (lb_issue_valid),
      .trk_lb_issue_o           (),
      .trk_lb_operand_o         (),
      .trk_acc_issue_halves_o   (),
      .trk_bar_valid_o          (bar_valid),
      .trk_bar_opcode_o         (),
      .trk_bar_arg_o            (),
      .trk_bar_rid_o            (),
      .trk_mon_valid_o          (mon_valid),
      .trk_mon_opcode_o         (),
      .trk_mon_line_o           (),
      .trk_mon_rid_o            (),
      .lb_trk_free_valid_i      (1'b0),
      .lb_trk_free_i            ('0),
      .lb_trk_rearm_valid_i     (1'b0)
  );

  wire [13:0] control = {free_count, slot_waiting, acq_valid, acc_prep_valid, lb_pick_valid,
                         lb_issue_valid, bar_valid, mon_valid};
  localparam string CONTROL_NAMES =
      "trk_ing_free_count_o trk_hif_slot_waiting_o trk_hif_acq_valid_o trk_acc_prep_valid_o trk_lb_pick_valid_o trk_lb_issue_valid_o trk_bar_valid_o trk_mon_valid_o";

  `include "fl_gls_reset_check.svh"

endmodule
