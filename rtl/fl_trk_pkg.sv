// One-hot helpers shared by the tracker submodules
package fl_trk_pkg;
  import fl_pkg::*;

  // One-hot selects and encoders are written as a reduction OR per output bit, so that
  // synthesis builds balanced trees rather than 64-deep OR chains.
  function automatic trk_idx_t trk_index(logic [NUM_TRK-1:0] onehot);
    trk_idx_t idx;
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < TRK_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = onehot[i] && i[b];
      end
      idx[b] = |column;
    end
    return idx;
  endfunction

  // Bit i is set when any bit at or below i is set. Log-depth, not a priority chain.
  function automatic logic [NUM_TRK-1:0] prefix_below(logic [NUM_TRK-1:0] vector);
    logic [NUM_TRK-1:0] prefix;
    prefix = vector;
    for (int unsigned shift = 1; shift < NUM_TRK; shift *= 2) begin
      prefix |= prefix << shift;
    end
    return prefix;
  endfunction

  function automatic logic [NUM_TRK-1:0] lowest_set(logic [NUM_TRK-1:0] vector);
    return vector & ~prefix_below(vector << 1);
  endfunction

endpackage
