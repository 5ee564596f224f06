// Unit test of the accumulate manager with the FP lanes and a model of the line RAM and trackers
module fl_acc_manager_tb;
  import fl_pkg::*;
  import fl_acc_pkg::*;

  import "DPI-C" function longint unsigned fl_fp_ref_op(
    int op,
    int fmt,
    int rm,
    int ftz,
    longint unsigned a,
    longint unsigned b,
    output int flags
  );
  import "DPI-C" function longint unsigned fl_fp_ref_widen(
    int fmt,
    int ftz,
    longint unsigned x
  );
  import "DPI-C" function longint unsigned fl_fp_ref_narrow_add(
    int wide_fmt,
    int narrow_fmt,
    int rm,
    int ftz,
    longint unsigned a,
    int a_valid,
    longint unsigned b,
    int b_valid,
    output int flags
  );

  localparam int unsigned LINES = 10;
  localparam int unsigned STEPS = 3000;
  // Lines 0 and 1 hold a poisoned chunk. One add in three to them touches it,
  // and one READ or integer op in four.
  localparam int unsigned POISON_LINES = 2;

  typedef enum int {
    K_ADD,
    K_READ,
    K_DRAIN,
    K_OTHER
  } kind_e;

  typedef struct {
    kind_e      kind;
    acc_key_t   key;
    line_data_t data;
    byte_mask_t mask;
  } op_t;

  // Reference state of one line
  typedef struct {
    bit              mode;
    acc_key_t        key;
    bit              ftz;
    int              n;
    longint unsigned part[4][32];
    bit              valid[4][32];
    bit              touched[32];
    line_data_t      line;
  } ref_line_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT signals
  logic [3:0] ftz_bits;
  logic [NUM_SLOT-1:0] mode;
  acc_key_t [NUM_SLOT-1:0] key;
  logic [NUM_SLOT-1:0] snap;
  logic [NUM_SLOT-1:0] hold;
  logic [NUM_SLOT-1:0] refused;
  logic is_busy;
  logic next_busy;
  logic prep_valid;
  acc_prep_t prep;
  logic issue_valid;
  issue_t issue;
  logic [1:0] halves;
  operand_t operand_rd;
  logic inject_valid;
  acc_inject_t inject;
  line_data_t line_rd;
  logic [NUM_SLOT-1:0] slot_busy;
  logic [NUM_FP_LANE-1:0] fp_valid;
  fp_ctrl_t [NUM_FP_LANE-1:0] fp_ctrl;
  line_data_t fp_a;
  line_data_t fp_b;
  byte_mask_t fp_a_valid;
  byte_mask_t fp_b_valid;
  logic fp_out_valid;
  line_data_t fp_result;
  fp_flags_t fp_flags;
  acc_wb_t wb;
  logic [NUM_SLOT-1:0] stop;
  logic [NUM_SLOT-1:0] recalled;
  logic [NUM_SLOT-1:0] stopping;
  logic [NUM_SLOT-1:0] release_hold;
  logic drain_flags_valid;
  fp_flags_t drain_flags;
  logic drain_event;
  logic issue_poisoned;
  logic poisoned_rd;
  logic fill_valid;
  slot_idx_t fill_slot;
  line_poison_t fill_poison;

  fl_acc_manager u_dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .csr_acc_ftz_i              (ftz_bits),
      .acc_csr_drain_flags_valid_o(drain_flags_valid),
      .acc_csr_drain_flags_o      (drain_flags),
      .acc_csr_drain_o            (drain_event),
      .acc_trk_slot_mode_o        (mode),
      .acc_trk_slot_key_o         (key),
      .acc_trk_slot_snap_o        (snap),
      .acc_trk_slot_hold_o        (hold),
      .acc_trk_slot_refused_o     (refused),
      .acc_trk_is_busy_o          (is_busy),
      .acc_trk_next_busy_o        (next_busy),
      .trk_acc_prep_valid_i       (prep_valid),
      .trk_acc_prep_i             (prep),
      .trk_acc_issue_valid_i      (issue_valid),
      .trk_acc_issue_i            (issue),
      .trk_acc_issue_halves_i     (halves),
      .trk_acc_operand_i          (operand_rd),
      .acc_lb_inject_valid_o      (inject_valid),
      .acc_lb_inject_o            (inject),
      .lb_acc_line_i              (line_rd),
      .lb_acc_poisoned_i          (poisoned_rd),
      .lb_acc_slot_busy_i         (slot_busy),
      .acc_lb_fp_valid_o          (fp_valid),
      .acc_lb_fp_ctrl_o           (fp_ctrl),
      .acc_lb_fp_a_o              (fp_a),
      .acc_lb_fp_b_o              (fp_b),
      .acc_lb_fp_a_valid_o        (fp_a_valid),
      .acc_lb_fp_b_valid_o        (fp_b_valid),
      .fp_acc_valid_i             (fp_out_valid),
      .fp_acc_result_i            (fp_result),
      .fp_acc_flags_i             (fp_flags),
      .acc_lb_wb_o                (wb),
      .hif_acc_fill_valid_i       (fill_valid),
      .hif_acc_fill_slot_i        (fill_slot),
      .hif_acc_fill_poison_i      (fill_poison),
      .hif_acc_stop_i             (stop),
      .hif_acc_recall_i           (stop | recalled),
      .acc_hif_slot_hold_o        (release_hold)
  );

  fl_fp_datapath u_lanes (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lb_fp_valid_i  (fp_valid),
      .lb_fp_ctrl_i   (fp_ctrl),
      .lb_fp_a_i      (fp_a),
      .lb_fp_b_i      (fp_b),
      .lb_fp_a_valid_i(fp_a_valid),
      .lb_fp_b_valid_i(fp_b_valid),
      .fp_lb_valid_o  (fp_out_valid),
      .fp_lb_result_o (fp_result),
      .fp_lb_flags_o  (fp_flags)
  );

  // Line RAM and trackers, modelled
  line_data_t ram[LINES];
  line_poison_t poison[LINES];
  ref_line_t model[LINES];
  op_t queue[LINES][$];
  int inflight[LINES];
  int busy_until[LINES];
  int last_prep[LINES];
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int recall_start[LINES];
  int recall_worst = 0;

  // Opening time, from the first opening request of a head add to the issue of that add, for
  // a free accumulate slot, a line open with another key, and no free slot
  localparam int unsigned OPEN_CLASSES = 3;
  localparam string OPEN_CLASS_NAME[OPEN_CLASSES] = '{"free slot", "other key", "no free slot"};
  int open_start[LINES];
  int open_class[LINES];
  int open_count[OPEN_CLASSES] = '{default: 0};
  int open_sum[OPEN_CLASSES] = '{default: 0};
  int open_min[OPEN_CLASSES] = '{default: 1000000};
  int open_max[OPEN_CLASSES] = '{default: 0};
  int step_count = 0;
  int poisoned_two_pass = 0;
  int poisoned_reads = 0;

  // Openings refused for poison in the random part, and the adds that then
  // issue as ordinary FP adds
  int refusals = 0;
  int refusals_other_key = 0;
  int refusals_no_free_slot = 0;
  int plain_adds = 0;
  bit refusal_open[LINES];
  logic [NUM_SLOT-1:0] refused_last = '0;
  int plain_issue[LINES] = '{default: -100};
  logic [NUM_SLOT-1:0] mode_last = '0;
  fp_flags_t drain_flags_seen = '0;
  fp_flags_t drain_flags_want = '0;

  // Expected results by WB cycle
  typedef struct {
    bit         flags_valid;
    fp_flags_t  flags;
    bit         check_line;
    int         line;
    line_data_t image;
  } expect_t;
  expect_t expects[int];
  bit wb_taken[int];
  operand_t operand_pending;

  function automatic int elems(fp_fmt_e fmt);
    return (fmt == FMT_FP32) ? 16 : 32;
  endfunction

  function automatic int ebytes(fp_fmt_e fmt);
    return (fmt == FMT_FP32) ? 4 : 2;
  endfunction

  function automatic int wide_code(fp_fmt_e fmt);
    return (fmt == FMT_FP32) ? 0 : 1;
  endfunction

  function automatic longint unsigned get_elem(line_data_t line, fp_fmt_e fmt, int e);
    return (fmt == FMT_FP32) ? longint'(line[32*e+:32]) : longint'(line[16*e+:16]);
  endfunction

  function automatic void ref_open(int l, acc_key_t k);
    model[l].mode = 1'b1;
    model[l].key = k;
    model[l].ftz = ftz_bits[k.fmt];
    model[l].n = 0;
    for (int e = 0; e < 32; e++) begin
      model[l].touched[e] = 1'b0;
      for (int p = 0; p < 4; p++) model[l].valid[p][e] = (p == 0);
      if (e < elems(k.fmt)) begin
        model[l].part[0][e] =
            fl_fp_ref_widen(int'(k.fmt), int'(model[l].ftz), get_elem(model[l].line, k.fmt, e));
      end
    end
  endfunction

  function automatic fp_flags_t ref_add(int l, line_data_t data, byte_mask_t mask);
    fp_flags_t flags = '0;
    int p = model[l].n % 4;
    fp_fmt_e fmt = model[l].key.fmt;
    for (int e = 0; e < elems(fmt); e++) begin
      if (mask[ebytes(fmt)*e]) begin
        longint unsigned w;
        int f;
        w = fl_fp_ref_widen(int'(fmt), int'(model[l].ftz), get_elem(data, fmt, e));
        if (model[l].valid[p][e]) begin
          model[l].part[p][e] = fl_fp_ref_op(16, wide_code(fmt), 0, 0, model[l].part[p][e], w, f);
          flags |= fp_flags_t'(f);
        end else begin
          model[l].part[p][e]  = w;
          model[l].valid[p][e] = 1'b1;
        end
        model[l].touched[e] = 1'b1;
      end
    end
    model[l].n++;
    return flags;
  endfunction

  // Combine into an image of the line
  function automatic fp_flags_t ref_combine(int l, output line_data_t image);
    fp_flags_t flags = '0;
    fp_fmt_e   fmt = model[l].key.fmt;
    image = model[l].line;
    for (int e = 0; e < elems(fmt); e++) begin
      if (model[l].touched[e]) begin
        longint unsigned i01;
        longint unsigned i23;
        longint unsigned out;
        bit has23;
        int f;
        i01 = model[l].part[0][e];
        if (model[l].valid[1][e]) begin
          i01 = fl_fp_ref_op(16, wide_code(fmt), 0, 0, i01, model[l].part[1][e], f);
          flags |= fp_flags_t'(f);
        end
        has23 = model[l].valid[2][e] || model[l].valid[3][e];
        i23   = model[l].valid[2][e] ? model[l].part[2][e] : model[l].part[3][e];
        if (model[l].valid[2][e] && model[l].valid[3][e]) begin
          i23 = fl_fp_ref_op(16, wide_code(fmt), 0, 0, model[l].part[2][e], model[l].part[3][e], f);
          flags |= fp_flags_t'(f);
        end
        out = fl_fp_ref_narrow_add(
            wide_code(
                fmt
            ),
            int'(fmt),
            int'(model[l].key.rm),
            int'(model[l].ftz),
            i01,
            1,
            i23,
            int'(has23),
            f
        );
        flags |= fp_flags_t'(f);
        if (fmt == FMT_FP32) image[32*e+:32] = out[31:0];
        else image[16*e+:16] = out[15:0];
      end
    end
    return flags;
  endfunction

  function automatic fp_flags_t ref_drain(int l);
    line_data_t image;
    fp_flags_t  flags;
    flags = ref_combine(l, image);
    model[l].line = image;
    model[l].mode = 1'b0;
    return flags;
  endfunction

  // Stimulus values: mostly moderate numbers, some specials
  function automatic longint unsigned random_value(fp_fmt_e fmt);
    int pick = $urandom_range(0, 19);
    unique case (fmt)
      FMT_FP32: begin
        if (pick == 0) return 64'h7F80_0001;
        if (pick == 1) return 64'h0000_0003;
        if (pick == 2) return 64'h8000_0000;
        return {32'h0, $urandom_range(0, 1) == 1, 8'(120 + $urandom_range(0, 14)), 23'($urandom)};
      end
      FMT_FP16: begin
        if (pick == 0) return 64'h7C01;
        if (pick == 1) return 64'h0003;
        return {48'h0, $urandom_range(0, 1) == 1, 5'(10 + $urandom_range(0, 8)), 10'($urandom)};
      end
      default: begin
        if (pick == 0) return 64'h7F81;
        if (pick == 1) return 64'h0001;
        return {48'h0, $urandom_range(0, 1) == 1, 8'(120 + $urandom_range(0, 14)), 7'($urandom)};
      end
    endcase
  endfunction

  function automatic acc_key_t random_key();
    acc_key_t k;
    k.fmt = ($urandom_range(0, 3) == 0) ?
        FMT_FP16 : (($urandom_range(0, 5) == 0) ? FMT_BF16 : FMT_FP32);
    k.rm = ($urandom_range(0, 3) == 0) ? round_mode_e'($urandom_range(0, 4)) : RM_RNE;
    return k;
  endfunction

  function automatic op_t random_op(acc_key_t k);
    op_t op;
    int pick = $urandom_range(0, 99);
    fp_fmt_e fmt = k.fmt;
    op.data = '0;
    op.mask = '0;
    op.kind = (pick < 84) ? K_ADD : (pick < 90) ? K_READ : (pick < 95) ? K_DRAIN : K_OTHER;
    op.key  = k;
    for (int e = 0; e < elems(fmt); e++) begin
      longint unsigned v = random_value(fmt);
      if (fmt == FMT_FP32) op.data[32*e+:32] = v[31:0];
      else op.data[16*e+:16] = v[15:0];
    end
    unique case ($urandom_range(
        0, 3
    ))
      0: op.mask = 64'h0000_0000_0000_000F << (4 * $urandom_range(0, 15));
      1: op.mask = 64'h0000_0000_FFFF_FFFF;
      2: op.mask = 64'hFFFF_FFFF_0000_0000;
      default: op.mask = {$urandom, $urandom};
    endcase
    for (int e = 0; e < elems(fmt); e++) begin
      for (int b = 0; b < ebytes(fmt); b++) op.mask[ebytes(fmt)*e+b] = op.mask[ebytes(fmt)*e];
    end
    if (op.mask == '0) op.mask = 64'hF;
    return op;
  endfunction

  localparam int unsigned CHUNK_BYTES = CHUNK_W / 8;

  function automatic line_poison_t mask_chunks(byte_mask_t mask);
    line_poison_t chunks;
    for (int c = 0; c < LINE_POISON_W; c++) chunks[c] = |mask[CHUNK_BYTES*c+:CHUNK_BYTES];
    return chunks;
  endfunction

  // The line buffer finds an op poisoned when its bytes meet a poisoned chunk.
  // DRAIN has no target bytes.
  function automatic bit touches_poison(int l, op_t op);
    return (op.kind != K_DRAIN) && ((mask_chunks(op.mask) & poison[l]) != '0);
  endfunction

  // Whole chunks are set or cleared, so the mask stays uniform within every element
  function automatic op_t aim_poison(int l, op_t op);
    automatic int hit[$];
    if (poison[l] == '0 || op.kind == K_DRAIN) return op;
    for (int c = 0; c < LINE_POISON_W; c++) if (poison[l][c]) hit.push_back(c);
    if ($urandom_range(0, (op.kind == K_ADD) ? 2 : 3) == 0) begin
      op.mask[CHUNK_BYTES*hit[$urandom_range(0, hit.size()-1)]+:CHUNK_BYTES] = '1;
      return op;
    end
    foreach (hit[i]) op.mask[CHUNK_BYTES*hit[i]+:CHUNK_BYTES] = '0;
    if (op.mask == '0) begin
      for (int c = 0; c < LINE_POISON_W; c++) begin
        if (!poison[l][c]) begin
          op.mask[CHUNK_BYTES*c+:CHUNK_BYTES] = '1;
          break;
        end
      end
    end
    return op;
  endfunction

  // An add to a line not in accumulate mode needs no opening once its line
  // slot shows the refusal, and then goes out as an ordinary FP add
  function automatic acc_prep_e prep_need(int l, op_t op, output bit need);
    need = 1'b0;
    unique case (op.kind)
      K_ADD: begin
        need = mode[l] ? (key[l] != op.key) : !refused[l];
        return PREP_OPEN;
      end
      K_READ: begin
        need = mode[l] && !snap[l];
        return PREP_SNAP;
      end
      K_DRAIN: begin
        need = mode[l];
        return PREP_CARRY;
      end
      default: begin
        need = mode[l];
        return PREP_DRAIN;
      end
    endcase
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // The directed stop cases drive the tracker ports themselves
  bit directed = 0;

  // Tracker model: one prep and one issue per cycle
  always @(negedge clk) begin
    if (!directed) begin
      prep_valid <= 1'b0;
      issue_valid <= 1'b0;
      issue_poisoned <= 1'b0;
      issue <= '0;
      halves <= '0;
    end
    if (rst_n && !directed) begin
      automatic bit prep_done = 0;
      automatic bit issued = 0;
      automatic int start = $urandom_range(0, LINES - 1);

      // Refusals. From the refusal to the issue of its add the line must not
      // open, and no opening pass may read it.
      for (int l = 0; l < LINES; l++) begin
        if (refused[l] && !refused_last[l]) begin
          refusals++;
          refusal_open[l] = 1'b1;
          if (mode[l]) refusals_other_key++;
          if (free_slots() == 0) refusals_no_free_slot++;
        end
        if (refusal_open[l]) begin
          if (mode[l] && !mode_last[l]) error($sformatf("line %0d opened after a refusal", l));
          if (inject_valid && inject.read_line && inject.slot == SLOT_W'(l)) begin
            error($sformatf("line %0d read by an opening pass after a refusal", l));
          end
        end
      end

      for (int k = 0; k < LINES; k++) begin
        automatic int l = (start + k) % LINES;
        bit need;
        acc_prep_e kind;
        if (queue[l].size() == 0 || stopping[l] || hold[l]) continue;
        // The trackers hold every op behind an FP op on its line for the
        // depth gap, which also covers the cycle the refusal takes to clear
        if (cycle - plain_issue[l] <= int'(FP_WB_DEPTH - INT_WB_DEPTH)) continue;
        kind = prep_need(l, queue[l][0], need);
        if (need) begin
          if (!prep_done && (cycle - last_prep[l] > 1)) begin
            prep_done = 1;
            last_prep[l] = cycle;
            prep_valid <= 1'b1;
            prep <= '{
                slot: SLOT_W'(l),
                kind: kind,
                key: queue[l][0].key,
                chunks: mask_chunks(queue[l][0].mask)
            };
            if (kind == PREP_OPEN && open_start[l] < 0) begin
              open_start[l] = cycle;
              open_class[l] = 2;
              for (int a = 0; a < NUM_ACC; a++)
                if (u_dut.u_slots.state_q[a] == ACC_FREE) open_class[l] = 0;
              if (model[l].mode) open_class[l] = 1;
            end
          end
        end else if (!issued && !is_busy && $urandom_range(0, 3) != 0) begin
          automatic op_t op = queue[l][0];
          automatic bit poisoned = touches_poison(l, op);
          automatic bit plain = (op.kind == K_ADD) && !mode[l];
          logic [1:0] h;
          h = {op.mask[63:32] != '0, op.mask[31:0] != '0};
          if (op.kind == K_ADD && h == 2'b11 && next_busy) continue;
          if (op.kind != K_ADD && wb_taken.exists(cycle + 3)) continue;
          issued = 1;
          void'(queue[l].pop_front());
          if (op.kind == K_ADD && open_start[l] >= 0) begin
            automatic int c = open_class[l];
            automatic int took = cycle - open_start[l];
            open_count[c]++;
            open_sum[c] += took;
            if (took < open_min[c]) open_min[c] = took;
            if (took > open_max[c]) open_max[c] = took;
            open_start[l] = -1;
          end
          issue_valid <= 1'b1;
          issue_poisoned <= poisoned;
          issue.slot <= SLOT_W'(l);
          issue.desc.opcode <= (op.kind == K_ADD) ? OP_FADD : (op.kind == K_READ) ? OP_READ :
              (op.kind == K_DRAIN) ? OP_DRAIN : OP_ADD;
          issue.desc.acc <= (op.kind == K_ADD) && !plain;
          issue.desc.fmt <= op.key.fmt;
          issue.desc.rm <= op.key.rm;
          halves <= (op.kind == K_ADD) ? h : 2'b00;
          operand_pending = '{data: op.data, mask: op.mask};
          if (plain) begin
            if (!refusal_open[l]) begin
              error($sformatf("line %0d add issued plain without a refusal", l));
            end
            if (!poisoned) error($sformatf("line %0d refused an add clear of its poison", l));
            refusal_open[l] = 1'b0;
            plain_issue[l] = cycle;
            plain_adds++;
          end
          apply_issue(l, op, h, poisoned, plain);
        end
      end
    end
    refused_last = refused;
    mode_last = mode;
  end

  // The reference sees every request at its issue, in issue order. An add
  // that goes out as an ordinary FP add is the line buffer's alone and
  // changes nothing here.
  task automatic apply_issue(int l, op_t op, logic [1:0] h, bit poisoned, bit plain);
    expect_t ex = '{default: 0};
    int wb_cycle;
    if ($test$plusargs("trace")) begin
      $display("%0d issue line %0d kind %0d key %p mask %h model mode %b n %0d plain %b", cycle, l,
               op.kind, op.key, op.mask, model[l].mode, model[l].n, plain);
    end
    unique case (op.kind)
      K_ADD: begin
        if (plain) begin
          if (model[l].mode) error($sformatf("line %0d plain add in mode", l));
          wb_cycle = cycle + 6;
        end else begin
          if (!model[l].mode) begin
            if (poisoned) error($sformatf("line %0d opened for an add that meets its poison", l));
            ref_open(l, op.key);
          end else if (model[l].key != op.key) begin
            error($sformatf("line %0d add with another key in mode", l));
          end
          ex.flags_valid = 1;
          ex.flags = poisoned ? '0 : ref_add(l, op.data, op.mask);
          if (poisoned && (h == 2'b11)) poisoned_two_pass++;
          wb_cycle = cycle + 6 + ((h == 2'b11) ? 1 : 0);
        end
        wb_taken[cycle+6] = 1;
        busy_until[l] = (wb_cycle > busy_until[l]) ? wb_cycle : busy_until[l];
      end
      K_READ: begin
        line_data_t image;
        fp_flags_t flags;
        ex.check_line = 1;
        ex.line = l;
        if (model[l].mode) begin
          // A poisoned READ still takes its snapshot, but its flags go to DRAIN_FLAGS
          flags = ref_combine(l, image);
          ex.flags_valid = 1;
          ex.flags = poisoned ? '0 : flags;
          ex.image = image;
          if (poisoned) begin
            drain_flags_want |= flags;
            poisoned_reads++;
          end
        end else begin
          ex.image = model[l].line;
        end
        wb_cycle = cycle + 3;
      end
      K_DRAIN: begin
        if (model[l].mode) begin
          ex.flags_valid = 1;
          ex.flags = ref_drain(l);
        end
        wb_cycle = cycle + 3;
      end
      default: begin
        if (model[l].mode) error($sformatf("line %0d other op in mode", l));
        wb_cycle = cycle + 3;
      end
    endcase
    if (expects.exists(wb_cycle)) error("two results due in one WB cycle");
    expects[wb_cycle] = ex;
  endtask

  // Operand RAM output and line read in RD. The second pass of a two-pass add
  // sees the poison of its first.
  always @(posedge clk) begin
    poisoned_rd <= (issue_valid && issue_poisoned) ||
        (inject_valid && inject.second_half && poisoned_rd);
    operand_rd <= operand_pending;
    if (inject_valid && inject.read_line) line_rd <= ram[inject.slot];
  end

  // Busy per line slot, counted from the cycle after issue to WB
  int long_wb[int][$];
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (inject_valid) begin
        long_wb[cycle+6].push_back(int'(inject.slot));
        wb_taken[cycle+6] = 1;
      end
      if (issue_valid) begin
        long_wb[cycle+((issue.desc.opcode==OP_FADD)?6 : 3)].push_back(int'(issue.slot));
      end
      for (int l = 0; l < LINES; l++) begin
        automatic int count = inflight[l];
        if (inject_valid && inject.slot == SLOT_W'(l)) count++;
        if (issue_valid && issue.slot == SLOT_W'(l)) count++;
        if (long_wb.exists(cycle)) foreach (long_wb[cycle][i]) if (long_wb[cycle][i] == l) count--;
        inflight[l]  <= count;
        slot_busy[l] <= (count != 0);
      end
    end
  end

  // WB checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (wb.line_write) begin
        automatic line_data_t image;
        automatic int l = int'(wb.slot);
        if (!model[l].mode) begin
          error($sformatf("line %0d written by a combine while not in mode", l));
        end else begin
          void'(ref_combine(l, image));
          checks++;
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (wb.line_mask[b] && (wb.line_data[8*b+:8] !== image[8*b+:8])) begin
              error($sformatf(
                    "line %0d combine byte %0d %h, expected %h",
                    l,
                    b,
                    wb.line_data[8*b+:8],
                    image[8*b+:8]
                    ));
              break;
            end
          end
        end
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (wb.line_mask[b]) ram[wb.slot][8*b+:8] <= wb.line_data[8*b+:8];
        end
      end
      if ($test$plusargs("trace") && u_dut.u_slots.u_pick.pick_action != 0) begin
        $display("%0d action %0d slot %0d acc %0d end %0d prep %b kind %0d", cycle,
                 u_dut.u_slots.u_pick.pick_action, u_dut.u_slots.pick_slot,
                 u_dut.u_slots.u_pick.pick_acc,
                 u_dut.u_slots.u_pick.want_end[u_dut.u_slots.pick_slot],
                 u_dut.u_slots.prep_valid_q[u_dut.u_slots.pick_slot],
                 u_dut.u_slots.prep_kind_q[u_dut.u_slots.pick_slot]);
      end
      if ($test$plusargs("trace") && fp_valid[0]) begin
        $display("%0d F1 kind %0d acc %0d half %0d a %h b %h av %h bv %h ctrl %p", cycle,
                 u_dut.u_datapath.f1_q.state.pass.kind, u_dut.u_datapath.f1_q.state.pass.acc,
                 u_dut.u_datapath.f1_q.state.pass.half, fp_a[63:0], fp_b[63:0], fp_a_valid[7:0],
                 fp_b_valid[7:0], fp_ctrl[0]);
      end
      if ($test$plusargs("trace") && fp_out_valid) begin
        $display("%0d F4 result %h flags %b", cycle, fp_result[63:0], fp_flags);
      end
      if ($test$plusargs("trace") && prep_valid) begin
        $display("%0d prep slot %0d kind %0d", cycle, prep.slot, prep.kind);
      end
      if ($test$plusargs("trace") && (wb.line_write || wb.drain_commit)) begin
        $display("%0d wb slot %0d write %b mask %h commit %b data %h", cycle, wb.slot,
                 wb.line_write, wb.line_mask, wb.drain_commit, wb.line_data[63:0]);
      end
      if (wb.drain_commit) begin
        automatic int l = int'(wb.slot);
        fp_flags_t want;
        if (!model[l].mode) error($sformatf("line %0d drained while not in mode", l));
        if ($test$plusargs("trace")) begin
          $display("   ref e0: touched %b P0 %h P1 %b %h P2 %b %h P3 %b %h ftz %b rm %0d",
                   model[l].touched[0], model[l].part[0][0], model[l].valid[1][0],
                   model[l].part[1][0], model[l].valid[2][0], model[l].part[2][0],
                   model[l].valid[3][0], model[l].part[3][0], model[l].ftz, model[l].key.rm);
        end
        want = ref_drain(l);
        if ($test$plusargs("trace")) $display("   ref line %h", model[l].line[63:0]);
        drain_flags_want |= want;
        checks++;
        if (!drain_flags_valid || drain_flags != want) begin
          error($sformatf("line %0d drain flags %b, expected %b", l, drain_flags, want));
        end
      end
      if (drain_flags_valid) drain_flags_seen |= drain_flags;
      if (expects.exists(cycle)) begin
        automatic expect_t ex = expects[cycle];
        checks++;
        if (ex.flags_valid && (!wb.flags_valid || wb.flags != ex.flags)) begin
          error($sformatf("flags %b valid %b, expected %b", wb.flags, wb.flags_valid, ex.flags));
        end
        if (!ex.flags_valid && wb.flags_valid && wb.flags != '0) error("unexpected flags");
        if (ex.check_line) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (ram[ex.line][8*b+:8] !== ex.image[8*b+:8]) begin
              error($sformatf(
                    "line %0d READ byte %0d %h, expected %h (snapshot %b)",
                    ex.line,
                    b,
                    ram[ex.line][8*b+:8],
                    ex.image[8*b+:8],
                    ex.flags_valid
                    ));
              break;
            end
          end
        end
        expects.delete(cycle);
      end
    end
  end

  // Recalls: the tracker stops issuing, the line is drained and released
  task automatic recall(int l);
    automatic int start = cycle;
    // The trackers lose the slot one cycle before the stop is raised
    stopping[l] = 1'b1;
    @(posedge clk);
    stop[l] = 1'b1;
    while (release_hold[l] || slot_busy[l] || busy_until[l] >= cycle) @(posedge clk);
    if (cycle - start > recall_worst) recall_worst = cycle - start;
    if (model[l].mode) error($sformatf("line %0d released in accumulate mode", l));
    checks++;
    if (ram[l] !== model[l].line) error($sformatf("line %0d released data differs", l));
    for (int b = 0; b < LINE_BYTES / 4; b++) ram[l][32*b+:32] = $urandom;
    model[l].line = ram[l];
    queue[l].delete();
    open_start[l] = -1;
    while (hold[l]) @(posedge clk);
    @(negedge clk);
    stop[l] = 1'b0;
    stopping[l] = 1'b0;
    refusal_open[l] = 1'b0;
    fill(l);
  endtask

  // The home grants a line into its slot again with the same poison
  task automatic fill(int l);
    fill_valid = 1'b1;
    fill_slot = SLOT_W'(l);
    fill_poison = poison[l];
    @(negedge clk);
    fill_valid = 1'b0;
  endtask

  // Directed stop cases
  // A stop raised in cycle T reaches the registered requests of the pick in
  // T + 1, so a drain is granted in T + 2 and injects its first pass in
  // T + 4, or later when the frame spacing of six or nine cycles forbids
  // T + 2. An opening asked for in T - 2 is granted in T, runs its passes in
  // T + 2 and T + 3, is freed in T + 11, and its release hold drops in
  // T + 13, because the holds see that action one cycle later. An opening
  // asked for in T - 1 is requested for T + 1, where the stop cancels it, and
  // the request is cleared in T + 2, so the release hold drops in T + 4.
  // Eight stops in a row are drained oldest stop first, whatever the
  // round-robin pointer of the pick. Each step waits for a negative edge and
  // samples the ports of that cycle a moment later.
  // The tracker ports are driven with blocking assignments here, because two
  // nonblocking ones from two tasks in one time step did not keep their order.
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_quiet();
    repeat (24) next_cycle();
    if (is_busy || next_busy || u_dut.u_slots.u_frames.frame_q[0].valid ||
        u_dut.u_slots.u_frames.frame_q[1].valid) begin
      error("directed: manager not idle");
    end
  endtask

  task automatic directed_prep(int l, acc_prep_e kind, acc_key_t k, line_poison_t chunks = '0);
    prep_valid = 1'b1;
    prep = '{slot: SLOT_W'(l), kind: kind, key: k, chunks: chunks};
  endtask

  function automatic byte_mask_t directed_mask(bit both_halves);
    return both_halves ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_0000_00FF;
  endfunction

  task automatic directed_issue_add(int l, acc_key_t k, byte_mask_t mask, bit plain);
    automatic op_t op = random_op(k);
    logic [1:0] h;
    op.kind = K_ADD;
    op.mask = mask;
    h = {mask[63:32] != '0, mask[31:0] != '0};
    if (is_busy || (h == 2'b11 && next_busy)) error("directed: add into a taken IS cycle");
    issue_valid = 1'b1;
    issue_poisoned = touches_poison(l, op);
    issue.slot = SLOT_W'(l);
    issue.desc.opcode = OP_FADD;
    issue.desc.acc = !plain;
    issue.desc.fmt = k.fmt;
    issue.desc.rm = k.rm;
    halves = h;
    operand_pending = '{data: op.data, mask: op.mask};
    apply_issue(l, op, h, issue_poisoned, plain);
  endtask

  task automatic directed_add(int l, acc_key_t k, bit both_halves);
    directed_issue_add(l, k, directed_mask(both_halves), 1'b0);
  endtask

  task automatic directed_idle();
    prep_valid = 1'b0;
    issue_valid = 1'b0;
    issue_poisoned = 1'b0;
    issue = '0;
    halves = '0;
  endtask

  task automatic directed_open(int l, acc_key_t k, bit both_halves);
    directed_prep(l, PREP_OPEN, k, mask_chunks(directed_mask(both_halves)));
    next_cycle();
    directed_idle();
    for (int c = 0; !mode[l] || hold[l] || is_busy || next_busy; c++) begin
      if (c == 200) begin
        error($sformatf("directed: line %0d does not open (prep %b want %0d legal %b states %p)", l,
                        u_dut.u_slots.prep_valid_q[l], u_dut.u_slots.want[l],
                        u_dut.u_slots.frame_legal_next, u_dut.u_slots.state_q));
        return;
      end
      next_cycle();
    end
    directed_add(l, k, both_halves);
    next_cycle();
    directed_idle();
  endtask

  // First injected pass on line slot l from cycle 0 to last, -1 if none
  task automatic first_pass(int l, int last, output int found);
    found = -1;
    for (int c = 0; c <= last; c++) begin
      if (found < 0 && inject_valid && (inject.slot == SLOT_W'(l))) found = c;
      next_cycle();
    end
  endtask

  task automatic lower_stop(int l);
    while (release_hold[l] || slot_busy[l]) next_cycle();
    checks++;
    if (mode[l] || model[l].mode) error($sformatf("directed: line %0d released in mode", l));
    if (ram[l] !== model[l].line) error($sformatf("directed: line %0d released data differs", l));
    stop[l] = 1'b0;
    while (hold[l]) next_cycle();
  endtask

  function automatic int free_slots();
    int count = 0;
    for (int a = 0; a < NUM_ACC; a++) count += (u_dut.u_slots.state_q[a] == ACC_FREE);
    return count;
  endfunction

  // One opening refused for poison, asked for in cycle 0 with the chunks of
  // mask. The refusal shows in cycle 1. A line open with another key is
  // drained once, and otherwise no pass is injected at all. No other line
  // changes mode, no accumulate slot is taken, and the add then issues as an
  // ordinary FP add and clears the refusal a cycle after that.
  task automatic refused_open(int l, acc_key_t k, byte_mask_t mask);
    automatic logic [NUM_SLOT-1:0] others = ~(NUM_SLOT'(1) << l);
    automatic logic [NUM_SLOT-1:0] mode_before = mode;
    automatic bit was_open = mode[l];
    automatic int free_before = free_slots();
    automatic int drains = 0;
    automatic int issued = -1;
    directed_prep(l, PREP_OPEN, k, mask_chunks(mask));
    for (int c = 0; c <= 40; c++) begin
      checks++;
      if ((issued < 0) && (refused[l] != (c >= 1))) begin
        error($sformatf("refusal: line %0d refused %b in cycle %0d", l, refused[l], c));
      end
      if ((issued >= 0) && (c > issued + 1) && refused[l]) begin
        error($sformatf("refusal: line %0d still refused after its add", l));
      end
      if (inject_valid && (!was_open || inject.read_line || (inject.slot != SLOT_W'(l)))) begin
        error($sformatf("refusal: pass on line %0d in cycle %0d", inject.slot, c));
      end
      if ((mode & others) != (mode_before & others)) begin
        error($sformatf("refusal: lines in mode %b, before %b", mode, mode_before));
      end
      if (mode[l] && (!was_open || drains != 0)) error($sformatf("refusal: line %0d opened", l));
      if (!was_open && free_slots() != free_before) error("refusal: an accumulate slot was taken");
      if (wb.drain_commit) begin
        drains++;
        if (wb.slot != SLOT_W'(l)) error($sformatf("refusal: line %0d drained", wb.slot));
      end
      if (issued < 0 && c >= 2 && !mode[l] && !hold[l] && !is_busy) begin
        directed_issue_add(l, k, mask, 1'b1);
        issued = c;
      end
      next_cycle();
      directed_idle();
    end
    checks++;
    if (issued < 0) error($sformatf("refusal: the add to line %0d never issued", l));
    if (drains != int'(was_open)) error($sformatf("refusal: %0d drains of line %0d", drains, l));
    if (free_slots() != free_before + int'(was_open)) error("refusal: accumulate slots changed");
  endtask

  // Refused openings
  // Line 0 holds a poisoned chunk 7, so a scalar add to bytes 0 to 7 is clean
  // and one to bytes 56 to 63 is refused. The refusal is tried with free
  // accumulate slots, with all eight taken, and on line 0 open with another
  // key. Between the last two a clean opening of line 0 must drain a victim,
  // so the full case would have shown a wrong victim choice.
  task automatic directed_refusals();
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic acc_key_t other = '{fmt: FMT_FP16, rm: RM_RDN};
    automatic byte_mask_t hit = 64'hFF00_0000_0000_0000;
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();

    refused_open(0, k, hit);
    wait_quiet();

    for (int l = 2; l <= 9; l++) directed_open(l, k, 1'b0);
    wait_quiet();
    refused_open(0, k, hit);
    wait_quiet();

    directed_open(0, k, 1'b0);
    wait_quiet();
    checks++;
    if (!mode[0] || $countones(mode) != NUM_ACC) begin
      error($sformatf("refusal: a clean opening of line 0 gave lines in mode %b", mode));
    end
    refused_open(0, other, hit);
    wait_quiet();

    for (int l = 0; l <= 9; l++) stop[l] = 1'b1;
    for (int l = 0; l <= 9; l++) lower_stop(l);
    wait_quiet();
    directed = 0;
    $display("acc_manager: refused openings with free slots, with none and on a line open with another key");
  endtask

  // Decision timing
  // A request of the trackers in cycle P is in the records in P + 1, where
  // the pick registers what the line slot asks for, and it is granted in
  // P + 2. An open frame granted then injects its passes in P + 4 and P + 5,
  // flagged by next_busy one cycle ahead, and the line slot takes its first
  // add in P + 9. A snapshot asked for in Q injects its first inner pass in
  // Q + 4. A grant one cycle earlier or later moves every one of these.
  task automatic directed_decision_timing();
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic int passes[$];
    automatic int busy_ahead[$];
    automatic int first_add = -1;
    automatic int snap_pass = -1;
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();

    directed_prep(4, PREP_OPEN, k);
    for (int c = 0; c <= 14; c++) begin
      #1;
      if (inject_valid && (inject.slot == SLOT_W'(4))) passes.push_back(c);
      if (next_busy) busy_ahead.push_back(c);
      if (first_add < 0 && mode[4] && !hold[4] && !is_busy) begin
        first_add = c;
        directed_add(4, k, 1'b0);
      end
      next_cycle();
      directed_idle();
    end
    checks++;
    if (passes.size() != 2 || passes[0] != 4 || passes[1] != 5) begin
      error($sformatf("decision timing: open passes in P + %p, expected 4 and 5", passes));
    end
    checks++;
    if (busy_ahead.size() != 2 || busy_ahead[0] != 3 || busy_ahead[1] != 4) begin
      error($sformatf("decision timing: next_busy in P + %p, expected 3 and 4", busy_ahead));
    end
    checks++;
    if (first_add != 9) error($sformatf("decision timing: first add in P + %0d, expected 9", first_add));
    wait_quiet();

    directed_prep(4, PREP_SNAP, k);
    for (int c = 0; c <= 8; c++) begin
      #1;
      if (snap_pass < 0 && inject_valid && (inject.slot == SLOT_W'(4))) snap_pass = c;
      next_cycle();
      directed_idle();
    end
    checks++;
    if (snap_pass != 4) begin
      error($sformatf("decision timing: snapshot pass in Q + %0d, expected 4", snap_pass));
    end
    wait_quiet();
    stop[4] = 1'b1;
    lower_stop(4);
    wait_quiet();
    directed = 0;
    $display("acc_manager: decision timing, open passes in P + %p, first add in P + %0d, snapshot pass in Q + %0d",
             passes, first_add, snap_pass);
  endtask

  task automatic directed_stops();
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic int found;
    automatic int open_passes;
    automatic int order[$];
    automatic bit started[LINES];
    automatic int expected[8] = '{1, 2, 3, 4, 5, 6, 7, 8};
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();

    // A clean line: nothing holds its release, not even in the first stop cycle
    if (mode[3] || release_hold[3]) error("directed: clean line not idle");
    stop[3] = 1'b1;
    #1;
    for (int c = 0; c <= 3; c++) begin
      checks++;
      if (release_hold[3]) error($sformatf("directed: clean line held in T + %0d", c));
      next_cycle();
    end
    lower_stop(3);
    wait_quiet();

    // A settled accumulate line: the drain injects its first pass in T + 4
    directed_open(4, k, 1'b0);
    wait_quiet();
    stop[4] = 1'b1;
    #1;
    first_pass(4, 8, found);
    checks++;
    if (found != 4) error($sformatf("directed: first drain pass in T + %0d, expected T + 4", found));
    lower_stop(4);
    wait_quiet();

    // An opening asked for in T - 2 is granted in T and then freed, and one
    // asked for in T - 1 is cancelled by the stop
    for (int lead = 2; lead >= 1; lead--) begin
      if (mode[5] || release_hold[5]) error("directed: opened line not idle");
      directed_prep(5, PREP_OPEN, k);
      next_cycle();
      directed_idle();
      if (lead == 2) next_cycle();
      stop[5] = 1'b1;
      #1;
      open_passes = 0;
      for (int c = 0; c <= 15; c++) begin
        if (inject_valid && (inject.slot == SLOT_W'(5))) begin
          checks++;
          if (!inject.read_line || (c != 2 && c != 3)) begin
            error($sformatf("directed: pass on the opened line in T + %0d", c));
          end
          open_passes++;
        end
        if (wb.drain_commit || wb.line_write) error("directed: the opened line was drained");
        checks++;
        if (release_hold[5] != (c <= ((lead == 2) ? 12 : 3))) begin
          error($sformatf("directed: release hold %b in T + %0d, opening asked for in T - %0d",
                          release_hold[5], c, lead));
        end
        next_cycle();
      end
      if (open_passes != ((lead == 2) ? 2 : 0)) begin
        error($sformatf("directed: %0d open passes, opening asked for in T - %0d", open_passes,
                        lead));
      end
      lower_stop(5);
      wait_quiet();
    end

    // A snapshot frame granted five cycles before the stop of another line:
    // T + 2 and T + 3 are seven and eight cycles after it, so the drain is
    // granted in T + 4 and injects in T + 6
    directed_open(6, k, 1'b0);
    directed_open(7, k, 1'b0);
    wait_quiet();
    directed_prep(6, PREP_SNAP, k);
    next_cycle();
    directed_idle();
    first_pass(6, 5, found);
    checks++;
    if (found != 3) error($sformatf("directed: snapshot pass %0d cycles after its request", found));
    stop[7] = 1'b1;
    #1;
    first_pass(7, 10, found);
    checks++;
    if (found != 6) error($sformatf("directed: drain behind a frame in T + %0d, expected T + 6", found));
    stop[6] = 1'b1;
    lower_stop(7);
    lower_stop(6);
    wait_quiet();

    // Eight stops in cycles 10 to 17 with line 1 first. Line 1 opens last, so
    // the round-robin pointer sits just past it. Its two-pass add in cycle 9
    // is settled only in cycle 12, where line 2 is settled too, and line 1
    // wins as the older stop. The drains are granted every six cycles from
    // 13 in stop order, so line 1 drops its release hold in 30. Line 8 is
    // drained last, injects in 57, has its second outer pass in 65, reaches
    // WB in 71 and drops its release hold in 72.
    for (int l = 2; l <= 8; l++) directed_open(l, k, 1'b1);
    directed_open(1, k, 1'b1);
    wait_quiet();
    for (int c = 0; c <= 80; c++) begin
      if (c >= 2 && c <= 8) directed_add(c, k, 1'b0);
      if (c == 9) directed_add(1, k, 1'b1);
      if (c == 10) stop[1] = 1'b1;
      if (c >= 11 && c <= 17) stop[c-9] = 1'b1;
      #1;
      if (inject_valid && !inject.second_half) begin
        automatic int l = int'(inject.slot);
        if (!started[l]) begin
          started[l] = 1'b1;
          checks++;
          if (c != 15 + 6 * order.size()) begin
            error($sformatf("directed: drain of line %0d starts in %0d", l, c));
          end
          order.push_back(l);
        end
      end
      if (c == 29 || c == 30) begin
        checks++;
        if (release_hold[1] != (c == 29)) begin
          error($sformatf("directed: line 1 release hold %b in %0d", release_hold[1], c));
        end
      end
      if (c == 71 || c == 72) begin
        checks++;
        if (release_hold[8] != (c == 71)) begin
          error($sformatf("directed: line 8 release hold %b in %0d", release_hold[8], c));
        end
      end
      next_cycle();
      directed_idle();
    end
    checks++;
    if (order.size() != 8) begin
      error($sformatf("directed: %0d drains started", order.size()));
    end else begin
      automatic bit same = 1'b1;
      for (int i = 0; i < 8; i++) same &= (order[i] == expected[i]);
      if (!same) error($sformatf("directed: drain order %p", order));
    end
    for (int l = 1; l <= 8; l++) lower_stop(l);
    wait_quiet();
    directed = 0;
    $display("acc_manager: directed stops, drain order %p", order);
  endtask

  // Victim cases
  // Lines 1 to 8 fill the accumulate slots with line 1 least recently used,
  // and an opening of line 9 chooses line 1 as its victim in cycle t. The
  // variant adds to line 1 in t, in t + 1 (one or two passes) or both, or
  // sends a snapshot request in t instead, which raises the tracker hold in
  // t + 1. A snapshot frame of line 8 comes 0 to 10 cycles ahead, so the
  // frame spacing moves the drain. Every add must be in the drain, and its
  // last pass four or more cycles ahead of the first drain pass.
  localparam int unsigned VICTIM_VARIANTS = 77;
  int victim_first[3] = '{99, 99, 99};
  int victim_last[3] = '{-1, -1, -1};

  task automatic directed_victim(int variant);
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic bit prep_at_t = (variant >= 66);
    automatic bit add_at_t = !prep_at_t && variant[0];
    automatic int add_next = prep_at_t ? 0 : (variant >> 1) % 3;
    automatic int lead = prep_at_t ? variant - 66 : variant / 6;
    automatic int group = prep_at_t ? 0 : 1;
    automatic int t = -1;
    automatic int v = -1;
    automatic int decided = -1;
    automatic int first = -1;
    automatic int last_add = -1;
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();
    for (int l = 1; l <= 8; l++) directed_open(l, k, 1'b1);
    wait_quiet();
    if (lead > 0) begin
      directed_prep(8, PREP_SNAP, k);
      next_cycle();
      directed_idle();
      repeat (lead - 1) next_cycle();
    end
    directed_prep(9, PREP_OPEN, k);
    next_cycle();
    directed_idle();

    for (int c = 0; c < 60; c++) begin
      if (t < 0 && u_dut.u_slots.grant_victim != '0) begin
        t = c;
        v = int'(u_dut.u_slots.line_q[u_dut.u_slots.victim_idx]);
        checks++;
        if (hold[v]) error($sformatf("victim: line %0d held in t", v));
        if (add_at_t && !is_busy) begin
          directed_add(v, k, 1'b0);
          last_add = c;
        end
        if (prep_at_t) directed_prep(v, PREP_SNAP, k);
      end else if (t >= 0 && c == t + 1) begin
        checks++;
        if (hold[v] && !prep_at_t) error($sformatf("victim: line %0d held in t + 1", v));
        if (!hold[v] && !is_busy && (add_next == 1 || (add_next == 2 && !next_busy))) begin
          directed_add(v, k, add_next == 2);
          last_add = c;
          if (add_next == 2) group = 2;
        end
      end
      if (t >= 0 && decided < 0 && u_dut.u_slots.pick_grant[v] &&
          (u_dut.u_slots.want[v] inside {ACT_COMBINE, ACT_DISCARD})) begin
        decided = c;
      end
      if (t >= 0 && first < 0 && inject_valid && !inject.second_half && inject.slot == SLOT_W'(v))
        first = c;
      next_cycle();
      directed_idle();
    end

    checks++;
    if (t < 0 || decided < 0) begin
      error($sformatf("victim: variant %0d chose or drained no victim (t %0d)", variant, t));
    end else begin
      if (decided - t < victim_first[group]) victim_first[group] = decided - t;
      if (decided - t > victim_last[group]) victim_last[group] = decided - t;
      if (last_add >= 0 && first >= 0 && first - last_add < 4) begin
        error($sformatf("victim: variant %0d, first drain pass %0d cycles after the last add",
                        variant, first - last_add));
      end
    end
    for (int l = 1; l <= 9; l++) stop[l] = 1'b1;
    for (int l = 1; l <= 9; l++) lower_stop(l);
    wait_quiet();
    directed = 0;
  endtask

  // Line and cycle of every release hold drop, for the log
  function automatic string drop_text(int stopped_at[LINES], int hold_drop[LINES]);
    string text = "";
    for (int l = 0; l < LINES; l++) begin
      if (stopped_at[l] >= 0) text = {text, $sformatf(" %0d:%0d", l, hold_drop[l])};
    end
    return text;
  endfunction

  // Recall order against stop order
  // The home interface raises the recall bit of a line two cycles after its
  // recall and the stop once the first-op wait ends, and its stop arbiter is
  // round robin, so a line recalled first can be stopped last. Lines 1 to 8
  // are recalled in cycles 0 to 7, lines 2 to 8 are stopped in 10 to 16 and
  // line 1 in 17. Line 2 is drained alone in 11, line 3 is the oldest one
  // settled in 17, and from 23 line 1 goes ahead of lines 4 to 8.
  task automatic directed_recall_order();
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic int expected[8] = '{2, 3, 1, 4, 5, 6, 7, 8};
    automatic int order[$];
    automatic int stopped_at[LINES];
    automatic int hold_drop[LINES];
    automatic bit started[LINES];
    automatic int worst = 0;
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();
    for (int l = 1; l <= 8; l++) directed_open(l, k, 1'b1);
    wait_quiet();
    for (int l = 0; l < LINES; l++) begin
      stopped_at[l] = -1;
      hold_drop[l]  = -1;
    end

    for (int c = 0; c <= 90; c++) begin
      if (c >= 2 && c <= 9) recalled[c-1] = 1'b1;
      if (c >= 2 && c <= 8) directed_add(c, k, 1'b0);
      if (c == 9) directed_add(1, k, 1'b0);
      if (c >= 10 && c <= 16) begin
        stop[c-8] = 1'b1;
        stopped_at[c-8] = c;
      end
      if (c == 17) begin
        stop[1] = 1'b1;
        stopped_at[1] = c;
      end
      #1;
      if (inject_valid && !inject.second_half && !inject.read_line) begin
        automatic int l = int'(inject.slot);
        if (!started[l]) begin
          started[l] = 1'b1;
          order.push_back(l);
        end
      end
      for (int l = 0; l < LINES; l++) begin
        if (stopped_at[l] >= 0 && c > stopped_at[l] && hold_drop[l] < 0 && !release_hold[l])
          hold_drop[l] = c;
      end
      next_cycle();
      directed_idle();
    end

    checks++;
    if (order.size() != 8) begin
      error($sformatf("recall order: %0d drains started", order.size()));
    end else begin
      automatic bit same = 1'b1;
      for (int i = 0; i < 8; i++) same &= (order[i] == expected[i]);
      if (!same) error($sformatf("recall order: drain order %p", order));
    end
    for (int l = 1; l <= 8; l++) begin
      automatic int span = hold_drop[l] + 6 - (l - 1);
      checks++;
      if (hold_drop[l] < 0 || span > RECALL_BOUND) begin
        error($sformatf("recall order: line %0d release hold drops in %0d, acknowledge %0d cycles after its recall, bound %0d",
                        l, hold_drop[l], span, RECALL_BOUND));
      end
      if (span > worst) worst = span;
    end
    $display("acc_manager: recall order, drain order %p, release holds drop in%s, worst acknowledge %0d cycles after its recall",
             order, drop_text(stopped_at, hold_drop), worst);
    for (int l = 1; l <= 8; l++) lower_stop(l);
    recalled = '0;
    wait_quiet();
    directed = 0;
  endtask

  // Recall bound with a snapshot ahead
  // Lines 1 to 8 are accumulating with both halves touched and are stopped
  // in 10 to 17, ten cycles after their recalls. Line 1 has a two-pass add
  // in 9, so no stopped line asks for a drain in 11, and the snapshot of
  // line 8 asked for in 10 is requested then, granted in 12 and keeps every
  // drain out until 18. The drains are then granted every six cycles from 18
  // in recall order, and line 8's in 60, so its acknowledge comes 76 cycles
  // after its recall with the two opening passes.
  task automatic directed_snapshot_ahead();
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic int order[$];
    automatic int stopped_at[LINES];
    automatic int hold_drop[LINES];
    automatic bit started[LINES];
    automatic int worst = 0;
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();
    for (int l = 2; l <= 8; l++) directed_open(l, k, 1'b1);
    directed_open(1, k, 1'b1);
    wait_quiet();
    for (int l = 0; l < LINES; l++) begin
      stopped_at[l] = -1;
      hold_drop[l]  = -1;
    end

    for (int c = 0; c <= 100; c++) begin
      if (c >= 2 && c <= 8) directed_add(c, k, 1'b0);
      if (c == 9) directed_add(1, k, 1'b1);
      if (c == 10) directed_prep(8, PREP_SNAP, k);
      if (c >= 10 && c <= 17) begin
        stop[c-9] = 1'b1;
        stopped_at[c-9] = c;
      end
      #1;
      if (inject_valid && !inject.second_half && !inject.read_line && stopped_at[inject.slot] >= 0) begin
        automatic int l = int'(inject.slot);
        if (!started[l] && (l != 8 || c > 30)) begin
          started[l] = 1'b1;
          order.push_back(l);
        end
      end
      for (int l = 0; l < LINES; l++) begin
        if (stopped_at[l] >= 0 && c > stopped_at[l] && hold_drop[l] < 0 && !release_hold[l])
          hold_drop[l] = c;
      end
      next_cycle();
      directed_idle();
    end

    checks++;
    if (order.size() != 8) begin
      error($sformatf("snapshot ahead: %0d drains started", order.size()));
    end else begin
      for (int i = 0; i < 8; i++) begin
        if (order[i] != i + 1) error($sformatf("snapshot ahead: drain order %p", order));
      end
    end
    for (int l = 1; l <= 8; l++) begin
      automatic int span = hold_drop[l] + 6 - (stopped_at[l] - 10);
      checks++;
      if (hold_drop[l] < 0 || span > RECALL_BOUND) begin
        error($sformatf("snapshot ahead: line %0d release hold drops in %0d, acknowledge %0d cycles after its recall, bound %0d",
                        l, hold_drop[l], span, RECALL_BOUND));
      end
      if (span > worst) worst = span;
    end
    $display("acc_manager: snapshot ahead, drain order %p, release holds drop in%s, worst acknowledge %0d cycles after its recall",
             order, drop_text(stopped_at, hold_drop), worst);
    for (int l = 1; l <= 8; l++) lower_stop(l);
    wait_quiet();
    directed = 0;
  endtask

  // Recall bound with a late opening
  // Cycles count from the recall of line 1, whose stop comes ten cycles
  // later as in the Recall bound table. Lines 1 and 3 to 8 are accumulating
  // with both halves touched. Line 9 asks for an opening in 10 and is
  // granted the last free accumulate slot in 12, when line 1 is not yet
  // settled, and its open frame keeps every drain out until 18. Line 2 then
  // finds no free slot and chooses a victim. Lines 3 to 8 are stopped in 11
  // to 16, and line 9 takes an add in 19 and is stopped in 20. For each line
  // we take its recall as ten cycles before its stop and its acknowledge as
  // six cycles after its release hold drops (release pick, read and C
  // register, and two opening passes in the bank of the release read).
  task automatic directed_late_open();
    automatic acc_key_t k = '{fmt: FMT_FP32, rm: RM_RNE};
    automatic int order[$];
    automatic int stopped_at[LINES];
    automatic int hold_drop[LINES];
    automatic bit started[LINES];
    automatic int worst = 0;
    directed = 1;
    next_cycle();
    directed_idle();
    wait_quiet();
    for (int l = 3; l <= 8; l++) directed_open(l, k, 1'b1);
    directed_open(1, k, 1'b1);
    wait_quiet();
    for (int l = 0; l < LINES; l++) begin
      stopped_at[l] = -1;
      hold_drop[l]  = -1;
    end

    for (int c = 0; c <= 100; c++) begin
      if (c >= 2 && c <= 7) directed_add(c + 1, k, 1'b0);
      if (c == 9) directed_add(1, k, 1'b1);
      if (c == 10) begin
        stop[1] = 1'b1;
        stopped_at[1] = c;
        directed_prep(9, PREP_OPEN, k);
      end
      if (c >= 11 && c <= 16) begin
        stop[c-8] = 1'b1;
        stopped_at[c-8] = c;
      end
      if (c == 12) directed_prep(2, PREP_OPEN, k);
      if (c == 19) begin
        if (hold[9] || is_busy) error("late open: line 9 cannot take its add in 19");
        else directed_add(9, k, 1'b0);
      end
      if (c == 20) begin
        stop[9] = 1'b1;
        stopped_at[9] = c;
      end
      #1;
      if (inject_valid && !inject.second_half && !inject.read_line) begin
        automatic int l = int'(inject.slot);
        if (!started[l]) begin
          started[l] = 1'b1;
          order.push_back(l);
        end
      end
      for (int l = 0; l < LINES; l++) begin
        if (stopped_at[l] >= 0 && c > stopped_at[l] && hold_drop[l] < 0 && !release_hold[l])
          hold_drop[l] = c;
      end
      next_cycle();
      directed_idle();
    end

    for (int l = 0; l < LINES; l++) begin
      if (stopped_at[l] >= 0) begin
        automatic int span = hold_drop[l] + 6 - (stopped_at[l] - 10);
        checks++;
        if (hold_drop[l] < 0 || span > RECALL_BOUND) begin
          error($sformatf("late open: line %0d release hold drops in %0d, acknowledge %0d cycles after its recall, bound %0d",
                          l, hold_drop[l], span, RECALL_BOUND));
        end
        if (span > worst) worst = span;
      end
    end
    $display("acc_manager: late open, drain order %p, release holds drop in%s, worst acknowledge %0d cycles after its recall",
             order, drop_text(stopped_at, hold_drop), worst);
    for (int l = 1; l <= 9; l++) stop[l] = 1'b1;
    for (int l = 1; l <= 9; l++) lower_stop(l);
    wait_quiet();
    directed = 0;
  endtask

  // A stuck request fails the test rather than hanging it
  always @(posedge clk) begin
    if (cycle > 400000) begin
      $display("ERROR watchdog: stuck at step %0d", step_count);
      for (int l = 0; l < LINES; l++) begin
        $display("  line %0d queue %0d mode %b hold %b snap %b release_hold %b busy %b stop %b", l,
                 queue[l].size(), mode[l], hold[l], snap[l], release_hold[l], slot_busy[l],
                 stop[l]);
        if (queue[l].size() != 0)
          $display(
              "    head kind %0d key %p prep %b last_prep %0d",
              queue[l][0].kind,
              queue[l][0].key,
              u_dut.u_slots.prep_valid_q[l],
              last_prep[l]
          );
      end
      $display("  states %p frames %p", u_dut.u_slots.state_q, u_dut.u_slots.u_frames.frame_q);
      $display("TEST acc_manager FAIL watchdog");
      $finish;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stop = '0;
    recalled = '0;
    stopping = '0;
    ftz_bits = 4'($urandom);
    prep_valid = 1'b0;
    issue_valid = 1'b0;
    issue_poisoned = 1'b0;
    poisoned_rd = 1'b0;
    fill_valid = 1'b0;
    fill_slot = '0;
    fill_poison = '0;
    for (int l = 0; l < LINES; l++) begin
      for (int b = 0; b < LINE_BYTES / 4; b++) ram[l][32*b+:32] = $urandom;
      poison[l] = '0;
      if (l < POISON_LINES) poison[l][$urandom_range(0, LINE_POISON_W - 1)] = 1'b1;
      model[l].line = ram[l];
      model[l].mode = 0;
      inflight[l]   = 0;
      busy_until[l] = 0;
      last_prep[l]  = -10;
      open_start[l] = -1;
    end
    slot_busy = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int l = 0; l < LINES; l++) fill(l);
    for (int s = 0; s < STEPS; s++) begin
      automatic int l = $urandom_range(0, LINES - 1);
      if ($urandom_range(0, 59) == 0) begin
        recall(l);
      end else begin
        // Runs of adds in one format keep lines in accumulate mode
        automatic acc_key_t k = random_key();
        if (queue[l].size() > 0 && $urandom_range(0, 7) != 0) k = queue[l][$].key;
        else if (model[l].mode && $urandom_range(0, 3) != 0) k = model[l].key;
        queue[l].push_back(aim_poison(l, random_op(k)));
      end
      step_count = s;
      while (queue[l].size() > 6) @(posedge clk);
      if ($urandom_range(0, 2) == 0) @(posedge clk);
    end
    for (int l = 0; l < LINES; l++) begin
      queue[l].push_back('{kind: K_DRAIN, key: '0, data: '0, mask: '0});
    end
    repeat (2000) @(posedge clk);

    // The directed cases start from clean lines, but for chunk 7 of line 0
    // in the refusal cases
    @(negedge clk);
    poison[0] = 8'h80;
    poison[1] = '0;
    fill(0);
    fill(1);
    directed_refusals();
    @(negedge clk);
    poison[0] = '0;
    fill(0);
    directed_decision_timing();
    directed_stops();
    directed_late_open();
    directed_snapshot_ahead();
    directed_recall_order();
    for (int variant = 0; variant < VICTIM_VARIANTS; variant++) directed_victim(variant);
    $display("acc_manager: victim drain decided in t + %0d to %0d after a request, %0d to %0d after a two-pass add in t + 1, %0d to %0d otherwise",
             victim_first[0], victim_last[0], victim_first[2], victim_last[2], victim_first[1],
             victim_last[1]);
    for (int l = 0; l < LINES; l++) begin
      if (queue[l].size() != 0)
        error($sformatf("line %0d has %0d requests left", l, queue[l].size()));
      if (model[l].mode) error($sformatf("line %0d still in accumulate mode", l));
      else if (ram[l] !== model[l].line) error($sformatf("line %0d final data differs", l));
    end
    if (drain_flags_seen !== drain_flags_want) error("DRAIN_FLAGS differ");
    if (poisoned_two_pass == 0) error("cover: no poisoned two-pass add");
    if (poisoned_reads == 0) error("cover: no poisoned READ in accumulate mode");
    if (refusals == 0 || plain_adds == 0) error("cover: no refused opening");
    $display("acc_manager: %0d checks, %0d errors, recall drain at most %0d cycles (seed %0d)",
             checks, errors, recall_worst, seed);
    $display("acc_manager: %0d poisoned two-pass adds, %0d poisoned READs in accumulate mode",
             poisoned_two_pass, poisoned_reads);
    $display("acc_manager: %0d refused openings, %0d on a line open with another key, %0d with no free accumulate slot, %0d adds issued as ordinary FP adds",
             refusals, refusals_other_key, refusals_no_free_slot, plain_adds);
    for (int c = 0; c < OPEN_CLASSES; c++) begin
      if (open_count[c] != 0) begin
        $display("acc_manager: %0d openings with %s, %0d to %0d cycles, %0d on average",
                 open_count[c], OPEN_CLASS_NAME[c], open_min[c], open_max[c],
                 open_sum[c] / open_count[c]);
      end
    end
    if (errors == 0 && checks > 100) $display("TEST acc_manager PASS");
    else $display("TEST acc_manager FAIL %0d errors", errors);
    $finish;
  end

endmodule
