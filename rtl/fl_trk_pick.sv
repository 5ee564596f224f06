// Issue rules and the pick. A chain head is eligible once its stream, its line slot, the
// four-cycle gap behind an FP op of its line and the accumulate manager let it go, and
// it is ready once its WB cycle is free. Each cycle the oldest ready tracker issues,
// trackers on urgent slots first, unless a release read blocks its bank, and heads that
// need the manager first send it one request per cycle instead.
module fl_trk_pick
  import fl_pkg::*;
  import fl_acc_pkg::*;
  import fl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation, for the age matrix
    input logic alloc_valid_i,
    input logic [NUM_TRK-1:0] alloc_onehot_i,

    // Tracker state
    input req_desc_t [NUM_TRK-1:0] desc_i,
    input logic [NUM_TRK-1:0] head_i,
    input logic [NUM_TRK-1:0] stream_hold_i,
    input logic [NUM_TRK-1:0] lineless_i,
    input logic [NUM_TRK-1:0] long_i,
    input logic [NUM_TRK-1:0] stream_wait_i,
    input trk_idx_t stream_pred_i[NUM_TRK],
    input logic [NUM_TRK-1:0] slot_valid_i,
    input slot_idx_t slot_i[NUM_TRK],
    input logic [NUM_TRK-1:0] err_home_i,
    input logic [1:0] halves_i[NUM_TRK],
    input line_poison_t chunks_i[NUM_TRK],
    input logic [ARG_W-1:0] arg_i[NUM_TRK],

    // Issue gating
    input logic [NUM_SLOT-1:0] slot_owned_i,
    input logic [NUM_SLOT-1:0] slot_urgent_i,
    input logic [NUM_BANK-1:0] bank_block_i,
    input logic wb_free_int_i,
    input logic wb_free_fp_i,
    input logic rsp_avail_i,
    input logic bar_ready_i,
    input logic bar_room_i,
    input logic [NUM_TRK-1:0] rearmed_i,
    input logic mon_ready_i,

    // Accumulate manager
    input logic [NUM_SLOT-1:0] acc_slot_mode_i,
    input acc_key_t [NUM_SLOT-1:0] acc_slot_key_i,
    input logic [NUM_SLOT-1:0] acc_slot_snap_i,
    input logic [NUM_SLOT-1:0] acc_slot_hold_i,
    input logic [NUM_SLOT-1:0] acc_slot_refused_i,
    input logic acc_is_busy_i,
    input logic acc_next_busy_i,
    output logic prep_valid_o,
    output acc_prep_t prep_o,

    // Issue
    output logic pick_valid_o,
    output logic [NUM_TRK-1:0] pick_onehot_o,
    output logic issue_fire_o,
    output trk_idx_t issue_idx_o,
    output logic issue_slot_valid_o,
    output slot_idx_t issue_slot_o,
    output issue_t issue_o,
    output logic [1:0] issue_halves_o,

    // Barrier and monitor units
    output logic bar_valid_o,
    output opcode_e bar_opcode_o,
    output logic [ARG_W-1:0] bar_arg_o,
    output req_id_t bar_rid_o,
    output logic mon_valid_o,
    output opcode_e mon_opcode_o,
    output line_addr_t mon_line_o,
    output req_id_t mon_rid_o
);

  // An op behind an FP op on its line issues at least DEPTH_GAP + 1 cycles after it, so that
  // its RD meets the FP result in F4 and its EX or F1 meets it in WB. This also keeps a short
  // op behind a long op in its ordered stream from reaching WB first.
  localparam int unsigned DEPTH_GAP = FP_WB_DEPTH - INT_WB_DEPTH;

  typedef struct packed {
    logic      valid;
    logic      long_op;
    logic      acc_add;
    logic      slot_valid;
    slot_idx_t slot;
    trk_idx_t  trk;
  } issue_history_t;

  logic           [NUM_TRK-1:0] older_q         [  NUM_TRK];
  issue_history_t               history_q       [DEPTH_GAP];
  logic           [        1:0] long_recent_q;
  logic                         short_pending_q;

  // Readiness
  logic           [NUM_TRK-1:0] eligible;
  logic           [NUM_TRK-1:0] prep_need;
  logic           [NUM_TRK-1:0] two_pass;
  logic           [NUM_TRK-1:0] depth_hold;
  logic           [NUM_TRK-1:0] slot_open;
  logic           [NUM_TRK-1:0] unit_open;
  logic           [NUM_TRK-1:0] acc_add;
  logic           [NUM_TRK-1:0] acc_refused;
  acc_key_t                     head_key        [  NUM_TRK];
  logic           [NUM_TRK-1:0] slot_held;
  acc_prep_e                    prep_kind       [  NUM_TRK];
  logic           [NUM_TRK-1:0] prep_ready;
  logic           [NUM_TRK-1:0] prep_onehot;

  // Short ops beside long ones
  logic                         short_eligible;
  logic                         short_slot_wait;
  logic                         long_stop;
  logic                         short_turn;
  logic                         short_fire;

  // Pick
  logic           [NUM_TRK-1:0] ready;
  logic           [NUM_TRK-1:0] urgent_ready;
  logic           [NUM_TRK-1:0] oldest_ready;
  logic           [NUM_TRK-1:0] oldest_urgent;
  logic           [NUM_TRK-1:0] pick_onehot;
  logic                         issue_long;
  logic                         issue_acc_add;
  logic                         issue_refused;
  req_desc_t                    issue_desc;
  logic           [  ARG_W-1:0] issue_arg;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      acc_add[i]  = desc_i[i].acc && (desc_i[i].opcode == OP_FADD);
      head_key[i] = '{fmt: desc_i[i].fmt, rm: desc_i[i].rm};
    end
  end

  // Readiness
  // Only FP ops are long ops with a slot, because barrier and monitor requests are lineless.
  // Holding every op behind an FP op on its line, whatever bytes they touch, keeps WB in
  // issue order per line, and forwarding works on whole line images anyway. A barrier
  // request sent back for want of wake room waits until the barrier unit has room again.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      slot_open[i] = slot_valid_i[i] && slot_owned_i[slot_i[i]];
      unit_open[i] =
          !(is_barrier_op(desc_i[i].opcode) && (!bar_ready_i || (rearmed_i[i] && !bar_room_i))) &&
          !(is_monitor_op(desc_i[i].opcode) && !mon_ready_i);

      // Accumulate adds of one line take turns on four partials, so they
      // need no gap between them
      depth_hold[i] = 1'b0;
      for (int unsigned k = 0; k < DEPTH_GAP; k++) begin
        depth_hold[i] |= history_q[k].valid && history_q[k].long_op &&
            ((history_q[k].slot_valid && slot_valid_i[i] && (history_q[k].slot == slot_i[i]) &&
              !(history_q[k].acc_add && acc_add[i])) ||
             (!long_i[i] && stream_wait_i[i] && (history_q[k].trk == stream_pred_i[i])));
      end

      // Work the manager has to do before the head can issue. The manager
      // answers the opening of an add refused for poison by marking its line
      // slot refused instead, and the add then issues as an ordinary FP add.
      prep_need[i] = 1'b0;
      prep_kind[i] = PREP_DRAIN;
      if (acc_add[i]) begin
        prep_kind[i] = PREP_OPEN;
        prep_need[i] = acc_slot_mode_i[slot_i[i]] ? (acc_slot_key_i[slot_i[i]] != head_key[i]) :
            !acc_slot_refused_i[slot_i[i]];
      end else if (desc_i[i].opcode == OP_READ) begin
        prep_kind[i] = PREP_SNAP;
        prep_need[i] = acc_slot_mode_i[slot_i[i]] && !acc_slot_snap_i[slot_i[i]];
      end else if (desc_i[i].opcode == OP_DRAIN) begin
        prep_kind[i] = PREP_CARRY;
        prep_need[i] = acc_slot_mode_i[slot_i[i]];
      end else begin
        prep_need[i] = acc_slot_mode_i[slot_i[i]];
      end
      prep_need[i] = prep_need[i] && slot_valid_i[i] && !err_home_i[i] && !lineless_i[i];
      slot_held[i] = slot_valid_i[i] && acc_slot_hold_i[slot_i[i]];
      two_pass[i] = acc_add[i] && (halves_i[i] == 2'b11);
      acc_refused[i] = acc_add[i] && slot_valid_i[i] && !err_home_i[i] &&
          !acc_slot_mode_i[slot_i[i]];

      prep_ready[i] = head_i[i] && !stream_hold_i[i] && slot_open[i] && prep_need[i] &&
          !slot_held[i] && !err_home_i[i];

      eligible[i] = head_i[i] && !stream_hold_i[i] && !depth_hold[i] && unit_open[i] &&
          (err_home_i[i] || lineless_i[i] || slot_open[i]) &&
          (err_home_i[i] || (!prep_need[i] && !slot_held[i] &&
                             !(two_pass[i] && acc_next_busy_i)));
    end
  end

  // One preparation request per cycle, oldest first
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      prep_onehot[i] = prep_ready[i] && ((prep_ready & older_q[i]) == '0);
    end
  end

  always_comb begin
    acc_prep_t candidate;
    prep_o = '0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      candidate = '{slot: slot_i[i], kind: prep_kind[i], key: head_key[i], chunks: chunks_i[i]};
      prep_o |= prep_onehot[i] ? candidate : '0;
    end
  end

  assign prep_valid_o = (prep_ready != '0);

  // Short ops beside long ones
  // A short op at t needs WB t + 3, which a long pass issued at t - 3 takes. When WB t + 4
  // and t + 5 are also taken, we keep long ops out of IS for this one cycle, which leaves
  // WB t + 6 free for the short op to take at t + 3. Long ops go on issuing in between.
  // Once a short op has been held, the first cycle whose WB is free goes to short ops
  // ahead of older long ops, or an accumulate line, which always has older adds waiting,
  // would take the free cycle back.
  assign short_eligible = (eligible & ~long_i) != '0;
  assign short_slot_wait = !wb_free_int_i && short_eligible;
  assign long_stop = short_slot_wait && (long_recent_q == 2'b11);
  assign short_turn = short_pending_q && wb_free_int_i && short_eligible;
  assign short_fire = issue_fire_o && !issue_long;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_pending_q <= 1'b0;
      long_recent_q   <= '0;
    end else begin
      short_pending_q <= !short_fire && (short_slot_wait || (short_pending_q && short_eligible));
      long_recent_q   <= {long_recent_q[0], (issue_fire_o && issue_long) || acc_is_busy_i};
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      ready[i] = eligible[i] &&
          (long_i[i] ? (wb_free_fp_i && !long_stop && !short_turn) : wb_free_int_i);
      urgent_ready[i] = ready[i] && slot_valid_i[i] && slot_urgent_i[slot_i[i]];
    end
  end

  // Oldest first, urgent slots ahead. Both age searches run side by side and the urgent
  // one wins late, which keeps the 64-input OR of the urgent set off the age search path.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      oldest_ready[i]  = ready[i] && ((ready & older_q[i]) == '0);
      oldest_urgent[i] = urgent_ready[i] && ((urgent_ready & older_q[i]) == '0);
    end
  end

  assign pick_onehot = (urgent_ready != '0) ? oldest_urgent : oldest_ready;

  // Release read bank block
  logic [NUM_BANK-1:0] pick_bank;

  // The block comes late, from the release pick and the opening pass at IS,
  // so it stops the picked tracker instead of taking part in the age search.
  // Nothing issues in that cycle, even when a younger tracker could.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANK; b++) begin
      logic [NUM_TRK-1:0] column;
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = pick_onehot[i] && slot_valid_i[i] && !err_home_i[i] && !lineless_i[i] &&
            (slot_i[i][0] == 1'(b));
      end
      pick_bank[b] = |column;
    end
  end

  // The bank block is the last term of the issue, so that RAM reads and
  // tracker updates can start from the pick and take the issue late.
  assign pick_valid_o  = (ready != '0) && rsp_avail_i && !acc_is_busy_i;
  assign pick_onehot_o = pick_onehot;
  assign issue_fire_o  = pick_valid_o && ((pick_bank & bank_block_i) == '0);
  assign issue_idx_o   = trk_index(pick_onehot);

  // Issued tracker fields
  always_comb begin
    logic [NUM_TRK-1:0] column;
    issue_slot_valid_o = (pick_onehot & slot_valid_i) != '0;
    issue_long = (pick_onehot & long_i) != '0;
    issue_refused = (pick_onehot & acc_refused) != '0;
    issue_acc_add = ((pick_onehot & acc_add) != '0) && !issue_refused;
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = pick_onehot[i] && slot_i[i][b];
      end
      issue_slot_o[b] = |column;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_issue_halves
    logic [NUM_TRK-1:0] column;
    for (genvar i = 0; i < NUM_TRK; i++) begin : g_trk
      assign column[i] = pick_onehot[i] && halves_i[i][b];
    end
    assign issue_halves_o[b] = |column;
  end

  for (genvar b = 0; b < $bits(req_desc_t); b++) begin : g_issue_desc
    logic [NUM_TRK-1:0] column;
    for (genvar i = 0; i < NUM_TRK; i++) begin : g_trk
      assign column[i] = pick_onehot[i] && desc_i[i][b];
    end
    assign issue_desc[b] = |column;
  end

  always_comb begin
    issue_o = '0;
    issue_o.trk = issue_idx_o;
    issue_o.slot = issue_slot_valid_o ? issue_slot_o : '0;
    issue_o.err_home = (pick_onehot & err_home_i) != '0;
    issue_o.desc = issue_desc;
    issue_o.desc.acc = issue_desc.acc && !issue_refused;
  end

  // Barrier and monitor issue
  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < ARG_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = pick_onehot[i] && arg_i[i][b];
      end
      issue_arg[b] = |column;
    end
  end

  assign bar_valid_o  = issue_fire_o && is_barrier_op(issue_desc.opcode);
  assign bar_opcode_o = issue_desc.opcode;
  assign bar_arg_o    = issue_arg;
  assign bar_rid_o    = issue_desc.rid;

  assign mon_valid_o  = issue_fire_o && is_monitor_op(issue_desc.opcode);
  assign mon_opcode_o = issue_desc.opcode;
  assign mon_line_o   = issue_desc.line;
  assign mon_rid_o    = issue_desc.rid;

  // Age matrix: row i holds the trackers allocated before tracker i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '{default: '0};
    end else if (alloc_valid_i) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        older_q[i] <= alloc_onehot_i[i] ? ~alloc_onehot_i : (older_q[i] & ~alloc_onehot_i);
      end
    end
  end

  // Recent issues for the depth hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '{default: '0};
    end else begin
      history_q[0] <= '{
          valid: issue_fire_o,
          long_op: issue_long,
          acc_add: issue_acc_add,
          slot_valid: issue_slot_valid_o,
          slot: issue_slot_o,
          trk: issue_idx_o
      };
      for (int unsigned k = 1; k < DEPTH_GAP; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

endmodule
