// Assertions for fl_tracker. Issue order is checked against allocation
// sequence numbers kept here, not against the design's own age matrix.
module fl_tracker_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic ing_trk_alloc_valid_i,
    input logic [TRK_W:0] trk_ing_free_count_o,
    input logic [NUM_SLOT-1:0] hif_trk_slot_owned_i,
    input logic [NUM_SLOT-1:0] trk_hif_slot_waiting_o,
    input logic trk_hif_acq_valid_o,
    input home_a_t trk_hif_acq_o,
    input logic hif_trk_grant_valid_i,
    input grant_note_t hif_trk_grant_i,
    input logic hif_trk_slot_lost_valid_i,
    input slot_idx_t hif_trk_slot_lost_i,
    input logic [NUM_BANK-1:0] lb_trk_bank_block_i,
    input logic lb_trk_wb_free_int_i,
    input logic lb_trk_wb_free_fp_i,
    input logic egr_trk_rsp_avail_i,
    input logic bar_trk_ready_i,
    input logic bar_trk_room_i,
    input logic mon_trk_ready_i,
    input logic trk_bar_valid_o,
    input logic trk_mon_valid_o,
    input logic trk_lb_issue_valid_o,
    input issue_t trk_lb_issue_o,
    input logic lb_trk_free_valid_i,
    input trk_idx_t lb_trk_free_i,
    input logic lb_trk_rearm_valid_i,

    // Internal state
    input trk_idx_t alloc_idx,
    input req_desc_t [NUM_TRK-1:0] desc_q,
    input logic [NUM_TRK-1:0] valid_q,
    input logic [NUM_TRK-1:0] issued_q,
    input logic [NUM_TRK-1:0] lineless_q,
    input logic [NUM_TRK-1:0] long_q,
    input logic [NUM_TRK-1:0] eligible,
    input logic [NUM_TRK-1:0] prep_need,
    input logic [NUM_TRK-1:0] two_pass,
    input logic [NUM_SLOT-1:0] acc_trk_slot_mode_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_hold_i,
    input logic [NUM_SLOT-1:0] acc_trk_slot_refused_i,
    input logic acc_trk_is_busy_i,
    input logic acc_trk_next_busy_i,
    input logic [NUM_TRK-1:0] chain_wait_q,
    input logic [NUM_TRK-1:0] chain_tail_q,
    input logic [NUM_TRK-1:0] stream_tail_q,
    input logic [NUM_TRK-1:0] slot_valid_q,
    input slot_idx_t slot_q[NUM_TRK],
    input logic [NUM_TRK-1:0] acquiring_q,
    input logic [NUM_TRK-1:0] err_home_q,
    input logic [NUM_TRK-1:0] rearmed_q
);

  // Allocation order
  logic [31:0] alloc_count_q;
  logic [31:0] seq_q[NUM_TRK];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q <= '0;
      seq_q <= '{default: '0};
    end else if (ing_trk_alloc_valid_i) begin
      alloc_count_q <= alloc_count_q + 1'b1;
      seq_q[alloc_idx] <= alloc_count_q;
    end
  end

  // Pairwise and per-issue searches
  trk_idx_t issue_trk;
  logic line_order_bad;
  logic stream_order_bad;
  logic chain_tail_dup;
  logic stream_tail_dup;
  logic acquirer_dup;
  logic slot_holder_dup;
  logic [NUM_SLOT-1:0] slot_held;
  logic [NUM_TRK-1:0] unissued;
  logic rearmed_passed;

  assign issue_trk = trk_lb_issue_o.trk;
  assign unissued  = valid_q & ~issued_q;

  always_comb begin
    line_order_bad   = 1'b0;
    stream_order_bad = 1'b0;
    for (int unsigned j = 0; j < NUM_TRK; j++) begin
      if (valid_q[j] && (trk_idx_t'(j) != issue_trk) && (seq_q[j] < seq_q[issue_trk])) begin
        if (!issued_q[j] && !lineless_q[j] && !lineless_q[issue_trk] &&
            (desc_q[j].line == desc_q[issue_trk].line)) begin
          line_order_bad = 1'b1;
        end
        if (desc_q[j].ordered && desc_q[issue_trk].ordered &&
            (desc_q[j].rid == desc_q[issue_trk].rid) &&
            (!issued_q[j] || lineless_q[j] || lineless_q[issue_trk])) begin
          stream_order_bad = 1'b1;
        end
      end
    end
  end

  always_comb begin
    chain_tail_dup = 1'b0;
    stream_tail_dup = 1'b0;
    acquirer_dup = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      for (int unsigned j = i + 1; j < NUM_TRK; j++) begin
        if (unissued[i] && unissued[j] && chain_tail_q[i] && chain_tail_q[j] &&
            !lineless_q[i] && !lineless_q[j] && (desc_q[i].line == desc_q[j].line)) begin
          chain_tail_dup = 1'b1;
        end
        if (valid_q[i] && valid_q[j] && stream_tail_q[i] && stream_tail_q[j] &&
            (desc_q[i].rid == desc_q[j].rid)) begin
          stream_tail_dup = 1'b1;
        end
        if (unissued[i] && unissued[j] && acquiring_q[i] && acquiring_q[j] &&
            (desc_q[i].line == desc_q[j].line)) begin
          acquirer_dup = 1'b1;
        end
      end
    end
  end

  // Barrier requests are never on a slot, so none is urgent and the oldest
  // eligible one always goes first
  always_comb begin
    rearmed_passed = 1'b0;
    for (int unsigned j = 0; j < NUM_TRK; j++) begin
      if (rearmed_q[j] && eligible[j] && (seq_q[j] < seq_q[issue_trk])) begin
        rearmed_passed = 1'b1;
      end
    end
  end

  always_comb begin
    slot_held = '0;
    slot_holder_dup = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (unissued[i] && slot_valid_q[i]) begin
        if (slot_held[slot_q[i]]) begin
          slot_holder_dup = 1'b1;
        end
        slot_held[slot_q[i]] = 1'b1;
      end
    end
  end

  // Long passes in IS and short ops held for WB, kept apart from the design's own flops
  logic [1:0] long_recent_q;
  logic short_held_q;
  logic short_eligible;
  logic short_issue;

  assign short_eligible = (eligible & ~long_q) != '0;
  assign short_issue = trk_lb_issue_valid_o && !long_q[issue_trk];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_recent_q <= '0;
      short_held_q  <= 1'b0;
    end else begin
      long_recent_q <= {
        long_recent_q[0], (trk_lb_issue_valid_o && long_q[issue_trk]) || acc_trk_is_busy_i
      };
      if (short_issue || !short_eligible) begin
        short_held_q <= 1'b0;
      end else if (!lb_trk_wb_free_int_i) begin
        short_held_q <= 1'b1;
      end
    end
  end

  // Reset
  // Reset is sampled as data here so that the outputs can be checked while it is held.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni) |-> !trk_lb_issue_valid_o && !trk_hif_acq_valid_o &&
                   (trk_hif_slot_waiting_o == '0));
  /* verilator lint_on SYNCASYNCNET */

  // Free count
  a_free_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   int'(trk_ing_free_count_o) == NUM_TRK - $countones(
      valid_q
  ));

  a_alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ing_trk_alloc_valid_i |-> !valid_q[alloc_idx]);

  a_free_issued_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lb_trk_free_valid_i |-> valid_q[lb_trk_free_i] && issued_q[lb_trk_free_i]);

  // Issue
  a_issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_lb_issue_valid_o |-> !$isunknown(
      trk_lb_issue_o
  ));

  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> valid_q[issue_trk] && !issued_q[issue_trk]);

  a_issue_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_lb_issue_valid_o |-> !line_order_bad);

  a_issue_stream_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> !stream_order_bad);

  a_issue_chain_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> !chain_wait_q[issue_trk]);

  a_issue_slot_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o && !trk_lb_issue_o.err_home && !lineless_q[issue_trk] |->
                   slot_valid_q[issue_trk] && (trk_lb_issue_o.slot == slot_q[issue_trk]) &&
                   hif_trk_slot_owned_i[trk_lb_issue_o.slot] &&
                   !lb_trk_bank_block_i[trk_lb_issue_o.slot[0]]);

  a_issue_gates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> egr_trk_rsp_avail_i &&
                   (long_q[issue_trk] ? lb_trk_wb_free_fp_i : lb_trk_wb_free_int_i));

  a_issue_long_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> long_q[issue_trk] == is_long_op(
      trk_lb_issue_o.desc.opcode
  ));

  // A short op held for its WB cycle keeps long ops out when WB t + 4 and t + 5
  // are taken as well, and takes the next free WB cycle ahead of long ops
  a_no_long_issue_over_held_short :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o && long_q[issue_trk] |->
                   lb_trk_wb_free_int_i || !short_eligible || (long_recent_q != 2'b11));

  a_short_takes_free_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o && long_q[issue_trk] |->
                   !(short_held_q && short_eligible && lb_trk_wb_free_int_i));

  // Accumulate manager
  a_issue_not_injected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> !acc_trk_is_busy_i);

  a_issue_prepared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o && !trk_lb_issue_o.err_home && !lineless_q[issue_trk] |->
                   !prep_need[issue_trk] && !acc_trk_slot_hold_i[trk_lb_issue_o.slot]);

  // An accumulate add whose opening was refused for poison goes out as an
  // ordinary FP add, and no other accumulate add does
  logic issue_held_acc_add;

  assign issue_held_acc_add = trk_lb_issue_valid_o && desc_q[issue_trk].acc &&
      (desc_q[issue_trk].opcode == OP_FADD);

  a_plain_add_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_held_acc_add && !trk_lb_issue_o.desc.acc |->
                   acc_trk_slot_refused_i[trk_lb_issue_o.slot] &&
                   !acc_trk_slot_mode_i[trk_lb_issue_o.slot]);

  a_add_off_mode_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_held_acc_add && !trk_lb_issue_o.err_home &&
                   !acc_trk_slot_mode_i[trk_lb_issue_o.slot] |-> !trk_lb_issue_o.desc.acc);

  c_plain_add_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  issue_held_acc_add && !trk_lb_issue_o.desc.acc);

  // An add answered ERR_HOME touches no line and sends the manager nothing, so it
  // has no second pass and may issue whatever the next IS holds.
  a_two_pass_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o && two_pass[issue_trk] && !trk_lb_issue_o.err_home |->
                   !acc_trk_next_busy_i);

  // Barrier and monitor units
  a_bar_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_bar_valid_o |-> bar_trk_ready_i);

  a_mon_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_mon_valid_o |-> mon_trk_ready_i);

  // Barrier requests sent back
  // A re-armed tracker waits as not issued, with its successors still behind
  // it, and it can leave only by issuing again
  a_rearm_issued_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lb_trk_rearm_valid_i |-> valid_q[lb_trk_free_i] && issued_q[lb_trk_free_i] &&
                   is_barrier_op(
      desc_q[lb_trk_free_i].opcode
  ) && !lb_trk_free_valid_i);

  a_rearm_rearms :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_trk_rearm_valid_i |=> valid_q[$past(
      lb_trk_free_i
  )] && !issued_q[$past(
      lb_trk_free_i
  )] && rearmed_q[$past(
      lb_trk_free_i
  )]);

  a_rearmed_unissued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rearmed_q & ~unissued) == '0);

  a_rearmed_waits_for_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_bar_valid_o && rearmed_q[issue_trk] |-> bar_trk_room_i);

  a_rearmed_not_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_bar_valid_o |-> !rearmed_passed);

  c_rearmed_issues :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trk_bar_valid_o && rearmed_q[issue_trk]);

  a_bar_issue_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_bar_valid_o == (trk_lb_issue_valid_o && is_barrier_op(
      trk_lb_issue_o.desc.opcode
  )));

  a_mon_issue_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_mon_valid_o == (trk_lb_issue_valid_o && is_monitor_op(
      trk_lb_issue_o.desc.opcode
  )));

  a_issue_err_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_lb_issue_valid_o |-> trk_lb_issue_o.err_home == err_home_q[issue_trk]);

  // Links and slots
  a_one_chain_tail_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chain_tail_dup);

  a_one_stream_tail_per_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stream_tail_dup);

  a_one_acquirer_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !acquirer_dup);

  a_one_holder_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_holder_dup);

  a_holder_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (slot_valid_q & ~(unissued & ~chain_wait_q)) == '0);

  a_err_home_without_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (unissued & err_home_q & slot_valid_q) == '0);

  a_lineless_without_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (unissued & lineless_q & (slot_valid_q | acquiring_q | chain_wait_q)) == '0);

  a_waiting_has_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (trk_hif_slot_waiting_o & ~slot_held) == '0);

  // The holder of a lost slot lets go one cycle late, which relies on the slot
  // reading as not owned from the cycle after the loss
  a_lost_slot_unowned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hif_trk_slot_lost_valid_i |=> !hif_trk_slot_owned_i[$past(
      hif_trk_slot_lost_i
  )]);

  a_slot_loss_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hif_trk_slot_lost_valid_i |=> ##1 !slot_held[$past(
      hif_trk_slot_lost_i, 2
  )]);

  // Acquires and grants
  a_acquire_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_hif_acq_valid_o |-> !$isunknown(
      trk_hif_acq_o
  ));

  a_acquire_head_without_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_hif_acq_valid_o |-> unissued[trk_hif_acq_o.id] &&
                   !chain_wait_q[trk_hif_acq_o.id] && !slot_valid_q[trk_hif_acq_o.id] &&
                   !acquiring_q[trk_hif_acq_o.id] && !err_home_q[trk_hif_acq_o.id] &&
                   !lineless_q[trk_hif_acq_o.id] &&
                   (trk_hif_acq_o.line == desc_q[trk_hif_acq_o.id].line));

  a_grant_to_acquirer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hif_trk_grant_valid_i |-> unissued[hif_trk_grant_i.id] &&
                   acquiring_q[hif_trk_grant_i.id]);

  a_grant_sets_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hif_trk_grant_valid_i && !hif_trk_grant_i.err |=>
                   slot_valid_q[$past(
      hif_trk_grant_i.id
  )] && (slot_q[$past(
      hif_trk_grant_i.id
  )] == $past(
      hif_trk_grant_i.slot
  )));

  a_grant_error_marks_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hif_trk_grant_valid_i && hif_trk_grant_i.err |=>
                   err_home_q[$past(
      hif_trk_grant_i.id
  )]);

  // Coverage
  c_back_to_back_same_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (trk_lb_issue_valid_o && !trk_lb_issue_o.err_home &&
                   !lineless_q[issue_trk]) ##1
                  (trk_lb_issue_valid_o && !trk_lb_issue_o.err_home &&
                   (trk_lb_issue_o.slot == $past(
      trk_lb_issue_o.slot
  ))));

  c_grant_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  hif_trk_grant_valid_i && hif_trk_grant_i.err);

  c_all_trackers_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_q == '1);

  c_loss_while_issuing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  hif_trk_slot_lost_valid_i && trk_lb_issue_valid_o &&
                  (trk_lb_issue_o.slot == hif_trk_slot_lost_i) && !trk_lb_issue_o.err_home);

endmodule
