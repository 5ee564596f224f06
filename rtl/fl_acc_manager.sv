// Accumulate manager. Eight accumulate slots hold the partial sums of the lines
// in accumulate mode: the partials live in a four-bank RAM, one bank per
// partial, and every add, opening and combine step is a pass through the FP
// lanes. The trackers issue the adds, and we inject the other passes at IS in
// frames that go ahead of tracker picks, so a drain always takes a known time.
module fl_acc_manager
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  logic      [FTZ_W-1:0] csr_acc_ftz_i,
    output logic                  acc_csr_drain_flags_valid_o,
    output fp_flags_t             acc_csr_drain_flags_o,
    output logic                  acc_csr_drain_o,

    // Trackers
    output logic      [NUM_SLOT-1:0] acc_trk_slot_mode_o,
    output acc_key_t  [NUM_SLOT-1:0] acc_trk_slot_key_o,
    output logic      [NUM_SLOT-1:0] acc_trk_slot_snap_o,
    output logic      [NUM_SLOT-1:0] acc_trk_slot_hold_o,
    output logic      [NUM_SLOT-1:0] acc_trk_slot_refused_o,
    output logic                     acc_trk_is_busy_o,
    output logic                     acc_trk_next_busy_o,
    input  logic                     trk_acc_prep_valid_i,
    input  acc_prep_t                trk_acc_prep_i,
    input  logic                     trk_acc_issue_valid_i,
    // Only the slot, the error bit, the opcode and the accumulate bit are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                   trk_acc_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [         1:0] trk_acc_issue_halves_i,
    input  operand_t                 trk_acc_operand_i,

    // Line buffer
    output logic                          acc_lb_inject_valid_o,
    output acc_inject_t                   acc_lb_inject_o,
    input  line_data_t                    lb_acc_line_i,
    input  logic                          lb_acc_poisoned_i,
    input  logic        [   NUM_SLOT-1:0] lb_acc_slot_busy_i,
    output logic        [NUM_FP_LANE-1:0] acc_lb_fp_valid_o,
    output fp_ctrl_t    [NUM_FP_LANE-1:0] acc_lb_fp_ctrl_o,
    output line_data_t                    acc_lb_fp_a_o,
    output line_data_t                    acc_lb_fp_b_o,
    output byte_mask_t                    acc_lb_fp_a_valid_o,
    output byte_mask_t                    acc_lb_fp_b_valid_o,
    input  logic                          fp_acc_valid_i,
    input  line_data_t                    fp_acc_result_i,
    input  fp_flags_t                     fp_acc_flags_i,
    output acc_wb_t                       acc_lb_wb_o,

    // Home interface
    input  logic                hif_acc_fill_valid_i,
    input  slot_idx_t           hif_acc_fill_slot_i,
    input  line_poison_t        hif_acc_fill_poison_i,
    input  logic [NUM_SLOT-1:0] hif_acc_stop_i,
    input  logic [NUM_SLOT-1:0] hif_acc_recall_i,
    output logic [NUM_SLOT-1:0] acc_hif_slot_hold_o
);

  // Only the slot, the kind and the second-half bit go to the line buffer
  /* verilator lint_off UNUSEDSIGNAL */
  acc_pass_t inject_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  acc_key_t [NUM_ACC-1:0] slot_key;
  logic [NUM_ACC-1:0] slot_ftz;
  line_units_t [NUM_ACC-1:0][NUM_PARTIAL-1:1] slot_valid;
  line_units_t [NUM_ACC-1:0] slot_touched;
  logic rd_valid;
  acc_pass_t rd_pass;
  logic wb_valid;
  acc_pass_t wb_pass;
  logic wb_poisoned;
  fp_flags_t wb_flags;
  logic wb_line_write;
  line_data_t wb_line_data;
  byte_mask_t wb_line_mask;
  logic wb_drain_commit;
  logic wb_flags_valid;
  fp_flags_t wb_request_flags;

  fl_acc_slots u_slots (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .csr_acc_ftz_i              (csr_acc_ftz_i),
      .acc_trk_slot_mode_o        (acc_trk_slot_mode_o),
      .acc_trk_slot_key_o         (acc_trk_slot_key_o),
      .acc_trk_slot_snap_o        (acc_trk_slot_snap_o),
      .acc_trk_slot_hold_o        (acc_trk_slot_hold_o),
      .acc_trk_slot_refused_o     (acc_trk_slot_refused_o),
      .acc_trk_is_busy_o          (acc_trk_is_busy_o),
      .acc_trk_next_busy_o        (acc_trk_next_busy_o),
      .trk_acc_prep_valid_i       (trk_acc_prep_valid_i),
      .trk_acc_prep_i             (trk_acc_prep_i),
      .trk_acc_issue_valid_i      (trk_acc_issue_valid_i && !trk_acc_issue_i.err_home),
      .trk_acc_issue_slot_i       (trk_acc_issue_i.slot),
      .trk_acc_issue_opcode_i     (trk_acc_issue_i.desc.opcode),
      .trk_acc_issue_acc_i        (trk_acc_issue_i.desc.acc),
      .trk_acc_issue_halves_i     (trk_acc_issue_halves_i),
      .trk_acc_operand_mask_i     (trk_acc_operand_i.mask),
      .lb_acc_slot_busy_i         (lb_acc_slot_busy_i),
      .lb_acc_poisoned_i          (lb_acc_poisoned_i),
      .hif_acc_fill_valid_i       (hif_acc_fill_valid_i),
      .hif_acc_fill_slot_i        (hif_acc_fill_slot_i),
      .hif_acc_fill_poison_i      (hif_acc_fill_poison_i),
      .hif_acc_stop_i             (hif_acc_stop_i),
      .hif_acc_recall_i           (hif_acc_recall_i),
      .acc_hif_slot_hold_o        (acc_hif_slot_hold_o),
      .inject_valid_o             (acc_lb_inject_valid_o),
      .inject_pass_o              (inject_pass),
      .rd_valid_o                 (rd_valid),
      .rd_pass_o                  (rd_pass),
      .slot_key_o                 (slot_key),
      .slot_ftz_o                 (slot_ftz),
      .slot_valid_o               (slot_valid),
      .slot_touched_o             (slot_touched),
      .wb_valid_i                 (wb_valid),
      .wb_pass_i                  (wb_pass),
      .wb_poisoned_i              (wb_poisoned),
      .wb_flags_i                 (wb_flags),
      .wb_drain_commit_o          (wb_drain_commit),
      .wb_flags_valid_o           (wb_flags_valid),
      .wb_flags_o                 (wb_request_flags),
      .acc_csr_drain_flags_valid_o(acc_csr_drain_flags_valid_o),
      .acc_csr_drain_flags_o      (acc_csr_drain_flags_o),
      .acc_csr_drain_o            (acc_csr_drain_o)
  );

  fl_acc_datapath u_datapath (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rd_valid_i         (rd_valid),
      .rd_pass_i          (rd_pass),
      .trk_acc_operand_i  (trk_acc_operand_i),
      .lb_acc_line_i      (lb_acc_line_i),
      .lb_acc_poisoned_i  (lb_acc_poisoned_i),
      .slot_key_i         (slot_key),
      .slot_ftz_i         (slot_ftz),
      .slot_valid_i       (slot_valid),
      .slot_touched_i     (slot_touched),
      .acc_lb_fp_valid_o  (acc_lb_fp_valid_o),
      .acc_lb_fp_ctrl_o   (acc_lb_fp_ctrl_o),
      .acc_lb_fp_a_o      (acc_lb_fp_a_o),
      .acc_lb_fp_b_o      (acc_lb_fp_b_o),
      .acc_lb_fp_a_valid_o(acc_lb_fp_a_valid_o),
      .acc_lb_fp_b_valid_o(acc_lb_fp_b_valid_o),
      .fp_acc_valid_i     (fp_acc_valid_i),
      .fp_acc_result_i    (fp_acc_result_i),
      .fp_acc_flags_i     (fp_acc_flags_i),
      .wb_valid_o         (wb_valid),
      .wb_pass_o          (wb_pass),
      .wb_poisoned_o      (wb_poisoned),
      .wb_flags_o         (wb_flags),
      .wb_line_write_o    (wb_line_write),
      .wb_line_data_o     (wb_line_data),
      .wb_line_mask_o     (wb_line_mask)
  );

  // Injected pass at IS, straight from flops, because the release read port
  // of the line buffer depends on it
  assign acc_lb_inject_o.slot = inject_pass.slot;
  assign acc_lb_inject_o.read_line = (inject_pass.kind == PASS_OPEN);
  assign acc_lb_inject_o.second_half = inject_pass.second_of_two;

  // WB results
  always_comb begin
    acc_lb_wb_o.line_write = wb_line_write;
    acc_lb_wb_o.slot = wb_pass.slot;
    acc_lb_wb_o.line_data = wb_line_data;
    acc_lb_wb_o.line_mask = wb_line_mask;
    acc_lb_wb_o.drain_commit = wb_drain_commit;
    acc_lb_wb_o.flags_valid = wb_flags_valid;
    acc_lb_wb_o.flags = wb_request_flags;
  end

endmodule
