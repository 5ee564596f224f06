// Concurrent twins of the tracker order and slot proofs
module fl_tracker_proof_chk
  import fl_pkg::*;
(
    // Whole structs are taken and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input logic ing_trk_alloc_valid_i,
    input alloc_t ing_trk_alloc_i,
    input trk_idx_t alloc_idx,
    input logic [TRK_W:0] trk_ing_free_count_o,
    input line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line_i,
    input logic [NUM_SLOT-1:0] hif_trk_slot_owned_i,
    input logic trk_lb_issue_valid_o,
    input issue_t trk_lb_issue_o,
    input logic lb_trk_free_valid_i,
    input trk_idx_t lb_trk_free_i,
    input logic lb_trk_rearm_valid_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Trackers rebuilt from allocation, issue and release
  logic [NUM_TRK-1:0] valid_q;
  logic [NUM_TRK-1:0] issued_q;
  logic [NUM_TRK-1:0] lineless_q;
  logic [NUM_TRK-1:0] ordered_q;
  line_addr_t line_q[NUM_TRK];
  req_id_t rid_q[NUM_TRK];
  longint seq_q[NUM_TRK];
  longint alloc_count_q;

  trk_idx_t issue_idx;
  logic line_order_bad;
  logic stream_order_bad;

  assign issue_idx = trk_lb_issue_o.trk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      issued_q <= '0;
      alloc_count_q <= 0;
    end else begin
      if (trk_lb_issue_valid_o) begin
        issued_q[issue_idx] <= 1'b1;
      end
      if (lb_trk_free_valid_i) begin
        valid_q[lb_trk_free_i] <= 1'b0;
      end
      if (lb_trk_rearm_valid_i) begin
        issued_q[lb_trk_free_i] <= 1'b0;
      end
      if (ing_trk_alloc_valid_i) begin
        valid_q[alloc_idx] <= 1'b1;
        issued_q[alloc_idx] <= 1'b0;
        lineless_q[alloc_idx] <= is_sync_op(ing_trk_alloc_i.desc.opcode);
        ordered_q[alloc_idx] <= ing_trk_alloc_i.desc.ordered;
        line_q[alloc_idx] <= ing_trk_alloc_i.desc.line;
        rid_q[alloc_idx] <= ing_trk_alloc_i.desc.rid;
        seq_q[alloc_idx] <= alloc_count_q;
        alloc_count_q <= alloc_count_q + 1;
      end
    end
  end

  always_comb begin
    line_order_bad   = 1'b0;
    stream_order_bad = 1'b0;
    for (int unsigned j = 0; j < NUM_TRK; j++) begin
      if (valid_q[j] && (trk_idx_t'(j) != issue_idx) && (seq_q[j] < seq_q[issue_idx])) begin
        if (!issued_q[j] && !lineless_q[j] && !lineless_q[issue_idx] &&
            (line_q[j] == line_q[issue_idx])) begin
          line_order_bad = 1'b1;
        end
        if (ordered_q[j] && ordered_q[issue_idx] && (rid_q[j] == rid_q[issue_idx]) &&
            (!issued_q[j] || lineless_q[j] || lineless_q[issue_idx])) begin
          stream_order_bad = 1'b1;
        end
      end
    end
  end

  // Each tracker issues once, or once more after it was sent back, in line and
  // stream order
  a_tracker_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> valid_q[issue_idx] && !issued_q[issue_idx]);

  a_tracker_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> !line_order_bad);

  a_tracker_stream_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> !stream_order_bad);

  // Only to an owned slot that holds its line
  a_tracker_issue_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o && !trk_lb_issue_o.err_home && !lineless_q[issue_idx] |->
                   hif_trk_slot_owned_i[trk_lb_issue_o.slot] &&
                   (hif_trk_slot_line_i[trk_lb_issue_o.slot] == line_q[issue_idx]));

  a_tracker_issue_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> trk_lb_issue_o.desc.line == line_q[issue_idx]);

  // Released once
  a_tracker_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lb_trk_free_valid_i |-> valid_q[lb_trk_free_i] && issued_q[lb_trk_free_i]);

  // Sent back only after an issue
  a_tracker_rearm_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lb_trk_rearm_valid_i |-> valid_q[lb_trk_free_i] && issued_q[lb_trk_free_i] &&
                   lineless_q[lb_trk_free_i]);

  a_tracker_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   int'(trk_ing_free_count_o) == NUM_TRK - $countones(valid_q));

endmodule
