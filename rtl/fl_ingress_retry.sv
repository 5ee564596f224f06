// Retry credit bookkeeping. Each requester has an owed count (RETRY sent,
// no credit granted yet) and an unsent count (RETRY sent, not yet resent).
// Requesters with owed credits wait in a first-come queue, and the head is
// kept in a candidate register so that a grant needs only registered state.
// The unsent counts and the queue sit in RAMs, read one cycle ahead of use.
module fl_ingress_retry
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requester of the header entering the decide stage
    input logic prefetch_i,
    input req_id_t prefetch_rid_i,

    // Requester of the header in the decide stage
    input req_id_t lookup_rid_i,
    output logic lookup_retried_o,
    output logic lookup_granted_o,
    input logic retry_i,
    input logic consume_i,

    // Credit state
    output logic owed_any_o,
    output logic [TRK_W:0] reserved_o,
    input logic [TRK_W:0] free_count_i,

    // Grants
    input logic grant_room_i,
    output logic grant_valid_o,
    output req_id_t grant_rid_o
);

  localparam int unsigned QCNT_W = REQ_W + 1;
  localparam int unsigned QUEUE_BANKS = 2;
  localparam int unsigned QUEUE_ROWS = NUM_REQ / QUEUE_BANKS;
  localparam int unsigned QUEUE_ROW_W = $clog2(QUEUE_ROWS);

  typedef logic [RETRY_CNT_W-1:0] count_t;
  typedef logic [QUEUE_ROW_W-1:0] queue_row_t;

  logic [NUM_REQ-1:0][RETRY_CNT_W-1:0] owed_q;
  req_id_t queue_head_q;
  req_id_t queue_tail_q;
  logic [QCNT_W-1:0] queue_count_q;
  logic cand_valid_q;
  req_id_t cand_rid_q;
  logic [TRK_W:0] reserved_q;

  // Unsent counts
  logic [NUM_REQ-1:0] unsent_written_q;
  logic unsent_fresh_q;
  logic unsent_bypass_q;
  count_t unsent_bypass_data_q;
  count_t unsent_ram_data;
  logic unsent_write;
  count_t unsent_next;

  // Queue banks
  logic [QUEUE_BANKS-1:0] bank_write;
  queue_row_t [QUEUE_BANKS-1:0] bank_write_row;
  req_id_t [QUEUE_BANKS-1:0] bank_write_rid;
  queue_row_t [QUEUE_BANKS-1:0] bank_read_row;
  req_id_t [QUEUE_BANKS-1:0] bank_read_rid;
  logic [QUEUE_BANKS-1:0] bank_bypass_q;
  req_id_t [QUEUE_BANKS-1:0] bank_bypass_rid_q;
  req_id_t queue_head_rid;
  req_id_t push_second_slot;

  count_t owed_lookup;
  count_t unsent_lookup;
  count_t owed_cand;
  logic grant;
  logic retry_cand;
  logic reenter;
  logic newcomer;
  logic cand_free;
  logic queue_pop;
  logic cand_take_new;
  logic push_first;
  logic push_second;
  req_id_t push_first_rid;
  req_id_t push_second_rid;
  logic cand_load;
  req_id_t cand_next;

  // Lookups
  assign owed_lookup = owed_q[lookup_rid_i];
  assign owed_cand = owed_q[cand_rid_q];
  assign lookup_retried_o = (unsent_lookup != '0);
  assign lookup_granted_o = (unsent_lookup != owed_lookup);

  // The candidate is refilled whenever the queue has entries, so the
  // queue is never occupied while the candidate is empty.
  assign owed_any_o = cand_valid_q;
  assign reserved_o = reserved_q;

  // Grant
  assign grant = cand_valid_q && (free_count_i > reserved_q) && grant_room_i;
  assign grant_valid_o = grant;
  assign grant_rid_o = cand_rid_q;

  // Requesters entering the queue this cycle, the granted one first
  assign retry_cand = retry_i && (lookup_rid_i == cand_rid_q);
  assign reenter = grant && ((owed_cand != RETRY_CNT_W'(1)) || retry_cand);
  assign newcomer = retry_i && (owed_lookup == '0);

  // Candidate refill
  assign cand_free = !cand_valid_q || grant;
  assign queue_pop = cand_free && (queue_count_q != '0);
  assign cand_take_new = cand_free && (queue_count_q == '0) && (reenter || newcomer);
  assign cand_load = queue_pop || cand_take_new;

  always_comb begin
    cand_next = queue_head_rid;
    if (!queue_pop) begin
      cand_next = reenter ? cand_rid_q : lookup_rid_i;
    end
  end

  // Queue pushes
  always_comb begin
    push_first = 1'b0;
    push_second = 1'b0;
    push_first_rid = reenter ? cand_rid_q : lookup_rid_i;
    push_second_rid = lookup_rid_i;
    if (cand_take_new) begin
      push_first = reenter && newcomer;
      push_first_rid = lookup_rid_i;
    end else begin
      push_first  = reenter || newcomer;
      push_second = reenter && newcomer;
    end
  end

  // Candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_rid_q   <= '0;
    end else if (cand_free) begin
      cand_valid_q <= cand_load;
      if (cand_load) begin
        cand_rid_q <= cand_next;
      end
    end
  end

  // Queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      if (push_first || push_second) begin
        queue_tail_q <= queue_tail_q + REQ_W'(push_first) + REQ_W'(push_second);
      end
      if (queue_pop || push_first || push_second) begin
        queue_count_q <= queue_count_q + QCNT_W'(push_first) + QCNT_W'(push_second) -
                         QCNT_W'(queue_pop);
      end
    end
  end

  // Queue storage
  // Slots alternate between two banks, so the two pushes of one cycle
  // always land in different banks.
  assign push_second_slot = queue_tail_q + 1'b1;

  always_comb begin
    for (int unsigned b = 0; b < QUEUE_BANKS; b++) begin
      bank_write[b] = 1'b0;
      bank_write_row[b] = queue_tail_q[REQ_W-1:1];
      bank_write_rid[b] = push_first_rid;
      if (push_first && (queue_tail_q[0] == b[0])) begin
        bank_write[b] = 1'b1;
      end else if (push_second && (push_second_slot[0] == b[0])) begin
        bank_write[b] = 1'b1;
        bank_write_row[b] = push_second_slot[REQ_W-1:1];
        bank_write_rid[b] = push_second_rid;
      end
    end
  end

  // Each bank reads its oldest slot every cycle, so whether or not the head
  // moves, the next head is waiting in one of the banks. Bank 0 holds the
  // even slots, so for an odd head its oldest slot is one row further on.
  assign bank_read_row[0] = queue_head_q[REQ_W-1:1] + queue_row_t'(queue_head_q[0]);
  assign bank_read_row[1] = queue_head_q[REQ_W-1:1];

  for (genvar b = 0; b < QUEUE_BANKS; b++) begin : g_queue_bank
    fl_ram_1r1w #(
        .WIDTH(REQ_W),
        .DEPTH(QUEUE_ROWS)
    ) u_queue_ram (
        .clk_i    (clk_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(bank_read_row[b]),
        .rd_data_o(bank_read_rid[b]),
        .wr_en_i  (bank_write[b]),
        .wr_addr_i(bank_write_row[b]),
        .wr_data_i(bank_write_rid[b]),
        .wr_mask_i('1)
    );

    // A slot written in the cycle it is read comes from this register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_bypass_q[b] <= 1'b0;
        bank_bypass_rid_q[b] <= '0;
      end else begin
        bank_bypass_q[b] <= bank_write[b] && (bank_write_row[b] == bank_read_row[b]);
        bank_bypass_rid_q[b] <= bank_write_rid[b];
      end
    end
  end

  assign queue_head_rid = bank_bypass_q[queue_head_q[0]] ? bank_bypass_rid_q[queue_head_q[0]] :
                                                           bank_read_rid[queue_head_q[0]];

  // Owed counts. When the granted requester is also retried in this cycle,
  // the second write carries both changes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      if (grant) begin
        owed_q[cand_rid_q] <= owed_cand - 1'b1;
      end
      if (retry_i) begin
        owed_q[lookup_rid_i] <= owed_lookup + RETRY_CNT_W'(!(grant && retry_cand));
      end
    end
  end

  // Unsent counts
  // Only the decide stage changes them, and only as its header leaves, so
  // the row read on entry stays good while the header waits. The header
  // leaving in the entry cycle is the one write the read can miss.
  assign unsent_write = retry_i || consume_i;
  assign unsent_next  = retry_i ? unsent_lookup + 1'b1 : unsent_lookup - 1'b1;

  fl_ram_1r1w #(
      .WIDTH(RETRY_CNT_W),
      .DEPTH(NUM_REQ)
  ) u_unsent_ram (
      .clk_i    (clk_i),
      .rd_en_i  (prefetch_i),
      .rd_addr_i(prefetch_rid_i),
      .rd_data_o(unsent_ram_data),
      .wr_en_i  (unsent_write),
      .wr_addr_i(lookup_rid_i),
      .wr_data_i(unsent_next),
      .wr_mask_i('1)
  );

  // Rows not written since reset read as zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_written_q <= '0;
    end else if (unsent_write) begin
      unsent_written_q[lookup_rid_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_fresh_q <= 1'b0;
      unsent_bypass_q <= 1'b0;
      unsent_bypass_data_q <= '0;
    end else if (prefetch_i) begin
      unsent_fresh_q <= unsent_written_q[prefetch_rid_i];
      unsent_bypass_q <= unsent_write && (lookup_rid_i == prefetch_rid_i);
      unsent_bypass_data_q <= unsent_next;
    end
  end

  always_comb begin
    unsent_lookup = '0;
    if (unsent_bypass_q) begin
      unsent_lookup = unsent_bypass_data_q;
    end else if (unsent_fresh_q) begin
      unsent_lookup = unsent_ram_data;
    end
  end

  // Trackers held for granted credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (grant != consume_i) begin
      reserved_q <= grant ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

endmodule
