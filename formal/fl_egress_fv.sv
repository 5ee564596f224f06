// Proof harness of responses, credit grants and wakes through egress
module fl_egress_fv
  import fl_pkg::*;
(
    input logic clk_i,

    // Fabric credits
    input logic rsp_credit_i,
    input logic dato_credit_i,
    input logic snp_credit_i,

    // Issue and WB
    input logic reserve_i,
    input logic fill_i,
    input pipe_rsp_t fill_rsp_i,
    input logic release_i,

    // Ingress responses and credit grants
    input logic ingress_new_i,
    input rsp_flit_t ingress_rsp_i,
    input logic grant_new_i,
    input req_id_t grant_rid_i,

    // Wakes offered to the barrier and monitor queues
    input logic bar_push_i,
    input logic mon_push_i,
    input logic mon_broadcast_i
);

  // Sequence numbers are kept modulo 2^SEQ_W, which is well above the
  // number of responses or wakes that can be in flight at the formal sizes.
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned CREDIT_LIMIT = 63;
  localparam int unsigned WAKE_QUEUE = 4;
  localparam int unsigned GRANT_QUEUE = 4;
  localparam int unsigned GRANT_QUEUE_W = $clog2(GRANT_QUEUE);
  localparam int unsigned BEAT_QUEUE = 8;
  localparam int unsigned BEAT_QUEUE_W = $clog2(BEAT_QUEUE);

  // Cycles an item may wait while its channel holds a credit. A response
  // can wait for one flit of each other source and for a grant that takes
  // a turn. Fetch data also waits while the entries ahead of it that have
  // no data are passed, one a cycle, and for the read of the data RAM.
  localparam int unsigned RSP_WAIT_LIMIT = 3;
  localparam int unsigned DAT_WAIT_LIMIT = EGR_ENTRIES + 3;
  localparam int unsigned GRANT_WAIT_LIMIT = 4;
  localparam int unsigned WAKE_WAIT_LIMIT = 2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic rst_ni;
  logic init_q = 1'b1;

  logic rsp_valid;
  rsp_flit_t rsp_flit;
  logic dato_valid;
  dato_flit_t dato_flit;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic rsp_avail;
  logic ingress_ready;
  logic grant_ready;
  logic bar_ready;
  logic mon_ready;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // Credits the fabric has given and not yet seen used
  count_t rsp_outstanding_q;
  count_t dato_outstanding_q;
  count_t snp_outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_outstanding_q  <= '0;
      dato_outstanding_q <= '0;
      snp_outstanding_q  <= '0;
    end else begin
      rsp_outstanding_q  <= rsp_outstanding_q + count_t'(rsp_credit_i) - count_t'(rsp_valid);
      dato_outstanding_q <= dato_outstanding_q + count_t'(dato_credit_i) - count_t'(dato_valid);
      snp_outstanding_q  <= snp_outstanding_q + count_t'(snp_credit_i) - count_t'(snp_valid);
    end
  end

  // Ingress response held until taken, numbered in txn
  logic ingress_held_q;
  rsp_flit_t ingress_held_rsp_q;
  logic ingress_valid;
  rsp_flit_t ingress_rsp;
  seq_t ingress_in_q;
  seq_t ingress_out_q;

  assign ingress_valid = ingress_held_q || ingress_new_i;
  assign ingress_rsp   = ingress_held_q ? ingress_held_rsp_q : ingress_rsp_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ingress_held_q <= 1'b0;
      ingress_in_q   <= '0;
    end else begin
      ingress_held_q <= ingress_valid && !ingress_ready;
      if (ingress_valid && ingress_ready) begin
        ingress_in_q <= ingress_in_q + 1'b1;
      end
    end
    if (!ingress_held_q) begin
      ingress_held_rsp_q <= ingress_rsp_i;
    end
  end

  // Credit grant held until taken
  logic grant_held_q;
  req_id_t grant_held_rid_q;
  logic grant_valid;
  req_id_t grant_rid;

  assign grant_valid = grant_held_q || grant_new_i;
  assign grant_rid   = grant_held_q ? grant_held_rid_q : grant_rid_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_held_q <= 1'b0;
    end else begin
      grant_held_q <= grant_valid && !grant_ready;
    end
    if (!grant_held_q) begin
      grant_held_rid_q <= grant_rid_i;
    end
  end

  // Barrier and monitor wake queues
  // A wake enters only while its queue has room and is numbered in
  // targets. The head goes to egress and leaves the queue when taken.
  seq_t bar_push_q;
  seq_t bar_pop_q;
  seq_t bar_out_q;
  seq_t mon_push_q;
  seq_t mon_pop_q;
  seq_t mon_out_q;
  logic [WAKE_QUEUE-1:0] mon_broadcast_q;
  logic bar_room;
  logic mon_room;
  logic bar_wake_valid;
  logic mon_wake_valid;
  wake_t bar_wake;
  wake_t mon_wake;

  assign bar_room = (seq_t'(bar_push_q - bar_pop_q) < seq_t'(WAKE_QUEUE));
  assign mon_room = (seq_t'(mon_push_q - mon_pop_q) < seq_t'(WAKE_QUEUE));
  assign bar_wake_valid = (bar_push_q != bar_pop_q);
  assign mon_wake_valid = (mon_push_q != mon_pop_q);

  always_comb begin
    bar_wake = '0;
    bar_wake.kind = WAKE_BARRIER;
    bar_wake.targets = NUM_REQ'(bar_pop_q);
    mon_wake = '0;
    mon_wake.kind = mon_broadcast_q[mon_pop_q[$clog2(WAKE_QUEUE)-1:0]] ? WAKE_BROADCAST :
        WAKE_MONITOR;
    mon_wake.targets = NUM_REQ'(mon_pop_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bar_push_q <= '0;
      bar_pop_q  <= '0;
      mon_push_q <= '0;
      mon_pop_q  <= '0;
    end else begin
      if (bar_push_i && bar_room) begin
        bar_push_q <= bar_push_q + 1'b1;
      end
      if (bar_wake_valid && bar_ready) begin
        bar_pop_q <= bar_pop_q + 1'b1;
      end
      if (mon_push_i && mon_room) begin
        mon_push_q <= mon_push_q + 1'b1;
      end
      if (mon_wake_valid && mon_ready) begin
        mon_pop_q <= mon_pop_q + 1'b1;
      end
    end
    if (mon_push_i && mon_room) begin
      mon_broadcast_q[mon_push_q[$clog2(WAKE_QUEUE)-1:0]] <= mon_broadcast_i;
    end
  end

  fl_egress u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .egr_fab_rsp_valid_o  (rsp_valid),
      .egr_fab_rsp_flit_o   (rsp_flit),
      .fab_egr_rsp_credit_i (rsp_credit_i),
      .egr_fab_dato_valid_o (dato_valid),
      .egr_fab_dato_flit_o  (dato_flit),
      .fab_egr_dato_credit_i(dato_credit_i),
      .egr_fab_snp_valid_o  (snp_valid),
      .egr_fab_snp_flit_o   (snp_flit),
      .fab_egr_snp_credit_i (snp_credit_i),
      .egr_trk_rsp_avail_o  (rsp_avail),
      .trk_egr_reserve_i    (reserve_i),
      .lb_egr_rsp_valid_i   (fill_i),
      .lb_egr_rsp_i         (fill_rsp_i),
      .lb_egr_release_i     (release_i),
      .ing_egr_rsp_valid_i  (ingress_valid),
      .ing_egr_rsp_i        (ingress_rsp),
      .egr_ing_rsp_ready_o  (ingress_ready),
      .ing_egr_grant_valid_i(grant_valid),
      .ing_egr_grant_rid_i  (grant_rid),
      .egr_ing_grant_ready_o(grant_ready),
      .bar_egr_wake_valid_i (bar_wake_valid),
      .bar_egr_wake_i       (bar_wake),
      .egr_bar_wake_ready_o (bar_ready),
      .mon_egr_wake_valid_i (mon_wake_valid),
      .mon_egr_wake_i       (mon_wake),
      .egr_mon_wake_ready_o (mon_ready)
  );

  // Flits seen at the fabric
  logic rsp_pipe;
  logic rsp_ingress;
  logic snp_bar;
  logic snp_mon;

  assign rsp_pipe = rsp_valid && (rsp_flit.kind != RSP_CREDIT) && rsp_flit.epoch[0];
  assign rsp_ingress = rsp_valid && (rsp_flit.kind != RSP_CREDIT) && !rsp_flit.epoch[0];
  assign snp_bar = snp_valid && (snp_flit.kind == WAKE_BARRIER);
  assign snp_mon = snp_valid && (snp_flit.kind != WAKE_BARRIER);

  // Reserved and filled responses
  // Pipeline responses carry an odd epoch and their fill number in the low
  // bits of txn, and ingress responses an even epoch and their own number.
  // The low SEQ_W bits of each beat of fetch data hold the fill number, and
  // the bit above them the beat. Only these bits are compared, which keeps
  // the rest of each flit out of the proof.
  count_t reserved_q;
  count_t unfilled_q;
  seq_t   fill_q;
  seq_t   rsp_out_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      unfilled_q <= '0;
      fill_q <= '0;
    end else begin
      reserved_q <= reserved_q + count_t'(reserve_i) - count_t'(rsp_valid && rsp_pipe) -
          count_t'(release_i);
      unfilled_q <= unfilled_q + count_t'(reserve_i) - count_t'(fill_i) - count_t'(release_i);
      if (fill_i) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // Fetch data expected on DAT out, one entry per response with beats
  logic [BEAT_QUEUE_W:0] beat_wr_q;
  logic [BEAT_QUEUE_W:0] beat_rd_q;
  seq_t beat_seq_q[BEAT_QUEUE];
  logic [BEAT_QUEUE-1:0] beat_two_q;
  logic beat_second_q;
  logic beat_push;
  logic [BEAT_QUEUE_W:0] beat_used;
  logic beat_pending;
  seq_t beat_head_seq;
  logic beat_head_last;

  assign beat_push = fill_i && (fill_rsp_i.rsp.beats != '0);
  assign beat_used = beat_wr_q - beat_rd_q;
  assign beat_pending = (beat_wr_q != beat_rd_q);
  assign beat_head_seq = beat_seq_q[beat_rd_q[BEAT_QUEUE_W-1:0]];
  assign beat_head_last = beat_second_q || !beat_two_q[beat_rd_q[BEAT_QUEUE_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_wr_q <= '0;
      beat_rd_q <= '0;
      beat_second_q <= 1'b0;
    end else begin
      if (beat_push) begin
        beat_wr_q <= beat_wr_q + 1'b1;
      end
      if (dato_valid) begin
        beat_second_q <= !beat_head_last;
        if (beat_head_last) begin
          beat_rd_q <= beat_rd_q + 1'b1;
        end
      end
    end
    if (beat_push) begin
      beat_seq_q[beat_wr_q[BEAT_QUEUE_W-1:0]] <= fill_q;
      beat_two_q[beat_wr_q[BEAT_QUEUE_W-1:0]] <= (fill_rsp_i.rsp.beats == 2'd2);
    end
  end

  // Credit grants taken and not yet seen on RSP
  logic [GRANT_QUEUE_W:0] grant_wr_q;
  logic [GRANT_QUEUE_W:0] grant_rd_q;
  req_id_t grant_rid_q[GRANT_QUEUE];
  logic grant_pending;
  req_id_t grant_head_rid;
  logic grant_out;
  logic [GRANT_QUEUE_W:0] grant_used;

  assign grant_pending = (grant_wr_q != grant_rd_q);
  assign grant_head_rid = grant_rid_q[grant_rd_q[GRANT_QUEUE_W-1:0]];
  assign grant_out = rsp_valid && rsp_flit.credit_grant;
  assign grant_used = grant_wr_q - grant_rd_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_wr_q <= '0;
      grant_rd_q <= '0;
    end else begin
      if (grant_valid && grant_ready) begin
        grant_wr_q <= grant_wr_q + 1'b1;
      end
      if (grant_out) begin
        grant_rd_q <= grant_rd_q + 1'b1;
      end
    end
    if (grant_valid && grant_ready) begin
      grant_rid_q[grant_wr_q[GRANT_QUEUE_W-1:0]] <= grant_rid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_out_q <= '0;
      ingress_out_q <= '0;
      bar_out_q <= '0;
      mon_out_q <= '0;
    end else begin
      if (rsp_pipe) begin
        rsp_out_q <= rsp_out_q + 1'b1;
      end
      if (rsp_ingress) begin
        ingress_out_q <= ingress_out_q + 1'b1;
      end
      if (snp_bar) begin
        bar_out_q <= bar_out_q + 1'b1;
      end
      if (snp_mon) begin
        mon_out_q <= mon_out_q + 1'b1;
      end
    end
  end

  // Waits while a credit is held
  // A flit in the output flop has spent its credit but is not yet seen,
  // and a fetch beat read from the data RAM is seen two cycles after it
  // spent its credit, so these outstanding counts make sure one is held.
  count_t rsp_wait_q;
  count_t dat_wait_q;
  count_t grant_wait_q;
  count_t bar_wait_q;
  count_t mon_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_wait_q   <= '0;
      dat_wait_q   <= '0;
      grant_wait_q <= '0;
      bar_wait_q   <= '0;
      mon_wait_q   <= '0;
    end else begin
      rsp_wait_q <= ((fill_q != rsp_out_q) && !rsp_pipe && (rsp_outstanding_q >= 2))
          ? rsp_wait_q + 1'b1 : '0;
      dat_wait_q <= (beat_pending && !dato_valid && (dato_outstanding_q >= 3))
          ? dat_wait_q + 1'b1 : '0;
      grant_wait_q <= (grant_pending && !grant_out && (rsp_outstanding_q >= 2))
          ? grant_wait_q + 1'b1 : '0;
      bar_wait_q <= ((bar_push_q != bar_out_q) && !snp_bar && (snp_outstanding_q >= 2))
          ? bar_wait_q + 1'b1 : '0;
      mon_wait_q <= ((mon_push_q != mon_out_q) && !snp_mon && (snp_outstanding_q >= 2))
          ? mon_wait_q + 1'b1 : '0;
    end
  end

  // Environment
  // The tracker reserves only while an entry is available and WB fills or
  // releases only reserved entries, one per cycle. The fabric never lets the
  // unit hold more than 63 credits on a channel.
  always_comb begin
    assume (!reserve_i || rsp_avail);
    assume (!fill_i || (unfilled_q != '0));
    assume (!release_i || ((unfilled_q != '0) && !fill_i));
    assume (fill_rsp_i.rsp.kind == RSP_COMP);
    assume (fill_rsp_i.rsp.epoch[0]);
    assume (seq_t'(fill_rsp_i.rsp.txn) == fill_q);
    assume (fill_rsp_i.rsp.beats <= 2'd2);
    assume (!fill_rsp_i.rsp.credit_grant);
    assume (fill_rsp_i.data[SEQ_W:0] == {1'b0, fill_q});
    assume (fill_rsp_i.data[BEAT_W+SEQ_W:BEAT_W] == {1'b1, fill_q});
    assume (ingress_rsp_i.kind != RSP_CREDIT);
    assume (!ingress_rsp_i.epoch[0]);
    assume (seq_t'(ingress_rsp_i.txn) == ingress_in_q);
    assume (ingress_rsp_i.beats == '0);
    assume (!ingress_rsp_i.credit_grant);
    assume (!rsp_credit_i || (rsp_outstanding_q < count_t'(CREDIT_LIMIT)));
    assume (!dato_credit_i || (dato_outstanding_q < count_t'(CREDIT_LIMIT)));
    assume (!snp_credit_i || (snp_outstanding_q < count_t'(CREDIT_LIMIT)));
  end

  // Events the depth must reach
  always_comb begin
    if (rst_ni) begin
      egress_cover_full : cover (!rsp_avail);
      egress_cover_release_full : cover (release_i && !rsp_avail);
      egress_cover_grant_rides : cover (rsp_pipe && rsp_flit.credit_grant);
      egress_cover_grant_alone : cover (grant_out && (rsp_flit.kind == RSP_CREDIT));
      egress_cover_two_beats : cover (dato_valid && beat_second_q);
      egress_cover_wakes : cover (snp_bar && (mon_push_q != mon_out_q) && (mon_wait_q != '0));
      egress_cover_reuse : cover (fill_i && (fill_q == seq_t'(EGR_ENTRIES)));
      egress_cover_rsp_wait : cover (rsp_wait_q == 2);
      egress_cover_dato_wait : cover (dat_wait_q == 2);
      egress_cover_grant_limit : cover (grant_wait_q == count_t'(GRANT_WAIT_LIMIT));
      egress_cover_wake_limit : cover (mon_wait_q == count_t'(WAKE_WAIT_LIMIT));
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // One response per reserved op, in fill order, within a bound
      egress_rsp_once :
      assert (!rsp_pipe || ((fill_q != rsp_out_q) && (seq_t'(rsp_flit.txn) == rsp_out_q)));
      egress_rsp_wait : assert (rsp_wait_q <= count_t'(RSP_WAIT_LIMIT));
      egress_ingress_once :
      assert (!rsp_ingress || ((ingress_in_q != ingress_out_q)
          && (seq_t'(rsp_flit.txn) == ingress_out_q)));
      egress_dato_once :
      assert (!dato_valid || (beat_pending
          && (dato_flit.data[SEQ_W:0] == {beat_second_q, beat_head_seq})
          && (dato_flit.last == beat_head_last)));
      egress_dato_wait : assert (dat_wait_q <= count_t'(DAT_WAIT_LIMIT));

      // Reserved entries
      egress_reserve_room : assert (reserved_q <= count_t'(EGR_ENTRIES + 1));
      egress_beat_room : assert (!beat_push || (beat_used < (BEAT_QUEUE_W + 1)'(BEAT_QUEUE)));

      // Credit grants
      egress_grant_rid : assert (!grant_out || (grant_pending && (rsp_flit.rid == grant_head_rid)));
      egress_grant_form :
      assert (!rsp_valid || (rsp_flit.kind != RSP_CREDIT)
          || (rsp_flit.credit_grant && (rsp_flit.txn == '0) && (rsp_flit.beats == '0)));
      egress_grant_room :
      assert (!(grant_valid && grant_ready) || (grant_used < (GRANT_QUEUE_W + 1)'(GRANT_QUEUE)));
      egress_grant_wait : assert (grant_wait_q <= count_t'(GRANT_WAIT_LIMIT));

      // Wakes
      egress_bar_wake_once :
      assert (!snp_bar || ((bar_push_q != bar_out_q) && (snp_flit.targets == NUM_REQ'(bar_out_q))));
      egress_mon_wake_once :
      assert (!snp_mon || ((mon_push_q != mon_out_q) && (snp_flit.targets == NUM_REQ'(mon_out_q))));
      egress_bar_wake_wait : assert (bar_wait_q <= count_t'(WAKE_WAIT_LIMIT));
      egress_mon_wake_wait : assert (mon_wait_q <= count_t'(WAKE_WAIT_LIMIT));
    end
  end

endmodule
