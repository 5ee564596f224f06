// Flufftail-AMO top. Requests enter at fabric ingress, wait in the
// trackers until their line is owned, execute in the line buffer's
// pipeline and leave through egress. The home interface takes and
// gives back line ownership, and the barrier and monitor units take their
// requests at issue and send wakes. HAS_FP selects variant F (1) or I (0),
// and only variant F has the FP lanes and the accumulate manager.
module fl_amo
  import fl_pkg::*;
  import fl_acc_pkg::*;
#(
  parameter bit HAS_FP = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Fabric REQ
  input  logic fab_req_valid_i,
  input  req_flit_t fab_req_flit_i,
  output logic fab_req_credit_o,

  // Fabric DAT in
  input  logic fab_dat_valid_i,
  input  dat_flit_t fab_dat_flit_i,
  output logic fab_dat_credit_o,

  // Fabric RSP
  output logic fab_rsp_valid_o,
  output rsp_flit_t fab_rsp_flit_o,
  input  logic fab_rsp_credit_i,

  // Fabric DAT out
  output logic fab_dato_valid_o,
  output dato_flit_t fab_dato_flit_o,
  input  logic fab_dato_credit_i,

  // Fabric SNP
  output logic fab_snp_valid_o,
  output snp_flit_t fab_snp_flit_o,
  input  logic fab_snp_credit_i,

  // Home A
  output logic home_a_valid_o,
  output home_a_t home_a_o,
  input  logic home_a_ready_i,

  // Home B
  input  logic home_b_valid_i,
  input  home_b_t home_b_i,
  output logic home_b_ready_o,

  // Home C
  output logic home_c_valid_o,
  output home_c_t home_c_o,
  input  logic home_c_ready_i,

  // Home D
  input  logic home_d_valid_i,
  input  home_d_t home_d_i,
  output logic home_d_ready_o,

  // Home E
  output logic home_e_valid_o,
  output home_e_t home_e_o,
  input  logic home_e_ready_i,

  // APB4
  input  logic apb_psel_i,
  input  logic apb_penable_i,
  input  logic apb_pwrite_i,
  input  reg_addr_t apb_paddr_i,
  input  reg_data_t apb_pwdata_i,
  input  logic [APB_STRB_W-1:0] apb_pstrb_i,
  input  logic [APB_PROT_W-1:0] apb_pprot_i,
  output reg_data_t apb_prdata_o,
  output logic apb_pready_o,
  output logic apb_pslverr_o,

  output logic irq_o
);

  // Feature bits read by software: monitors, barriers, accumulate mode,
  // FP datapath
  localparam logic [FEATURES_W-1:0] BUILD_FEATURES = {1'b1, 1'b1, HAS_FP, HAS_FP};

  logic rst_n;

  // Ingress and tracker
  logic ing_trk_alloc_valid;
  alloc_t ing_trk_alloc;
  logic [TRK_W:0] trk_ing_free_count;
  logic ing_egr_rsp_valid;
  rsp_flit_t ing_egr_rsp;
  logic egr_ing_rsp_ready;
  logic ing_egr_grant_valid;
  req_id_t ing_egr_grant_rid;
  logic egr_ing_grant_ready;
  err_report_t ing_csr_err;
  logic ing_csr_retry;

  // Tracker and home interface
  line_addr_t [NUM_SLOT-1:0] hif_trk_slot_line;
  logic [NUM_SLOT-1:0] hif_trk_slot_owned;
  logic [NUM_SLOT-1:0] hif_trk_slot_urgent;
  logic [NUM_SLOT-1:0] trk_hif_slot_waiting;
  logic trk_hif_acq_valid;
  home_a_t trk_hif_acq;
  logic hif_trk_grant_valid;
  grant_note_t hif_trk_grant;
  req_id_t trk_hif_grant_rid;
  txn_id_t trk_hif_grant_txn;
  logic hif_trk_slot_lost_valid;
  slot_idx_t hif_trk_slot_lost;

  // Tracker and pipeline
  logic [NUM_BANK-1:0] lb_trk_bank_block;
  logic lb_trk_wb_free_int;
  logic lb_trk_wb_free_fp;
  logic egr_trk_rsp_avail;
  logic bar_trk_ready;
  logic bar_trk_room;
  logic mon_trk_ready;
  logic trk_lb_pick_valid;
  logic trk_lb_issue_valid;
  issue_t trk_lb_issue;
  operand_t trk_lb_operand;
  logic lb_trk_free_valid;
  trk_idx_t lb_trk_free;
  logic lb_trk_rearm_valid;
  logic lb_egr_release;

  // Barriers
  logic trk_bar_valid;
  opcode_e trk_bar_opcode;
  logic [ARG_W-1:0] trk_bar_arg;
  req_id_t trk_bar_rid;
  logic bar_lb_rsp_valid;
  status_e bar_lb_rsp_status;
  bar_info_t bar_lb_rsp_info;
  logic bar_lb_rsp_rearm;
  logic bar_egr_wake_valid;
  wake_t bar_egr_wake;
  logic egr_bar_wake_ready;
  logic bar_csr_wake;

  // Monitors
  logic trk_mon_valid;
  opcode_e trk_mon_opcode;
  line_addr_t trk_mon_line;
  req_id_t trk_mon_rid;
  logic hif_mon_fill_valid;
  slot_idx_t hif_mon_fill_slot;
  line_addr_t hif_mon_fill_line;
  line_addr_t [NUM_SLOT-1:0] hif_mon_slot_line;
  logic [NUM_SLOT-1:0] hif_mon_slot_owned;
  logic hif_mon_notice_valid;
  line_addr_t hif_mon_notice_line;
  logic lb_mon_commit_valid;
  slot_idx_t lb_mon_commit_slot;
  line_addr_t lb_mon_commit_line;
  logic mon_egr_wake_valid;
  wake_t mon_egr_wake;
  logic egr_mon_wake_ready;
  logic mon_csr_wake;
  logic mon_csr_broadcast;

  // Home interface and line buffer
  logic hif_lb_fill_valid;
  fill_t hif_lb_fill;
  logic [NUM_BANK-1:0] lb_hif_bank_wr_free;
  logic hif_lb_rd_valid;
  slot_idx_t hif_lb_rd_slot;
  logic lb_hif_rd_ready;
  drain_data_t lb_hif_rd_data;
  logic [NUM_SLOT-1:0] lb_hif_slot_busy;
  logic [NUM_SLOT-1:0] lb_hif_slot_dirty;
  logic lb_hif_touch_valid;
  slot_idx_t lb_hif_touch_slot;
  err_report_t hif_csr_err;
  logic hif_csr_acquire;
  logic hif_csr_recall;
  logic hif_csr_eviction;
  logic hif_csr_notice;

  // Pipeline and egress
  logic lb_egr_rsp_valid;
  pipe_rsp_t lb_egr_rsp;
  err_report_t lb_csr_err;
  logic lb_csr_commit;
  logic lb_csr_flags_valid;
  req_id_t lb_csr_flags_rid;
  fp_flags_t lb_csr_flags;

  // Accumulate manager
  logic [NUM_SLOT-1:0] acc_trk_slot_mode;
  acc_key_t [NUM_SLOT-1:0] acc_trk_slot_key;
  logic [NUM_SLOT-1:0] acc_trk_slot_snap;
  logic [NUM_SLOT-1:0] acc_trk_slot_hold;
  logic [NUM_SLOT-1:0] acc_trk_slot_refused;
  logic acc_trk_is_busy;
  logic acc_trk_next_busy;
  logic trk_acc_prep_valid;
  acc_prep_t trk_acc_prep;
  logic [1:0] trk_acc_issue_halves;
  logic acc_lb_inject_valid;
  acc_inject_t acc_lb_inject;
  line_data_t lb_acc_line;
  logic lb_acc_poisoned;
  logic [NUM_SLOT-1:0] lb_acc_slot_busy;
  logic [NUM_FP_LANE-1:0] acc_lb_fp_valid;
  fp_ctrl_t [NUM_FP_LANE-1:0] acc_lb_fp_ctrl;
  line_data_t acc_lb_fp_a;
  line_data_t acc_lb_fp_b;
  byte_mask_t acc_lb_fp_a_valid;
  byte_mask_t acc_lb_fp_b_valid;
  logic lb_acc_fp_valid;
  line_data_t lb_acc_fp_result;
  fp_flags_t lb_acc_fp_flags;
  acc_wb_t acc_lb_wb;
  logic [NUM_SLOT-1:0] hif_acc_stop;
  logic [NUM_SLOT-1:0] hif_acc_recall;
  logic [NUM_SLOT-1:0] acc_hif_slot_hold;
  logic acc_csr_drain_flags_valid;
  fp_flags_t acc_csr_drain_flags;
  logic acc_csr_drain;

  // Registers
  csr_cfg_t csr_cfg;
  csr_events_t csr_events;

  fl_reset_sync u_reset_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_sync_no(rst_n)
  );

  fl_fabric_ingress #(
    .HAS_FP(HAS_FP)
  ) u_ingress (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .fab_ing_req_valid_i  (fab_req_valid_i),
    .fab_ing_req_flit_i   (fab_req_flit_i),
    .ing_fab_req_credit_o (fab_req_credit_o),
    .fab_ing_dat_valid_i  (fab_dat_valid_i),
    .fab_ing_dat_flit_i   (fab_dat_flit_i),
    .ing_fab_dat_credit_o (fab_dat_credit_o),
    .ing_trk_alloc_valid_o(ing_trk_alloc_valid),
    .ing_trk_alloc_o      (ing_trk_alloc),
    .trk_ing_free_count_i (trk_ing_free_count),
    .ing_egr_rsp_valid_o  (ing_egr_rsp_valid),
    .ing_egr_rsp_o        (ing_egr_rsp),
    .egr_ing_rsp_ready_i  (egr_ing_rsp_ready),
    .ing_egr_grant_valid_o(ing_egr_grant_valid),
    .ing_egr_grant_rid_o  (ing_egr_grant_rid),
    .egr_ing_grant_ready_i(egr_ing_grant_ready),
    .csr_ing_cfg_i        (csr_cfg),
    .ing_csr_err_o        (ing_csr_err),
    .ing_csr_retry_o      (ing_csr_retry)
  );

  fl_tracker u_tracker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .ing_trk_alloc_valid_i    (ing_trk_alloc_valid),
    .ing_trk_alloc_i          (ing_trk_alloc),
    .trk_ing_free_count_o     (trk_ing_free_count),
    .hif_trk_slot_line_i      (hif_trk_slot_line),
    .hif_trk_slot_owned_i     (hif_trk_slot_owned),
    .hif_trk_slot_urgent_i    (hif_trk_slot_urgent),
    .trk_hif_slot_waiting_o   (trk_hif_slot_waiting),
    .trk_hif_acq_valid_o      (trk_hif_acq_valid),
    .trk_hif_acq_o            (trk_hif_acq),
    .hif_trk_grant_valid_i    (hif_trk_grant_valid),
    .hif_trk_grant_i          (hif_trk_grant),
    .trk_hif_grant_rid_o      (trk_hif_grant_rid),
    .trk_hif_grant_txn_o      (trk_hif_grant_txn),
    .hif_trk_slot_lost_valid_i(hif_trk_slot_lost_valid),
    .hif_trk_slot_lost_i      (hif_trk_slot_lost),
    .lb_trk_bank_block_i      (lb_trk_bank_block),
    .lb_trk_wb_free_int_i     (lb_trk_wb_free_int),
    .lb_trk_wb_free_fp_i      (lb_trk_wb_free_fp),
    .egr_trk_rsp_avail_i      (egr_trk_rsp_avail),
    .bar_trk_ready_i          (bar_trk_ready),
    .bar_trk_room_i           (bar_trk_room),
    .mon_trk_ready_i          (mon_trk_ready),
    .acc_trk_slot_mode_i      (acc_trk_slot_mode),
    .acc_trk_slot_key_i       (acc_trk_slot_key),
    .acc_trk_slot_snap_i      (acc_trk_slot_snap),
    .acc_trk_slot_hold_i      (acc_trk_slot_hold),
    .acc_trk_slot_refused_i   (acc_trk_slot_refused),
    .acc_trk_is_busy_i        (acc_trk_is_busy),
    .acc_trk_next_busy_i      (acc_trk_next_busy),
    .trk_acc_prep_valid_o     (trk_acc_prep_valid),
    .trk_acc_prep_o           (trk_acc_prep),
    .trk_lb_pick_valid_o      (trk_lb_pick_valid),
    .trk_lb_issue_valid_o     (trk_lb_issue_valid),
    .trk_lb_issue_o           (trk_lb_issue),
    .trk_lb_operand_o         (trk_lb_operand),
    .trk_acc_issue_halves_o   (trk_acc_issue_halves),
    .trk_bar_valid_o          (trk_bar_valid),
    .trk_bar_opcode_o         (trk_bar_opcode),
    .trk_bar_arg_o            (trk_bar_arg),
    .trk_bar_rid_o            (trk_bar_rid),
    .trk_mon_valid_o          (trk_mon_valid),
    .trk_mon_opcode_o         (trk_mon_opcode),
    .trk_mon_line_o           (trk_mon_line),
    .trk_mon_rid_o            (trk_mon_rid),
    .lb_trk_free_valid_i      (lb_trk_free_valid),
    .lb_trk_free_i            (lb_trk_free),
    .lb_trk_rearm_valid_i     (lb_trk_rearm_valid)
  );

  fl_home_if u_home_if (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .hif_home_a_valid_o       (home_a_valid_o),
    .hif_home_a_o             (home_a_o),
    .home_hif_a_ready_i       (home_a_ready_i),
    .home_hif_b_valid_i       (home_b_valid_i),
    .home_hif_b_i             (home_b_i),
    .hif_home_b_ready_o       (home_b_ready_o),
    .hif_home_c_valid_o       (home_c_valid_o),
    .hif_home_c_o             (home_c_o),
    .home_hif_c_ready_i       (home_c_ready_i),
    .home_hif_d_valid_i       (home_d_valid_i),
    .home_hif_d_i             (home_d_i),
    .hif_home_d_ready_o       (home_d_ready_o),
    .hif_home_e_valid_o       (home_e_valid_o),
    .hif_home_e_o             (home_e_o),
    .home_hif_e_ready_i       (home_e_ready_i),
    .trk_hif_acq_valid_i      (trk_hif_acq_valid),
    .trk_hif_acq_i            (trk_hif_acq),
    .hif_trk_grant_valid_o    (hif_trk_grant_valid),
    .hif_trk_grant_o          (hif_trk_grant),
    .trk_hif_grant_rid_i      (trk_hif_grant_rid),
    .trk_hif_grant_txn_i      (trk_hif_grant_txn),
    .hif_trk_slot_lost_valid_o(hif_trk_slot_lost_valid),
    .hif_trk_slot_lost_o      (hif_trk_slot_lost),
    .hif_trk_slot_line_o      (hif_trk_slot_line),
    .hif_trk_slot_owned_o     (hif_trk_slot_owned),
    .hif_trk_slot_urgent_o    (hif_trk_slot_urgent),
    .trk_hif_slot_waiting_i   (trk_hif_slot_waiting),
    .hif_lb_fill_valid_o      (hif_lb_fill_valid),
    .hif_lb_fill_o            (hif_lb_fill),
    .lb_hif_bank_wr_free_i    (lb_hif_bank_wr_free),
    .hif_lb_rd_valid_o        (hif_lb_rd_valid),
    .hif_lb_rd_slot_o         (hif_lb_rd_slot),
    .lb_hif_rd_ready_i        (lb_hif_rd_ready),
    .lb_hif_rd_data_i         (lb_hif_rd_data),
    .lb_hif_slot_busy_i       (lb_hif_slot_busy),
    .lb_hif_slot_dirty_i      (lb_hif_slot_dirty),
    .lb_hif_touch_valid_i     (lb_hif_touch_valid),
    .lb_hif_touch_slot_i      (lb_hif_touch_slot),
    .hif_acc_stop_o           (hif_acc_stop),
    .hif_acc_recall_o         (hif_acc_recall),
    .acc_hif_slot_hold_i      (acc_hif_slot_hold),
    .hif_mon_fill_valid_o     (hif_mon_fill_valid),
    .hif_mon_fill_slot_o      (hif_mon_fill_slot),
    .hif_mon_fill_line_o      (hif_mon_fill_line),
    .hif_mon_slot_line_o      (hif_mon_slot_line),
    .hif_mon_slot_owned_o     (hif_mon_slot_owned),
    .hif_mon_notice_valid_o   (hif_mon_notice_valid),
    .hif_mon_notice_line_o    (hif_mon_notice_line),
    .hif_csr_err_o            (hif_csr_err),
    .hif_csr_acquire_o        (hif_csr_acquire),
    .hif_csr_recall_o         (hif_csr_recall),
    .hif_csr_eviction_o       (hif_csr_eviction),
    .hif_csr_notice_o         (hif_csr_notice)
  );

  fl_line_buffer #(
    .HAS_FP(HAS_FP)
  ) u_line_buffer (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .trk_lb_pick_valid_i   (trk_lb_pick_valid),
    .trk_lb_issue_valid_i  (trk_lb_issue_valid),
    .trk_lb_issue_i        (trk_lb_issue),
    .trk_lb_operand_i      (trk_lb_operand),
    .lb_trk_free_valid_o   (lb_trk_free_valid),
    .lb_trk_free_o         (lb_trk_free),
    .lb_trk_rearm_valid_o  (lb_trk_rearm_valid),
    .lb_trk_bank_block_o   (lb_trk_bank_block),
    .lb_trk_wb_free_int_o  (lb_trk_wb_free_int),
    .lb_trk_wb_free_fp_o   (lb_trk_wb_free_fp),
    .hif_lb_fill_valid_i   (hif_lb_fill_valid),
    .hif_lb_fill_i         (hif_lb_fill),
    .lb_hif_bank_wr_free_o (lb_hif_bank_wr_free),
    .hif_lb_rd_valid_i     (hif_lb_rd_valid),
    .hif_lb_rd_slot_i      (hif_lb_rd_slot),
    .lb_hif_rd_ready_o     (lb_hif_rd_ready),
    .lb_hif_rd_data_o      (lb_hif_rd_data),
    .lb_hif_slot_busy_o    (lb_hif_slot_busy),
    .lb_hif_slot_dirty_o   (lb_hif_slot_dirty),
    .lb_hif_touch_valid_o  (lb_hif_touch_valid),
    .lb_hif_touch_slot_o   (lb_hif_touch_slot),
    .hif_lb_slot_line_i    (hif_trk_slot_line),
    .acc_lb_inject_valid_i (acc_lb_inject_valid),
    .acc_lb_inject_i       (acc_lb_inject),
    .lb_acc_line_o         (lb_acc_line),
    .lb_acc_poisoned_o     (lb_acc_poisoned),
    .lb_acc_slot_busy_o    (lb_acc_slot_busy),
    .acc_lb_fp_valid_i     (acc_lb_fp_valid),
    .acc_lb_fp_ctrl_i      (acc_lb_fp_ctrl),
    .acc_lb_fp_a_i         (acc_lb_fp_a),
    .acc_lb_fp_b_i         (acc_lb_fp_b),
    .acc_lb_fp_a_valid_i   (acc_lb_fp_a_valid),
    .acc_lb_fp_b_valid_i   (acc_lb_fp_b_valid),
    .lb_acc_fp_valid_o     (lb_acc_fp_valid),
    .lb_acc_fp_result_o    (lb_acc_fp_result),
    .lb_acc_fp_flags_o     (lb_acc_fp_flags),
    .acc_lb_wb_i           (acc_lb_wb),
    .bar_lb_rsp_valid_i    (bar_lb_rsp_valid),
    .bar_lb_rsp_status_i   (bar_lb_rsp_status),
    .bar_lb_rsp_info_i     (bar_lb_rsp_info),
    .bar_lb_rsp_rearm_i    (bar_lb_rsp_rearm),
    .lb_mon_commit_valid_o (lb_mon_commit_valid),
    .lb_mon_commit_slot_o  (lb_mon_commit_slot),
    .lb_mon_commit_line_o  (lb_mon_commit_line),
    .lb_egr_rsp_valid_o    (lb_egr_rsp_valid),
    .lb_egr_rsp_o          (lb_egr_rsp),
    .lb_egr_release_o      (lb_egr_release),
    .csr_lb_ftz_i          (csr_cfg.ftz),
    .lb_csr_err_o          (lb_csr_err),
    .lb_csr_commit_o       (lb_csr_commit),
    .lb_csr_flags_valid_o  (lb_csr_flags_valid),
    .lb_csr_flags_rid_o    (lb_csr_flags_rid),
    .lb_csr_flags_o        (lb_csr_flags)
  );

  if (HAS_FP) begin : g_acc
    fl_acc_manager u_acc_manager (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .csr_acc_ftz_i              (csr_cfg.ftz),
      .acc_csr_drain_flags_valid_o(acc_csr_drain_flags_valid),
      .acc_csr_drain_flags_o      (acc_csr_drain_flags),
      .acc_csr_drain_o            (acc_csr_drain),
      .acc_trk_slot_mode_o        (acc_trk_slot_mode),
      .acc_trk_slot_key_o         (acc_trk_slot_key),
      .acc_trk_slot_snap_o        (acc_trk_slot_snap),
      .acc_trk_slot_hold_o        (acc_trk_slot_hold),
      .acc_trk_slot_refused_o     (acc_trk_slot_refused),
      .acc_trk_is_busy_o          (acc_trk_is_busy),
      .acc_trk_next_busy_o        (acc_trk_next_busy),
      .trk_acc_prep_valid_i       (trk_acc_prep_valid),
      .trk_acc_prep_i             (trk_acc_prep),
      .trk_acc_issue_valid_i      (trk_lb_issue_valid && !is_sync_op(trk_lb_issue.desc.opcode)),
      .trk_acc_issue_i            (trk_lb_issue),
      .trk_acc_issue_halves_i     (trk_acc_issue_halves),
      .trk_acc_operand_i          (trk_lb_operand),
      .acc_lb_inject_valid_o      (acc_lb_inject_valid),
      .acc_lb_inject_o            (acc_lb_inject),
      .lb_acc_line_i              (lb_acc_line),
      .lb_acc_poisoned_i          (lb_acc_poisoned),
      .lb_acc_slot_busy_i         (lb_acc_slot_busy),
      .acc_lb_fp_valid_o          (acc_lb_fp_valid),
      .acc_lb_fp_ctrl_o           (acc_lb_fp_ctrl),
      .acc_lb_fp_a_o              (acc_lb_fp_a),
      .acc_lb_fp_b_o              (acc_lb_fp_b),
      .acc_lb_fp_a_valid_o        (acc_lb_fp_a_valid),
      .acc_lb_fp_b_valid_o        (acc_lb_fp_b_valid),
      .fp_acc_valid_i             (lb_acc_fp_valid),
      .fp_acc_result_i            (lb_acc_fp_result),
      .fp_acc_flags_i             (lb_acc_fp_flags),
      .acc_lb_wb_o                (acc_lb_wb),
      .hif_acc_fill_valid_i       (hif_lb_fill_valid),
      .hif_acc_fill_slot_i        (hif_lb_fill.slot),
      .hif_acc_fill_poison_i      (hif_lb_fill.poison),
      .hif_acc_stop_i             (hif_acc_stop),
      .hif_acc_recall_i           (hif_acc_recall),
      .acc_hif_slot_hold_o        (acc_hif_slot_hold)
    );
  end else begin : g_no_acc
    // Ingress refuses accumulate adds and DRAIN in variant I
    logic unused_acc_inputs;
    assign unused_acc_inputs = ^{trk_acc_prep_valid, trk_acc_prep, trk_acc_issue_halves,
                                 lb_acc_line, lb_acc_poisoned,
                                 lb_acc_slot_busy, lb_acc_fp_valid, lb_acc_fp_result,
                                 lb_acc_fp_flags, hif_acc_stop, hif_acc_recall};
    assign acc_trk_slot_mode = '0;
    assign acc_trk_slot_key = '0;
    assign acc_trk_slot_snap = '0;
    assign acc_trk_slot_hold = '0;
    assign acc_trk_slot_refused = '0;
    assign acc_trk_is_busy = 1'b0;
    assign acc_trk_next_busy = 1'b0;
    assign acc_lb_inject_valid = 1'b0;
    assign acc_lb_inject = '0;
    assign acc_lb_fp_valid = '0;
    assign acc_lb_fp_ctrl = '0;
    assign acc_lb_fp_a = '0;
    assign acc_lb_fp_b = '0;
    assign acc_lb_fp_a_valid = '0;
    assign acc_lb_fp_b_valid = '0;
    assign acc_lb_wb = '0;
    assign acc_hif_slot_hold = '0;
    assign acc_csr_drain_flags_valid = 1'b0;
    assign acc_csr_drain_flags = '0;
    assign acc_csr_drain = 1'b0;
  end

  fl_barrier u_barrier (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .bar_trk_ready_o     (bar_trk_ready),
    .bar_trk_room_o      (bar_trk_room),
    .trk_bar_valid_i     (trk_bar_valid),
    .trk_bar_opcode_i    (trk_bar_opcode),
    .trk_bar_arg_i       (trk_bar_arg),
    .trk_bar_rid_i       (trk_bar_rid),
    .bar_lb_rsp_valid_o  (bar_lb_rsp_valid),
    .bar_lb_rsp_status_o (bar_lb_rsp_status),
    .bar_lb_rsp_info_o   (bar_lb_rsp_info),
    .bar_lb_rsp_rearm_o  (bar_lb_rsp_rearm),
    .bar_egr_wake_valid_o(bar_egr_wake_valid),
    .bar_egr_wake_o      (bar_egr_wake),
    .egr_bar_wake_ready_i(egr_bar_wake_ready),
    .bar_csr_wake_o      (bar_csr_wake)
  );

  fl_monitor u_monitor (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .mon_trk_ready_o       (mon_trk_ready),
    .trk_mon_valid_i       (trk_mon_valid),
    .trk_mon_opcode_i      (trk_mon_opcode),
    .trk_mon_line_i        (trk_mon_line),
    .trk_mon_rid_i         (trk_mon_rid),
    .hif_mon_fill_valid_i  (hif_mon_fill_valid),
    .hif_mon_fill_slot_i   (hif_mon_fill_slot),
    .hif_mon_fill_line_i   (hif_mon_fill_line),
    .hif_mon_slot_line_i   (hif_mon_slot_line),
    .hif_mon_slot_owned_i  (hif_mon_slot_owned),
    .lb_mon_commit_valid_i (lb_mon_commit_valid),
    .lb_mon_commit_slot_i  (lb_mon_commit_slot),
    .lb_mon_commit_line_i  (lb_mon_commit_line),
    .hif_mon_notice_valid_i(hif_mon_notice_valid),
    .hif_mon_notice_line_i (hif_mon_notice_line),
    .mon_egr_wake_valid_o  (mon_egr_wake_valid),
    .mon_egr_wake_o        (mon_egr_wake),
    .egr_mon_wake_ready_i  (egr_mon_wake_ready),
    .mon_csr_wake_o        (mon_csr_wake),
    .mon_csr_broadcast_o   (mon_csr_broadcast)
  );

  fl_egress u_egress (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .egr_fab_rsp_valid_o  (fab_rsp_valid_o),
    .egr_fab_rsp_flit_o   (fab_rsp_flit_o),
    .fab_egr_rsp_credit_i (fab_rsp_credit_i),
    .egr_fab_dato_valid_o (fab_dato_valid_o),
    .egr_fab_dato_flit_o  (fab_dato_flit_o),
    .fab_egr_dato_credit_i(fab_dato_credit_i),
    .egr_fab_snp_valid_o  (fab_snp_valid_o),
    .egr_fab_snp_flit_o   (fab_snp_flit_o),
    .fab_egr_snp_credit_i (fab_snp_credit_i),
    .egr_trk_rsp_avail_o  (egr_trk_rsp_avail),
    .trk_egr_reserve_i    (trk_lb_issue_valid),
    .lb_egr_rsp_valid_i   (lb_egr_rsp_valid),
    .lb_egr_rsp_i         (lb_egr_rsp),
    .lb_egr_release_i     (lb_egr_release),
    .ing_egr_rsp_valid_i  (ing_egr_rsp_valid),
    .ing_egr_rsp_i        (ing_egr_rsp),
    .egr_ing_rsp_ready_o  (egr_ing_rsp_ready),
    .ing_egr_grant_valid_i(ing_egr_grant_valid),
    .ing_egr_grant_rid_i  (ing_egr_grant_rid),
    .egr_ing_grant_ready_o(egr_ing_grant_ready),
    .bar_egr_wake_valid_i (bar_egr_wake_valid),
    .bar_egr_wake_i       (bar_egr_wake),
    .egr_bar_wake_ready_o (egr_bar_wake_ready),
    .mon_egr_wake_valid_i (mon_egr_wake_valid),
    .mon_egr_wake_i       (mon_egr_wake),
    .egr_mon_wake_ready_o (egr_mon_wake_ready)
  );

  // Status counter events
  always_comb begin
    csr_events = '0;
    csr_events.commit = lb_csr_commit;
    csr_events.retry = ing_csr_retry;
    csr_events.acquire = hif_csr_acquire;
    csr_events.recall = hif_csr_recall;
    csr_events.eviction = hif_csr_eviction;
    csr_events.notice = hif_csr_notice;
    csr_events.drain = acc_csr_drain;
    csr_events.bar_wake = bar_csr_wake;
    csr_events.mon_wake = mon_csr_wake;
    csr_events.broadcast = mon_csr_broadcast;
  end

  fl_csr #(
    .HAS_FP  (HAS_FP),
    .FEATURES(BUILD_FEATURES)
  ) u_csr (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_pstrb_i  (apb_pstrb_i),
    .apb_pprot_i  (apb_pprot_i),
    .apb_prdata_o (apb_prdata_o),
    .apb_pready_o (apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .csr_cfg_o    (csr_cfg),
    .ing_csr_err_i(ing_csr_err),
    .lb_csr_err_i (lb_csr_err),
    .hif_csr_err_i(hif_csr_err),
    .csr_events_i (csr_events),
    .csr_irq_o    (irq_o),
    .lb_csr_flags_valid_i       (lb_csr_flags_valid),
    .lb_csr_flags_rid_i         (lb_csr_flags_rid),
    .lb_csr_flags_i             (lb_csr_flags),
    .acc_csr_drain_flags_valid_i(acc_csr_drain_flags_valid),
    .acc_csr_drain_flags_i      (acc_csr_drain_flags)
  );

endmodule
