// Tracker table searches for a newcomer and for the waiters on a failed grant
module fl_trk_search
  import fl_pkg::*;
  import fl_trk_pkg::*;
(
    // Newcomer from ingress
    input line_addr_t alloc_line_i,
    input req_id_t alloc_rid_i,

    // Slot table of the home interface
    input line_addr_t [NUM_SLOT-1:0] slot_line_i,
    input logic [NUM_SLOT-1:0] slot_owned_i,

    // Grant notice
    input trk_idx_t grant_id_i,

    // Tracker state
    input req_desc_t [NUM_TRK-1:0] desc_i,
    input logic [NUM_TRK-1:0] valid_i,
    input logic [NUM_TRK-1:0] issued_i,
    input logic [NUM_TRK-1:0] lineless_i,
    input logic [NUM_TRK-1:0] chain_tail_i,
    input logic [NUM_TRK-1:0] stream_tail_i,

    // Results
    output logic [NUM_TRK-1:0] free_onehot_o,
    output trk_idx_t free_idx_o,
    output logic [NUM_TRK-1:0] chain_hit_o,
    output trk_idx_t chain_hit_idx_o,
    output logic [NUM_TRK-1:0] stream_hit_o,
    output trk_idx_t stream_hit_idx_o,
    output logic slot_hit_any_o,
    output slot_idx_t slot_hit_idx_o,
    output logic [NUM_TRK-1:0] err_hit_o
);

  logic [NUM_SLOT-1:0] slot_hit;
  line_addr_t grant_line;

  // Free tracker choice
  assign free_onehot_o = lowest_set(~valid_i);
  assign free_idx_o = trk_index(free_onehot_o);

  // Tail searches
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      chain_hit_o[i] = valid_i[i] && !issued_i[i] && !lineless_i[i] && chain_tail_i[i] &&
          (desc_i[i].line == alloc_line_i);
      stream_hit_o[i] = valid_i[i] && stream_tail_i[i] && (desc_i[i].rid == alloc_rid_i);
    end
  end

  assign chain_hit_idx_o  = trk_index(chain_hit_o);
  assign stream_hit_idx_o = trk_index(stream_hit_o);

  // Owned slot for a new chain head
  always_comb begin
    logic [NUM_SLOT-1:0] column;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      slot_hit[s] = slot_owned_i[s] && (slot_line_i[s] == alloc_line_i);
    end
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        column[s] = slot_hit[s] && s[b];
      end
      slot_hit_idx_o[b] = |column;
    end
  end

  assign slot_hit_any_o = (slot_hit != '0);

  // Waiters on a failed grant
  assign grant_line = desc_i[grant_id_i].line;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      err_hit_o[i] = valid_i[i] && !issued_i[i] && !lineless_i[i] && (desc_i[i].line == grant_line);
    end
  end

endmodule
