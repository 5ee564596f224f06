// Tracker and ordering table. Every accepted request waits in a tracker, linked behind
// the youngest unissued tracker of its line and behind the youngest live ordered tracker
// of its requester. A line chain head without a slot acquires the line, and each cycle the
// oldest ready tracker issues, trackers on urgent slots first. The issued head hands its
// slot to its line successor, so a hot line issues every cycle. Barrier and monitor
// requests need no line and are handed to their units at issue.
module fl_tracker
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation from ingress
    input logic ing_trk_alloc_valid_i,
    input alloc_t ing_trk_alloc_i,
    output logic [TRK_W:0] trk_ing_free_count_o,

    // Line ownership from the home interface
    input line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_i,
    input logic [NUM_SLOT-1:0] hif_trk_slot_owned_i,
    input logic [NUM_SLOT-1:0] hif_trk_slot_urgent_i,
    output logic [NUM_SLOT-1:0] trk_hif_slot_waiting_o,
    output logic trk_hif_acq_valid_o,
    output home_a_t trk_hif_acq_o,
    input logic hif_trk_grant_valid_i,
    input grant_note_t hif_trk_grant_i,
    input logic hif_trk_slot_lost_valid_i,
    input slot_idx_t hif_trk_slot_lost_i,

    // Issue gating
    input logic [NUM_BANK-1:0] lb_trk_bank_block_i,
    input logic lb_trk_wb_free_int_i,
    input logic lb_trk_wb_free_fp_i,
    input logic egr_trk_rsp_avail_i,
    input logic bar_trk_ready_i,
    input logic mon_trk_ready_i,

    // Accumulate manager
    input logic [NUM_SLOT-1:0] acc_trk_slot_mode_i,
    input acc_key_t [NUM_SLOT-1:0] acc_trk_slot_key_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_snap_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_hold_i,
    input logic acc_trk_is_busy_i,
    input logic acc_trk_next_busy_i,
    output logic trk_acc_prep_valid_o,
    output acc_prep_t trk_acc_prep_o,

    // Issue to the execute pipeline
    output logic trk_lb_issue_valid_o,
    output issue_t trk_lb_issue_o,
    output operand_t trk_lb_operand_o,
    output logic [1:0] trk_acc_issue_halves_o,

    // Issue to the barrier and monitor units
    output logic trk_bar_valid_o,
    output opcode_e trk_bar_opcode_o,
    output logic [ARG_W-1:0] trk_bar_arg_o,
    output req_id_t trk_bar_rid_o,
    output logic trk_mon_valid_o,
    output opcode_e trk_mon_opcode_o,
    output line_addr_t trk_mon_line_o,
    output req_id_t trk_mon_rid_o,

    // Release at WB
    input logic lb_trk_free_valid_i,
    input trk_idx_t lb_trk_free_i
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

  // Tracker state
  req_desc_t      [ NUM_TRK-1:0] desc_q;
  logic           [ NUM_TRK-1:0] valid_q;
  logic           [ NUM_TRK-1:0] issued_q;
  logic           [ NUM_TRK-1:0] lineless_q;
  logic           [ NUM_TRK-1:0] long_q;
  logic           [   ARG_W-1:0] arg_q                [  NUM_TRK];
  logic           [         1:0] halves_q             [  NUM_TRK];
  logic           [ NUM_TRK-1:0] chain_wait_q;
  trk_idx_t                      chain_pred_q         [  NUM_TRK];
  logic           [ NUM_TRK-1:0] chain_tail_q;
  logic           [ NUM_TRK-1:0] stream_wait_q;
  trk_idx_t                      stream_pred_q        [  NUM_TRK];
  logic           [ NUM_TRK-1:0] stream_pred_issued_q;
  logic           [ NUM_TRK-1:0] stream_commit_q;
  logic           [ NUM_TRK-1:0] stream_tail_q;
  logic           [ NUM_TRK-1:0] slot_valid_q;
  slot_idx_t                     slot_q               [  NUM_TRK];
  logic           [ NUM_TRK-1:0] acquiring_q;
  logic           [ NUM_TRK-1:0] err_home_q;
  logic           [ NUM_TRK-1:0] older_q              [  NUM_TRK];
  logic           [     TRK_W:0] free_count_q;
  issue_history_t                history_q            [DEPTH_GAP];

  logic           [ NUM_TRK-1:0] valid_d;
  logic           [ NUM_TRK-1:0] issued_d;
  logic           [ NUM_TRK-1:0] lineless_d;
  logic           [ NUM_TRK-1:0] long_d;
  logic           [ NUM_TRK-1:0] chain_wait_d;
  trk_idx_t                      chain_pred_d         [  NUM_TRK];
  logic           [ NUM_TRK-1:0] chain_tail_d;
  logic           [ NUM_TRK-1:0] stream_wait_d;
  trk_idx_t                      stream_pred_d        [  NUM_TRK];
  logic           [ NUM_TRK-1:0] stream_pred_issued_d;
  logic           [ NUM_TRK-1:0] stream_commit_d;
  logic           [ NUM_TRK-1:0] stream_tail_d;
  logic           [ NUM_TRK-1:0] slot_valid_d;
  slot_idx_t                     slot_d               [  NUM_TRK];
  logic           [ NUM_TRK-1:0] acquiring_d;
  logic           [ NUM_TRK-1:0] err_home_d;

  // Allocation
  req_desc_t                     alloc_desc;
  logic                          alloc_lineless;
  logic                          alloc_long;
  logic           [ NUM_TRK-1:0] free_first;
  trk_idx_t                      alloc_idx;
  logic           [ NUM_TRK-1:0] alloc_onehot;
  logic           [ NUM_TRK-1:0] chain_hit;
  logic                          chain_hit_any;
  trk_idx_t                      chain_hit_idx;
  logic           [ NUM_TRK-1:0] stream_hit;
  logic                          stream_hit_any;
  trk_idx_t                      stream_hit_idx;
  logic           [         1:0] alloc_halves;
  logic           [NUM_SLOT-1:0] slot_hit;
  logic                          slot_hit_any;
  slot_idx_t                     slot_hit_idx;

  // Grant error search
  line_addr_t                    grant_line;
  logic           [ NUM_TRK-1:0] err_hit;

  // Readiness and pick
  logic           [ NUM_TRK-1:0] head;
  logic           [ NUM_TRK-1:0] stream_hold;
  logic           [ NUM_TRK-1:0] depth_hold;
  logic           [ NUM_TRK-1:0] slot_open;
  logic           [ NUM_TRK-1:0] unit_open;
  logic           [ NUM_TRK-1:0] eligible;
  logic           [ NUM_TRK-1:0] acc_add;
  logic           [ NUM_TRK-1:0] two_pass;
  logic           [ NUM_TRK-1:0] slot_held;
  logic           [ NUM_TRK-1:0] prep_need;
  acc_prep_e                     prep_kind            [  NUM_TRK];
  logic           [ NUM_TRK-1:0] prep_ready;
  logic           [ NUM_TRK-1:0] prep_onehot;
  logic                          short_eligible;
  logic                          short_slot_wait;
  logic                          short_turn;
  logic                          short_turn_q;
  logic           [ NUM_TRK-1:0] ready;
  logic           [ NUM_TRK-1:0] urgent_ready;
  logic           [ NUM_TRK-1:0] oldest_ready;
  logic           [ NUM_TRK-1:0] oldest_urgent;
  logic           [ NUM_TRK-1:0] pick_onehot;
  logic           [ NUM_TRK-1:0] issue_onehot;
  logic                          issue_fire;
  trk_idx_t                      issue_idx;
  logic                          issue_slot_valid;
  slot_idx_t                     issue_slot;
  logic                          issue_long;
  logic                          issue_acc_add;
  req_desc_t                     issue_desc;
  logic           [   ARG_W-1:0] issue_arg;

  // Link events, found through the stored pointers
  logic           [ NUM_TRK-1:0] free_onehot;
  logic           [ NUM_TRK-1:0] chain_pred_issue;
  logic           [ NUM_TRK-1:0] stream_pred_issue;
  logic           [ NUM_TRK-1:0] stream_pred_free;
  logic                          tail_issue;
  logic                          tail_slot_valid;
  slot_idx_t                     tail_slot;
  logic                          stream_hit_issued;
  logic                          stream_hit_free;
  logic                          stream_hit_lineless;

  // Acquire and slot waiting
  logic           [NUM_SLOT-1:0] slot_decode          [  NUM_TRK];
  logic           [ NUM_TRK-1:0] acquire_mask_q;
  logic           [ NUM_TRK-1:0] acquire_masked;
  logic           [ NUM_TRK-1:0] acquire_request;
  logic           [ NUM_TRK-1:0] acquire_onehot;
  trk_idx_t                      acquire_idx;
  logic                          acquire_fire;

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

  function automatic logic lost_now(slot_idx_t slot);
    return hif_trk_slot_lost_valid_i && (hif_trk_slot_lost_i == slot);
  endfunction

  // Free tracker choice
  assign alloc_desc = ing_trk_alloc_i.desc;
  assign alloc_lineless = is_sync_op(alloc_desc.opcode);
  assign alloc_long = is_long_op(alloc_desc.opcode);

  // Line halves an accumulate add covers
  assign alloc_halves = alloc_desc.vec ?
      {|ing_trk_alloc_i.operand.mask[LINE_BYTES-1:LINE_BYTES/2],
       |ing_trk_alloc_i.operand.mask[LINE_BYTES/2-1:0]} :
      {alloc_desc.offset[OFFSET_W-1], !alloc_desc.offset[OFFSET_W-1]};

  assign free_first = lowest_set(~valid_q);
  assign alloc_idx = trk_index(free_first);
  assign alloc_onehot = ing_trk_alloc_valid_i ? free_first : '0;

  // Tail searches
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      chain_hit[i] = valid_q[i] && !issued_q[i] && !lineless_q[i] && chain_tail_q[i] &&
          (desc_q[i].line == alloc_desc.line);
      stream_hit[i] = valid_q[i] && stream_tail_q[i] && (desc_q[i].rid == alloc_desc.rid);
    end
  end

  assign chain_hit_any  = (chain_hit != '0);
  assign chain_hit_idx  = trk_index(chain_hit);
  assign stream_hit_any = (stream_hit != '0);
  assign stream_hit_idx = trk_index(stream_hit);

  // Owned slot search for a new chain head
  always_comb begin
    logic [NUM_SLOT-1:0] column;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      slot_hit[s] = hif_trk_slot_owned_i[s] && (hif_trk_slot_line_i[s] == alloc_desc.line);
    end
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        column[s] = slot_hit[s] && s[b];
      end
      slot_hit_idx[b] = |column;
    end
  end

  assign slot_hit_any = (slot_hit != '0);

  // Waiters on a failed grant
  assign grant_line   = desc_q[hif_trk_grant_i.id].line;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      err_hit[i] = valid_q[i] && !issued_q[i] && !lineless_q[i] && (desc_q[i].line == grant_line);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      acc_add[i] = desc_q[i].acc && (desc_q[i].opcode == OP_FADD);
    end
  end

  // Readiness
  // Only FP ops are long ops with a slot, because barrier and monitor requests are lineless.
  // Holding every op behind an FP op on its line, whatever bytes they touch, keeps WB in
  // issue order per line, and forwarding works on whole line images anyway.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      head[i] = valid_q[i] && !issued_q[i] && !chain_wait_q[i];
      stream_hold[i] = stream_wait_q[i] && (!stream_pred_issued_q[i] || stream_commit_q[i]);
      slot_open[i] = slot_valid_q[i] && hif_trk_slot_owned_i[slot_q[i]] &&
          !lb_trk_bank_block_i[slot_q[i][0]];
      unit_open[i] = !(is_barrier_op(desc_q[i].opcode) && !bar_trk_ready_i) &&
          !(is_monitor_op(desc_q[i].opcode) && !mon_trk_ready_i);

      // Accumulate adds of one line take turns on four partials, so they
      // need no gap between them
      depth_hold[i] = 1'b0;
      for (int unsigned k = 0; k < DEPTH_GAP; k++) begin
        depth_hold[i] |= history_q[k].valid && history_q[k].long_op &&
            ((history_q[k].slot_valid && slot_valid_q[i] && (history_q[k].slot == slot_q[i]) &&
              !(history_q[k].acc_add && acc_add[i])) ||
             (!long_q[i] && stream_wait_q[i] && (history_q[k].trk == stream_pred_q[i])));
      end

      // Work the manager has to do before the head can issue
      prep_need[i] = 1'b0;
      prep_kind[i] = PREP_DRAIN;
      if (acc_add[i]) begin
        prep_kind[i] = PREP_OPEN;
        prep_need[i] = !acc_trk_slot_mode_i[slot_q[i]] ||
            (acc_trk_slot_key_i[slot_q[i]] != acc_key_t
'{fmt: desc_q[i].fmt, rm: desc_q[i].rm}
        );
      end else if (desc_q[i].opcode == OP_READ) begin
        prep_kind[i] = PREP_SNAP;
        prep_need[i] = acc_trk_slot_mode_i[slot_q[i]] && !acc_trk_slot_snap_i[slot_q[i]];
      end else if (desc_q[i].opcode == OP_DRAIN) begin
        prep_kind[i] = PREP_CARRY;
        prep_need[i] = acc_trk_slot_mode_i[slot_q[i]];
      end else begin
        prep_need[i] = acc_trk_slot_mode_i[slot_q[i]];
      end
      prep_need[i] = prep_need[i] && slot_valid_q[i] && !err_home_q[i] && !lineless_q[i];
      slot_held[i] = slot_valid_q[i] && acc_trk_slot_hold_i[slot_q[i]];
      two_pass[i] = acc_add[i] && (halves_q[i] == 2'b11);

      prep_ready[i] = head[i] && !stream_hold[i] && slot_open[i] && prep_need[i] &&
          !slot_held[i] && !err_home_q[i];

      eligible[i] = head[i] && !stream_hold[i] && !depth_hold[i] && unit_open[i] &&
          (err_home_q[i] || lineless_q[i] || slot_open[i]) &&
          (err_home_q[i] || (!prep_need[i] && !slot_held[i] &&
                             !(two_pass[i] && acc_trk_next_busy_i)));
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
    trk_acc_prep_o = '0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      candidate = '{
          slot: slot_q[i],
          kind: prep_kind[i],
          key: '{fmt: desc_q[i].fmt, rm: desc_q[i].rm}
      };
      trk_acc_prep_o |= prep_onehot[i] ? candidate : '0;
    end
  end

  assign trk_acc_prep_valid_o = (prep_ready != '0);

  // A short op whose WB cycle is taken stops long issue for the cycle. Its cycle is then
  // free within three cycles, even under a steady stream of FP ops. In that first free
  // cycle the short ops also go ahead of older long ops, or a hot accumulate line, which
  // has older adds waiting all the time, would take the freed cycle back for ever.
  assign short_eligible = (eligible & ~long_q) != '0;
  assign short_slot_wait = !lb_trk_wb_free_int_i && short_eligible;
  assign short_turn = short_turn_q && short_eligible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_turn_q <= 1'b0;
    end else begin
      short_turn_q <= short_slot_wait;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      ready[i] = eligible[i] &&
          (long_q[i] ? (lb_trk_wb_free_fp_i && !short_slot_wait && !short_turn) :
                       lb_trk_wb_free_int_i);
      urgent_ready[i] = ready[i] && slot_valid_q[i] && hif_trk_slot_urgent_i[slot_q[i]];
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
  assign issue_fire = (ready != '0) && egr_trk_rsp_avail_i && !acc_trk_is_busy_i;
  assign issue_onehot = issue_fire ? pick_onehot : '0;
  assign issue_idx = trk_index(pick_onehot);

  // Issued tracker fields
  always_comb begin
    logic [NUM_TRK-1:0] column;
    issue_slot_valid = (pick_onehot & slot_valid_q) != '0;
    issue_long = (pick_onehot & long_q) != '0;
    issue_acc_add = (pick_onehot & acc_add) != '0;
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = pick_onehot[i] && slot_q[i][b];
      end
      issue_slot[b] = |column;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_issue_halves
    logic [NUM_TRK-1:0] column;
    for (genvar i = 0; i < NUM_TRK; i++) begin : g_trk
      assign column[i] = pick_onehot[i] && halves_q[i][b];
    end
    assign trk_acc_issue_halves_o[b] = |column;
  end

  for (genvar b = 0; b < $bits(req_desc_t); b++) begin : g_issue_desc
    logic [NUM_TRK-1:0] column;
    for (genvar i = 0; i < NUM_TRK; i++) begin : g_trk
      assign column[i] = pick_onehot[i] && desc_q[i][b];
    end
    assign issue_desc[b] = |column;
  end

  always_comb begin
    trk_lb_issue_o = '0;
    trk_lb_issue_o.trk = issue_idx;
    trk_lb_issue_o.slot = issue_slot_valid ? issue_slot : '0;
    trk_lb_issue_o.err_home = (pick_onehot & err_home_q) != '0;
    trk_lb_issue_o.desc = issue_desc;
  end

  assign trk_lb_issue_valid_o = issue_fire;

  // Barrier and monitor issue
  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < ARG_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = pick_onehot[i] && arg_q[i][b];
      end
      issue_arg[b] = |column;
    end
  end

  assign trk_bar_valid_o  = issue_fire && is_barrier_op(issue_desc.opcode);
  assign trk_bar_opcode_o = issue_desc.opcode;
  assign trk_bar_arg_o    = issue_arg;
  assign trk_bar_rid_o    = issue_desc.rid;

  assign trk_mon_valid_o  = issue_fire && is_monitor_op(issue_desc.opcode);
  assign trk_mon_opcode_o = issue_desc.opcode;
  assign trk_mon_line_o   = issue_desc.line;
  assign trk_mon_rid_o    = issue_desc.rid;

  // Operand RAM
  fl_ram_1r1w #(
      .WIDTH($bits(operand_t)),
      .DEPTH(NUM_TRK)
  ) u_operand_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue_fire),
      .rd_addr_i(issue_idx),
      .rd_data_o(trk_lb_operand_o),
      .wr_en_i  (ing_trk_alloc_valid_i),
      .wr_addr_i(alloc_idx),
      .wr_data_i(ing_trk_alloc_i.operand),
      .wr_mask_i('1)
  );

  // Acquires for chain heads without a slot
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      acquire_request[i] = head[i] && !lineless_q[i] && !slot_valid_q[i] && !acquiring_q[i] &&
          !err_home_q[i];
    end
  end

  // Round robin, the mask keeps the trackers above the last one served
  assign acquire_masked = acquire_request & acquire_mask_q;
  assign acquire_onehot = lowest_set((acquire_masked != '0) ? acquire_masked : acquire_request);
  assign acquire_fire = (acquire_request != '0);
  assign acquire_idx = trk_index(acquire_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_mask_q <= '1;
    end else if (acquire_fire) begin
      acquire_mask_q <= prefix_below(acquire_onehot << 1);
    end
  end

  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < LINE_ADDR_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = acquire_onehot[i] && desc_q[i].line[b];
      end
      trk_hif_acq_o.line[b] = |column;
    end
  end

  assign trk_hif_acq_valid_o = acquire_fire;
  assign trk_hif_acq_o.id = acquire_idx;

  // Slots whose head could issue now
  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      slot_decode[i] = (head[i] && slot_valid_q[i] && !stream_hold[i]) ?
          (NUM_SLOT'(1) << slot_q[i]) : '0;
    end
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = slot_decode[i][s];
      end
      trk_hif_slot_waiting_o[s] = |column;
    end
  end

  // Link events
  assign free_onehot = lb_trk_free_valid_i ? (NUM_TRK'(1) << lb_trk_free_i) : '0;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      chain_pred_issue[i] = chain_wait_q[i] && issue_onehot[chain_pred_q[i]];
      stream_pred_issue[i] = stream_wait_q[i] && issue_onehot[stream_pred_q[i]];
      stream_pred_free[i] = stream_wait_q[i] && lb_trk_free_valid_i &&
          (stream_pred_q[i] == lb_trk_free_i);
    end
  end

  assign tail_issue = (chain_hit & issue_onehot) != '0;
  assign stream_hit_issued = (stream_hit & (issued_q | issue_onehot)) != '0;
  assign stream_hit_free = (stream_hit & free_onehot) != '0;
  assign stream_hit_lineless = (stream_hit & lineless_q) != '0;

  assign tail_slot_valid = (chain_hit & slot_valid_q) != '0;

  always_comb begin
    logic [NUM_TRK-1:0] column;
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        column[i] = chain_hit[i] && slot_q[i][b];
      end
      tail_slot[b] = |column;
    end
  end

  // Next tracker state
  always_comb begin
    valid_d = valid_q;
    issued_d = issued_q;
    lineless_d = lineless_q;
    long_d = long_q;
    chain_wait_d = chain_wait_q;
    chain_pred_d = chain_pred_q;
    chain_tail_d = chain_tail_q;
    stream_wait_d = stream_wait_q;
    stream_pred_d = stream_pred_q;
    stream_pred_issued_d = stream_pred_issued_q;
    stream_commit_d = stream_commit_q;
    stream_tail_d = stream_tail_q;
    slot_valid_d = slot_valid_q;
    slot_d = slot_q;
    acquiring_d = acquiring_q;
    err_home_d = err_home_q;

    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      // Issue
      if (issue_onehot[i]) begin
        issued_d[i] = 1'b1;
        slot_valid_d[i] = 1'b0;
      end

      // Line successor becomes head and takes the slot
      if (chain_pred_issue[i]) begin
        chain_wait_d[i] = 1'b0;
        slot_valid_d[i] = issue_slot_valid && !lost_now(issue_slot);
        slot_d[i] = issue_slot;
      end

      // Ordered predecessor progress
      if (stream_pred_issue[i]) begin
        stream_pred_issued_d[i] = 1'b1;
      end
      if (stream_pred_free[i]) begin
        stream_wait_d[i] = 1'b0;
      end

      // Slot loss
      if (hif_trk_slot_lost_valid_i && slot_valid_q[i] && (slot_q[i] == hif_trk_slot_lost_i)) begin
        slot_valid_d[i] = 1'b0;
      end

      // Grant notes
      if (hif_trk_grant_valid_i && (hif_trk_grant_i.id == trk_idx_t'(i))) begin
        acquiring_d[i] = 1'b0;
        if (!hif_trk_grant_i.err) begin
          slot_valid_d[i] = !lost_now(hif_trk_grant_i.slot);
          slot_d[i] = hif_trk_grant_i.slot;
        end
      end
      if (hif_trk_grant_valid_i && hif_trk_grant_i.err && err_hit[i]) begin
        err_home_d[i] = 1'b1;
      end

      // Acquire sent
      if (acquire_fire && acquire_onehot[i]) begin
        acquiring_d[i] = 1'b1;
      end

      // Tails move to the newcomer
      if (ing_trk_alloc_valid_i && !alloc_lineless && chain_hit[i]) begin
        chain_tail_d[i] = 1'b0;
      end
      if (ing_trk_alloc_valid_i && alloc_desc.ordered && stream_hit[i]) begin
        stream_tail_d[i] = 1'b0;
      end

      // Release at WB
      if (free_onehot[i]) begin
        valid_d[i] = 1'b0;
      end

      // Allocation
      if (alloc_onehot[i]) begin
        valid_d[i] = 1'b1;
        issued_d[i] = 1'b0;
        lineless_d[i] = alloc_lineless;
        long_d[i] = alloc_long;
        acquiring_d[i] = 1'b0;
        err_home_d[i] = 1'b0;

        chain_tail_d[i] = !alloc_lineless;
        chain_wait_d[i] = 1'b0;
        chain_pred_d[i] = chain_hit_idx;
        slot_valid_d[i] = 1'b0;
        slot_d[i] = '0;
        if (!alloc_lineless && chain_hit_any) begin
          // A tail that issues in this very cycle hands its slot straight to the newcomer
          if (tail_issue) begin
            slot_valid_d[i] = tail_slot_valid && !lost_now(tail_slot);
            slot_d[i] = tail_slot;
          end else begin
            chain_wait_d[i] = 1'b1;
          end
        end else if (!alloc_lineless && slot_hit_any) begin
          slot_valid_d[i] = !lost_now(slot_hit_idx);
          slot_d[i] = slot_hit_idx;
        end

        stream_tail_d[i] = alloc_desc.ordered;
        stream_pred_d[i] = stream_hit_idx;
        stream_wait_d[i] = alloc_desc.ordered && stream_hit_any && !stream_hit_free;
        stream_pred_issued_d[i] = stream_hit_issued;
        stream_commit_d[i] = alloc_lineless || stream_hit_lineless;
      end
    end
  end

  // Tracker flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      issued_q <= '0;
      lineless_q <= '0;
      long_q <= '0;
      chain_wait_q <= '0;
      chain_pred_q <= '{default: '0};
      chain_tail_q <= '0;
      stream_wait_q <= '0;
      stream_pred_q <= '{default: '0};
      stream_pred_issued_q <= '0;
      stream_commit_q <= '0;
      stream_tail_q <= '0;
      slot_valid_q <= '0;
      slot_q <= '{default: '0};
      acquiring_q <= '0;
      err_home_q <= '0;
    end else begin
      valid_q <= valid_d;
      issued_q <= issued_d;
      lineless_q <= lineless_d;
      long_q <= long_d;
      chain_wait_q <= chain_wait_d;
      chain_pred_q <= chain_pred_d;
      chain_tail_q <= chain_tail_d;
      stream_wait_q <= stream_wait_d;
      stream_pred_q <= stream_pred_d;
      stream_pred_issued_q <= stream_pred_issued_d;
      stream_commit_q <= stream_commit_d;
      stream_tail_q <= stream_tail_d;
      slot_valid_q <= slot_valid_d;
      slot_q <= slot_d;
      acquiring_q <= acquiring_d;
      err_home_q <= err_home_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ing_trk_alloc_valid_i) begin
      desc_q[alloc_idx] <= alloc_desc;
      arg_q[alloc_idx] <= ing_trk_alloc_i.arg;
      halves_q[alloc_idx] <= alloc_halves;
    end
  end

  // Age matrix: row i holds the trackers allocated before tracker i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '{default: '0};
    end else if (ing_trk_alloc_valid_i) begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        older_q[i] <= alloc_onehot[i] ? ~alloc_onehot : (older_q[i] & ~alloc_onehot);
      end
    end
  end

  // Recent issues for the depth hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '{default: '0};
    end else begin
      history_q[0] <= '{
          valid: issue_fire,
          long_op: issue_long,
          acc_add: issue_acc_add,
          slot_valid: issue_slot_valid,
          slot: issue_slot,
          trk: issue_idx
      };
      for (int unsigned k = 1; k < DEPTH_GAP; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // Free tracker count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= (TRK_W + 1)'(NUM_TRK);
    end else if (ing_trk_alloc_valid_i != lb_trk_free_valid_i) begin
      free_count_q <= ing_trk_alloc_valid_i ? free_count_q - 1'b1 : free_count_q + 1'b1;
    end
  end

  assign trk_ing_free_count_o = free_count_q;

endmodule
