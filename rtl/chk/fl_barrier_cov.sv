// Cover points of the barrier unit: a last arrival and the timeout sweep on
// the same generation in the same frame
module fl_barrier_cov
  import fl_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             arrival_closes,
    input logic             arrival_at_deadline,
    input logic             sweep_close,
    input logic [BAR_W-1:0] sweep_barrier,
    input logic             arrival_behind_sweep,
    input logic             arrival_read,
    input logic [BAR_W-1:0] read_barrier
);

  // Cycles after the sweeper's compare that are left in its frame
  localparam logic [1:0] FRAME_REST = 2'd3;

  // Barrier closed by the sweeper, kept to the end of its frame
  logic [BAR_W-1:0] closed_barrier_q;
  logic [1:0] closed_age_q;
  logic closed_live;

  assign closed_live = closed_age_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_barrier_q <= '0;
      closed_age_q <= '0;
    end else if (sweep_close) begin
      closed_barrier_q <= sweep_barrier;
      closed_age_q <= FRAME_REST;
    end else if (closed_live) begin
      closed_age_q <= closed_age_q - 2'd1;
    end
  end

  c_last_arrival_at_deadline :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arrival_closes && arrival_at_deadline);

  // The interlock moves an arrival that meets the sweeper in its frame to the
  // read after the sweeper's write, so the timeout can win by one frame stage only
  c_timeout_ahead_of_last_arrival :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    closed_live && arrival_read && (read_barrier == closed_barrier_q));

  a_no_arrival_read_beside_sweep_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sweep_close && arrival_behind_sweep));

endmodule
