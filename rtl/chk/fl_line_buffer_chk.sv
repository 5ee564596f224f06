// Assertions on the line buffer ports and its WB write port
module fl_line_buffer_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic trk_lb_issue_valid_i,
    input issue_t trk_lb_issue_i,
    input logic lb_trk_free_valid_i,
    input trk_idx_t lb_trk_free_i,
    input logic lb_trk_rearm_valid_i,
    input logic [NUM_BANK-1:0] lb_trk_bank_block_i,
    input logic lb_trk_wb_free_int_i,
    input logic lb_trk_wb_free_fp_i,

    input logic hif_lb_fill_valid_i,
    input slot_idx_t hif_lb_fill_slot_i,
    input logic [NUM_BANK-1:0] lb_hif_bank_wr_free_i,
    input logic hif_lb_rd_valid_i,
    input slot_idx_t hif_lb_rd_slot_i,
    input logic lb_hif_rd_ready_i,
    input slot_idx_t lb_hif_rd_data_slot_i,
    input logic [NUM_SLOT-1:0] lb_hif_slot_busy_i,

    input logic lb_egr_rsp_valid_i,
    input logic lb_egr_release_i,
    input logic lb_csr_commit_i,

    // WB write port of the data RAM
    input logic lb_wb_write_i,
    input logic lb_wb_bank_i,

    // Ops entering WB from EX and from F4
    input logic lb_short_ex_i,
    input logic lb_long_f4_i,
    // Passes injected by the accumulate manager
    input logic acc_inject_valid_i,
    input slot_idx_t acc_inject_slot_i,
    input logic acc_inject_second_i
);

  localparam int unsigned TICKET_W = 8;
  typedef logic [TICKET_W-1:0] ticket_t;

  localparam int unsigned INFLIGHT_W = $clog2(FP_WB_DEPTH + 1);

  logic issue_on_line;
  logic issue_long;
  logic release_accept;

  // Index k marks a WB k cycles from now
  logic [FP_WB_DEPTH:0] wb_due_q;
  logic [FP_WB_DEPTH:0] wb_on_line_q;
  trk_idx_t [FP_WB_DEPTH:0] wb_trk_q;
  logic [1:0] release_due_q;
  slot_idx_t [1:0] release_slot_q;
  logic [NUM_TRK-1:0] outstanding_q;
  slot_idx_t [NUM_TRK-1:0] trk_slot_q;
  logic [NUM_TRK-1:0] trk_on_line_q;
  logic [NUM_TRK-1:0] trk_barrier_q;
  logic [NUM_SLOT-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [NUM_SLOT-1:0] busy_expected_q;
  // Injected passes leave WB FP_WB_DEPTH cycles after IS
  logic [FP_WB_DEPTH-1:0] inject_due_q;
  slot_idx_t [FP_WB_DEPTH-1:0] inject_slot_q;

  // Issue order per slot, to check WB order per line
  ticket_t [NUM_SLOT-1:0] slot_issued_q;
  ticket_t [NUM_SLOT-1:0] slot_retired_q;
  ticket_t [NUM_TRK-1:0] trk_ticket_q;

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  assign issue_long = is_long_op(trk_lb_issue_i.desc.opcode);
  assign issue_on_line = trk_lb_issue_valid_i && !trk_lb_issue_i.err_home && !is_sync_op(
      trk_lb_issue_i.desc.opcode
  );
  assign release_accept = hif_lb_rd_valid_i && lb_hif_rd_ready_i;

  // Reference bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_due_q <= '0;
      wb_on_line_q <= '0;
      wb_trk_q <= '0;
      release_due_q <= '0;
      release_slot_q <= '0;
      outstanding_q <= '0;
      trk_slot_q <= '0;
      trk_on_line_q <= '0;
      trk_barrier_q <= '0;
      inflight_q <= '0;
      busy_expected_q <= '0;
      inject_due_q <= '0;
      inject_slot_q <= '0;
      slot_issued_q <= '0;
      slot_retired_q <= '0;
      trk_ticket_q <= '0;
    end else begin
      logic [NUM_SLOT-1:0][INFLIGHT_W-1:0] inflight;

      for (int k = 0; k < FP_WB_DEPTH; k++) begin
        wb_due_q[k] <= wb_due_q[k+1];
        wb_on_line_q[k] <= wb_on_line_q[k+1];
        wb_trk_q[k] <= wb_trk_q[k+1];
      end
      wb_due_q[FP_WB_DEPTH] <= 1'b0;
      // The request of a two-pass accumulate add commits with its second pass
      if (acc_inject_valid_i && acc_inject_second_i) begin
        wb_due_q[FP_WB_DEPTH-2] <= 1'b0;
        wb_due_q[FP_WB_DEPTH-1] <= wb_due_q[FP_WB_DEPTH-1];
        wb_on_line_q[FP_WB_DEPTH-1] <= wb_on_line_q[FP_WB_DEPTH-1];
        wb_trk_q[FP_WB_DEPTH-1] <= wb_trk_q[FP_WB_DEPTH-1];
      end
      inject_due_q  <= {acc_inject_valid_i, inject_due_q[FP_WB_DEPTH-1:1]};
      inject_slot_q <= {acc_inject_slot_i, inject_slot_q[FP_WB_DEPTH-1:1]};
      if (trk_lb_issue_valid_i && issue_long) begin
        wb_due_q[FP_WB_DEPTH-1] <= 1'b1;
        wb_on_line_q[FP_WB_DEPTH-1] <= issue_on_line;
        wb_trk_q[FP_WB_DEPTH-1] <= trk_lb_issue_i.trk;
      end
      if (trk_lb_issue_valid_i && !issue_long) begin
        wb_due_q[INT_WB_DEPTH-1] <= 1'b1;
        wb_on_line_q[INT_WB_DEPTH-1] <= issue_on_line;
        wb_trk_q[INT_WB_DEPTH-1] <= trk_lb_issue_i.trk;
      end

      if (lb_trk_free_valid_i && trk_on_line_q[lb_trk_free_i]) begin
        slot_retired_q[trk_slot_q[lb_trk_free_i]] <= slot_retired_q[trk_slot_q[lb_trk_free_i]] + 1'b1;
      end
      if (issue_on_line) begin
        slot_issued_q[trk_lb_issue_i.slot] <= slot_issued_q[trk_lb_issue_i.slot] + 1'b1;
        trk_ticket_q[trk_lb_issue_i.trk]   <= slot_issued_q[trk_lb_issue_i.slot];
      end

      release_due_q  <= {release_due_q[0], release_accept};
      release_slot_q <= {release_slot_q[0], hif_lb_rd_slot_i};

      inflight = inflight_q;
      if (lb_trk_rearm_valid_i) begin
        outstanding_q[lb_trk_free_i] <= 1'b0;
      end
      if (lb_trk_free_valid_i) begin
        outstanding_q[lb_trk_free_i] <= 1'b0;
        if (trk_on_line_q[lb_trk_free_i]) begin
          inflight[trk_slot_q[lb_trk_free_i]] = inflight[trk_slot_q[lb_trk_free_i]] - 1'b1;
        end
      end
      if (trk_lb_issue_valid_i) begin
        outstanding_q[trk_lb_issue_i.trk] <= 1'b1;
        trk_slot_q[trk_lb_issue_i.trk] <= trk_lb_issue_i.slot;
        trk_on_line_q[trk_lb_issue_i.trk] <= issue_on_line;
        trk_barrier_q[trk_lb_issue_i.trk] <= is_barrier_op(trk_lb_issue_i.desc.opcode);
        if (issue_on_line) begin
          inflight[trk_lb_issue_i.slot] = inflight[trk_lb_issue_i.slot] + 1'b1;
        end
      end
      if (acc_inject_valid_i) begin
        inflight[acc_inject_slot_i] = inflight[acc_inject_slot_i] + 1'b1;
      end
      if (inject_due_q[0]) begin
        inflight[inject_slot_q[0]] = inflight[inject_slot_q[0]] - 1'b1;
      end
      inflight_q <= inflight;
      for (int s = 0; s < NUM_SLOT; s++) begin
        busy_expected_q[s] <= inflight[s] != '0;
      end
    end
  end

  // WB slots and retirement
  a_issue_wb_slot_free :
  assert property (trk_lb_issue_valid_i |-> (issue_long ?
                   (lb_trk_wb_free_fp_i && !wb_due_q[FP_WB_DEPTH]) :
                   (lb_trk_wb_free_int_i && !wb_due_q[INT_WB_DEPTH])));

  a_inject_alone :
  assert property (acc_inject_valid_i |-> !trk_lb_issue_valid_i);

  a_one_wb_per_cycle :
  assert property (!(lb_short_ex_i && lb_long_f4_i));

  // Ops of one line, FP or not, reach WB in issue order
  a_wb_line_order :
  assert property (lb_trk_free_valid_i && trk_on_line_q[lb_trk_free_i] |->
                   trk_ticket_q[lb_trk_free_i] == slot_retired_q[trk_slot_q[lb_trk_free_i]]);

  a_wb_when_due :
  assert property ((lb_egr_rsp_valid_i || lb_trk_rearm_valid_i) == wb_due_q[0]);

  // A barrier request sent back gets no response and keeps its tracker
  a_rearm_unanswered :
  assert property (lb_trk_rearm_valid_i |-> !lb_egr_rsp_valid_i && !lb_trk_free_valid_i);

  a_rearm_barrier :
  assert property (lb_trk_rearm_valid_i |-> outstanding_q[lb_trk_free_i] &&
                   trk_barrier_q[lb_trk_free_i] && (lb_trk_free_i == wb_trk_q[0]));

  a_release_with_rearm :
  assert property (lb_egr_release_i == lb_trk_rearm_valid_i);

  a_free_with_rsp :
  assert property (lb_trk_free_valid_i == lb_egr_rsp_valid_i);

  a_free_in_order :
  assert property (lb_trk_free_valid_i |-> lb_trk_free_i == wb_trk_q[0]);

  a_free_outstanding :
  assert property (lb_trk_free_valid_i |-> outstanding_q[lb_trk_free_i]);

  a_issue_not_outstanding :
  assert property (trk_lb_issue_valid_i |-> !outstanding_q[trk_lb_issue_i.trk]);

  a_commit_on_line :
  assert property (lb_csr_commit_i == (wb_due_q[0] && wb_on_line_q[0]));

  // Issued opcodes
  a_issue_opcode :
  assert property (issue_on_line |-> is_int_op(
      trk_lb_issue_i.desc.opcode
  ) || is_fp_op(
      trk_lb_issue_i.desc.opcode
  ) || trk_lb_issue_i.desc.opcode inside {OP_READ, OP_DRAIN});

  // Release reads
  a_release_blocks_bank :
  assert property (release_accept |-> lb_trk_bank_block_i[hif_lb_rd_slot_i[0]]);

  a_no_issue_into_release :
  assert property (issue_on_line |-> !lb_trk_bank_block_i[trk_lb_issue_i.slot[0]]);

  a_release_idle_slot :
  assert property (release_accept |-> !busy_expected_q[hif_lb_rd_slot_i]);

  a_release_data_slot :
  assert property (release_due_q[1] |-> lb_hif_rd_data_slot_i == release_slot_q[1]);

  // Scoreboard
  a_busy_matches :
  assert property (lb_hif_slot_busy_i == busy_expected_q);

  // Fills
  a_fill_bank_free :
  assert property (hif_lb_fill_valid_i |-> lb_hif_bank_wr_free_i[hif_lb_fill_slot_i[0]]);

  a_fill_no_wb_collision :
  assert property (hif_lb_fill_valid_i && lb_wb_write_i |-> hif_lb_fill_slot_i[0] != lb_wb_bank_i);

  a_fill_idle_slot :
  assert property (
    hif_lb_fill_valid_i |-> !busy_expected_q[hif_lb_fill_slot_i] &&
        !(issue_on_line && trk_lb_issue_i.slot == hif_lb_fill_slot_i));

endmodule
