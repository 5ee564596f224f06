// Proof harness of the retry credit bookkeeping
module fl_ingress_retry_fv
  import fl_pkg::*;
(
    input logic clk_i,
    input logic prefetch_i,
    input req_id_t prefetch_rid_i,
    input req_id_t lookup_rid_i,
    input logic retry_i,
    input logic consume_i,
    input logic [TRK_W:0] free_count_i,
    input logic grant_room_i,
    input req_id_t watch_rid_i,
    input logic newcomer_alloc_i,
    input logic resend_alloc_i,
    input logic release_i
);

  // Owed counts of the model stay below this, which keeps the state small.
  // The design counters are wider, and the logic that moves them does not
  // depend on their value.
  localparam int unsigned OWED_LIMIT = 3;
  localparam int unsigned GHOST_W = 2;
  localparam int unsigned OTHERS_W = REQ_W + 1;

  logic rst_ni;
  logic init_q = 1'b1;

  logic lookup_retried;
  logic lookup_granted;
  logic owed_any;
  logic [TRK_W:0] reserved;
  logic grant_valid;
  req_id_t grant_rid;

  // Model state
  logic [GHOST_W-1:0] owed_model_q[NUM_REQ];
  logic [TRK_W:0] reserved_model_q;
  req_id_t watch_q;
  logic [OTHERS_W-1:0] others_q;
  logic owed_model_any;
  logic [TRK_W:0] free_model_q;
  logic counted_q;
  logic counted;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  fl_ingress_retry u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .prefetch_i      (prefetch_i),
      .prefetch_rid_i  (prefetch_rid_i),
      .lookup_rid_i    (lookup_rid_i),
      .lookup_retried_o(lookup_retried),
      .lookup_granted_o(lookup_granted),
      .retry_i         (retry_i),
      .consume_i       (consume_i),
      .owed_any_o      (owed_any),
      .reserved_o      (reserved),
      .free_count_i    (free_count_i),
      .grant_room_i    (grant_room_i),
      .grant_valid_o   (grant_valid),
      .grant_rid_o     (grant_rid)
  );

  // Environment of the decide stage
  always_comb begin
    assume (!(retry_i && consume_i));
    assume (!consume_i || (reserved_model_q != '0));
    assume (!retry_i || (owed_model_q[lookup_rid_i] < GHOST_W'(OWED_LIMIT)));
    assume (free_count_i <= (TRK_W + 1)'(NUM_TRK));
    assume (init_q || (watch_rid_i == watch_q));
    assume (!resend_alloc_i || consume_i);
    assume (!newcomer_alloc_i || !(retry_i || consume_i));
    assume (!newcomer_alloc_i || (!owed_any && (free_count_i > reserved)));
    assume (!release_i || (free_model_q < (TRK_W + 1)'(NUM_TRK)));
  end

  // Model of the owed counts and reservations
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        owed_model_q[r] <= '0;
      end
      reserved_model_q <= '0;
    end else begin
      if (grant_valid) begin
        owed_model_q[grant_rid] <= owed_model_q[grant_rid] - 1'b1;
      end
      if (retry_i) begin
        owed_model_q[lookup_rid_i] <= owed_model_q[lookup_rid_i] + 1'b1 -
            GHOST_W'(grant_valid && (grant_rid == lookup_rid_i));
      end
      if (grant_valid || consume_i) begin
        reserved_model_q <= reserved_model_q + (TRK_W + 1)'(grant_valid) -
            (TRK_W + 1)'(consume_i);
      end
    end
  end

  always_comb begin
    owed_model_any = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      owed_model_any = owed_model_any || (owed_model_q[r] != '0);
    end
  end

  // Grants to others while the watched requester waits
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_q <= watch_rid_i;
    end
    if (!rst_ni || (owed_model_q[watch_q] == '0) || (grant_valid && (grant_rid == watch_q))) begin
      others_q <= '0;
    end else if (grant_valid) begin
      others_q <= others_q + 1'b1;
    end
  end

  // Free tracker count as the tracker keeps it. The reservation property
  // holds only while the free count input has followed this model, so the
  // other properties keep a free count that can do anything.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_model_q <= (TRK_W + 1)'(NUM_TRK);
      counted_q <= 1'b1;
    end else begin
      free_model_q <= free_model_q - (TRK_W + 1)'(newcomer_alloc_i || resend_alloc_i) +
          (TRK_W + 1)'(release_i);
      counted_q <= counted;
    end
  end

  assign counted = counted_q && (free_count_i == free_model_q);

  // Properties
  always_comb begin
    if (rst_ni) begin
      retry_grant_owed : assert (!grant_valid || (owed_model_q[grant_rid] != '0));
      retry_owed_any : assert (owed_any == owed_model_any);
      retry_reserved : assert (reserved == reserved_model_q);
      retry_grant_now :
      assert (grant_valid || !owed_model_any || !grant_room_i || (free_count_i <= reserved));
      retry_grant_fair : assert (others_q <= OTHERS_W'(NUM_REQ - 1));
      retry_reserved_free : assert (!counted || (reserved <= free_count_i));
    end
  end

endmodule
