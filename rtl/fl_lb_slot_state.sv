// Per-slot state of the line buffer: dirty bit, line poison, commit sequence
// number and the count of issued ops and injected passes that have not reached WB
module fl_lb_slot_state
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Grant written into a slot
    input logic fill_valid_i,
    input slot_idx_t fill_slot_i,
    input line_poison_t fill_poison_i,
    input epoch_t fill_epoch_i,

    // Op issued to a slot
    input logic issue_valid_i,
    input slot_idx_t issue_slot_i,

    // Op or injected pass leaving WB
    input logic retire_valid_i,
    input slot_idx_t retire_slot_i,

    // Commit index taken, and line written, at WB
    input logic commit_valid_i,
    input slot_idx_t commit_slot_i,
    input logic write_valid_i,
    input slot_idx_t write_slot_i,

    output line_poison_t [NUM_SLOT-1:0] slot_poison_o,
    output epoch_t [NUM_SLOT-1:0] slot_epoch_o,
    output cidx_t [NUM_SLOT-1:0] slot_cidx_o,
    output logic [NUM_SLOT-1:0] slot_dirty_o,
    output logic [NUM_SLOT-1:0] slot_busy_o
);

  localparam int unsigned INFLIGHT_W = $clog2(FP_WB_DEPTH + 1);

  typedef logic [INFLIGHT_W-1:0] inflight_count_t;

  logic [NUM_SLOT-1:0] slot_dirty_q;
  line_poison_t [NUM_SLOT-1:0] slot_poison_q;
  epoch_t [NUM_SLOT-1:0] slot_epoch_q;
  cidx_t [NUM_SLOT-1:0] slot_cidx_q;
  inflight_count_t [NUM_SLOT-1:0] slot_inflight_q;
  inflight_count_t [NUM_SLOT-1:0] slot_inflight_d;
  logic [NUM_SLOT-1:0] slot_busy_q;
  logic [NUM_SLOT-1:0] slot_fill;
  logic [NUM_SLOT-1:0] slot_commit;
  logic [NUM_SLOT-1:0] slot_issue;
  logic [NUM_SLOT-1:0] slot_retire;
  logic [NUM_SLOT-1:0] slot_write;

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      slot_fill[s]   = fill_valid_i && (fill_slot_i == SLOT_W'(s));
      slot_commit[s] = commit_valid_i && (commit_slot_i == SLOT_W'(s));
      slot_issue[s]  = issue_valid_i && (issue_slot_i == SLOT_W'(s));
      slot_retire[s] = retire_valid_i && (retire_slot_i == SLOT_W'(s));
      slot_write[s]  = write_valid_i && (write_slot_i == SLOT_W'(s));
    end
  end

  // Grant and commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_dirty_q  <= '0;
      slot_poison_q <= '0;
      slot_epoch_q  <= '0;
      slot_cidx_q   <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (slot_fill[s]) begin
          slot_dirty_q[s]  <= 1'b0;
          slot_poison_q[s] <= fill_poison_i;
          slot_epoch_q[s]  <= fill_epoch_i;
          slot_cidx_q[s]   <= '0;
        end else begin
          if (slot_commit[s]) begin
            slot_cidx_q[s] <= slot_cidx_q[s] + 1'b1;
          end
          if (slot_write[s]) begin
            slot_dirty_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // In-flight scoreboard
  // The busy bit is registered and counts an op from the cycle after its
  // issue, which the release read relies on.
  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      slot_inflight_d[s] = slot_inflight_q[s];
      if (slot_issue[s] != slot_retire[s]) begin
        slot_inflight_d[s] = slot_issue[s] ? slot_inflight_q[s] + 1'b1 : slot_inflight_q[s] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_inflight_q <= '0;
      slot_busy_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        slot_inflight_q[s] <= slot_inflight_d[s];
        slot_busy_q[s] <= (slot_inflight_d[s] != '0);
      end
    end
  end

  assign slot_poison_o = slot_poison_q;
  assign slot_epoch_o  = slot_epoch_q;
  assign slot_cidx_o   = slot_cidx_q;
  assign slot_dirty_o  = slot_dirty_q;
  assign slot_busy_o   = slot_busy_q;

endmodule
