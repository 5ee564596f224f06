// Unit testbench of the tracker. We model the home interface and the line buffer here and
// predict every issue, acquire and waiting bit from our own view of the requests.
module fl_tracker_tb;
  import fl_pkg::*;

  // The models index their arrays with int variables, so most of their bits go unread
  /* verilator lint_off UNUSEDSIGNAL */

  // A ready tracker may be passed over at most this many times
  localparam int MAX_PASSED = 2 * NUM_TRK;
  localparam int URGENT_LIMIT = 256;
  localparam int RELEASE_DELAY = 4;
  localparam int RING = 16;
  localparam int RESET_CYCLES = 3;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_OWNED,
    SLOT_RELEASING
  } slot_state_e;

  typedef struct {
    req_desc_t        desc;
    operand_t         operand;
    logic [ARG_W-1:0] arg;
    int               alloc_cycle;
    bit               issued;
    int               issue_cycle;
    int               issue_slot;
    bit               freed;
    bit               dropped;
    int               trk;
    bit               lineless;
    bit               fp;
    bit               long_op;
    bit               acc_add;
    bit               two_pass;
    bit               err_expected;
    bit               acquiring;
    int               stream_pred;
    int               passed;
    int               slot_wait;
  } request_t;

  typedef struct {
    int         uid;
    int         id;
    line_addr_t line;
    int         due;
    bit         err;
  } acquire_t;

  typedef struct {
    int requests;
    int alloc_pm;
    int lines;
    int ordered_pm;
    int requesters;
    int fp_pm;
    int sync_pm;
    int delay_min;
    int delay_max;
    bit reverse_grants;
    int err_pm;
    int recall_pm;
    int block_pm;
    int egr_pm;
    int wb_block_pm;
    int unit_block_pm;
    int acc_pm;
    int vec_pm;
    int acc_busy_pm;
    int max_cycles;
    int reset_at;
  } knobs_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic alloc_valid;
  alloc_t alloc;
  logic [TRK_W:0] free_count;
  line_addr_t [NUM_SLOT-1:0] slot_line;
  logic [NUM_SLOT-1:0] slot_owned;
  logic [NUM_SLOT-1:0] slot_urgent;
  logic [NUM_SLOT-1:0] slot_waiting;
  logic acq_valid;
  home_a_t acq;
  logic grant_valid;
  grant_note_t grant;
  logic lost_valid;
  slot_idx_t lost_slot;
  logic [NUM_BANK-1:0] bank_block;
  logic wb_free_int;
  logic wb_free_fp;
  logic egr_avail;
  logic issue_valid;
  issue_t issue;
  operand_t operand;
  logic free_valid;
  trk_idx_t free_trk;
  logic bar_ready;
  logic mon_ready;
  logic [NUM_SLOT-1:0] acc_mode;
  logic acc_is_busy;
  logic acc_next_busy;
  logic bar_valid;
  opcode_e bar_opcode;
  logic [ARG_W-1:0] bar_arg;
  req_id_t bar_rid;
  logic mon_valid;
  opcode_e mon_opcode;
  line_addr_t mon_line;
  req_id_t mon_rid;
  req_id_t grant_rid;
  txn_id_t grant_txn;

  fl_tracker u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .ing_trk_alloc_valid_i    (alloc_valid),
      .ing_trk_alloc_i          (alloc),
      .trk_ing_free_count_o     (free_count),
      .hif_trk_slot_line_i      (slot_line),
      .hif_trk_slot_owned_i     (slot_owned),
      .hif_trk_slot_urgent_i    (slot_urgent),
      .trk_hif_slot_waiting_o   (slot_waiting),
      .trk_hif_acq_valid_o      (acq_valid),
      .trk_hif_acq_o            (acq),
      .hif_trk_grant_valid_i    (grant_valid),
      .hif_trk_grant_i          (grant),
      .trk_hif_grant_rid_o      (grant_rid),
      .trk_hif_grant_txn_o      (grant_txn),
      .hif_trk_slot_lost_valid_i(lost_valid),
      .hif_trk_slot_lost_i      (lost_slot),
      .lb_trk_bank_block_i      (bank_block),
      .lb_trk_wb_free_int_i     (wb_free_int),
      .lb_trk_wb_free_fp_i      (wb_free_fp),
      .egr_trk_rsp_avail_i      (egr_avail),
      .bar_trk_ready_i          (bar_ready),
      .bar_trk_room_i           (1'b1),
      .mon_trk_ready_i          (mon_ready),
      .acc_trk_slot_mode_i      (acc_mode),
      .acc_trk_slot_key_i       ('0),
      .acc_trk_slot_snap_i      ('0),
      .acc_trk_slot_hold_i      ('0),
      .acc_trk_slot_refused_i   ('0),
      .acc_trk_is_busy_i        (acc_is_busy),
      .acc_trk_next_busy_i      (acc_next_busy),
      .trk_acc_prep_valid_o     (),
      .trk_acc_prep_o           (),
      .trk_acc_issue_halves_o   (),
      .trk_lb_pick_valid_o      (),
      .trk_lb_issue_valid_o     (issue_valid),
      .trk_lb_issue_o           (issue),
      .trk_lb_operand_o         (operand),
      .trk_bar_valid_o          (bar_valid),
      .trk_bar_opcode_o         (bar_opcode),
      .trk_bar_arg_o            (bar_arg),
      .trk_bar_rid_o            (bar_rid),
      .trk_mon_valid_o          (mon_valid),
      .trk_mon_opcode_o         (mon_opcode),
      .trk_mon_line_o           (mon_line),
      .trk_mon_rid_o            (mon_rid),
      .lb_trk_free_valid_i      (free_valid),
      .lb_trk_free_i            (free_trk),
      .lb_trk_rearm_valid_i     (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test state
  knobs_t knobs;
  int cycle;
  bit failed;
  string fail_reason;
  int reset_cycle;

  // Requests
  request_t reqs[int];
  int live[$];
  int txn_owner[2**TXN_W];
  int trk_owner[NUM_TRK];
  int next_uid;
  int pending_uid;
  line_addr_t line_base;

  // Home model
  slot_state_e slot_state[NUM_SLOT];
  line_addr_t slot_line_m[NUM_SLOT];
  int release_at[NUM_SLOT];
  int inflight[NUM_SLOT];
  bit first_op_pending[NUM_SLOT];
  bit recall_req[NUM_SLOT];
  bit lost_last[NUM_SLOT];
  bit urgent_m[NUM_SLOT];
  int urgent_since[NUM_SLOT];
  acquire_t acq_q[$];
  bit acq_out[NUM_TRK];
  int grant_pick;
  int loss_pick;

  // Line buffer model
  bit wb_taken[RING];
  int free_ring[RING];
  int last_issue_uid;
  int recent_uid[$];
  int recent_cycle[$];

  // Statistics
  int n_alloc;
  int n_issue;
  int n_free;
  int n_acquire;
  int n_grant_err;
  int n_loss;
  int n_urgent;
  int max_passed;
  int first_issue_cycle;
  int last_alloc_cycle;
  int window_issues;
  int n_two_pass;
  int n_two_pass_held;
  int n_err_two_pass_busy;
  int n_stale_waiting;

  `include "dv/unit/common/fl_unit_check.svh"

  // Knobs per test
  function automatic knobs_t knobs_for(string name);
    knobs_t k;
    k = '{
        requests: 200,
        alloc_pm: 500,
        lines: 8,
        ordered_pm: 300,
        requesters: 4,
        fp_pm: 0,
        sync_pm: 0,
        delay_min: 5,
        delay_max: 20,
        reverse_grants: 1'b0,
        err_pm: 0,
        recall_pm: 0,
        block_pm: 0,
        egr_pm: 1000,
        wb_block_pm: 0,
        unit_block_pm: 0,
        acc_pm: 0,
        vec_pm: 0,
        acc_busy_pm: 0,
        max_cycles: 20000,
        reset_at: 0
    };
    case (name)
      "smoke": begin
        k.requests = 60;
      end
      "hot_pinned": begin
        k.requests = 128;
        k.alloc_pm = 1000;
        k.lines = 1;
        k.ordered_pm = 0;
        k.delay_min = 100;
        k.delay_max = 100;
      end
      "hot_stream": begin
        k.requests = 600;
        k.alloc_pm = 1000;
        k.lines = 1;
        k.ordered_pm = 1000;
        k.requesters = 1;
        k.delay_min = 10;
        k.delay_max = 10;
      end
      "ordered": begin
        k.requests = 800;
        k.alloc_pm = 600;
        k.lines = 16;
        k.ordered_pm = 800;
        k.sync_pm = 100;
        k.unit_block_pm = 300;
        k.delay_min = 5;
        k.delay_max = 80;
      end
      "reverse_grants": begin
        k.requests = 300;
        k.lines = 8;
        k.ordered_pm = 1000;
        k.requesters = 2;
        k.delay_min = 5;
        k.delay_max = 60;
        k.reverse_grants = 1'b1;
        k.recall_pm = 20;
      end
      "grant_error": begin
        k.requests = 600;
        k.lines = 6;
        k.err_pm = 300;
        k.delay_max = 40;
        k.recall_pm = 30;
      end
      "slot_loss": begin
        k.requests = 1000;
        k.alloc_pm = 700;
        k.lines = 64;
        k.requesters = 6;
        k.delay_min = 3;
        k.delay_max = 30;
        k.recall_pm = 50;
      end
      "fp_order": begin
        k.requests = 800;
        k.alloc_pm = 800;
        k.lines = 4;
        k.ordered_pm = 500;
        k.requesters = 3;
        k.fp_pm = 400;
        k.wb_block_pm = 100;
      end
      "fp_hot": begin
        k.requests = 1000;
        k.alloc_pm = 1000;
        k.lines = 2;
        k.ordered_pm = 0;
        k.requesters = 4;
        k.fp_pm = 700;
        k.delay_min = 2;
        k.delay_max = 10;
      end
      "random": begin
        k.requests = 2000;
        k.alloc_pm = 700;
        k.lines = 40;
        k.ordered_pm = 500;
        k.requesters = 8;
        k.fp_pm = 200;
        k.sync_pm = 50;
        k.delay_min = 2;
        k.delay_max = 60;
        k.err_pm = 50;
        k.recall_pm = 20;
        k.block_pm = 100;
        k.egr_pm = 800;
        k.wb_block_pm = 50;
        k.unit_block_pm = 200;
        k.max_cycles = 40000;
      end
      // Every line op is an accumulate add on a line already in accumulate mode, and the
      // manager takes IS cycles at random. Adds answered ERR_HOME have no second pass.
      "acc_two_pass": begin
        k.requests = 1500;
        k.alloc_pm = 800;
        k.lines = 6;
        k.ordered_pm = 300;
        k.sync_pm = 50;
        k.acc_pm = 1000;
        k.vec_pm = 700;
        k.acc_busy_pm = 300;
        k.err_pm = 300;
        k.delay_max = 30;
        k.recall_pm = 20;
        k.block_pm = 50;
        k.egr_pm = 900;
        k.max_cycles = 40000;
      end
      "reset": begin
        k.requests = 1200;
        k.alloc_pm = 700;
        k.lines = 24;
        k.ordered_pm = 500;
        k.fp_pm = 100;
        k.sync_pm = 50;
        k.err_pm = 50;
        k.recall_pm = 20;
        k.block_pm = 100;
        k.egr_pm = 800;
        k.reset_at = 700;
      end
      default: ;
    endcase
    return k;
  endfunction

  // Model reset
  // Short ops held for their WB cycle, and long passes in IS one and two cycles ago
  bit short_pending;
  bit [1:0] long_recent;

  task automatic clear_model();
    short_pending = 1'b0;
    long_recent   = '0;
    foreach (reqs[uid]) begin
      if (!reqs[uid].freed) begin
        reqs[uid].dropped = 1'b1;
      end
    end
    live.delete();
    for (int i = 0; i < 2 ** TXN_W; i++) begin
      txn_owner[i] = -1;
    end
    for (int i = 0; i < NUM_TRK; i++) begin
      trk_owner[i] = -1;
      acq_out[i]   = 1'b0;
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      slot_state[s] = SLOT_FREE;
      slot_line_m[s] = '0;
      release_at[s] = 0;
      inflight[s] = 0;
      first_op_pending[s] = 1'b0;
      recall_req[s] = 1'b0;
      lost_last[s] = 1'b0;
      urgent_m[s] = 1'b0;
      urgent_since[s] = 0;
    end
    acq_q.delete();
    for (int i = 0; i < RING; i++) begin
      wb_taken[i]  = 1'b0;
      free_ring[i] = -1;
    end
    last_issue_uid = -1;
    recent_uid.delete();
    recent_cycle.delete();
    pending_uid = -1;
  endtask

  task automatic drive_idle();
    alloc_valid = 1'b0;
    alloc = '0;
    slot_line = '0;
    slot_owned = '0;
    slot_urgent = '0;
    grant_valid = 1'b0;
    grant = '0;
    lost_valid = 1'b0;
    lost_slot = '0;
    bank_block = '0;
    wb_free_int = 1'b0;
    wb_free_fp = 1'b0;
    egr_avail = 1'b0;
    free_valid = 1'b0;
    free_trk = '0;
    bar_ready = 1'b0;
    mon_ready = 1'b0;
    acc_mode = '0;
    acc_is_busy = 1'b0;
    acc_next_busy = 1'b0;
  endtask

  // Home model queries
  function automatic int owned_slot(line_addr_t line);
    for (int s = 0; s < NUM_SLOT; s++) begin
      if ((slot_state[s] == SLOT_OWNED) && (slot_line_m[s] == line)) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic bit line_held(line_addr_t line);
    for (int s = 0; s < NUM_SLOT; s++) begin
      if ((slot_state[s] != SLOT_FREE) && (slot_line_m[s] == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int free_slot();
    int choices[$];
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (slot_state[s] == SLOT_FREE) begin
        choices.push_back(s);
      end
    end
    if (choices.size() == 0) begin
      return -1;
    end
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  // Request generator
  function automatic int new_request();
    request_t r;
    int uid;
    int txn;
    opcode_e opcode;
    uid = next_uid;
    next_uid++;

    if (chance(knobs.sync_pm)) begin
      case ($urandom_range(
          3, 0
      ))
        0: opcode = OP_BAR_INIT;
        1: opcode = OP_BAR_ARRIVE;
        2: opcode = OP_MON_ARM;
        default: opcode = OP_MON_DISARM;
      endcase
    end else if (chance(knobs.acc_pm)) begin
      opcode = OP_FADD;
    end else if (chance(knobs.fp_pm)) begin
      opcode = chance(700) ? OP_FADD : OP_FMAX;
    end else begin
      case ($urandom_range(
          4, 0
      ))
        0: opcode = OP_ADD;
        1: opcode = OP_SWAP;
        2: opcode = OP_CAS;
        3: opcode = OP_READ;
        default: opcode = OP_UMAX;
      endcase
    end

    do begin
      txn = $urandom_range(2 ** TXN_W - 1, 0);
    end while (txn_owner[txn] != -1);
    txn_owner[txn] = uid;

    r.desc = '0;
    r.desc.opcode = opcode;
    r.desc.fetch = $urandom_range(1, 0) != 0;
    r.desc.size = SZ_8;
    r.desc.ordered = chance(knobs.ordered_pm);
    r.desc.rid = req_id_t'($urandom_range(knobs.requesters - 1, 0));
    r.desc.txn = txn_id_t'(txn);
    r.desc.line = line_base + line_addr_t'($urandom_range(knobs.lines - 1, 0));
    r.desc.offset = line_offset_t'($urandom_range(7, 0) * 8);
    r.desc.acc = (opcode == OP_FADD) && (knobs.acc_pm > 0);
    r.desc.vec = r.desc.acc && chance(knobs.vec_pm);
    for (int w = 0; w < $bits(operand_t) / 32; w++) begin
      r.operand[w*32+:32] = $urandom();
    end
    r.alloc_cycle = -1;
    r.issued = 1'b0;
    r.issue_cycle = -1;
    r.issue_slot = -1;
    r.freed = 1'b0;
    r.dropped = 1'b0;
    r.trk = -1;
    r.arg = $urandom();
    r.lineless = is_sync_op(opcode);
    r.fp = is_fp_op(opcode);
    r.long_op = is_long_op(opcode);

    // Lane-wise adds cover one half of the line or both
    r.acc_add = r.desc.acc;
    r.two_pass = 1'b0;
    if (r.desc.vec) begin
      case ($urandom_range(
          2, 0
      ))
        0: r.operand.mask[LINE_BYTES-1:LINE_BYTES/2] = '0;
        1: r.operand.mask[LINE_BYTES/2-1:0] = '0;
        default: ;
      endcase
      r.two_pass = (r.operand.mask[LINE_BYTES-1:LINE_BYTES/2] != '0) &&
          (r.operand.mask[LINE_BYTES/2-1:0] != '0);
    end
    r.err_expected = 1'b0;
    r.acquiring = 1'b0;
    r.stream_pred = -1;
    r.passed = 0;
    r.slot_wait = 0;
    reqs[uid] = r;
    return uid;
  endfunction

  // Start a recall or eviction of slot s
  task automatic start_recall(int s);
    recall_req[s] = 1'b1;
    if (first_op_pending[s] && slot_waiting[s]) begin
      urgent_m[s] = 1'b1;
      urgent_since[s] = cycle;
      n_urgent++;
    end
  endtask

  // Inputs for this cycle, driven just after the clock edge
  task automatic drive_cycle(bit force_alloc);
    int due_blocked;
    int victims[$];
    int ready_loss[$];

    // Allocation
    alloc_valid = 1'b0;
    pending_uid = -1;
    if ((n_alloc < knobs.requests) && (live.size() < NUM_TRK) && (force_alloc || chance(
            knobs.alloc_pm
        ))) begin
      pending_uid = new_request();
      alloc_valid = 1'b1;
      alloc.desc = reqs[pending_uid].desc;
      alloc.operand = reqs[pending_uid].operand;
      alloc.arg = reqs[pending_uid].arg;
    end

    // Grant one due acquire whose line is not held
    grant_valid = 1'b0;
    grant = '0;
    grant_pick = -1;
    due_blocked = 0;
    foreach (acq_q[i]) begin
      if ((grant_pick < 0) && (acq_q[i].due <= cycle) && !line_held(acq_q[i].line)) begin
        if (acq_q[i].err) begin
          grant_pick = i;
          grant.err  = 1'b1;
        end else begin
          int s;
          s = free_slot();
          if (s >= 0) begin
            grant_pick = i;
            grant.slot = slot_idx_t'(s);
          end else begin
            due_blocked++;
          end
        end
      end
    end
    if (grant_pick >= 0) begin
      grant_valid = 1'b1;
      grant.id = trk_idx_t'(acq_q[grant_pick].id);
    end

    // Evict when a grant waits for a slot
    if (due_blocked > 0) begin
      bit releasing;
      releasing = 1'b0;
      for (int s = 0; s < NUM_SLOT; s++) begin
        if ((slot_state[s] == SLOT_RELEASING) || recall_req[s]) begin
          releasing = 1'b1;
        end
        if ((slot_state[s] == SLOT_OWNED) && !recall_req[s]) begin
          victims.push_back(s);
        end
      end
      if (!releasing && (victims.size() > 0)) begin
        start_recall(victims[$urandom_range(victims.size()-1, 0)]);
      end
    end

    // Random recalls
    if (chance(knobs.recall_pm)) begin
      victims.delete();
      for (int s = 0; s < NUM_SLOT; s++) begin
        if ((slot_state[s] == SLOT_OWNED) && !recall_req[s]) begin
          victims.push_back(s);
        end
      end
      if (victims.size() > 0) begin
        start_recall(victims[$urandom_range(victims.size()-1, 0)]);
      end
    end

    // Urgent slots wait for their first op, then one loss per cycle
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (urgent_m[s] && !first_op_pending[s]) begin
        urgent_m[s] = 1'b0;
      end
      if (urgent_m[s] && (cycle - urgent_since[s] > URGENT_LIMIT)) begin
        fail($sformatf("urgent slot %0d not served in %0d cycles", s, URGENT_LIMIT));
      end
      if (recall_req[s] && !urgent_m[s]) begin
        ready_loss.push_back(s);
      end
    end
    lost_valid = 1'b0;
    lost_slot  = '0;
    loss_pick  = -1;
    if (ready_loss.size() > 0) begin
      loss_pick  = ready_loss[$urandom_range(ready_loss.size()-1, 0)];
      lost_valid = 1'b1;
      lost_slot  = slot_idx_t'(loss_pick);
    end

    // Slot view
    for (int s = 0; s < NUM_SLOT; s++) begin
      slot_line[s]   = slot_line_m[s];
      slot_owned[s]  = (slot_state[s] == SLOT_OWNED);
      slot_urgent[s] = urgent_m[s];
    end

    // Pipeline gating and frees
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_block[b] = chance(knobs.block_pm);
    end
    egr_avail = chance(knobs.egr_pm);
    wb_free_int = !wb_taken[(cycle+INT_WB_DEPTH)%RING] && !chance(knobs.wb_block_pm);
    wb_free_fp = !wb_taken[(cycle+FP_WB_DEPTH)%RING] && !chance(knobs.wb_block_pm);
    bar_ready = !chance(knobs.unit_block_pm);
    mon_ready = !chance(knobs.unit_block_pm);
    acc_mode = (knobs.acc_pm > 0) ? '1 : '0;
    acc_is_busy = chance(knobs.acc_busy_pm);
    acc_next_busy = chance(knobs.acc_busy_pm);
    free_valid = (free_ring[cycle%RING] >= 0);
    free_trk = free_valid ? trk_idx_t'(free_ring[cycle%RING]) : '0;
  endtask

  // Readiness of one live request as the model sees it in this cycle
  function automatic bit stream_ok(int uid);
    int pred;
    pred = reqs[uid].stream_pred;
    if ((pred < 0) || reqs[pred].freed) begin
      return 1'b1;
    end
    return reqs[pred].issued && !reqs[uid].lineless && !reqs[pred].lineless;
  endfunction

  // Every op waits four cycles behind an FP op of its line, and a short op
  // behind a long op of its ordered stream. Accumulate adds of one line take
  // turns on the partials and need no gap between them.
  function automatic bit depth_ok(int uid);
    foreach (recent_uid[k]) begin
      int q;
      q = recent_uid[k];
      if (reqs[q].long_op) begin
        if (!reqs[uid].long_op && (q == reqs[uid].stream_pred) && !reqs[q].freed) begin
          return 1'b0;
        end
        if (!reqs[uid].err_expected && !reqs[uid].lineless && !reqs[q].err_expected &&
            !reqs[q].lineless && (reqs[q].desc.line == reqs[uid].desc.line) &&
            !(reqs[q].acc_add && reqs[uid].acc_add)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Outputs of this cycle are checked just before the next edge, then the model moves on
  task automatic check_cycle();
    int head_of[line_addr_t];
    bit eligible_of[int];
    bit short_wait;
    bit short_any;
    bit long_stop;
    bit short_turn;
    int ready_list[$];
    int urgent_list[$];
    int expected;
    int uid;

    // Free count
    if (int'(free_count) != NUM_TRK - live.size()) begin
      fail($sformatf("free count %0d, model %0d", free_count, NUM_TRK - live.size()));
    end

    // Operand of the previous issue
    if (last_issue_uid >= 0) begin
      if (operand !== reqs[last_issue_uid].operand) begin
        fail($sformatf("operand of txn %0d differs", reqs[last_issue_uid].desc.txn));
      end
      last_issue_uid = -1;
    end

    // Line chain heads
    foreach (live[i]) begin
      uid = live[i];
      if (!reqs[uid].issued && !reqs[uid].lineless && !head_of.exists(reqs[uid].desc.line)) begin
        head_of[reqs[uid].desc.line] = uid;
      end
    end

    // Ready set and expected pick. A short op held for its WB cycle stops long
    // ops for a cycle when WB t + 4 and t + 5 are taken as well, and takes the
    // first free WB cycle ahead of older long ops.
    short_wait = 1'b0;
    short_any  = 1'b0;
    foreach (live[i]) begin
      bit eligible;
      int s;
      uid = live[i];
      s = reqs[uid].lineless ? -1 : owned_slot(reqs[uid].desc.line);
      eligible = !reqs[uid].issued && stream_ok(uid) && depth_ok(uid);
      if (is_barrier_op(reqs[uid].desc.opcode)) begin
        eligible &= bar_ready;
      end
      if (is_monitor_op(reqs[uid].desc.opcode)) begin
        eligible &= mon_ready;
      end
      if (!reqs[uid].lineless) begin
        eligible &= head_of.exists(reqs[uid].desc.line) && (head_of[reqs[uid].desc.line] == uid);
        eligible &= reqs[uid].err_expected || (s >= 0);
      end

      // A two-pass add needs the next IS for its second pass
      if (eligible && reqs[uid].two_pass && !reqs[uid].err_expected && acc_next_busy) begin
        eligible = 1'b0;
        n_two_pass_held++;
      end
      eligible_of[uid] = eligible;
      short_any |= eligible && !reqs[uid].long_op;
      if (eligible && !reqs[uid].long_op && !wb_free_int) begin
        short_wait = 1'b1;
        // A cycle of a release read on its bank does not count
        if (reqs[uid].lineless || reqs[uid].err_expected || !bank_block[s%NUM_BANK]) begin
          reqs[uid].slot_wait++;
        end
        if ((knobs.wb_block_pm == 0) && (reqs[uid].slot_wait > FP_WB_DEPTH - INT_WB_DEPTH)) begin
          fail($sformatf(
               "txn %0d waited %0d cycles for its WB cycle", reqs[uid].desc.txn, reqs[uid].slot_wait
               ));
        end
      end else begin
        reqs[uid].slot_wait = 0;
      end
    end
    long_stop  = short_wait && (long_recent == 2'b11);
    short_turn = short_pending && wb_free_int && short_any;
    foreach (live[i]) begin
      bit ready;
      int s;
      uid = live[i];
      s = reqs[uid].lineless ? -1 : owned_slot(reqs[uid].desc.line);
      ready = eligible_of[uid] &&
          (reqs[uid].long_op ? (wb_free_fp && !long_stop && !short_turn) :
                               wb_free_int);
      if (ready) begin
        ready_list.push_back(uid);
        if (!reqs[uid].err_expected && (s >= 0) && urgent_m[s]) begin
          urgent_list.push_back(uid);
        end
      end
    end
    // The bank block stops the picked op only
    expected = -1;
    if (egr_avail && !acc_is_busy && (ready_list.size() > 0)) begin
      expected = (urgent_list.size() > 0) ? urgent_list[0] : ready_list[0];
      if (!reqs[expected].lineless && !reqs[expected].err_expected &&
          bank_block[owned_slot(reqs[expected].desc.line)%NUM_BANK]) begin
        expected = -1;
      end
    end
    short_pending = !((expected >= 0) && !reqs[expected].long_op) &&
        (short_wait || (short_pending && short_any));
    long_recent = {long_recent[0], ((expected >= 0) && reqs[expected].long_op) || acc_is_busy};

    // Issue
    if (!issue_valid && (bar_valid !== 1'b0 || mon_valid !== 1'b0)) begin
      fail("barrier or monitor issue without a pipeline issue");
    end
    if (issue_valid !== (expected >= 0)) begin
      fail($sformatf(
           "issue valid %b, model expects %0d ready (egress %b)",
           issue_valid,
           ready_list.size(),
           egr_avail
           ));
    end else if (issue_valid) begin
      int got;
      got = txn_owner[issue.desc.txn];
      if (got != expected) begin
        fail($sformatf(
             "issued txn %0d (trk %0d), model picks txn %0d",
             issue.desc.txn,
             issue.trk,
             reqs[expected].desc.txn
             ));
      end else if (issue.desc !== reqs[got].desc) begin
        fail($sformatf("descriptor of txn %0d differs", issue.desc.txn));
      end else if (issue.err_home !== reqs[got].err_expected) begin
        fail($sformatf(
             "txn %0d err_home %b, model %b", issue.desc.txn, issue.err_home, reqs[got].err_expected
             ));
      end else if (!reqs[got].err_expected && !reqs[got].lineless &&
                   (int'(issue.slot) != owned_slot(
              reqs[got].desc.line
          ))) begin
        fail($sformatf("txn %0d issued to slot %0d", issue.desc.txn, issue.slot));
      end else if ((bar_valid !== is_barrier_op(
              issue.desc.opcode
          )) || (mon_valid !== is_monitor_op(
              issue.desc.opcode
          ))) begin
        fail($sformatf(
             "txn %0d: barrier or monitor issue %b %b", issue.desc.txn, bar_valid, mon_valid));
      end else if (bar_valid && ((bar_opcode !== issue.desc.opcode) ||
                                 (bar_arg !== reqs[got].arg) || (bar_rid !== issue.desc.rid))) begin
        fail($sformatf("txn %0d: barrier issue fields differ", issue.desc.txn));
      end else if (mon_valid && ((mon_opcode !== issue.desc.opcode) ||
                                 (mon_line !== issue.desc.line) || (mon_rid !== issue.desc.rid))) begin
        fail($sformatf("txn %0d: monitor issue fields differ", issue.desc.txn));
      end else if (((reqs[got].trk >= 0) && (reqs[got].trk != int'(issue.trk))) ||
                   ((trk_owner[issue.trk] >= 0) && (trk_owner[issue.trk] != got))) begin
        fail($sformatf("tracker %0d does not hold txn %0d", issue.trk, issue.desc.txn));
      end
    end
    foreach (ready_list[i]) begin
      if (ready_list[i] != expected) begin
        reqs[ready_list[i]].passed++;
        if (reqs[ready_list[i]].passed > max_passed) begin
          max_passed = reqs[ready_list[i]].passed;
        end
        if (reqs[ready_list[i]].passed > MAX_PASSED) begin
          fail($sformatf("txn %0d passed over %0d times", reqs[ready_list[i]].desc.txn, MAX_PASSED
               ));
        end
      end
    end

    // Slots whose head could issue. The head keeps a slot lost in the previous
    // cycle for one more cycle and may show it as waiting.
    for (int s = 0; s < NUM_SLOT; s++) begin
      bit waiting;
      waiting = 1'b0;
      if (((slot_state[s] == SLOT_OWNED) || lost_last[s]) && head_of.exists(slot_line_m[s])) begin
        waiting = stream_ok(head_of[slot_line_m[s]]) && !reqs[head_of[slot_line_m[s]]].err_expected;
        n_stale_waiting += int'(waiting && lost_last[s]);
      end
      if (slot_waiting[s] !== waiting) begin
        fail($sformatf("waiting[%0d] is %b, model %b", s, slot_waiting[s], waiting));
      end
    end

    // Acquire
    if (acq_valid) begin
      int head;
      n_acquire++;
      head = head_of.exists(acq.line) ? head_of[acq.line] : -1;
      if (head < 0) begin
        fail($sformatf("acquire for a line with no waiting head (id %0d)", acq.id));
      end else if (reqs[head].err_expected || reqs[head].acquiring) begin
        fail($sformatf("acquire from id %0d whose head needs none", acq.id));
      end else if (owned_slot(acq.line) >= 0) begin
        fail($sformatf("acquire from id %0d for an owned line", acq.id));
      end else if (acq_out[acq.id]) begin
        fail($sformatf("second acquire from id %0d", acq.id));
      end else if (((reqs[head].trk >= 0) && (reqs[head].trk != int'(acq.id))) ||
                   ((trk_owner[acq.id] >= 0) && (trk_owner[acq.id] != head))) begin
        fail($sformatf("acquire id %0d is not the head's tracker", acq.id));
      end else begin
        acquire_t entry;
        int delay;
        foreach (acq_q[i]) begin
          if (acq_q[i].line == acq.line) begin
            fail("two acquires in flight for one line");
          end
        end
        delay = knobs.reverse_grants ?
            knobs.delay_max - (n_acquire % 8) * (knobs.delay_max - knobs.delay_min) / 8 :
            $urandom_range(knobs.delay_max, knobs.delay_min);
        entry = '{
            uid: head,
            id: int'(acq.id),
            line: acq.line,
            due: cycle + delay,
            err: chance(knobs.err_pm)
        };
        acq_q.push_back(entry);
        acq_out[acq.id] = 1'b1;
        reqs[head].acquiring = 1'b1;
        reqs[head].trk = int'(acq.id);
        trk_owner[acq.id] = head;
      end
    end

    // Model update: issue
    if (issue_valid && !failed) begin
      int depth;
      int s;
      uid = expected;
      depth = reqs[uid].long_op ? FP_WB_DEPTH : INT_WB_DEPTH;
      s = (reqs[uid].err_expected || reqs[uid].lineless) ? -1 : int'(issue.slot);
      reqs[uid].issued = 1'b1;
      reqs[uid].issue_cycle = cycle;
      reqs[uid].issue_slot = s;
      reqs[uid].trk = int'(issue.trk);
      trk_owner[issue.trk] = uid;
      wb_taken[(cycle+depth)%RING] = 1'b1;
      free_ring[(cycle+depth)%RING] = int'(issue.trk);
      if (s >= 0) begin
        inflight[s]++;
        first_op_pending[s] = 1'b0;
      end
      last_issue_uid = uid;
      if (reqs[uid].two_pass) begin
        n_two_pass++;
        if (reqs[uid].err_expected && acc_next_busy) begin
          n_err_two_pass_busy++;
        end
      end
      recent_uid.push_back(uid);
      recent_cycle.push_back(cycle);
      n_issue++;
      if (first_issue_cycle < 0) begin
        first_issue_cycle = cycle;
      end
      if ((first_issue_cycle >= 0) && (cycle >= first_issue_cycle + 16) &&
          (n_alloc < knobs.requests)) begin
        window_issues++;
      end
    end
    while ((recent_cycle.size() > 0) &&
           (recent_cycle[0] <= cycle - (FP_WB_DEPTH - INT_WB_DEPTH))) begin
      void'(recent_cycle.pop_front());
      void'(recent_uid.pop_front());
    end

    // Free at WB
    if (free_valid) begin
      uid = trk_owner[free_trk];
      if (uid >= 0) begin
        reqs[uid].freed = 1'b1;
        if (reqs[uid].issue_slot >= 0) begin
          inflight[reqs[uid].issue_slot]--;
        end
        foreach (live[i]) begin
          if (live[i] == uid) begin
            live.delete(i);
            break;
          end
        end
        txn_owner[reqs[uid].desc.txn] = -1;
        trk_owner[free_trk] = -1;
        n_free++;
      end
    end
    free_ring[cycle%RING] = -1;
    wb_taken[cycle%RING]  = 1'b0;

    // Grant
    if (grant_valid) begin
      acquire_t entry;
      entry = acq_q[grant_pick];
      acq_q.delete(grant_pick);
      acq_out[entry.id] = 1'b0;
      reqs[entry.uid].acquiring = 1'b0;
      if (entry.err) begin
        n_grant_err++;
        foreach (live[i]) begin
          if (!reqs[live[i]].issued && !reqs[live[i]].lineless &&
              (reqs[live[i]].desc.line == entry.line)) begin
            reqs[live[i]].err_expected = 1'b1;
          end
        end
      end else begin
        slot_state[grant.slot] = SLOT_OWNED;
        slot_line_m[grant.slot] = entry.line;
        first_op_pending[grant.slot] = 1'b1;
        recall_req[grant.slot] = 1'b0;
        urgent_m[grant.slot] = 1'b0;
      end
    end

    // Slot loss and release
    for (int s = 0; s < NUM_SLOT; s++) begin
      lost_last[s] = 1'b0;
    end
    if (lost_valid) begin
      lost_last[loss_pick]  = 1'b1;
      slot_state[loss_pick] = SLOT_RELEASING;
      release_at[loss_pick] = cycle + RELEASE_DELAY;
      recall_req[loss_pick] = 1'b0;
      urgent_m[loss_pick]   = 1'b0;
      n_loss++;
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      if ((slot_state[s] == SLOT_RELEASING) && (cycle >= release_at[s]) && (inflight[s] == 0)) begin
        slot_state[s] = SLOT_FREE;
      end
    end

    // Allocation
    if (alloc_valid) begin
      uid = pending_uid;
      reqs[uid].alloc_cycle = cycle;
      if (reqs[uid].desc.ordered) begin
        for (int i = live.size() - 1; i >= 0; i--) begin
          if (reqs[live[i]].desc.ordered && (reqs[live[i]].desc.rid == reqs[uid].desc.rid)) begin
            reqs[uid].stream_pred = live[i];
            break;
          end
        end
      end
      live.push_back(uid);
      n_alloc++;
      last_alloc_cycle = cycle;
    end
  endtask

  // One test: reset, traffic until every request has freed, final checks
  task automatic run_test(string name);
    bit force_alloc;
    knobs = knobs_for(name);
    failed = 1'b0;
    fail_reason = "";
    reqs.delete();
    next_uid = 0;
    n_alloc = 0;
    n_issue = 0;
    n_free = 0;
    n_acquire = 0;
    n_grant_err = 0;
    n_loss = 0;
    n_urgent = 0;
    max_passed = 0;
    first_issue_cycle = -1;
    last_alloc_cycle = 0;
    window_issues = 0;
    n_two_pass = 0;
    n_two_pass_held = 0;
    n_err_two_pass_busy = 0;
    n_stale_waiting = 0;
    reset_cycle = -1;
    line_base = line_addr_t'({$urandom(), $urandom()});
    clear_model();

    // Reset
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;

    cycle = 0;
    force_alloc = 1'b1;
    forever begin
      if ((knobs.reset_at > 0) && (cycle == knobs.reset_at)) begin
        // Reset in mid-traffic, then allocate in the first cycle after it
        rst_n = 1'b0;
        drive_idle();
        clear_model();
        reset_cycle = cycle;
        repeat (RESET_CYCLES) @(posedge clk);
        #1;
        rst_n = 1'b1;
        cycle++;
        force_alloc = 1'b1;
      end
      drive_cycle(force_alloc);
      force_alloc = 1'b0;
      @(negedge clk);
      check_cycle();
      if (failed) begin
        break;
      end
      if ((n_alloc >= knobs.requests) && (live.size() == 0)) begin
        break;
      end
      if (cycle >= knobs.max_cycles) begin
        fail($sformatf("watchdog, %0d requests live", live.size()));
        break;
      end
      @(posedge clk);
      #1;
      cycle++;
    end

    // Every request that survived a reset issued once and freed
    if (!failed) begin
      foreach (reqs[uid]) begin
        if (!reqs[uid].dropped && (reqs[uid].alloc_cycle >= 0) && !reqs[uid].freed) begin
          fail($sformatf("txn %0d never freed", reqs[uid].desc.txn));
          break;
        end
      end
    end
    if (!failed && (reset_cycle < 0) && ((n_issue != n_alloc) || (n_free != n_alloc))) begin
      fail($sformatf("%0d allocated, %0d issued, %0d freed", n_alloc, n_issue, n_free));
    end

    // Hot line: the pinned trackers issue on consecutive cycles once the grant lands
    if (!failed && (name == "hot_pinned")) begin
      for (int uid = 1; uid < NUM_TRK; uid++) begin
        if (reqs[uid].issue_cycle != reqs[uid-1].issue_cycle + 1) begin
          fail($sformatf(
               "pinned request %0d issued at %0d after %0d",
               uid,
               reqs[uid].issue_cycle,
               reqs[uid-1].issue_cycle
               ));
          break;
        end
      end
    end
    if (!failed && (name == "hot_stream")) begin
      int window;
      window = last_alloc_cycle - (first_issue_cycle + 16) + 1;
      $display("hot_stream: %0d issues in %0d cycles", window_issues, window);
      if (window_issues * 100 < window * 95) begin
        fail($sformatf("hot line issued %0d times in %0d cycles", window_issues, window));
      end
    end

    if (!failed && (name == "slot_loss")) begin
      $display("slot_loss: %0d lost slots still shown as waiting for a cycle", n_stale_waiting);
      if (n_stale_waiting == 0) begin
        fail("no lost slot was shown as waiting in the cycle after its loss");
      end
    end
    if (!failed && (name == "acc_two_pass")) begin
      $display(
          "acc_two_pass: %0d two-pass adds, %0d holds for the next IS, %0d ERR_HOME issues beside a taken IS",
          n_two_pass, n_two_pass_held, n_err_two_pass_busy);
      if ((n_two_pass_held == 0) || (n_err_two_pass_busy == 0)) begin
        fail("two-pass cases not covered");
      end
    end

    $display(
        "%s: %0d cycles, %0d allocated, %0d issued, %0d acquires, %0d grant errors, %0d losses, %0d urgent, most passed over %0d",
        name, cycle, n_alloc, n_issue, n_acquire, n_grant_err, n_loss, n_urgent, max_passed);
    report_result(name);
  endtask

  // Test selection
  `include "dv/unit/common/fl_unit_run.svh"

  initial begin
    string tests[$];

    tests = '{
        "smoke",
        "hot_pinned",
        "hot_stream",
        "ordered",
        "reverse_grants",
        "grant_error",
        "slot_loss",
        "fp_order",
        "fp_hot",
        "random",
        "acc_two_pass",
        "reset"
    };
    rst_n = 1'b0;
    drive_idle();
    run_selected(tests);
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
