// Recalls and the C queue of the home interface. A recall stops the slot of
// its line or, with no such slot, queues a not-held ack. Releases are picked
// with recall acks first in the order they became due and read from the line
// buffer into a four-place C queue. The queue sends its oldest recall ack
// ahead of older writebacks and evictions, and the kind is set as a message
// is presented on C.
module fl_home_release
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Home B and C
    input logic b_valid_i,
    input home_b_t b_i,
    output logic b_ready_o,
    output logic recall_fire_o,
    output logic notice_fire_o,
    output logic c_valid_o,
    output home_c_t c_o,
    input logic c_ready_i,
    output logic evict_sent_o,

    // Slot state
    input logic [NUM_SLOT-1:0] slot_free_i,
    input logic [NUM_SLOT-1:0] slot_stop_i,
    input logic [NUM_SLOT-1:0] slot_drain_i,
    input logic [NUM_SLOT-1:0] slot_recall_i,
    input line_addr_t [NUM_SLOT-1:0] slot_line_i,
    input logic [NUM_SLOT-1:0] stop_onehot_i,
    input logic stop_valid_i,
    input slot_idx_t stop_slot_i,
    output logic [NUM_SLOT-1:0] recall_take_o,
    output logic send_valid_o,
    output slot_idx_t send_slot_o,
    output logic release_valid_o,
    output slot_idx_t release_slot_o,

    // Line buffer and accumulate manager
    input logic [NUM_SLOT-1:0] slot_busy_i,
    input logic [NUM_SLOT-1:0] slot_dirty_i,
    input logic [NUM_SLOT-1:0] slot_hold_i,
    output logic rd_valid_o,
    output slot_idx_t rd_slot_o,
    input logic rd_ready_i,
    // The returned slot is only checked in the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input drain_data_t rd_data_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Entries of the C queue, counted from the pick to the home handshake.
  // Writebacks and evictions may hold all but one of them, so a recall ack
  // always finds a place while C is held.
  localparam int unsigned C_DEPTH = HOME_C_DEPTH;
  localparam int unsigned C_RELEASE_MAX = C_DEPTH - 1;
  localparam int unsigned C_CNT_W = $clog2(C_DEPTH + 1);
  localparam int unsigned NOTHELD_DEPTH = 4;

  typedef struct packed {
    logic      notheld;
    slot_idx_t slot;
  } rack_ref_t;

  typedef struct packed {
    logic       valid;
    logic       evict;
    logic       from_slot;
    slot_idx_t  slot;
    line_addr_t line;
    logic       with_data;
  } c_stage_t;

  typedef struct packed {
    logic         from_slot;
    slot_idx_t    slot;
    logic         with_data;
    line_data_t   data;
    line_poison_t poison;
  } c_entry_t;

  // Recalls and notices

  logic notheld_full;
  logic notheld_empty;
  line_addr_t notheld_line;
  logic notheld_pop;
  logic b_fire;
  logic recall_fire;
  logic [NUM_SLOT-1:0] recall_take;
  logic recall_notheld;
  logic select_fire;
  logic select_from_slot;
  slot_idx_t select_slot;
  logic c_head_release;
  slot_idx_t c_head_slot;

  assign b_ready_o = active_i && ((b_i.kind == HB_NOTICE) || !notheld_full);
  assign b_fire = b_valid_i && b_ready_o;
  assign recall_fire = b_fire && (b_i.kind == HB_RECALL);
  assign recall_fire_o = recall_fire;
  assign notice_fire_o = b_fire && (b_i.kind == HB_NOTICE);

  // A recall turns a release that is not yet valid on C into its ack, even
  // from inside the C queue, because the kind is applied as the message
  // leaves. A release already valid on C stays as it is and the recall gets
  // a not-held ack behind it.
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      recall_take[s] = recall_fire && !slot_free_i[s] && !slot_recall_i[s] &&
          (slot_line_i[s] == b_i.line) && !(c_head_release && (c_head_slot == SLOT_W'(s)));
    end
    recall_notheld = recall_fire && (recall_take == '0);
  end

  assign recall_take_o = recall_take;

  fl_fifo #(
      .WIDTH($bits(line_addr_t)),
      .DEPTH(NOTHELD_DEPTH)
  ) u_notheld (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (recall_notheld),
      .push_data_i(b_i.line),
      .pop_i      (notheld_pop),
      .head_o     (notheld_line),
      .empty_o    (notheld_empty),
      .full_o     (notheld_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Release pick

  logic [NUM_SLOT-1:0] send_ready;
  logic [NUM_SLOT-1:0] evict_ready;
  logic take_stopped;
  slot_idx_t take_slot;
  rack_ref_t rack_stop;
  rack_ref_t rack_arrive;
  rack_ref_t rack_head;
  logic rack_head_valid;
  logic rack_due;
  slot_idx_t evict_pick;
  logic evict_valid;
  logic select_valid;
  logic select_dirty;
  logic c_credit;
  logic evict_credit;
  logic [C_CNT_W-1:0] c_count;
  logic [C_CNT_W-1:0] c_evict_count;
  logic [HOME_C_STAGES-1:0] c_stage_evict;
  logic select_room;
  logic select_advance;
  c_stage_t select_head;
  c_stage_t c_select_q;
  c_stage_t c_stage1_q;
  c_stage_t c_stage2_q;
  c_entry_t c_push_entry;
  c_entry_t c_head_entry;
  line_addr_t c_head_line;
  logic c_head_evict;
  logic c_empty;
  logic c_pop;

  // Recall acks, not-held acks included, are picked in the order they
  // became due and go ahead of evictions. Keeping that order means every other ack
  // costs a recall at most one cycle. A release that enters the C queue in
  // the cycle its recall arrives is converted there and takes no place in
  // the order. Data is read only from a slot whose ops have all passed WB.
  assign send_ready  = slot_drain_i & ~slot_busy_i & ~slot_hold_i;
  assign evict_ready = send_ready & ~slot_recall_i;

  always_comb begin
    take_stopped = 1'b0;
    take_slot = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (recall_take[s] && (slot_stop_i[s] ? stop_onehot_i[s] :
          (slot_drain_i[s] && !(select_fire && select_from_slot && (select_slot == SLOT_W'(s)))))) begin
        take_stopped = 1'b1;
        take_slot = SLOT_W'(s);
      end
    end
  end

  assign rack_stop.notheld = 1'b0;
  assign rack_stop.slot = stop_slot_i;
  assign rack_arrive.notheld = recall_notheld;
  assign rack_arrive.slot = take_slot;

  fl_home_rack_order #(
      .DEPTH(NUM_SLOT + NOTHELD_DEPTH)
  ) u_rack_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (stop_valid_i && slot_recall_i[stop_slot_i]),
      .first_i       (rack_stop),
      .second_valid_i(recall_notheld || take_stopped),
      .second_i      (rack_arrive),
      .pop_i         (select_fire && rack_due),
      .head_valid_o  (rack_head_valid),
      .head_o        (rack_head)
  );

  assign rack_due = rack_head_valid && (rack_head.notheld ? !notheld_empty :
      (slot_drain_i[rack_head.slot] && !slot_busy_i[rack_head.slot] &&
       !slot_hold_i[rack_head.slot]));

  fl_arb_rr #(
      .N(NUM_SLOT)
  ) u_evict_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (evict_ready),
      .advance_i    (select_fire && !rack_due),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_idx_o  (evict_pick),
      .grant_valid_o(evict_valid)
  );

  assign select_valid = rack_due || (evict_valid && evict_credit);
  assign select_from_slot = !(rack_due && rack_head.notheld);
  assign select_slot = rack_due ? rack_head.slot : evict_pick;
  assign select_dirty = select_from_slot && slot_dirty_i[select_slot];

  // An entry popped on C in this cycle frees its credit at once. Without it
  // the pick register would cost a fifth entry to keep one ack per cycle.
  // A release picked as an eviction keeps its eviction credit even when a
  // recall later turns it into an ack.
  assign c_credit = (C_CNT_W'(c_select_q.valid) + C_CNT_W'(c_stage1_q.valid) +
      C_CNT_W'(c_stage2_q.valid) + c_count - C_CNT_W'(c_pop)) < C_CNT_W'(C_DEPTH);
  assign c_stage_evict = {
    c_select_q.valid && c_select_q.evict,
    c_stage1_q.valid && c_stage1_q.evict,
    c_stage2_q.valid && c_stage2_q.evict
  };
  assign evict_credit = (c_evict_count - C_CNT_W'(c_pop && c_head_evict)) < C_CNT_W'(C_RELEASE_MAX);

  assign select_advance = c_select_q.valid && (!c_select_q.with_data || rd_ready_i);
  assign select_room = !c_select_q.valid || select_advance;
  assign select_fire = select_valid && c_credit && select_room;
  assign notheld_pop = select_fire && !select_from_slot;

  assign send_valid_o = select_fire && select_from_slot;
  assign send_slot_o = select_slot;

  always_comb begin
    select_head.valid = select_fire;
    select_head.evict = !rack_due;
    select_head.from_slot = select_from_slot;
    select_head.slot = select_slot;
    select_head.with_data = select_dirty;
    select_head.line = select_from_slot ? slot_line_i[select_slot] : notheld_line;
  end

  // We register the pick and send the release read from that register to
  // keep the line buffer's bank block and RAM address off this logic. A
  // picked slot is in DRAIN with busy clear, and nothing can issue to a
  // stopped slot, which keeps busy clear until the read is presented.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_select_q <= '0;
    end else if (select_room) begin
      c_select_q <= select_head;
    end
  end

  assign rd_valid_o = c_select_q.valid && c_select_q.with_data;
  assign rd_slot_o  = c_select_q.slot;

  // C queue

  // Two stages cover the line buffer read latency, so every message keeps
  // its place in the queue whether or not it carries data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_stage1_q <= '0;
      c_stage2_q <= '0;
    end else begin
      c_stage1_q <= c_select_q;
      c_stage1_q.valid <= select_advance;
      c_stage2_q <= c_stage1_q;
    end
  end

  always_comb begin
    c_push_entry.from_slot = c_stage2_q.from_slot;
    c_push_entry.slot = c_stage2_q.slot;
    c_push_entry.with_data = c_stage2_q.with_data;
    c_push_entry.data = c_stage2_q.with_data ? rd_data_i.data : '0;
    c_push_entry.poison = c_stage2_q.with_data ? rd_data_i.poison : '0;
  end

  // The queue keeps its entries in place with an age matrix. Bit j of
  // c_older_q[i] is set when entry j was already queued as entry i came in.
  logic [C_DEPTH-1:0] c_used_q;
  logic [C_DEPTH-1:0] c_evict_q;
  logic [C_DEPTH-1:0] c_older_q[C_DEPTH];
  c_entry_t c_entry_q[C_DEPTH];
  line_addr_t c_line_q[C_DEPTH];
  logic c_lock_q;
  logic [C_DEPTH-1:0] c_lock_onehot_q;
  logic [C_DEPTH-1:0] c_ack;
  logic [C_DEPTH-1:0] c_oldest_ack;
  logic [C_DEPTH-1:0] c_oldest;
  logic [C_DEPTH-1:0] c_head_onehot;
  logic [C_DEPTH-1:0] c_free;
  logic [C_DEPTH-1:0] c_push_onehot;
  logic [C_DEPTH-1:0] c_pop_onehot;

  // Entry kinds and ages
  always_comb begin
    c_count = '0;
    c_evict_count = C_CNT_W'(c_stage_evict[0]) + C_CNT_W'(c_stage_evict[1]) +
        C_CNT_W'(c_stage_evict[2]);
    for (int unsigned i = 0; i < C_DEPTH; i++) begin
      c_count += C_CNT_W'(c_used_q[i]);
      c_evict_count += C_CNT_W'(c_used_q[i] && c_evict_q[i]);
      c_ack[i] = c_used_q[i] && (!c_entry_q[i].from_slot || slot_recall_i[c_entry_q[i].slot]);
    end
    for (int unsigned i = 0; i < C_DEPTH; i++) begin
      c_oldest_ack[i] = c_ack[i] && ((c_older_q[i] & c_ack) == '0);
      c_oldest[i] = c_used_q[i] && ((c_older_q[i] & c_used_q) == '0);
    end
  end

  // Head pick
  // A message left waiting on C is held there, so an ack passes only
  // entries that were never presented.
  always_comb begin
    if (c_lock_q) begin
      c_head_onehot = c_lock_onehot_q;
    end else if (c_ack != '0) begin
      c_head_onehot = c_oldest_ack;
    end else begin
      c_head_onehot = c_oldest;
    end
  end

  always_comb begin
    c_head_entry = '0;
    c_head_line  = '0;
    c_head_evict = 1'b0;
    for (int unsigned i = 0; i < C_DEPTH; i++) begin
      c_head_entry |= {$bits(c_entry_t) {c_head_onehot[i]}} & c_entry_q[i];
      c_head_line |= {LINE_ADDR_W{c_head_onehot[i]}} & c_line_q[i];
      c_head_evict |= c_head_onehot[i] && c_evict_q[i];
    end
  end

  assign c_empty = (c_used_q == '0);
  assign c_pop_onehot = c_pop ? c_head_onehot : '0;

  // Lowest free place. The credits keep one free whenever stage 2 is valid.
  assign c_free = ~c_used_q;
  assign c_push_onehot = c_stage2_q.valid ? (c_free & (~c_free + 1'b1)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_used_q <= '0;
      c_evict_q <= '0;
      c_lock_q <= 1'b0;
      c_lock_onehot_q <= '0;
      for (int unsigned i = 0; i < C_DEPTH; i++) begin
        c_older_q[i] <= '0;
      end
    end else begin
      c_used_q <= (c_used_q & ~c_pop_onehot) | c_push_onehot;
      c_lock_q <= c_valid_o && !c_ready_i;
      if (c_valid_o && !c_ready_i) begin
        c_lock_onehot_q <= c_head_onehot;
      end
      for (int unsigned i = 0; i < C_DEPTH; i++) begin
        if (c_push_onehot[i]) begin
          c_evict_q[i] <= c_stage2_q.evict;
          c_older_q[i] <= c_used_q & ~c_pop_onehot;
        end else begin
          c_older_q[i] <= c_older_q[i] & ~c_push_onehot;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < C_DEPTH; i++) begin
      if (c_push_onehot[i]) begin
        c_entry_q[i] <= c_push_entry;
        c_line_q[i]  <= c_stage2_q.line;
      end
    end
  end

  // Kind of the message at the head
  always_comb begin
    c_o.line   = c_head_line;
    c_o.data   = c_head_entry.data;
    c_o.poison = c_head_entry.poison;
    if (!c_head_entry.from_slot) begin
      c_o.kind = HC_RACK_NOTHELD;
    end else if (slot_recall_i[c_head_entry.slot]) begin
      c_o.kind = c_head_entry.with_data ? HC_RACK_DATA : HC_RACK_CLEAN;
    end else begin
      c_o.kind = c_head_entry.with_data ? HC_WB_DIRTY : HC_EVICT_CLEAN;
    end
  end

  assign c_valid_o = !c_empty;
  assign c_head_release = !c_empty && c_head_entry.from_slot;
  assign c_head_slot = c_head_entry.slot;
  assign c_pop = c_valid_o && c_ready_i;
  assign release_valid_o = c_pop && c_head_entry.from_slot;
  assign release_slot_o = c_head_entry.slot;
  assign evict_sent_o = c_pop && (c_o.kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN});

endmodule
