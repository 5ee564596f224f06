// Barrier unit. Entries and arrival masks sit in two single-port RAMs whose
// shared port runs in frames of four cycles. The sweeper reads one entry at
// phase 0 and writes it back at phase 2, and the one request a frame can take
// reads at phase 1 and writes at phase 3. A generation closes only when the
// wake queue has room for its wake, and a request whose close finds the queue
// full writes nothing and is sent back to its tracker. Results leave exactly
// five cycles after issue.
module fl_barrier
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue
    output logic bar_trk_ready_o,
    output logic bar_trk_room_o,
    input logic trk_bar_valid_i,
    input opcode_e trk_bar_opcode_i,
    input logic [ARG_W-1:0] trk_bar_arg_i,
    input req_id_t trk_bar_rid_i,

    // Result
    output logic bar_lb_rsp_valid_o,
    output status_e bar_lb_rsp_status_o,
    output bar_info_t bar_lb_rsp_info_o,
    output logic bar_lb_rsp_rearm_o,

    // Wakes
    output logic  bar_egr_wake_valid_o,
    output wake_t bar_egr_wake_o,
    input  logic  egr_bar_wake_ready_i,

    // Status counter event
    output logic bar_csr_wake_o
);

  localparam int unsigned PHASE_W = 2;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned TICK_W = 13;
  localparam int unsigned WAKE_DEPTH = 4;
  localparam int unsigned WAKE_CNT_W = $clog2(WAKE_DEPTH + 1);

  // Frame phases
  localparam logic [PHASE_W-1:0] PHASE_SWEEP_RD = 2'd0;
  localparam logic [PHASE_W-1:0] PHASE_REQ_RD = 2'd1;
  localparam logic [PHASE_W-1:0] PHASE_LATE_RD = 2'd3;
  localparam logic [PHASE_W-1:0] PHASE_LAST = 2'd3;

  typedef logic [BAR_GEN_W-1:0] generation_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [WAKE_CNT_W-1:0] wake_count_t;

  // Barrier RAM row, 64 bits. The participant count is kept less one so that
  // 1,024 fits in ten bits.
  typedef struct packed {
    logic                     initialized;
    logic                     last_timed_out;
    logic [COUNT_W-1:0]       last_index;
    logic [COUNT_W-1:0]       arrivals;
    generation_t              generation;
    logic [BAR_TIMEOUT_W-1:0] timeout;
    tick_t                    deadline;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef enum logic [1:0] {
    ACC_SWEEP,
    ACC_INIT,
    ACC_ARRIVE
  } access_e;

  // One read-modify-write between its read and its compare
  typedef struct packed {
    access_e                  kind;
    logic [BAR_W-1:0]         barrier;
    req_id_t                  rid;
    generation_t              generation;
    logic [COUNT_W-1:0]       last_index;
    logic [BAR_TIMEOUT_W-1:0] timeout;
  } access_t;

  // The same access after its compare, holding what it writes
  typedef struct packed {
    logic               write_entry;
    logic               write_mask;
    logic               close;
    logic               timed_out;
    logic [BAR_W-1:0]   barrier;
    generation_t        closed_generation;
    entry_t             entry;
    logic [NUM_REQ-1:0] mask;
  } update_t;

  typedef struct packed {
    logic [BAR_W-1:0]   barrier;
    generation_t        generation;
    logic               timed_out;
    logic [NUM_REQ-1:0] targets;
  } wake_entry_t;

  localparam int unsigned WAKE_ENTRY_W = $bits(wake_entry_t);

  typedef struct packed {
    status_e   status;
    bar_info_t info;
    logic      rearm;
  } result_t;

  // Clear after reset
  logic clearing_q;
  logic [BAR_W-1:0] clear_ptr_q;
  logic clear_last;

  // Frame and sweeper
  logic [PHASE_W-1:0] phase_q;
  logic [BAR_W-1:0] sweep_ptr_q;
  tick_t tick_q;
  logic sweep_rd;
  logic sweep_expired;
  logic sweep_close;
  logic sweep_advance;

  // Pipeline
  logic issue;
  access_t issue_access;
  logic req_valid_q;
  logic req_late_q;
  access_t req_q;
  logic req_collide;
  logic req_rd;
  logic rd_valid;
  logic rd_late;
  access_t rd_access;
  logic cmp_valid_q;
  logic cmp_late_q;
  access_t cmp_q;
  update_t cmp_update;
  logic cmp_rsp;
  result_t cmp_result;
  logic wr_valid_q;
  update_t wr_q;
  logic port_write;

  // RAM ports
  logic entry_ram_en;
  logic entry_ram_wr;
  logic [BAR_W-1:0] ram_addr;
  entry_t entry_wr_data;
  entry_t entry_rd_data;
  logic mask_ram_en;
  logic mask_ram_wr;
  logic [NUM_REQ-1:0] mask_wr_data;
  logic [NUM_REQ-1:0] mask_rd_data;

  // Wake queue
  logic wake_push;
  wake_entry_t wake_push_entry;
  logic wake_pop;
  wake_entry_t wake_head;
  logic wake_empty;
  wake_count_t wake_count;
  wake_count_t wake_used;
  logic wake_room;

  // Queue status read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic wake_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results
  logic rsp_early_valid_q;
  logic rsp_mid_valid_q;
  logic rsp_out_valid_q;
  result_t rsp_early_q;
  result_t rsp_mid_q;
  result_t rsp_out_q;
  logic ready_d;
  logic ready_q;
  logic room_q;

  // Store clear
  assign clear_last = clearing_q && (clear_ptr_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      clear_ptr_q <= '0;
    end else if (clearing_q) begin
      clearing_q  <= !clear_last;
      clear_ptr_q <= clear_ptr_q + 1'b1;
    end
  end

  // Frame phase
  // The clear lasts a whole number of frames, so the first frame after it
  // starts at phase 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Issue
  assign issue = trk_bar_valid_i && ready_q;

  always_comb begin
    bar_init_arg_t   init_arg;
    // The reserved bits of an ARRIVE argument are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    bar_arrive_arg_t arrive_arg;
    /* verilator lint_on UNUSEDSIGNAL */
    init_arg = bar_init_arg_t'(trk_bar_arg_i);
    arrive_arg = bar_arrive_arg_t'(trk_bar_arg_i);
    issue_access = '0;
    issue_access.rid = trk_bar_rid_i;
    if (trk_bar_opcode_i == OP_BAR_INIT) begin
      issue_access.kind = ACC_INIT;
      issue_access.barrier = init_arg.barrier;
      issue_access.last_index = COUNT_W'(init_arg.participants - 1'b1);
      issue_access.timeout = init_arg.timeout;
    end else begin
      issue_access.kind = ACC_ARRIVE;
      issue_access.barrier = arrive_arg.barrier;
      issue_access.generation = arrive_arg.generation;
    end
  end

  // A request reads in phase 1. When the sweeper holds the same entry it reads
  // in phase 3 instead, after the sweeper's write has landed.
  assign req_collide = cmp_valid_q && (cmp_q.barrier == req_q.barrier);
  assign req_rd = req_valid_q && (((phase_q == PHASE_REQ_RD) && !req_collide) ||
                                  ((phase_q == PHASE_LATE_RD) && req_late_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_late_q  <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
      req_late_q  <= 1'b0;
    end else if (req_rd) begin
      req_valid_q <= 1'b0;
      req_late_q  <= 1'b0;
    end else if (req_valid_q && (phase_q == PHASE_REQ_RD)) begin
      req_late_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q <= issue_access;
    end
  end

  // Sweeper read
  // A late request still in its compare holds the entry until phase 1, so the
  // sweeper skips the frame if it would read that entry again. That happens
  // only while it waits for wake queue room.
  assign sweep_rd = !clearing_q && (phase_q == PHASE_SWEEP_RD) &&
                    !(cmp_valid_q && (cmp_q.barrier == sweep_ptr_q));

  always_comb begin
    rd_valid  = sweep_rd || req_rd;
    rd_late   = !sweep_rd && req_late_q;
    rd_access = req_q;
    if (sweep_rd) begin
      rd_access = '0;
      rd_access.kind = ACC_SWEEP;
      rd_access.barrier = sweep_ptr_q;
    end
  end

  // RAM ports
  // Reads and writes never meet, because the frame gives each its own phase
  assign port_write = wr_valid_q && wr_q.write_entry;

  always_comb begin
    if (clearing_q) begin
      ram_addr = clear_ptr_q;
    end else if (port_write) begin
      ram_addr = wr_q.barrier;
    end else begin
      ram_addr = rd_access.barrier;
    end
  end

  assign entry_ram_en  = clearing_q || port_write || rd_valid;
  assign entry_ram_wr  = clearing_q || port_write;
  assign entry_wr_data = clearing_q ? '0 : wr_q.entry;
  assign mask_ram_en   = clearing_q || (wr_valid_q && wr_q.write_mask) || rd_valid;
  assign mask_ram_wr   = clearing_q || (wr_valid_q && wr_q.write_mask);
  assign mask_wr_data  = (clearing_q || wr_q.close) ? '0 : wr_q.mask;

  fl_ram_1p #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_BAR)
  ) u_entry_ram (
      .clk_i    (clk_i),
      .en_i     (entry_ram_en),
      .wr_i     (entry_ram_wr),
      .addr_i   (ram_addr),
      .wr_data_i(entry_wr_data),
      .rd_data_o(entry_rd_data)
  );

  fl_ram_1p #(
      .WIDTH(NUM_REQ),
      .DEPTH(NUM_BAR)
  ) u_mask_ram (
      .clk_i    (clk_i),
      .en_i     (mask_ram_en),
      .wr_i     (mask_ram_wr),
      .addr_i   (ram_addr),
      .wr_data_i(mask_wr_data),
      .rd_data_o(mask_rd_data)
  );

  // Compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_late_q  <= 1'b0;
    end else begin
      cmp_valid_q <= rd_valid;
      cmp_late_q  <= rd_valid && rd_late;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid) begin
      cmp_q <= rd_access;
    end
  end

  // The sweeper closes an expired generation only when the wake queue has room
  // for it. Otherwise it stays on the entry and tries again next frame.
  assign sweep_expired = entry_rd_data.initialized && (entry_rd_data.arrivals != '0) &&
                         (entry_rd_data.timeout != '0) && (entry_rd_data.deadline == tick_q);
  assign sweep_close = sweep_expired && wake_room;
  assign sweep_advance = cmp_valid_q && (cmp_q.kind == ACC_SWEEP) && (!sweep_expired || wake_room);
  assign cmp_rsp = cmp_valid_q && (cmp_q.kind != ACC_SWEEP);

  always_comb begin
    entry_t entry;
    entry_t closed;
    logic   visited;
    entry = entry_rd_data;

    // The generation as it looks after a close
    closed = entry;
    closed.arrivals = '0;
    closed.generation = entry.generation + 1'b1;

    // A first arrival's deadline counts sweeper passes. An entry the sweeper
    // has already passed in this round gets one pass more, so the close lands
    // between T and T + 1 passes after the arrival.
    visited = cmp_q.barrier < sweep_ptr_q;

    cmp_update = '0;
    cmp_update.barrier = cmp_q.barrier;
    cmp_update.closed_generation = entry.generation;
    cmp_update.entry = entry;
    cmp_update.mask = mask_rd_data;
    cmp_result = '0;

    unique case (cmp_q.kind)
      ACC_SWEEP: begin
        closed.last_timed_out = 1'b1;
        cmp_update.close = sweep_close;
        cmp_update.timed_out = 1'b1;
        cmp_update.write_entry = sweep_close;
        cmp_update.write_mask = sweep_close;
        cmp_update.entry = closed;
      end
      ACC_INIT: begin
        closed.last_timed_out = 1'b1;
        cmp_update.close = entry.arrivals != '0;
        cmp_update.timed_out = 1'b1;
        cmp_update.write_entry = 1'b1;
        cmp_update.write_mask = cmp_update.close;
        if (cmp_update.close) begin
          cmp_update.entry = closed;
        end
        cmp_update.entry.initialized = 1'b1;
        cmp_update.entry.last_index = cmp_q.last_index;
        cmp_update.entry.timeout = cmp_q.timeout;
        cmp_result.status = ST_OK;
        cmp_result.info.generation = cmp_update.entry.generation;
        cmp_result.info.timed_out = cmp_update.close;
      end
      ACC_ARRIVE: begin
        closed.last_timed_out = 1'b0;
        cmp_update.mask[cmp_q.rid] = 1'b1;
        if (!entry.initialized) begin
          cmp_result.status = ST_ERR_UNSUPPORTED;
        end else if (entry.generation != cmp_q.generation) begin
          cmp_result.status = ST_BAR_STALE;
          cmp_result.info.generation = entry.generation;
          cmp_result.info.timed_out = entry.last_timed_out;
        end else begin
          cmp_result.status = ST_OK;
          cmp_result.info.generation = entry.generation;
          cmp_result.info.arrival = BAR_PART_W'(entry.arrivals);
          cmp_update.close = entry.arrivals == entry.last_index;
          cmp_update.write_entry = 1'b1;
          cmp_update.write_mask = 1'b1;
          if (cmp_update.close) begin
            cmp_update.entry = closed;
          end else begin
            cmp_update.entry.arrivals = entry.arrivals + 1'b1;
            if (entry.arrivals == '0) begin
              cmp_update.entry.deadline = tick_q + tick_t'(entry.timeout) + tick_t'(visited);
            end
          end
        end
      end
      default: begin
      end
    endcase

    // A request that would close a generation while the wake queue is full
    // leaves the entry as it was, and the line buffer hands it back to its
    // tracker to issue again once there is room.
    if ((cmp_q.kind != ACC_SWEEP) && cmp_update.close && !wake_room) begin
      cmp_update.close = 1'b0;
      cmp_update.write_entry = 1'b0;
      cmp_update.write_mask = 1'b0;
      cmp_result.rearm = 1'b1;
    end
  end

  // Sweeper position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ptr_q <= '0;
      tick_q <= '0;
    end else if (sweep_advance) begin
      sweep_ptr_q <= sweep_ptr_q + 1'b1;
      if (sweep_ptr_q == '1) begin
        tick_q <= tick_q + 1'b1;
      end
    end
  end

  // Write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= cmp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_valid_q) begin
      wr_q <= cmp_update;
    end
  end

  // Wake queue
  // Room counts the wake in the write stage too, because it reaches the queue
  // only in the next cycle.
  assign wake_push = wr_valid_q && wr_q.close;
  assign wake_push_entry = '{
          barrier: wr_q.barrier,
          generation: wr_q.closed_generation,
          timed_out: wr_q.timed_out,
          targets: wr_q.mask
      };
  assign wake_pop = bar_egr_wake_valid_o && egr_bar_wake_ready_i;

  assign wake_used = wake_count + wake_count_t'(wake_push);
  assign wake_room = wake_used < wake_count_t'(WAKE_DEPTH);

  fl_fifo #(
      .WIDTH(WAKE_ENTRY_W),
      .DEPTH(WAKE_DEPTH)
  ) u_wake_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wake_push),
      .push_data_i(wake_push_entry),
      .pop_i      (wake_pop),
      .head_o     (wake_head),
      .empty_o    (wake_empty),
      .full_o     (wake_full),
      .count_o    (wake_count)
  );

  assign bar_egr_wake_valid_o = !wake_empty;
  assign bar_egr_wake_o = '{
          kind: WAKE_BARRIER,
          line: '0,
          barrier: wake_head.barrier,
          generation: wake_head.generation,
          timed_out: wake_head.timed_out,
          targets: wake_head.targets
      };
  assign bar_csr_wake_o = wake_pop;

  // Result delay line
  // A request that read in phase 1 finishes its compare two cycles before its
  // result is due, and a late one finishes just in time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_early_valid_q <= 1'b0;
      rsp_mid_valid_q   <= 1'b0;
      rsp_out_valid_q   <= 1'b0;
    end else begin
      rsp_early_valid_q <= cmp_rsp && !cmp_late_q;
      rsp_mid_valid_q   <= rsp_early_valid_q;
      rsp_out_valid_q   <= rsp_mid_valid_q || (cmp_rsp && cmp_late_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_rsp && !cmp_late_q) begin
      rsp_early_q <= cmp_result;
    end
    if (rsp_early_valid_q) begin
      rsp_mid_q <= rsp_early_q;
    end
    if (rsp_mid_valid_q) begin
      rsp_out_q <= rsp_mid_q;
    end else if (cmp_rsp && cmp_late_q) begin
      rsp_out_q <= cmp_result;
    end
  end

  assign bar_lb_rsp_valid_o = rsp_out_valid_q;
  assign bar_lb_rsp_status_o = rsp_out_q.status;
  assign bar_lb_rsp_info_o = rsp_out_q.info;
  assign bar_lb_rsp_rearm_o = rsp_out_q.rearm;

  // Ready
  // Requests issue only in phase 0. A late request owns the next frame's write
  // slot.
  assign ready_d = (phase_q == PHASE_LAST) && (!clearing_q || clear_last) && !req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      room_q  <= 1'b0;
    end else begin
      ready_q <= ready_d;
      room_q  <= wake_room;
    end
  end

  assign bar_trk_ready_o = ready_q;
  assign bar_trk_room_o  = room_q;

endmodule
