// Cover point of the accumulate manager: a recall of a line whose partial
// adds are still in the FP lanes
module fl_acc_manager_cov
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NUM_SLOT-1:0] acc_trk_slot_mode_o,
    input logic                acc_lb_inject_valid_o,
    input acc_inject_t         acc_lb_inject_o,
    input logic [NUM_SLOT-1:0] hif_acc_recall_i
);

  // Injected passes reach the lanes' last stage within this many cycles
  localparam int unsigned IN_FLIGHT_CYCLES = 8;

  logic [NUM_SLOT-1:0][3:0] flight_q;
  logic [NUM_SLOT-1:0] in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (acc_lb_inject_valid_o && acc_lb_inject_o.slot == slot_idx_t'(s)) begin
          flight_q[s] <= 4'(IN_FLIGHT_CYCLES);
        end else if (flight_q[s] != '0) begin
          flight_q[s] <= flight_q[s] - 4'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
    assign in_flight[s] = flight_q[s] != '0;
  end

  c_recall_partials_in_adder :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (hif_acc_recall_i & acc_trk_slot_mode_o & in_flight) != '0);

endmodule
