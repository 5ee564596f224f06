// APB4 control and status registers. The address and the error response
// are registered in the setup phase and the read data is muxed from the
// live registers in the access phase, so a read returns the state of its
// access cycle with no wait state. The error log keeps the first report and
// counts every one, and STICKY keeps the FP flags of store forms for each
// requester.
module fl_csr
  import fl_pkg::*;
#(
    parameter bit HAS_FP = 1'b1,
    parameter logic [FEATURES_W-1:0] FEATURES = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input reg_addr_t apb_paddr_i,
    input reg_data_t apb_pwdata_i,
    input logic [APB_STRB_W-1:0] apb_pstrb_i,
    input logic [APB_PROT_W-1:0] apb_pprot_i,
    output reg_data_t apb_prdata_o,
    output logic apb_pready_o,
    output logic apb_pslverr_o,

    // Unit side
    output csr_cfg_t csr_cfg_o,
    input err_report_t ing_csr_err_i,
    input err_report_t lb_csr_err_i,
    input err_report_t hif_csr_err_i,
    input csr_events_t csr_events_i,
    output logic csr_irq_o,

    // FP flags
    input logic lb_csr_flags_valid_i,
    input req_id_t lb_csr_flags_rid_i,
    input fp_flags_t lb_csr_flags_i,
    input logic acc_csr_drain_flags_valid_i,
    input fp_flags_t acc_csr_drain_flags_i
);

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned WRITE_FIELD_W = 16;
  localparam int unsigned FLAGS_W = $bits(fp_flags_t);
  localparam int unsigned STICKY_SEL_W = REQ_W;
  localparam int unsigned ERR_SOURCES = 3;
  localparam int unsigned ERR_SOURCES_W = $clog2(ERR_SOURCES + 1);
  localparam int unsigned LINE_LO_W = 32;
  localparam int unsigned LINE_HI_W = LINE_ADDR_W - LINE_LO_W;

  typedef logic [DATA_W-1:0] word_t;

  // ERR_STATUS bits
  localparam int unsigned ERR_VALID_BIT = 0;
  localparam int unsigned ERR_OVERFLOW_BIT = 1;

  // ERR_INFO fields
  // The requester field keeps 8 bits at every table size.
  localparam int unsigned ERR_CODE_LSB = 0;
  localparam int unsigned ERR_RID_LSB = 8;
  localparam int unsigned ERR_RID_W = 8;
  localparam int unsigned ERR_TXN_LSB = 16;

  // APB phases
  logic access;
  logic write_en;
  word_t read_data;
  (* keep *) word_t read_result;
  (* keep *) logic error_result;
  logic addr_mapped;
  logic addr_writable;
  logic access_error;
  reg_addr_t addr_q;
  logic error_q;

  // Register storage
  logic [HOLD_W-1:0] hold_window_q;
  logic [FTZ_W-1:0] ftz_q;
  logic [STICKY_SEL_W-1:0] sticky_sel_q;
  logic irq_enable_q;
  logic irq_q;
  fp_flags_t sticky_q[NUM_REQ];
  fp_flags_t sticky_d[NUM_REQ];
  logic [NUM_REQ-1:0] sticky_clear_hit;
  logic [NUM_REQ-1:0] sticky_raise_hit;
  fp_flags_t drain_flags_q;
  fp_flags_t drain_flags_d;
  logic sticky_clear;
  logic drain_flags_clear;

  // Error log
  logic err_valid_q;
  logic err_overflow_q;
  err_code_e err_code_q;
  req_id_t err_rid_q;
  txn_id_t err_txn_q;
  line_addr_t err_line_q;
  word_t err_count_q;
  logic err_clear;
  logic err_overflow_clear;
  logic err_held;
  logic [ERR_SOURCES-1:0] err_arrivals;
  logic [ERR_SOURCES_W-1:0] err_arrival_count;
  logic err_capture;
  err_report_t err_first;
  word_t err_count_base;
  logic [DATA_W:0] err_count_sum;

  // Status counters
  word_t cnt_commit_q;
  word_t cnt_retry_q;
  word_t cnt_acquire_q;
  word_t cnt_recall_q;
  word_t cnt_evict_q;
  word_t cnt_notice_q;
  word_t cnt_drain_q;
  word_t cnt_bar_wake_q;
  word_t cnt_mon_wake_q;
  word_t cnt_broadcast_q;

  // Protection attributes are ignored, and no register field sits above
  // bit 15, so these inputs are deliberately left unread.
  // verilator lint_off UNUSEDSIGNAL
  logic [APB_PROT_W+DATA_W-WRITE_FIELD_W-1:0] unused_apb;
  assign unused_apb = {apb_pprot_i, apb_pwdata_i[DATA_W-1:WRITE_FIELD_W]};
  // verilator lint_on UNUSEDSIGNAL

  // PREADY follows the synchronized reset directly, so a transfer waiting
  // in reset completes in the first cycle after it.
  assign apb_pready_o = rst_ni;

  // We leave the reset out of the write decode and gate PRDATA and PSLVERR
  // with it only at their last gate (the keep attributes stop synthesis from
  // pulling it further in). Until placement the reset is one unbuffered net
  // to every flop, and its slew would otherwise reach the register enables.
  // A write seen in reset is harmless, because every register is held by
  // its asynchronous reset.
  assign access = apb_psel_i && apb_penable_i;
  assign write_en = access && apb_pwrite_i && !error_q;

  // Setup phase
  // These flops have no reset on purpose. A setup phase held in reset must
  // still load them, and every access has a setup cycle before it is used.
  always_ff @(posedge clk_i) begin
    if (apb_psel_i) begin
      addr_q  <= apb_paddr_i;
      error_q <= access_error;
    end
  end

  // Address check
  always_comb begin
    addr_mapped   = 1'b0;
    addr_writable = 1'b0;
    unique case (apb_paddr_i)
      REG_CTRL, REG_FTZ, REG_DRAIN_FLAGS, REG_STICKY_SEL, REG_STICKY, REG_ERR_STATUS,
          REG_IRQ_ENABLE: begin
        addr_mapped   = 1'b1;
        addr_writable = 1'b1;
      end
      REG_ID, REG_VERSION, REG_FEATURES, REG_ERR_INFO, REG_ERR_LINE_LO, REG_ERR_LINE_HI,
          REG_ERR_COUNT, REG_CNT_COMMIT, REG_CNT_RETRY, REG_CNT_ACQUIRE, REG_CNT_RECALL,
          REG_CNT_EVICT, REG_CNT_NOTICE, REG_CNT_DRAIN, REG_CNT_BAR_WAKE, REG_CNT_MON_WAKE,
          REG_CNT_BROADCAST: begin
        addr_mapped = 1'b1;
      end
      default: addr_mapped = 1'b0;
    endcase
  end

  assign access_error = !addr_mapped || (apb_pwrite_i && (!addr_writable || (apb_pstrb_i != '1)));

  // Read mux
  always_comb begin
    read_data = '0;
    unique case (addr_q)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_FEATURES: read_data[FEATURES_W-1:0] = FEATURES;
      REG_CTRL: read_data[HOLD_W-1:0] = hold_window_q;
      REG_FTZ: read_data[FTZ_W-1:0] = ftz_q;
      REG_DRAIN_FLAGS: read_data[FLAGS_W-1:0] = HAS_FP ? drain_flags_q : '0;
      REG_STICKY: read_data[FLAGS_W-1:0] = HAS_FP ? sticky_q[sticky_sel_q] : '0;
      REG_STICKY_SEL: read_data[STICKY_SEL_W-1:0] = sticky_sel_q;
      REG_ERR_STATUS: begin
        read_data[ERR_VALID_BIT] = err_valid_q;
        read_data[ERR_OVERFLOW_BIT] = err_overflow_q;
      end
      REG_ERR_INFO: begin
        read_data[ERR_CODE_LSB+:$bits(err_code_e)] = err_code_q;
        read_data[ERR_RID_LSB+:ERR_RID_W] = ERR_RID_W'(err_rid_q);
        read_data[ERR_TXN_LSB+:TXN_W] = err_txn_q;
      end
      REG_ERR_LINE_LO: read_data = err_line_q[LINE_LO_W-1:0];
      REG_ERR_LINE_HI: read_data[LINE_HI_W-1:0] = err_line_q[LINE_ADDR_W-1:LINE_LO_W];
      REG_ERR_COUNT: read_data = err_count_q;
      REG_IRQ_ENABLE: read_data[0] = irq_enable_q;
      REG_CNT_COMMIT: read_data = cnt_commit_q;
      REG_CNT_RETRY: read_data = cnt_retry_q;
      REG_CNT_ACQUIRE: read_data = cnt_acquire_q;
      REG_CNT_RECALL: read_data = cnt_recall_q;
      REG_CNT_EVICT: read_data = cnt_evict_q;
      REG_CNT_NOTICE: read_data = cnt_notice_q;
      REG_CNT_DRAIN: read_data = cnt_drain_q;
      REG_CNT_BAR_WAKE: read_data = cnt_bar_wake_q;
      REG_CNT_MON_WAKE: read_data = cnt_mon_wake_q;
      REG_CNT_BROADCAST: read_data = cnt_broadcast_q;
      default: read_data = '0;
    endcase
  end

  assign read_result   = (access && !error_q) ? read_data : '0;
  assign error_result  = access && error_q;

  assign apb_prdata_o  = read_result & {DATA_W{rst_ni}};
  assign apb_pslverr_o = error_result && rst_ni;

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_window_q <= HOLD_W'(HOLD_RESET);
    end else if (write_en && (addr_q == REG_CTRL)) begin
      hold_window_q <= apb_pwdata_i[HOLD_W-1:0];
    end
  end

  // Variant I has no FP datapath, so FTZ writes are dropped and it reads 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ftz_q <= '0;
    end else if (HAS_FP && write_en && (addr_q == REG_FTZ)) begin
      ftz_q <= apb_pwdata_i[FTZ_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_sel_q <= '0;
    end else if (write_en && (addr_q == REG_STICKY_SEL)) begin
      sticky_sel_q <= apb_pwdata_i[STICKY_SEL_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= 1'b0;
    end else if (write_en && (addr_q == REG_IRQ_ENABLE)) begin
      irq_enable_q <= apb_pwdata_i[0];
    end
  end

  // Sticky and drain flags
  // A flag raised in the cycle of its clear stays set.
  assign sticky_clear = write_en && (addr_q == REG_STICKY);
  assign drain_flags_clear = write_en && (addr_q == REG_DRAIN_FLAGS);

  // Each requester's flags are written only in a cycle with a clear or a
  // raise for it
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      sticky_clear_hit[r] = sticky_clear && (sticky_sel_q == req_id_t'(r));
      sticky_raise_hit[r] = lb_csr_flags_valid_i && (lb_csr_flags_rid_i == req_id_t'(r));
      sticky_d[r] = sticky_q[r];
      if (sticky_clear_hit[r]) begin
        sticky_d[r] = sticky_d[r] & ~fp_flags_t'(apb_pwdata_i[FLAGS_W-1:0]);
      end
      if (sticky_raise_hit[r]) begin
        sticky_d[r] = sticky_d[r] | lb_csr_flags_i;
      end
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_sticky
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sticky_q[r] <= '0;
      end else if (HAS_FP && (sticky_clear_hit[r] || sticky_raise_hit[r])) begin
        sticky_q[r] <= sticky_d[r];
      end
    end
  end

  always_comb begin
    drain_flags_d = drain_flags_q;
    if (drain_flags_clear) begin
      drain_flags_d = drain_flags_d & ~fp_flags_t'(apb_pwdata_i[FLAGS_W-1:0]);
    end
    if (acc_csr_drain_flags_valid_i) begin
      drain_flags_d = drain_flags_d | acc_csr_drain_flags_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_flags_q <= '0;
    end else if (HAS_FP && (drain_flags_clear || acc_csr_drain_flags_valid_i)) begin
      drain_flags_q <= drain_flags_d;
    end
  end

  always_comb begin
    csr_cfg_o = '0;
    csr_cfg_o.hold_window = hold_window_q;
    csr_cfg_o.ftz = ftz_q;
  end

  // Error log clear
  assign err_clear = write_en && (addr_q == REG_ERR_STATUS) && apb_pwdata_i[ERR_VALID_BIT];
  assign err_overflow_clear = write_en && (addr_q == REG_ERR_STATUS)
      && (apb_pwdata_i[ERR_VALID_BIT] || apb_pwdata_i[ERR_OVERFLOW_BIT]);

  // Error capture
  // A clear and a new error in the same cycle leave the new error captured,
  // so software never loses a report by clearing the log.
  assign err_held = err_valid_q && !err_clear;
  assign err_arrivals = {hif_csr_err_i.valid, lb_csr_err_i.valid, ing_csr_err_i.valid};
  assign err_arrival_count = ERR_SOURCES_W'(ing_csr_err_i.valid) + ERR_SOURCES_W'(lb_csr_err_i.valid)
      + ERR_SOURCES_W'(hif_csr_err_i.valid);
  assign err_capture = !err_held && err_first.valid;

  always_comb begin
    if (ing_csr_err_i.valid) begin
      err_first = ing_csr_err_i;
    end else if (lb_csr_err_i.valid) begin
      err_first = lb_csr_err_i;
    end else begin
      err_first = hif_csr_err_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (err_clear || err_capture) begin
      err_valid_q <= err_capture;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_code_q <= ERRC_NONE;
      err_rid_q  <= '0;
      err_txn_q  <= '0;
      err_line_q <= '0;
    end else if (err_capture) begin
      err_code_q <= err_first.code;
      err_rid_q  <= err_first.rid;
      err_txn_q  <= err_first.txn;
      err_line_q <= err_first.line;
    end
  end

  // Two reports in the capture cycle also set overflow, because only one
  // of them can be kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_overflow_q <= 1'b0;
    end else if ((err_held && (err_arrivals != '0)) || (err_arrival_count > 1)) begin
      err_overflow_q <= 1'b1;
    end else if (err_overflow_clear) begin
      err_overflow_q <= 1'b0;
    end
  end

  // Saturating error count
  assign err_count_base = err_clear ? '0 : err_count_q;
  assign err_count_sum  = {1'b0, err_count_base} + (DATA_W + 1)'(err_arrival_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_count_q <= '0;
    end else if (err_clear || (err_arrivals != '0)) begin
      err_count_q <= err_count_sum[DATA_W] ? '1 : err_count_sum[DATA_W-1:0];
    end
  end

  // Interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_enable_q && err_valid_q;
    end
  end

  assign csr_irq_o = irq_q;

  // Status counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_commit_q <= '0;
    end else if (csr_events_i.commit) begin
      cnt_commit_q <= cnt_commit_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_retry_q <= '0;
    end else if (csr_events_i.retry) begin
      cnt_retry_q <= cnt_retry_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_acquire_q <= '0;
    end else if (csr_events_i.acquire) begin
      cnt_acquire_q <= cnt_acquire_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_recall_q <= '0;
    end else if (csr_events_i.recall) begin
      cnt_recall_q <= cnt_recall_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_evict_q <= '0;
    end else if (csr_events_i.eviction) begin
      cnt_evict_q <= cnt_evict_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_notice_q <= '0;
    end else if (csr_events_i.notice) begin
      cnt_notice_q <= cnt_notice_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_drain_q <= '0;
    end else if (csr_events_i.drain) begin
      cnt_drain_q <= cnt_drain_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_bar_wake_q <= '0;
    end else if (csr_events_i.bar_wake) begin
      cnt_bar_wake_q <= cnt_bar_wake_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_mon_wake_q <= '0;
    end else if (csr_events_i.mon_wake) begin
      cnt_mon_wake_q <= cnt_mon_wake_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_broadcast_q <= '0;
    end else if (csr_events_i.broadcast) begin
      cnt_broadcast_q <= cnt_broadcast_q + 1'b1;
    end
  end

endmodule
