// Assertions for fl_acc_manager
module fl_acc_manager_chk
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports and internal signals, of which the checks read only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       acc_trk_is_busy_o,
    input logic                       acc_trk_next_busy_o,
    input logic        [NUM_SLOT-1:0] acc_trk_slot_mode_o,
    input acc_key_t    [NUM_SLOT-1:0] acc_trk_slot_key_o,
    input logic        [NUM_SLOT-1:0] acc_trk_slot_snap_o,
    input logic        [NUM_SLOT-1:0] acc_trk_slot_hold_o,
    input logic                       trk_acc_prep_valid_i,
    input acc_prep_t                  trk_acc_prep_i,
    input logic                       trk_acc_issue_valid_i,
    input issue_t                     trk_acc_issue_i,
    input logic        [         1:0] trk_acc_issue_halves_i,
    input operand_t                   trk_acc_operand_i,
    input logic                       lb_acc_poisoned_i,
    input logic                       acc_lb_inject_valid_o,
    input acc_inject_t                acc_lb_inject_o,
    input logic        [NUM_FP_LANE-1:0] acc_lb_fp_valid_o,
    input logic                       fp_acc_valid_i,
    input acc_wb_t                    acc_lb_wb_o,
    input logic        [NUM_SLOT-1:0] hif_acc_stop_i,
    input logic        [NUM_SLOT-1:0] hif_acc_recall_i,
    input logic        [NUM_SLOT-1:0] acc_hif_slot_hold_o,
    input logic                       acc_csr_drain_flags_valid_o,
    input fp_flags_t                  acc_csr_drain_flags_o,

    // Internal state
    input acc_idx_t     [NUM_SLOT-1:0] slot_acc_q,
    input logic         [NUM_SLOT-1:0] carry_q,
    input acc_state_e   [ NUM_ACC-1:0] state_q,
    input slot_idx_t    [ NUM_ACC-1:0] line_q,
    input logic         [NUM_SLOT-1:0] add_slot_rd,
    input logic         [NUM_SLOT-1:0] hif_acc_stop_q,
    input logic         [NUM_SLOT-1:0] hif_acc_recall_q,
    input logic         [NUM_SLOT-1:0] prep_valid_q,
    input line_poison_t [NUM_SLOT-1:0] slot_poison,
    input logic         [NUM_SLOT-1:0] refused_q,
    input logic         [NUM_SLOT-1:0] pick_grant,
    input acc_action_e  [NUM_SLOT-1:0] want,
    input logic         [NUM_SLOT-1:0] grant_open,
    input logic         [NUM_SLOT-1:0] grant_victim,
    input acc_idx_t                    victim_idx,
    input logic                        frame_start,
    input acc_frame_t   [         1:0] frame_q,
    input logic                        frame_latest_q,
    input logic         [ NUM_ACC-1:0] lru_candidate,
    input logic         [ NUM_ACC-1:0] lru_oldest,
    input logic                        rd_valid,
    input acc_pass_t                   rd_pass,
    input half_units_t                 slots_units_rd,
    input logic                        slots_poisoned_rd,
    input half_units_t                 datapath_units_rd,
    input logic                        datapath_poisoned_rd,
    input logic                        wb_valid,
    input acc_pass_t                   wb_pass,
    input logic                        f1_valid_q,
    input acc_pass_t                   f1_pass
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Assertions wait for the first reset, because in simulation the flops
  // hold random values until their first reset edge.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active_q || !reset_seen_q);

  logic issue_on_line;
  slot_idx_t issue_slot;
  logic issue_add;

  assign issue_on_line = trk_acc_issue_valid_i && !trk_acc_issue_i.err_home;
  assign issue_slot = trk_acc_issue_i.slot;
  assign issue_add = issue_on_line && trk_acc_issue_i.desc.acc &&
      (trk_acc_issue_i.desc.opcode == OP_FADD);

  // Lines in accumulate mode, one accumulate slot each
  logic bind_clash;

  always_comb begin
    bind_clash = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      for (int unsigned r = s + 1; r < NUM_SLOT; r++) begin
        if (acc_trk_slot_mode_o[s] && acc_trk_slot_mode_o[r] && (slot_acc_q[s] == slot_acc_q[r])) begin
          bind_clash = 1'b1;
        end
      end
    end
  end

  a_bind_unique :
  assert property (!bind_clash);

  // The pick and the holds work by line slot and rely on these bindings
  logic bind_back_clash;
  logic live_line_clash;

  always_comb begin
    bind_back_clash = 1'b0;
    live_line_clash = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if ((acc_trk_slot_mode_o[s] || carry_q[s]) && (line_q[slot_acc_q[s]] != SLOT_W'(s))) begin
        bind_back_clash = 1'b1;
      end
    end
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      for (int unsigned b = a + 1; b < NUM_ACC; b++) begin
        if ((state_q[a] != ACC_FREE) && (state_q[b] != ACC_FREE) && (line_q[a] == line_q[b])) begin
          live_line_clash = 1'b1;
        end
      end
    end
  end

  a_bind_back :
  assert property (!bind_back_clash);

  a_one_live_slot_per_line :
  assert property (!live_line_clash);

  a_add_slot_in_rd :
  assert property (add_slot_rd == (rd_valid && (rd_pass.kind == PASS_ADD) ?
                                   (NUM_SLOT'(1) << rd_pass.slot) : '0));

  // The slot block keeps its own copy of the operand units and poison of an
  // add in RD, so it must agree with the datapath's on every add pass.
  a_rd_copies_agree :
  assert property (rd_valid && (rd_pass.kind == PASS_ADD) |->
                   (slots_units_rd == datapath_units_rd) &&
                   (slots_poisoned_rd == datapath_poisoned_rd));

  // Adds refused for poison
  // The slot block decides a refusal from its own copy of the grant poison,
  // long before the line buffer sees the add in RD, so the two must agree on
  // every first pass. A refused line slot must not open or choose a victim,
  // and only an opening that meets the poison copy may mark it.
  logic poison_copy_hit_rd;
  logic [NUM_SLOT-1:0] refusable_q;
  logic [NUM_SLOT-1:0] refused_last_q;
  logic [NUM_SLOT-1:0] refused_new;

  assign poison_copy_hit_rd = (acc_chunks(trk_acc_operand_i.mask) & slot_poison[rd_pass.slot]) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refusable_q <= '0;
      refused_last_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        refusable_q[s] <= trk_acc_prep_valid_i && (trk_acc_prep_i.slot == SLOT_W'(s)) &&
            (trk_acc_prep_i.kind == PREP_OPEN) && ((trk_acc_prep_i.chunks & slot_poison[s]) != '0);
      end
      refused_last_q <= refused_q;
    end
  end

  assign refused_new = refused_q & ~refused_last_q;

  a_poison_copy_agrees :
  assert property (rd_valid && (rd_pass.kind == PASS_ADD) && !rd_pass.second_of_two |->
                   (lb_acc_poisoned_i == poison_copy_hit_rd));

  a_refused_opens_nothing :
  assert property (((grant_open | grant_victim) & refused_q) == '0);

  a_refused_by_opening :
  assert property ((refused_new & ~refusable_q) == '0);

  a_lru_has_oldest :
  assert property ((lru_candidate != '0) |-> (lru_oldest != '0));

  a_release_waits :
  assert property ((acc_trk_slot_mode_o & ~acc_hif_slot_hold_o) == '0);

  a_snap_in_mode :
  assert property ((acc_trk_slot_snap_o & ~acc_trk_slot_mode_o) == '0);

  // Trackers keep out of injected cycles and held slots
  a_issue_not_injected :
  assert property (trk_acc_issue_valid_i |-> !acc_trk_is_busy_o);

  a_issue_not_held :
  assert property (issue_on_line |-> !acc_trk_slot_hold_o[issue_slot]);

  a_two_pass_room :
  assert property (issue_add && (trk_acc_issue_halves_i == 2'b11) |-> !acc_trk_next_busy_o);

  a_halves_known :
  assert property (issue_add |-> (trk_acc_issue_halves_i != 2'b00));

  // Only three kinds of request reach a line in accumulate mode
  a_mode_issue_allowed :
  assert property (issue_on_line && acc_trk_slot_mode_o[issue_slot] |->
                   (issue_add && (acc_trk_slot_key_o[issue_slot] ==
                                  {trk_acc_issue_i.desc.fmt, trk_acc_issue_i.desc.rm})) ||
                   ((trk_acc_issue_i.desc.opcode == OP_READ) && acc_trk_slot_snap_o[issue_slot]));

  a_add_in_mode :
  assert property (issue_add |-> acc_trk_slot_mode_o[issue_slot]);

  a_no_issue_when_stopped :
  assert property (issue_on_line |-> !hif_acc_stop_i[issue_slot]);

  // The pick sees the stop and recall bits one cycle late
  logic [NUM_SLOT-1:0] stop_last_q;
  logic [NUM_SLOT-1:0] recall_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_last_q   <= '0;
      recall_last_q <= '0;
    end else begin
      stop_last_q   <= hif_acc_stop_i;
      recall_last_q <= hif_acc_recall_i;
    end
  end

  a_stop_seen_next_cycle :
  assert property (hif_acc_stop_q == stop_last_q);

  a_recall_seen_next_cycle :
  assert property (hif_acc_recall_q == recall_last_q);

  a_no_prep_when_stopped :
  assert property (trk_acc_prep_valid_i |-> !hif_acc_stop_i[trk_acc_prep_i.slot]);

  // A release picked in the first cycle of a stop, or a stop still seen in the
  // cycle after the release, must find the line slot clean, with nothing for
  // the pick to do
  logic [NUM_SLOT-1:0] slot_bound;
  logic [NUM_SLOT-1:0] slot_work;
  logic [NUM_SLOT-1:0] release_unseen;
  logic [NUM_SLOT-1:0] stop_stale;

  always_comb begin
    slot_bound = '0;
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      if (state_q[a] != ACC_FREE) begin
        slot_bound[line_q[a]] = 1'b1;
      end
    end
  end

  assign slot_work = acc_trk_slot_mode_o | carry_q | prep_valid_q | slot_bound | add_slot_rd;
  assign release_unseen = hif_acc_stop_i & ~hif_acc_stop_q & ~acc_hif_slot_hold_o;
  assign stop_stale = hif_acc_stop_q & ~hif_acc_stop_i;

  a_release_unseen_clean :
  assert property ((release_unseen & (slot_work | pick_grant)) == '0);

  a_stale_stop_clean :
  assert property ((stop_stale & (slot_work | pick_grant)) == '0);

  a_no_open_after_stop_seen :
  assert property ((grant_open & hif_acc_stop_q) == '0);

  a_no_victim_after_stop_seen :
  assert property ((grant_victim != '0) |-> !hif_acc_stop_q[line_q[victim_idx]]);

  a_prep_not_held :
  assert property (trk_acc_prep_valid_i |-> !acc_trk_slot_hold_o[trk_acc_prep_i.slot]);

  // The holds leave out the action of their own cycle, so a drain decision
  // must find its line slot already held, or stopped, where nothing issues.
  // The cover shows an add issued to a victim in the cycle after its choice.
  logic [NUM_SLOT-1:0] drain_granted;
  logic victim_chosen_q;
  slot_idx_t victim_line_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      drain_granted[s] = pick_grant[s] && (want[s] inside {ACT_COMBINE, ACT_COMMIT, ACT_DISCARD});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_chosen_q <= 1'b0;
      victim_line_q   <= '0;
    end else begin
      victim_chosen_q <= (grant_victim != '0);
      victim_line_q   <= line_q[victim_idx];
    end
  end

  a_drain_held :
  assert property ((drain_granted & ~acc_trk_slot_hold_o & ~hif_acc_stop_q) == '0);

  // The pick grants what a line slot asked for in the cycle before. A slot
  // granted now has not asked for anything since its records changed, a
  // drain still finds no add in RD, and an opening still finds a free slot.
  logic [NUM_SLOT-1:0] pick_grant_last_q;
  logic [ NUM_ACC-1:0] acc_free_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_grant_last_q <= '0;
    end else begin
      pick_grant_last_q <= pick_grant;
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NUM_ACC; a++) begin
      acc_free_now[a] = (state_q[a] == ACC_FREE);
    end
  end

  a_no_grant_twice :
  assert property ((pick_grant & pick_grant_last_q) == '0);

  a_drain_settled :
  assert property ((drain_granted & add_slot_rd) == '0);

  a_open_finds_free_slot :
  assert property ((grant_open != '0) |-> (acc_free_now != '0));

  a_frame_spacing :
  assert property (frame_start |->
                   !frame_q[frame_latest_q].valid ||
                   (frame_q[frame_latest_q].count == FRAME_CNT_W'(FRAME_SPACING)) ||
                   (frame_q[frame_latest_q].count >= FRAME_CNT_W'(FRAME_CLEAR)));

  // Passes
  a_inject_known :
  assert property (acc_lb_inject_valid_o |-> !$isunknown(acc_lb_inject_o));

  a_lanes_answer :
  assert property (acc_lb_fp_valid_o[0] |-> ##3 fp_acc_valid_i);

  a_outer_meets_first_inner :
  assert property (rd_valid && (rd_pass.kind == PASS_OUTER) |->
                   wb_valid && (wb_pass.kind == PASS_INNER) && !wb_pass.partial[1] &&
                   (wb_pass.acc == rd_pass.acc) && (wb_pass.half == rd_pass.half));

  a_outer_meets_second_inner :
  assert property (f1_valid_q && (f1_pass.kind == PASS_OUTER) |->
                   wb_valid && (wb_pass.kind == PASS_INNER) && wb_pass.partial[1] &&
                   (wb_pass.acc == f1_pass.acc) && (wb_pass.half == f1_pass.half));

  a_outer_writes_one_half :
  assert property (acc_lb_wb_o.line_write |->
                   ((acc_lb_wb_o.line_mask & (wb_pass.half ? 64'h0000_0000_FFFF_FFFF :
                                                             64'hFFFF_FFFF_0000_0000)) == '0));

  a_drain_on_owned_line :
  assert property (acc_lb_wb_o.drain_commit |-> wb_valid && wb_pass.last);

  a_wb_known :
  assert property (!$isunknown(
      {
        acc_lb_wb_o.line_write,
        acc_lb_wb_o.drain_commit,
        acc_lb_wb_o.flags_valid,
        acc_csr_drain_flags_valid_o
      }
  ));

  a_drain_flags_known :
  assert property (acc_csr_drain_flags_valid_o |-> !$isunknown(acc_csr_drain_flags_o));

  a_no_div_zero :
  assert property (acc_csr_drain_flags_valid_o |-> !acc_csr_drain_flags_o.div_zero);

  // Opening time, from the first opening request of a line slot to its first
  // add, printed at the end of a run with +acc_open_stats. A stop drops the
  // measurement, because the request then acquires the line again.
  int open_start[NUM_SLOT];
  bit open_other_key[NUM_SLOT];
  int open_count[2] = '{default: 0};
  int open_sum[2] = '{default: 0};
  int open_min[2] = '{default: 1 << 30};
  int open_max[2] = '{default: 0};
  int open_cycle = 0;

  initial begin
    for (int s = 0; s < NUM_SLOT; s++) open_start[s] = -1;
  end

  always @(posedge clk_i) begin
    open_cycle <= open_cycle + 1;
    if (reset_seen_q && active_q) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (hif_acc_stop_i[s]) open_start[s] = -1;
      end
      if (trk_acc_prep_valid_i && (trk_acc_prep_i.kind == PREP_OPEN) &&
          (open_start[trk_acc_prep_i.slot] < 0)) begin
        open_start[trk_acc_prep_i.slot] = open_cycle;
        open_other_key[trk_acc_prep_i.slot] = acc_trk_slot_mode_o[trk_acc_prep_i.slot];
      end
      if (issue_add && (open_start[issue_slot] >= 0)) begin
        automatic int k = int'(open_other_key[issue_slot]);
        automatic int took = open_cycle - open_start[issue_slot];
        open_count[k]++;
        open_sum[k] += took;
        if (took < open_min[k]) open_min[k] = took;
        if (took > open_max[k]) open_max[k] = took;
        open_start[issue_slot] = -1;
      end
    end
  end

  final begin
    if ($test$plusargs("acc_open_stats")) begin
      for (int k = 0; k < 2; k++) begin
        if (open_count[k] != 0) begin
          $display("acc_open_stats: %0d openings %s, %0d to %0d cycles, %0d.%0d on average",
                   open_count[k], k ? "with another key" : "of a line not in accumulate mode",
                   open_min[k], open_max[k], open_sum[k] / open_count[k],
                   (10 * open_sum[k] / open_count[k]) % 10);
        end
      end
    end
  end

  // Coverage
  c_two_pass_add :
  cover property (issue_add && (trk_acc_issue_halves_i == 2'b11));

  c_recall_in_mode :
  cover property ((hif_acc_stop_i & acc_trk_slot_mode_o) != '0);

  c_release_before_stop_seen :
  cover property (release_unseen != '0);

  c_open_in_first_stop_cycle :
  cover property ((grant_open & hif_acc_stop_i) != '0);

  c_add_after_victim_choice :
  cover property (victim_chosen_q && issue_add && (issue_slot == victim_line_q));

  c_victim_in_first_stop_cycle :
  cover property ((grant_victim != '0) && hif_acc_stop_i[line_q[victim_idx]]);

  c_refused_opening :
  cover property (refused_new != '0);

  c_refused_in_mode :
  cover property ((refused_new & acc_trk_slot_mode_o) != '0);

  c_all_slots_busy :
  cover property ($countones(acc_trk_slot_mode_o) == NUM_ACC);

  c_back_to_back_injection :
  cover property (acc_trk_is_busy_o ##1 acc_trk_is_busy_o ##1 acc_trk_is_busy_o);

endmodule
