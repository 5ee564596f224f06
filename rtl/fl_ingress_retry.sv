// Retry credit bookkeeping. Each requester has an owed count (RETRY sent,
// no credit granted yet) and an unsent count (RETRY sent, not yet resent).
// Requesters with owed credits wait in a first-come queue, and the head is
// kept in a candidate register so that a grant needs only registered state.
module fl_ingress_retry
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

  logic [NUM_REQ-1:0][RETRY_CNT_W-1:0] owed_q;
  logic [NUM_REQ-1:0][RETRY_CNT_W-1:0] unsent_q;
  req_id_t [NUM_REQ-1:0] queue_q;
  req_id_t queue_head_q;
  req_id_t queue_tail_q;
  logic [QCNT_W-1:0] queue_count_q;
  logic cand_valid_q;
  req_id_t cand_rid_q;
  logic [TRK_W:0] reserved_q;

  logic [RETRY_CNT_W-1:0] owed_lookup;
  logic [RETRY_CNT_W-1:0] unsent_lookup;
  logic [RETRY_CNT_W-1:0] owed_cand;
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
  assign unsent_lookup = unsent_q[lookup_rid_i];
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
    cand_next = queue_q[queue_head_q];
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
  always_ff @(posedge clk_i) begin
    if (push_first) begin
      queue_q[queue_tail_q] <= push_first_rid;
    end
    if (push_second) begin
      queue_q[queue_tail_q+1'b1] <= push_second_rid;
    end
  end

  // Per-requester counters. When the granted requester is also retried
  // in this cycle, the second write carries both changes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      unsent_q <= '0;
    end else begin
      if (grant) begin
        owed_q[cand_rid_q] <= owed_cand - 1'b1;
      end
      if (retry_i) begin
        owed_q[lookup_rid_i]   <= owed_lookup + RETRY_CNT_W'(!(grant && retry_cand));
        unsent_q[lookup_rid_i] <= unsent_lookup + 1'b1;
      end else if (consume_i) begin
        unsent_q[lookup_rid_i] <= unsent_lookup - 1'b1;
      end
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
