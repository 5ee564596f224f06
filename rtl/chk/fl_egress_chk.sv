// Bound checker of fl_egress. It keeps its own queue of filled responses
// and compares every RSP flit and DAT beat that leaves against it.
module fl_egress_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of the checked unit
    input logic egr_fab_rsp_valid_o,
    input rsp_flit_t egr_fab_rsp_flit_o,
    input logic fab_egr_rsp_credit_i,
    input logic egr_fab_dato_valid_o,
    input dato_flit_t egr_fab_dato_flit_o,
    input logic fab_egr_dato_credit_i,
    input logic egr_fab_snp_valid_o,
    input snp_flit_t egr_fab_snp_flit_o,
    input logic fab_egr_snp_credit_i,
    input logic egr_trk_rsp_avail_o,
    input logic trk_egr_reserve_i,
    input logic lb_egr_rsp_valid_i,
    input pipe_rsp_t lb_egr_rsp_i,
    input logic lb_egr_release_i,
    input logic ing_egr_rsp_valid_i,
    input rsp_flit_t ing_egr_rsp_i,
    input logic egr_ing_rsp_ready_o,
    input logic ing_egr_grant_valid_i,
    input req_id_t ing_egr_grant_rid_i,
    input logic egr_ing_grant_ready_o,
    input logic bar_egr_wake_valid_i,
    input wake_t bar_egr_wake_i,
    input logic egr_bar_wake_ready_o,
    input logic mon_egr_wake_valid_i,
    input wake_t mon_egr_wake_i,
    input logic egr_mon_wake_ready_o,

    // Internal state
    input logic [OUT_CREDIT_W-1:0] rsp_credit_q,
    input logic [OUT_CREDIT_W-1:0] dato_credit_q,
    input logic [OUT_CREDIT_W-1:0] snp_credit_q,
    input logic rsp_send,
    input logic dato_send,
    input logic snp_send,
    input logic [$clog2(EGR_ENTRIES+1)-1:0] used_q,
    input logic pipe_take,
    input logic grant_pending_q,
    input logic grant_used,
    input logic dat_stored
);

  localparam int unsigned QUEUE_W = $clog2(EGR_ENTRIES);
  localparam int unsigned QPTR_W = QUEUE_W + 1;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned DAT_STALL_LIMIT = EGR_ENTRIES + 3;
  localparam logic [OUT_CREDIT_W-1:0] CREDIT_MAX = '1;

  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic rsp_flit_t without_grant(rsp_flit_t flit);
    rsp_flit_t stripped;
    stripped = flit;
    stripped.credit_grant = 1'b0;
    return stripped;
  endfunction

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  // Fabric's view of the credits
  // Credits returned before a cycle, less flits sent before it, must be
  // at least one for a flit to be sent in that cycle.
  count_t rsp_fabric_credit_q;
  count_t dato_fabric_credit_q;
  count_t snp_fabric_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_fabric_credit_q  <= '0;
      dato_fabric_credit_q <= '0;
      snp_fabric_credit_q  <= '0;
    end else begin
      rsp_fabric_credit_q <= rsp_fabric_credit_q + count_t'(fab_egr_rsp_credit_i)
          - count_t'(egr_fab_rsp_valid_o);
      dato_fabric_credit_q <= dato_fabric_credit_q + count_t'(fab_egr_dato_credit_i)
          - count_t'(egr_fab_dato_valid_o);
      snp_fabric_credit_q <= snp_fabric_credit_q + count_t'(fab_egr_snp_credit_i)
          - count_t'(egr_fab_snp_valid_o);
    end
  end

  a_rsp_flit_credit :
  assert property (egr_fab_rsp_valid_o |-> rsp_fabric_credit_q != '0);
  a_dato_flit_credit :
  assert property (egr_fab_dato_valid_o |-> dato_fabric_credit_q != '0);
  a_snp_flit_credit :
  assert property (egr_fab_snp_valid_o |-> snp_fabric_credit_q != '0);

  // Credit counters in range
  a_rsp_credit_spend :
  assert property (rsp_send |-> rsp_credit_q != '0);
  a_dato_credit_spend :
  assert property (dato_send |-> dato_credit_q != '0);
  a_snp_credit_spend :
  assert property (snp_send |-> snp_credit_q != '0);
  a_rsp_credit_overflow :
  assert property (fab_egr_rsp_credit_i && !rsp_send |-> rsp_credit_q != CREDIT_MAX);
  a_dato_credit_overflow :
  assert property (fab_egr_dato_credit_i && !dato_send |-> dato_credit_q != CREDIT_MAX);
  a_snp_credit_overflow :
  assert property (fab_egr_snp_credit_i && !snp_send |-> snp_credit_q != CREDIT_MAX);

  // Reserved entries
  count_t unfilled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfilled_q <= '0;
    end else begin
      unfilled_q <= unfilled_q + count_t'(trk_egr_reserve_i) - count_t'(lb_egr_rsp_valid_i) -
          count_t'(lb_egr_release_i);
    end
  end

  a_reserve_avail :
  assert property (trk_egr_reserve_i |-> egr_trk_rsp_avail_o);
  a_used_range :
  assert property (used_q <= ($clog2(EGR_ENTRIES + 1))'(EGR_ENTRIES));
  a_fill_reserved :
  assert property (lb_egr_rsp_valid_i |-> unfilled_q != '0);
  a_release_reserved :
  assert property (lb_egr_release_i |-> (unfilled_q != '0) && !lb_egr_rsp_valid_i);
  a_fill_beats :
  assert property (lb_egr_rsp_valid_i |-> lb_egr_rsp_i.rsp.beats <= 2'd2);
  a_fill_kind :
  assert property (lb_egr_rsp_valid_i |-> lb_egr_rsp_i.rsp.kind == RSP_COMP);

  // Expected responses in fill order
  rsp_flit_t expect_rsp_q[EGR_ENTRIES];
  qptr_t expect_wr_q;
  qptr_t expect_rsp_rd_q;
  qptr_t decide_rd_q;
  logic pipe_out_q;
  rsp_flit_t rsp_head;

  always_ff @(posedge clk_i) begin
    if (lb_egr_rsp_valid_i) begin
      expect_rsp_q[expect_wr_q[QUEUE_W-1:0]] <= lb_egr_rsp_i.rsp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_wr_q <= '0;
      decide_rd_q <= '0;
      pipe_out_q  <= 1'b0;
    end else begin
      expect_wr_q <= expect_wr_q + qptr_t'(lb_egr_rsp_valid_i);
      decide_rd_q <= decide_rd_q + qptr_t'(pipe_take);
      pipe_out_q  <= pipe_take;
    end
  end

  a_expect_no_overflow :
  assert property (lb_egr_rsp_valid_i |-> (expect_wr_q - expect_rsp_rd_q) < QPTR_W'(EGR_ENTRIES));
  a_pipe_take_has_entry :
  assert property (pipe_take |-> decide_rd_q != expect_wr_q || lb_egr_rsp_valid_i);

  // Every filled response leaves once, in fill order
  assign rsp_head = expect_rsp_q[expect_rsp_rd_q[QUEUE_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_rsp_rd_q <= '0;
    end else if (pipe_out_q) begin
      expect_rsp_rd_q <= expect_rsp_rd_q + 1'b1;
    end
  end

  a_pipe_rsp_out :
  assert property (pipe_out_q |-> egr_fab_rsp_valid_o && expect_rsp_rd_q != expect_wr_q
                   && without_grant(
      egr_fab_rsp_flit_o
  ) == without_grant(
      rsp_head
  ));

  // A waiting pipeline response is picked within one round of the arbiter
  count_t pipe_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_stall_q <= '0;
    end else if ((decide_rd_q != expect_wr_q) && (rsp_credit_q != '0) && !pipe_take) begin
      pipe_stall_q <= pipe_stall_q + 1'b1;
    end else begin
      pipe_stall_q <= '0;
    end
  end

  a_pipe_progress :
  assert property (pipe_stall_q < count_t'(RSP_SOURCES));

  // Fetch data beats in response order
  // Only responses that carry beats enter this queue.
  req_id_t beat_rid_q[EGR_ENTRIES];
  logic [1:0] beat_count_q[EGR_ENTRIES];
  line_data_t beat_data_q[EGR_ENTRIES];
  line_poison_t beat_poison_q[EGR_ENTRIES];
  qptr_t beat_wr_q;
  qptr_t beat_rd_q;
  logic beat_second_q;
  logic beat_push;
  logic dat_head_valid;
  req_id_t dat_head_rid;
  logic dat_head_last;
  beat_data_t dat_head_data;
  beat_poison_t dat_head_poison;

  assign beat_push = lb_egr_rsp_valid_i && (lb_egr_rsp_i.rsp.beats != '0);

  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      beat_rid_q[beat_wr_q[QUEUE_W-1:0]] <= lb_egr_rsp_i.rsp.rid;
      beat_count_q[beat_wr_q[QUEUE_W-1:0]] <= lb_egr_rsp_i.rsp.beats;
      beat_data_q[beat_wr_q[QUEUE_W-1:0]] <= lb_egr_rsp_i.data;
      beat_poison_q[beat_wr_q[QUEUE_W-1:0]] <= lb_egr_rsp_i.poison;
    end
  end

  assign dat_head_valid = (beat_rd_q != beat_wr_q);
  assign dat_head_rid = beat_rid_q[beat_rd_q[QUEUE_W-1:0]];
  assign dat_head_last = beat_second_q || (beat_count_q[beat_rd_q[QUEUE_W-1:0]] == 2'd1);
  assign dat_head_data = beat_second_q ? beat_data_q[beat_rd_q[QUEUE_W-1:0]][LINE_W-1:BEAT_W]
      : beat_data_q[beat_rd_q[QUEUE_W-1:0]][BEAT_W-1:0];
  assign dat_head_poison = beat_second_q
      ? beat_poison_q[beat_rd_q[QUEUE_W-1:0]][LINE_POISON_W-1:BEAT_POISON_W]
      : beat_poison_q[beat_rd_q[QUEUE_W-1:0]][BEAT_POISON_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_wr_q <= '0;
      beat_rd_q <= '0;
      beat_second_q <= 1'b0;
    end else begin
      beat_wr_q <= beat_wr_q + qptr_t'(beat_push);
      if (egr_fab_dato_valid_o) begin
        beat_second_q <= !dat_head_last;
        beat_rd_q <= beat_rd_q + qptr_t'(dat_head_last);
      end
    end
  end

  a_beat_no_overflow :
  assert property (beat_push |-> (beat_wr_q - beat_rd_q) < QPTR_W'(EGR_ENTRIES));

  a_dato_ordered :
  assert property (egr_fab_dato_valid_o |-> dat_head_valid
                   && egr_fab_dato_flit_o.rid == dat_head_rid
                   && egr_fab_dato_flit_o.last == dat_head_last
                   && egr_fab_dato_flit_o.data == dat_head_data
                   && egr_fab_dato_flit_o.poison == dat_head_poison);

  count_t dat_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_stall_q <= '0;
    end else if (dat_head_valid && (dato_credit_q != '0) && !egr_fab_dato_valid_o) begin
      dat_stall_q <= dat_stall_q + 1'b1;
    end else begin
      dat_stall_q <= '0;
    end
  end

  a_dato_progress :
  assert property (dat_stall_q < count_t'(DAT_STALL_LIMIT));

  // Fast path at WB+1
  a_rsp_fast :
  assert property (lb_egr_rsp_valid_i && (decide_rd_q == expect_wr_q) && (rsp_credit_q != '0)
                   && !ing_egr_rsp_valid_i && !grant_pending_q
                   |=> egr_fab_rsp_valid_o && egr_fab_rsp_flit_o.txn == $past(
      lb_egr_rsp_i.rsp.txn
  ) && egr_fab_rsp_flit_o.rid == $past(
      lb_egr_rsp_i.rsp.rid
  ));
  a_dato_fast :
  assert property (lb_egr_rsp_valid_i && lb_egr_rsp_i.rsp.beats != '0 && !dat_stored
                   && (dato_credit_q != '0) && !egr_fab_dato_valid_o
                   && !dat_head_valid
                   |=> egr_fab_dato_valid_o);

  // Credit grants
  // Pending grant plus the one in the output flop.
  req_id_t grant_rid_q[2];
  logic [1:0] grant_count_q;
  logic grant_in;
  logic grant_out;
  logic grant_slot;

  assign grant_in   = ing_egr_grant_valid_i && egr_ing_grant_ready_o;
  assign grant_out  = egr_fab_rsp_valid_o && egr_fab_rsp_flit_o.credit_grant;
  assign grant_slot = (grant_count_q - 2'(grant_out)) != 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_q <= '0;
    end else begin
      grant_count_q <= grant_count_q + 2'(grant_in) - 2'(grant_out);
      if (grant_out) begin
        grant_rid_q[0] <= grant_rid_q[1];
      end
      if (grant_in) begin
        grant_rid_q[grant_slot] <= ing_egr_grant_rid_i;
      end
    end
  end

  a_grant_room :
  assert property (grant_count_q <= 2'd2);
  a_grant_flit_rid :
  assert property (grant_out |-> grant_count_q != '0 && egr_fab_rsp_flit_o.rid == grant_rid_q[0]);
  a_credit_flit_form :
  assert property (egr_fab_rsp_valid_o && egr_fab_rsp_flit_o.kind == RSP_CREDIT
                   |-> egr_fab_rsp_flit_o.credit_grant && egr_fab_rsp_flit_o.beats == '0
                       && egr_fab_rsp_flit_o.txn == '0);

  count_t grant_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_stall_q <= '0;
    end else if (grant_pending_q && (rsp_credit_q != '0) && !grant_used) begin
      grant_stall_q <= grant_stall_q + 1'b1;
    end else begin
      grant_stall_q <= '0;
    end
  end

  // A matching flit that appears just as a lone grant's turn comes takes
  // that turn from it, which adds one cycle to the round.
  a_grant_progress :
  assert property (grant_stall_q <= count_t'(RSP_SOURCES));

  // Ingress responses carry no data
  a_ingress_no_beats :
  assert property (ing_egr_rsp_valid_i |-> ing_egr_rsp_i.beats == '0);

  // Ingress responses leave unchanged apart from the grant bit
  logic ingress_out_q;
  rsp_flit_t ingress_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_out_q <= 1'b0;
    end else begin
      ingress_out_q <= ing_egr_rsp_valid_i && egr_ing_rsp_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ing_egr_rsp_valid_i && egr_ing_rsp_ready_o) begin
      ingress_rsp_q <= ing_egr_rsp_i;
    end
  end

  a_ingress_rsp_out :
  assert property (ingress_out_q |-> egr_fab_rsp_valid_o && without_grant(
      egr_fab_rsp_flit_o
  ) == without_grant(
      ingress_rsp_q
  ));

  // Input handshakes hold until accepted
  a_ingress_rsp_hold :
  assert property (ing_egr_rsp_valid_i && !egr_ing_rsp_ready_o |=> ing_egr_rsp_valid_i && $stable(
      ing_egr_rsp_i
  ));
  a_grant_hold :
  assert property (ing_egr_grant_valid_i && !egr_ing_grant_ready_o
                   |=> ing_egr_grant_valid_i && $stable(
      ing_egr_grant_rid_i
  ));
  a_bar_wake_hold :
  assert property (bar_egr_wake_valid_i && !egr_bar_wake_ready_o
                   |=> bar_egr_wake_valid_i && $stable(
      bar_egr_wake_i
  ));
  a_mon_wake_hold :
  assert property (mon_egr_wake_valid_i && !egr_mon_wake_ready_o
                   |=> mon_egr_wake_valid_i && $stable(
      mon_egr_wake_i
  ));

  // Wakes
  a_wake_one_ready :
  assert property (!(egr_bar_wake_ready_o && egr_mon_wake_ready_o));
  a_bar_wake_out :
  assert property (bar_egr_wake_valid_i && egr_bar_wake_ready_o
                   |=> egr_fab_snp_valid_o && egr_fab_snp_flit_o.kind == $past(
      bar_egr_wake_i.kind
  ) && egr_fab_snp_flit_o.barrier == $past(
      bar_egr_wake_i.barrier
  ) && egr_fab_snp_flit_o.generation == $past(
      bar_egr_wake_i.generation
  ) && egr_fab_snp_flit_o.timed_out == $past(
      bar_egr_wake_i.timed_out
  ) && egr_fab_snp_flit_o.targets == $past(
      bar_egr_wake_i.targets
  ));
  a_mon_wake_out :
  assert property (mon_egr_wake_valid_i && egr_mon_wake_ready_o
                   |=> egr_fab_snp_valid_o && egr_fab_snp_flit_o.kind == $past(
      mon_egr_wake_i.kind
  ) && egr_fab_snp_flit_o.line == $past(
      mon_egr_wake_i.line
  ) && egr_fab_snp_flit_o.targets == $past(
      mon_egr_wake_i.targets
  ));
  a_snp_source :
  assert property (egr_fab_snp_valid_o |-> $past(
      (bar_egr_wake_valid_i && egr_bar_wake_ready_o)
                             || (mon_egr_wake_valid_i && egr_mon_wake_ready_o)
  ));

  // Proof twins
  // The same waits and bounds as the egress proof, counted from the ports.
  // A flit in the output flop has spent its credit but is not yet seen,
  // and a fetch beat read from the data RAM two cycles, so these
  // outstanding counts make sure the unit holds a credit.
  localparam int unsigned RSP_WAIT_LIMIT = 3;
  localparam int unsigned DAT_WAIT_LIMIT = EGR_ENTRIES + 3;
  localparam int unsigned GRANT_WAIT_LIMIT = 4;
  localparam int unsigned WAKE_WAIT_LIMIT = 2;

  count_t reserved_q;
  count_t fill_count_q;
  count_t rsp_seen_q;
  logic   bar_flight_q;
  logic   mon_flight_q;
  logic   snp_bar;
  logic   snp_mon;
  count_t rsp_wait_q;
  count_t dat_wait_q;
  count_t grant_wait_q;
  count_t bar_wait_q;
  count_t mon_wait_q;

  assign snp_bar = egr_fab_snp_valid_o && (egr_fab_snp_flit_o.kind == WAKE_BARRIER);
  assign snp_mon = egr_fab_snp_valid_o && (egr_fab_snp_flit_o.kind != WAKE_BARRIER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q   <= '0;
      fill_count_q <= '0;
      rsp_seen_q   <= '0;
      bar_flight_q <= 1'b0;
      mon_flight_q <= 1'b0;
      rsp_wait_q   <= '0;
      dat_wait_q   <= '0;
      grant_wait_q <= '0;
      bar_wait_q   <= '0;
      mon_wait_q   <= '0;
    end else begin
      reserved_q <= reserved_q + count_t'(trk_egr_reserve_i) - count_t'(pipe_out_q) -
          count_t'(lb_egr_release_i);
      fill_count_q <= fill_count_q + count_t'(lb_egr_rsp_valid_i);
      rsp_seen_q <= rsp_seen_q + count_t'(pipe_out_q);
      bar_flight_q <= bar_egr_wake_valid_i && egr_bar_wake_ready_o;
      mon_flight_q <= mon_egr_wake_valid_i && egr_mon_wake_ready_o;
      rsp_wait_q <= ((fill_count_q != rsp_seen_q) && !pipe_out_q && (rsp_fabric_credit_q >= 2))
          ? rsp_wait_q + 1'b1 : '0;
      dat_wait_q <= (dat_head_valid && !egr_fab_dato_valid_o && (dato_fabric_credit_q >= 3))
          ? dat_wait_q + 1'b1 : '0;
      grant_wait_q <= ((grant_count_q != '0) && !grant_out && (rsp_fabric_credit_q >= 2))
          ? grant_wait_q + 1'b1 : '0;
      bar_wait_q <= ((bar_egr_wake_valid_i || bar_flight_q) && !snp_bar
                     && (snp_fabric_credit_q >= 2)) ? bar_wait_q + 1'b1 : '0;
      mon_wait_q <= ((mon_egr_wake_valid_i || mon_flight_q) && !snp_mon
                     && (snp_fabric_credit_q >= 2)) ? mon_wait_q + 1'b1 : '0;
    end
  end

  a_egress_rsp_wait :
  assert property (rsp_wait_q <= count_t'(RSP_WAIT_LIMIT));
  a_egress_dato_wait :
  assert property (dat_wait_q <= count_t'(DAT_WAIT_LIMIT));
  a_egress_reserve_room :
  assert property (reserved_q <= count_t'(EGR_ENTRIES + 1));
  a_egress_grant_wait :
  assert property (grant_wait_q <= count_t'(GRANT_WAIT_LIMIT));
  a_egress_bar_wake_wait :
  assert property (bar_wait_q <= count_t'(WAKE_WAIT_LIMIT));
  a_egress_mon_wake_wait :
  assert property (mon_wait_q <= count_t'(WAKE_WAIT_LIMIT));

endmodule
