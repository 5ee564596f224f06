// Acquires for chain heads without a slot, and the slots whose head waits to issue
module fl_trk_acquire
  import fl_pkg::*;
  import fl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracker state
    input req_desc_t [NUM_TRK-1:0] desc_i,
    input logic [NUM_TRK-1:0] head_i,
    input logic [NUM_TRK-1:0] stream_hold_i,
    input logic [NUM_TRK-1:0] lineless_i,
    input logic [NUM_TRK-1:0] slot_valid_i,
    input slot_idx_t slot_i[NUM_TRK],
    input logic [NUM_TRK-1:0] acquiring_i,
    input logic [NUM_TRK-1:0] err_home_i,

    // Home interface
    output logic acq_valid_o,
    output home_a_t acq_o,
    output logic [NUM_TRK-1:0] acq_onehot_o,
    output logic [NUM_SLOT-1:0] slot_waiting_o
);

  logic [ NUM_TRK-1:0] request;
  logic [ NUM_TRK-1:0] mask_q;
  logic [ NUM_TRK-1:0] masked;
  logic [NUM_SLOT-1:0] slot_decode[NUM_TRK];

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      request[i] = head_i[i] && !lineless_i[i] && !slot_valid_i[i] && !acquiring_i[i] &&
          !err_home_i[i];
    end
  end

  // Round robin, the mask keeps the trackers above the last one served
  assign masked = request & mask_q;
  assign acq_onehot_o = lowest_set((masked != '0) ? masked : request);
  assign acq_valid_o = (request != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (acq_valid_o) begin
      mask_q <= prefix_below(acq_onehot_o << 1);
    end
  end

  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < LINE_ADDR_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = acq_onehot_o[i] && desc_i[i].line[b];
      end
      acq_o.line[b] = |column;
    end
  end

  assign acq_o.id = trk_index(acq_onehot_o);

  // Slots whose head could issue now
  // Only a chain head ever holds a slot, so the head term is left out to keep
  // this path to the home interface short.
  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      slot_decode[i] = (slot_valid_i[i] && !stream_hold_i[i]) ? (NUM_SLOT'(1) << slot_i[i]) : '0;
    end
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = slot_decode[i][s];
      end
      slot_waiting_o[s] = |column;
    end
  end

endmodule
