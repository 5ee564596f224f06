// WB stage of the line buffer. We register the op leaving EX or F4, commit it,
// build its response, line write and register events, and keep the landed
// copy of the last write for RD. Accumulate passes retire here with no
// response, and so do barrier requests sent back to their trackers. The
// manager's line writes and drain commits join at WB.
module fl_lb_wb
  import fl_pkg::*;
  import fl_acc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Into WB
    input logic       short_ex_i,
    input lb_wb_t     short_wb_i,
    input line_data_t short_line_i,
    input line_data_t short_data_i,
    input logic       long_f4_i,
    input lb_wb_t     long_wb_i,
    input line_data_t long_line_i,
    input line_data_t long_data_i,
    input acc_wb_t    acc_lb_wb_i,

    // Slot state
    input epoch_t     [NUM_SLOT-1:0] slot_epoch_i,
    input cidx_t      [NUM_SLOT-1:0] slot_cidx_i,
    input line_addr_t [NUM_SLOT-1:0] hif_lb_slot_line_i,

    // WB register for forwarding
    output logic       wb_forward_o,
    output slot_idx_t  wb_slot_o,
    output line_data_t wb_line_o,

    // Last landed write
    output logic       landed_valid_o,
    output slot_idx_t  landed_slot_o,
    output line_data_t landed_line_o,

    // Line write, retire and commit index
    output logic       write_valid_o,
    output slot_idx_t  write_slot_o,
    output line_data_t write_data_o,
    output byte_mask_t write_mask_o,
    output logic       retire_valid_o,
    output logic       cidx_step_o,
    output slot_idx_t  cidx_slot_o,

    // Response, tracker free and register events
    output logic        lb_egr_rsp_valid_o,
    output pipe_rsp_t   lb_egr_rsp_o,
    output logic        lb_trk_free_valid_o,
    output trk_idx_t    lb_trk_free_o,
    output logic        lb_trk_rearm_valid_o,
    output logic        lb_egr_release_o,
    output err_report_t lb_csr_err_o,
    output logic        lb_csr_commit_o,
    output logic        lb_csr_flags_valid_o,
    output req_id_t     lb_csr_flags_rid_o,
    output fp_flags_t   lb_csr_flags_o,
    output logic        lb_mon_commit_valid_o,
    output slot_idx_t   lb_mon_commit_slot_o,
    output line_addr_t  lb_mon_commit_line_o
);

  logic wb_take;
  logic wb_valid_q;
  lb_wb_t wb_q;
  line_data_t wb_line_q;
  line_data_t wb_data_q;
  logic record_wb;
  logic rearm_wb;
  logic commit_wb;
  logic line_write_wb;
  logic acc_write_wb;
  fp_flags_t flags_wb;
  rsp_flit_t rsp_wb;
  logic landed_valid_q;
  slot_idx_t landed_slot_q;
  line_data_t landed_line_q;

  // EX or F4 to WB
  assign wb_take = short_ex_i || long_f4_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (short_ex_i) begin
      wb_q <= short_wb_i;
      wb_line_q <= short_line_i;
      wb_data_q <= short_data_i;
    end else if (long_f4_i) begin
      wb_q <= long_wb_i;
      wb_line_q <= long_line_i;
      wb_data_q <= long_data_i;
    end
  end

  assign wb_forward_o = wb_valid_q && wb_q.on_line && !wb_q.acc_add;
  assign wb_slot_o = wb_q.slot;
  assign wb_line_o = wb_line_q;

  // Commit
  // Injected passes retire here without a response. The manager's line
  // writes stay out of the forwarding paths, because every op that reads
  // those bytes waits until the write has landed.
  assign record_wb = wb_valid_q && !wb_q.acc_pass && !wb_q.rearm;
  assign rearm_wb = wb_valid_q && wb_q.rearm;
  assign commit_wb = record_wb && wb_q.on_line;
  assign retire_valid_o = wb_valid_q && (wb_q.on_line || wb_q.acc_pass);
  assign cidx_step_o = commit_wb || acc_lb_wb_i.drain_commit;
  assign cidx_slot_o = commit_wb ? wb_q.slot : acc_lb_wb_i.slot;

  // Line write
  // WB writes the whole line image, the same one it forwards, so the RAM
  // never disagrees with the forwarding paths.
  assign line_write_wb = record_wb && wb_q.write;
  assign acc_write_wb = acc_lb_wb_i.line_write;
  assign write_valid_o = line_write_wb || acc_write_wb;
  assign write_slot_o = acc_write_wb ? acc_lb_wb_i.slot : wb_q.slot;
  assign write_data_o = acc_write_wb ? acc_lb_wb_i.line_data : wb_line_q;
  assign write_mask_o = acc_write_wb ? acc_lb_wb_i.line_mask : '1;

  // Accumulate adds and combines hand their flags over at WB
  assign flags_wb = acc_lb_wb_i.flags_valid ? acc_lb_wb_i.flags : wb_q.flags;

  // Response
  always_comb begin
    rsp_wb = '0;
    rsp_wb.kind = RSP_COMP;
    rsp_wb.rid = wb_q.rid;
    rsp_wb.txn = wb_q.txn;
    rsp_wb.status = wb_q.status;
    rsp_wb.flags = wb_q.sticky ? '0 : flags_wb;
    rsp_wb.beats = wb_q.beats;
    rsp_wb.sync_info = wb_q.sync_info;
    if (wb_q.on_line) begin
      rsp_wb.epoch = slot_epoch_i[wb_q.slot];
      rsp_wb.cidx  = slot_cidx_i[wb_q.slot];
    end
  end

  assign lb_egr_rsp_valid_o = record_wb;
  assign lb_egr_rsp_o.rsp = rsp_wb;
  assign lb_egr_rsp_o.data = wb_data_q;
  assign lb_egr_rsp_o.poison = wb_q.poison;

  assign lb_trk_free_valid_o = record_wb;
  assign lb_trk_free_o = wb_q.trk;

  // Barrier requests sent back
  // No response will fill the egress entry reserved at issue, so it is given
  // back here.
  assign lb_trk_rearm_valid_o = rearm_wb;
  assign lb_egr_release_o = rearm_wb;
  assign lb_csr_commit_o = commit_wb;

  // Store forms of FP ops keep their flags in their requester's STICKY
  assign lb_csr_flags_valid_o = record_wb && wb_q.sticky;
  assign lb_csr_flags_rid_o = wb_q.rid;
  assign lb_csr_flags_o = flags_wb;

  // Monitor lookups, drains included
  assign lb_mon_commit_valid_o = (commit_wb && (wb_q.status inside {ST_OK, ST_CAS_FAIL})) ||
      acc_lb_wb_i.drain_commit;
  assign lb_mon_commit_slot_o = cidx_slot_o;
  assign lb_mon_commit_line_o = commit_wb ? wb_q.line : hif_lb_slot_line_i[cidx_slot_o];

  // Only the barrier unit answers ST_ERR_UNSUPPORTED in the pipeline
  always_comb begin
    lb_csr_err_o = '0;
    lb_csr_err_o.rid = wb_q.rid;
    lb_csr_err_o.txn = wb_q.txn;
    if (record_wb && (wb_q.status == ST_ERR_POISON)) begin
      lb_csr_err_o.valid = 1'b1;
      lb_csr_err_o.code  = ERRC_POISON_LINE;
      lb_csr_err_o.line  = wb_q.line;
    end else if (record_wb && (wb_q.status == ST_ERR_UNSUPPORTED)) begin
      lb_csr_err_o.valid = 1'b1;
      lb_csr_err_o.code  = ERRC_UNSUPPORTED;
    end
  end

  // Landed write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_valid_q <= 1'b0;
    end else begin
      landed_valid_q <= commit_wb && !wb_q.acc_add;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_wb && !wb_q.acc_add) begin
      landed_slot_q <= wb_q.slot;
      landed_line_q <= wb_line_q;
    end
  end

  assign landed_valid_o = landed_valid_q;
  assign landed_slot_o  = landed_slot_q;
  assign landed_line_o  = landed_line_q;

endmodule
