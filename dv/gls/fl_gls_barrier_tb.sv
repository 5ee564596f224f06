// Reset check of the fl_barrier netlist from unknown state
`timescale 1ps / 1ps
module fl_gls_barrier_tb;

  localparam int CLOCK_HALF_PS = 1250;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 2000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic bar_trk_ready;
  logic bar_trk_room;
  logic bar_lb_rsp_valid;
  logic bar_egr_wake_valid;
  logic bar_csr_wake;

  always #CLOCK_HALF_PS clk_i = ~clk_i;

  // Requests held off, wakes always taken
  fl_barrier u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .bar_trk_ready_o     (bar_trk_ready),
      .bar_trk_room_o      (bar_trk_room),
      .trk_bar_valid_i     (1'b0),
      .trk_bar_opcode_i    ('0),
      .trk_bar_arg_i       ('0),
      .trk_bar_rid_i       ('0),
      .bar_lb_rsp_valid_o  (bar_lb_rsp_valid),
      .bar_lb_rsp_status_o (),
      .bar_lb_rsp_info_o   (),
      .bar_lb_rsp_rearm_o  (),
      .bar_egr_wake_valid_o(bar_egr_wake_valid),
      .bar_egr_wake_o      (),
      .egr_bar_wake_ready_i(1'b1),
      .bar_csr_wake_o      (bar_csr_wake)
  );

  wire [4:0] control = {
    bar_trk_ready, bar_trk_room, bar_lb_rsp_valid, bar_egr_wake_valid, bar_csr_wake
  };
  localparam string CONTROL_NAMES =
      "bar_trk_ready_o bar_trk_room_o bar_lb_rsp_valid_o bar_egr_wake_valid_o bar_csr_wake_o";

  `include "fl_gls_reset_check.svh"

endmodule
