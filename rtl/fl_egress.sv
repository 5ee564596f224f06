// Response and wake egress. Every issued op reserves a response entry at
// IS and fills it at WB, so its RSP flit and fetch data always have room
// whatever the fabric does. Entries leave in fill order on RSP and on DAT
// out, each channel under its own link credits, and the RSP channel is
// shared round robin with ingress responses and standalone credit grants.
module fl_egress
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fabric RSP, DAT out and SNP
    output logic egr_fab_rsp_valid_o,
    output rsp_flit_t egr_fab_rsp_flit_o,
    input logic fab_egr_rsp_credit_i,
    output logic egr_fab_dato_valid_o,
    output dato_flit_t egr_fab_dato_flit_o,
    input logic fab_egr_dato_credit_i,
    output logic egr_fab_snp_valid_o,
    output snp_flit_t egr_fab_snp_flit_o,
    input logic fab_egr_snp_credit_i,

    // Reserved entries for issued ops
    output logic egr_trk_rsp_avail_o,
    input logic trk_egr_reserve_i,
    input logic lb_egr_rsp_valid_i,
    input pipe_rsp_t lb_egr_rsp_i,
    input logic lb_egr_release_i,

    // Ingress responses and credit grants
    input logic ing_egr_rsp_valid_i,
    input rsp_flit_t ing_egr_rsp_i,
    output logic egr_ing_rsp_ready_o,
    input logic ing_egr_grant_valid_i,
    input req_id_t ing_egr_grant_rid_i,
    output logic egr_ing_grant_ready_o,

    // Wakes
    input  logic  bar_egr_wake_valid_i,
    input  wake_t bar_egr_wake_i,
    output logic  egr_bar_wake_ready_o,
    input  logic  mon_egr_wake_valid_i,
    input  wake_t mon_egr_wake_i,
    output logic  egr_mon_wake_ready_o
);

  localparam int unsigned ENTRY_W = $clog2(EGR_ENTRIES);
  localparam int unsigned PTR_W = ENTRY_W + 1;
  localparam int unsigned USED_W = $clog2(EGR_ENTRIES + 1);
  localparam int unsigned ENTRY_DATA_W = LINE_W + LINE_POISON_W;

  // RSP arbiter inputs
  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned SRC_PIPE = 0;
  localparam int unsigned SRC_INGRESS = 1;
  localparam int unsigned SRC_GRANT = 2;

  // SNP arbiter inputs
  localparam int unsigned WAKE_SOURCES = 2;
  localparam int unsigned SRC_BARRIER = 0;
  localparam int unsigned SRC_MONITOR = 1;

  typedef logic [PTR_W-1:0] entry_ptr_t;
  typedef logic [ENTRY_W-1:0] entry_idx_t;

  // Output link credits
  logic [OUT_CREDIT_W-1:0] rsp_credit_q;
  logic [OUT_CREDIT_W-1:0] dato_credit_q;
  logic [OUT_CREDIT_W-1:0] snp_credit_q;
  logic rsp_send;
  logic dato_send;
  logic snp_send;

  // Response entries
  logic [USED_W-1:0] used_q;
  logic used_change;
  entry_ptr_t fill_ptr_q;
  entry_ptr_t rsp_ptr_q;
  entry_ptr_t dat_ptr_q;
  entry_ptr_t free_ptr_q;
  rsp_flit_t entry_rsp_q[EGR_ENTRIES];
  logic entry_fill;
  logic entry_free;
  entry_idx_t fill_idx;

  // RSP selection
  logic pipe_stored;
  logic pipe_valid;
  rsp_flit_t pipe_rsp;
  logic pipe_take;
  logic ingress_take;
  logic grant_pending_q;
  req_id_t grant_rid_q;
  logic grant_match_pipe;
  logic grant_match_ingress;
  logic grant_alone;
  logic grant_used;
  logic grant_accept;
  logic [RSP_SOURCES-1:0] rsp_request;
  logic [RSP_SOURCES-1:0] rsp_pick;
  logic [$clog2(RSP_SOURCES)-1:0] rsp_pick_idx;
  logic rsp_any;
  rsp_flit_t rsp_flit;
  logic rsp_valid_q;
  rsp_flit_t rsp_flit_q;

  // DAT out selection
  logic dat_stored;
  logic dat_head_valid;
  req_id_t dat_head_rid;
  logic [1:0] dat_head_beats;
  logic dat_head_last;
  logic dat_beat_q;
  logic dat_skip;
  logic dat_read;
  logic dat_bypass;
  logic dat_advance;
  logic dat_read_q;
  logic dat_upper_valid_q;
  req_id_t dat_upper_rid_q;
  beat_data_t dat_upper_data_q;
  beat_poison_t dat_upper_poison_q;
  logic dat_upper_send;
  logic dat_read_beat_q;
  logic dat_read_last_q;
  req_id_t dat_read_rid_q;
  logic [ENTRY_DATA_W-1:0] ram_rd_data;
  line_data_t ram_rd_line;
  line_poison_t ram_rd_poison;
  dato_flit_t dato_flit;
  logic dato_valid_q;
  dato_flit_t dato_flit_q;

  // SNP selection
  logic [WAKE_SOURCES-1:0] wake_request;
  logic [WAKE_SOURCES-1:0] wake_pick;
  logic wake_pick_idx;
  logic wake_any;
  wake_t wake;
  logic snp_valid_q;
  snp_flit_t snp_flit_q;

  // Entry bookkeeping
  assign entry_fill = lb_egr_rsp_valid_i;
  assign fill_idx = fill_ptr_q[ENTRY_W-1:0];
  assign entry_free = (free_ptr_q != rsp_ptr_q) && (free_ptr_q != dat_ptr_q);
  assign egr_trk_rsp_avail_o = (used_q < USED_W'(EGR_ENTRIES));

  // A barrier request sent back at WB releases its entry without filling it
  assign used_change = trk_egr_reserve_i || entry_free || lb_egr_release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (used_change) begin
      used_q <= used_q + USED_W'(trk_egr_reserve_i) - USED_W'(entry_free) -
                USED_W'(lb_egr_release_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q <= '0;
    end else if (entry_fill) begin
      fill_ptr_q <= fill_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ptr_q <= '0;
    end else if (entry_free) begin
      free_ptr_q <= free_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_fill) begin
      entry_rsp_q[fill_idx] <= lb_egr_rsp_i.rsp;
    end
  end

  // Response data store
  fl_ram_1r1w #(
      .WIDTH(ENTRY_DATA_W),
      .DEPTH(EGR_ENTRIES)
  ) u_data_ram (
      .clk_i    (clk_i),
      .rd_en_i  (dat_read),
      .rd_addr_i(dat_ptr_q[ENTRY_W-1:0]),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (entry_fill && (lb_egr_rsp_i.rsp.beats != '0)),
      .wr_addr_i(fill_idx),
      .wr_data_i({lb_egr_rsp_i.poison, lb_egr_rsp_i.data}),
      .wr_mask_i('1)
  );

  assign ram_rd_line   = ram_rd_data[LINE_W-1:0];
  assign ram_rd_poison = ram_rd_data[ENTRY_DATA_W-1:LINE_W];

  // Output credit counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
    end else if (fab_egr_rsp_credit_i != rsp_send) begin
      rsp_credit_q <= fab_egr_rsp_credit_i ? rsp_credit_q + 1'b1 : rsp_credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dato_credit_q <= '0;
    end else if (fab_egr_dato_credit_i != dato_send) begin
      dato_credit_q <= fab_egr_dato_credit_i ? dato_credit_q + 1'b1 : dato_credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_credit_q <= '0;
    end else if (fab_egr_snp_credit_i != snp_send) begin
      snp_credit_q <= fab_egr_snp_credit_i ? snp_credit_q + 1'b1 : snp_credit_q - 1'b1;
    end
  end

  // Pipeline response candidate
  // An entry filled in this cycle competes straight from the WB inputs
  // when no older entry waits, so a buffer-hit fetch leaves at WB+1.
  assign pipe_stored = (rsp_ptr_q != fill_ptr_q);
  assign pipe_valid = pipe_stored || lb_egr_rsp_valid_i;
  assign pipe_rsp = pipe_stored ? entry_rsp_q[rsp_ptr_q[ENTRY_W-1:0]] : lb_egr_rsp_i.rsp;

  // Credit grant matching
  // A grant whose requester has a response waiting rides on that response
  // instead of asking for a flit of its own. The matching response is a
  // round-robin contender, so the grant still leaves within a few flits.
  assign grant_match_pipe = grant_pending_q && pipe_valid && (pipe_rsp.rid == grant_rid_q);
  assign grant_match_ingress = grant_pending_q && ing_egr_rsp_valid_i
      && (ing_egr_rsp_i.rid == grant_rid_q);
  assign grant_alone = grant_pending_q && !grant_match_pipe && !grant_match_ingress;

  // RSP arbitration
  always_comb begin
    rsp_request = '0;
    rsp_request[SRC_PIPE] = pipe_valid;
    rsp_request[SRC_INGRESS] = ing_egr_rsp_valid_i;
    rsp_request[SRC_GRANT] = grant_alone;
  end

  fl_arb_rr #(
      .N(RSP_SOURCES)
  ) u_rsp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rsp_request),
      .advance_i    (rsp_send),
      .grant_o      (rsp_pick),
      .grant_idx_o  (rsp_pick_idx),
      .grant_valid_o(rsp_any)
  );

  assign rsp_send = rsp_any && (rsp_credit_q != '0);
  assign pipe_take = rsp_send && rsp_pick[SRC_PIPE];
  assign ingress_take = rsp_send && rsp_pick[SRC_INGRESS];
  assign grant_used = rsp_send && (rsp_pick[SRC_GRANT]
      || (rsp_pick[SRC_PIPE] && grant_match_pipe)
      || (rsp_pick[SRC_INGRESS] && grant_match_ingress));
  assign egr_ing_rsp_ready_o = ingress_take;

  // RSP flit
  always_comb begin
    rsp_flit = '0;
    unique case (rsp_pick_idx)
      2'(SRC_PIPE): begin
        rsp_flit = pipe_rsp;
        rsp_flit.credit_grant = grant_match_pipe;
      end
      2'(SRC_INGRESS): begin
        rsp_flit = ing_egr_rsp_i;
        rsp_flit.credit_grant = grant_match_ingress;
      end
      default: begin
        rsp_flit.kind = RSP_CREDIT;
        rsp_flit.rid = grant_rid_q;
        rsp_flit.status = ST_OK;
        rsp_flit.credit_grant = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ptr_q <= '0;
    end else if (pipe_take) begin
      rsp_ptr_q <= rsp_ptr_q + 1'b1;
    end
  end

  // Pending grant
  assign egr_ing_grant_ready_o = !grant_pending_q || grant_used;
  assign grant_accept = ing_egr_grant_valid_i && egr_ing_grant_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_pending_q <= 1'b0;
    end else if (grant_accept || grant_used) begin
      grant_pending_q <= grant_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_accept) begin
      grant_rid_q <= ing_egr_grant_rid_i;
    end
  end

  // RSP output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_send) begin
      rsp_flit_q <= rsp_flit;
    end
  end

  assign egr_fab_rsp_valid_o = rsp_valid_q;
  assign egr_fab_rsp_flit_o = rsp_flit_q;

  // DAT out head
  assign dat_stored = (dat_ptr_q != fill_ptr_q);
  assign dat_head_valid = dat_stored || lb_egr_rsp_valid_i;
  assign dat_head_rid = dat_stored ? entry_rsp_q[dat_ptr_q[ENTRY_W-1:0]].rid : lb_egr_rsp_i.rsp.rid;
  assign dat_head_beats = dat_stored ? entry_rsp_q[dat_ptr_q[ENTRY_W-1:0]].beats
      : lb_egr_rsp_i.rsp.beats;
  assign dat_head_last = dat_beat_q || (dat_head_beats == 2'd1);

  // DAT out beat choice
  // A stored entry is read from the RAM and leaves two cycles later. The
  // entry being filled can skip the RAM for its first beat, but only when
  // no RAM read is in flight, because that read owns the output flop. The
  // second beat of a bypassed entry is kept for one cycle and leaves right
  // behind the first, which keeps a lane-wise fetch within its latency
  // budget. Without a credit in that cycle it is read from the RAM later.
  assign dat_skip = dat_head_valid && (dat_head_beats == '0);
  assign dat_upper_send = dat_upper_valid_q && (dato_credit_q != '0);
  assign dat_read = dat_stored && (dat_head_beats != '0) && (dato_credit_q != '0) &&
      !dat_upper_valid_q;
  assign dat_bypass = !dat_stored && lb_egr_rsp_valid_i && (dat_head_beats != '0)
      && (dato_credit_q != '0) && !dat_read_q;
  assign dato_send = dat_read || dat_bypass || dat_upper_send;
  assign dat_advance = dat_skip || (dato_send && dat_head_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_ptr_q <= '0;
    end else if (dat_advance) begin
      dat_ptr_q <= dat_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_beat_q <= 1'b0;
    end else if (dato_send) begin
      dat_beat_q <= !dat_head_last;
    end
  end

  // RAM read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_read_q <= 1'b0;
    end else begin
      dat_read_q <= dat_read;
    end
  end

  // Second beat of a bypassed entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_upper_valid_q <= 1'b0;
    end else begin
      dat_upper_valid_q <= dat_bypass && !dat_head_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_bypass) begin
      dat_upper_rid_q <= dat_head_rid;
      dat_upper_data_q <= lb_egr_rsp_i.data[LINE_W-1:BEAT_W];
      dat_upper_poison_q <= lb_egr_rsp_i.poison[LINE_POISON_W-1:BEAT_POISON_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_read) begin
      dat_read_beat_q <= dat_beat_q;
      dat_read_last_q <= dat_head_last;
      dat_read_rid_q  <= dat_head_rid;
    end
  end

  // DAT out flit
  always_comb begin
    if (dat_upper_send) begin
      dato_flit.rid = dat_upper_rid_q;
      dato_flit.data = dat_upper_data_q;
      dato_flit.poison = dat_upper_poison_q;
      dato_flit.last = 1'b1;
    end else if (dat_bypass) begin
      dato_flit.rid = dat_head_rid;
      dato_flit.data = lb_egr_rsp_i.data[BEAT_W-1:0];
      dato_flit.poison = lb_egr_rsp_i.poison[BEAT_POISON_W-1:0];
      dato_flit.last = dat_head_last;
    end else begin
      dato_flit.rid = dat_read_rid_q;
      dato_flit.data = dat_read_beat_q ? ram_rd_line[LINE_W-1:BEAT_W] : ram_rd_line[BEAT_W-1:0];
      dato_flit.poison = dat_read_beat_q ? ram_rd_poison[LINE_POISON_W-1:BEAT_POISON_W]
          : ram_rd_poison[BEAT_POISON_W-1:0];
      dato_flit.last = dat_read_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dato_valid_q <= 1'b0;
    end else begin
      dato_valid_q <= dat_read_q || dat_bypass || dat_upper_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_read_q || dat_bypass || dat_upper_send) begin
      dato_flit_q <= dato_flit;
    end
  end

  assign egr_fab_dato_valid_o = dato_valid_q;
  assign egr_fab_dato_flit_o  = dato_flit_q;

  // SNP arbitration
  always_comb begin
    wake_request = '0;
    wake_request[SRC_BARRIER] = bar_egr_wake_valid_i;
    wake_request[SRC_MONITOR] = mon_egr_wake_valid_i;
  end

  fl_arb_rr #(
      .N(WAKE_SOURCES)
  ) u_snp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wake_request),
      .advance_i    (snp_send),
      .grant_o      (wake_pick),
      .grant_idx_o  (wake_pick_idx),
      .grant_valid_o(wake_any)
  );

  assign snp_send = wake_any && (snp_credit_q != '0);
  assign egr_bar_wake_ready_o = snp_send && wake_pick[SRC_BARRIER];
  assign egr_mon_wake_ready_o = snp_send && wake_pick[SRC_MONITOR];
  assign wake = (wake_pick_idx == 1'(SRC_MONITOR)) ? mon_egr_wake_i : bar_egr_wake_i;

  // SNP output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else begin
      snp_valid_q <= snp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_send) begin
      snp_flit_q.kind <= wake.kind;
      snp_flit_q.line <= wake.line;
      snp_flit_q.barrier <= wake.barrier;
      snp_flit_q.generation <= wake.generation;
      snp_flit_q.timed_out <= wake.timed_out;
      snp_flit_q.targets <= wake.targets;
    end
  end

  assign egr_fab_snp_valid_o = snp_valid_q;
  assign egr_fab_snp_flit_o  = snp_flit_q;

endmodule
