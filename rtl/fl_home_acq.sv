// Acquire table of the home interface, one entry per acquire id, and the A channel
module fl_home_acq
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New acquire from the trackers
    input logic insert_valid_i,
    input home_a_t insert_i,
    input logic insert_blocked_i,
    input slot_idx_t insert_slot_i,

    // Release of a slot has left on C
    input logic release_valid_i,
    input slot_idx_t release_slot_i,

    // Grant or grant error accepted on D
    input logic grant_valid_i,
    input trk_idx_t grant_id_i,
    output line_addr_t grant_line_o,
    output logic [TRK_W:0] outstanding_o,

    // Home A
    output logic a_valid_o,
    output home_a_t a_o,
    input logic a_ready_i
);

  logic [NUM_TRK-1:0] entry_valid_q;
  logic [NUM_TRK-1:0] entry_sent_q;
  logic [NUM_TRK-1:0] entry_blocked_q;
  slot_idx_t [NUM_TRK-1:0] entry_slot_q;
  line_addr_t [NUM_TRK-1:0] entry_line_q;
  logic [TRK_W:0] outstanding_q;

  logic [NUM_TRK-1:0] entry_ready;
  logic [NUM_TRK-1:0] pick_onehot;
  trk_idx_t pick_id;
  logic pick_valid;
  logic a_load;
  logic a_valid_q;
  home_a_t a_q;
  logic insert_wakes;

  // Fair pick among unblocked entries
  assign entry_ready = entry_valid_q & ~entry_sent_q & ~entry_blocked_q;

  fl_arb_rr #(
      .N(NUM_TRK)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (entry_ready),
      .advance_i    (a_load),
      .grant_o      (pick_onehot),
      .grant_idx_o  (pick_id),
      .grant_valid_o(pick_valid)
  );

  assign a_load = pick_valid && (!a_valid_q || a_ready_i);

  // A output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (a_load || a_ready_i) begin
      a_valid_q <= a_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_load) begin
      a_q.line <= entry_line_q[pick_id];
      a_q.id   <= pick_id;
    end
  end

  assign a_valid_o = a_valid_q;
  assign a_o = a_q;

  // An acquire that arrives as its slot leaves must not wait for a wake
  // that has already gone by.
  assign insert_wakes = release_valid_i && (release_slot_i == insert_slot_i);

  // Entry control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_sent_q <= '0;
      entry_blocked_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (insert_valid_i && (insert_i.id == TRK_W'(i))) begin
          entry_valid_q[i] <= 1'b1;
          entry_sent_q[i] <= 1'b0;
          entry_blocked_q[i] <= insert_blocked_i && !insert_wakes;
        end else begin
          if (grant_valid_i && (grant_id_i == TRK_W'(i))) begin
            entry_valid_q[i] <= 1'b0;
          end
          if (a_load && pick_onehot[i]) begin
            entry_sent_q[i] <= 1'b1;
          end
          if (release_valid_i && entry_blocked_q[i] && (entry_slot_q[i] == release_slot_i)) begin
            entry_blocked_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    if (insert_valid_i) begin
      entry_line_q[insert_i.id] <= insert_i.line;
      entry_slot_q[insert_i.id] <= insert_slot_i;
    end
  end

  // Outstanding count for the eviction target
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (insert_valid_i != grant_valid_i) begin
      outstanding_q <= insert_valid_i ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign outstanding_o = outstanding_q;
  assign grant_line_o  = entry_line_q[grant_id_i];

endmodule
