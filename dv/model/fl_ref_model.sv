// Transaction-level reference model of the atomic unit
package fl_ref_pkg;
  import fl_pkg::*;
  import fl_sync_pkg::*;

  import "DPI-C" function longint unsigned fl_fp_ref_op(int op, int fmt, int rm, int ftz,
                                                        longint unsigned a, longint unsigned b,
                                                        output int flags);
  import "DPI-C" function longint unsigned fl_fp_ref_widen(int fmt, int ftz, longint unsigned x);
  import "DPI-C" function longint unsigned fl_fp_ref_narrow_add(int wide_fmt, int narrow_fmt,
                                                                int rm, int ftz,
                                                                longint unsigned a, int a_valid,
                                                                longint unsigned b, int b_valid,
                                                                output int flags);

  // FP result log of the final replay, read by dv/fpref/check_log.py
  int fp_log_fd = 0;
  int unsigned fp_log_lines = 0;

  // Direct ops, partial adds and the inner adds of the tree
  function automatic longint unsigned ref_fp_op(string kind, int op, int fmt, int rm, int ftz,
                                                longint unsigned a, longint unsigned b,
                                                output int flags);
    longint unsigned result = fl_fp_ref_op(op, fmt, rm, ftz, a, b, flags);
    opcode_e code = opcode_e'(op[4:0]);
    fp_fmt_e format = fp_fmt_e'(fmt[1:0]);
    round_mode_e mode = round_mode_e'(rm[2:0]);
    if (fp_log_fd != 0) begin
      $fdisplay(fp_log_fd, "%s %s %s %s %0d %0h %0h %0h %0h", kind, code.name(), format.name(),
                mode.name(), ftz, a, b, result, flags);
      fp_log_lines++;
    end
    return result;
  endfunction

  function automatic longint unsigned ref_fp_widen(int fmt, int ftz, longint unsigned x);
    longint unsigned result = fl_fp_ref_widen(fmt, ftz, x);
    fp_fmt_e format = fp_fmt_e'(fmt[1:0]);
    if (fp_log_fd != 0) begin
      $fdisplay(fp_log_fd, "widen %s %0d %0h %0h", format.name(), ftz, x, result);
      fp_log_lines++;
    end
    return result;
  endfunction

  // Outer add of the tree, wide inputs rounded once to the storage format
  function automatic longint unsigned ref_fp_narrow_add(int wide_fmt, int narrow_fmt, int rm,
                                                        int ftz, longint unsigned a, int a_valid,
                                                        longint unsigned b, int b_valid,
                                                        output int flags);
    longint unsigned result = fl_fp_ref_narrow_add(wide_fmt, narrow_fmt, rm, ftz, a, a_valid, b,
                                                   b_valid, flags);
    fp_fmt_e wide = fp_fmt_e'(wide_fmt[1:0]);
    fp_fmt_e narrow = fp_fmt_e'(narrow_fmt[1:0]);
    round_mode_e mode = round_mode_e'(rm[2:0]);
    if (fp_log_fd != 0) begin
      $fdisplay(fp_log_fd, "narrow %s %s %s %0d %0h %0d %0h %0d %0h %0h", wide.name(),
                narrow.name(), mode.name(), ftz, a, a_valid, b, b_valid, result, flags);
      fp_log_lines++;
    end
    return result;
  endfunction

  // Class members get explicit initial values, because under +verilator+rand+reset+2 an
  // uninitialized member starts with a random value.

  // One request as the fabric sent it, with its final response
  class fl_req;
    req_flit_t flit = '0;
    beat_data_t data[2];
    beat_poison_t poison[2];
    int unsigned id = 0;
    int unsigned port_seq = 0;
    int unsigned era = 0;
    int unsigned sends = 0;
    int unsigned retries = 0;
    longint t_first = 0;
    longint t_sent = 0;
    longint t_beats = 0;
    longint t_done = 0;
    longint t_retry = 0;
    // Cycle its COMP flit was taken from RSP
    longint t_rsp = 0;
    bit sent = 0;
    bit done = 0;
    bit lost = 0;
    bit credit_forged = 0;
    rsp_flit_t rsp = '0;
    beat_data_t rsp_data[2];
    beat_poison_t rsp_poison[2];
    int unsigned beats_seen = 0;

    // Register state when answered
    logic [3:0] ftz = '0;
    int unsigned sticky_gen = 0;

    // Replay results
    bit replayed = 0;
    status_e want_status = ST_OK;
    fp_flags_t want_flags = '0;

    // Header and every operand beat in, the point from which ingress can accept
    function automatic longint t_complete();
      return t_beats > t_sent ? t_beats : t_sent;
    endfunction
  endclass

  // One ownership epoch of one line, from grant to release
  class fl_epoch;
    int unsigned era = 0;
    epoch_t epoch = '0;
    line_addr_t line = '0;
    line_data_t start_data = '0;
    line_poison_t start_poison = '0;
    longint t_grant = 0;
    longint t_release = 0;
    bit released = 0;
    fp_flags_t drains[$];
    int drain_index[$];
    int unsigned drains_consumed = 0;
    int top_cidx = -1;
    home_c_kind_e release_kind = HC_WB_DIRTY;
    line_data_t release_data = '0;
    line_poison_t release_poison = '0;
    fl_req ops[int];
  endclass

  // Accumulate state of one line during a replay, in wide elements
  class fl_acc_state;
    bit open = 0;
    fp_fmt_e fmt = FMT_FP32;
    round_mode_e rm = RM_RNE;
    bit ftz = 0;
    int unsigned n = 0;
    logic [63:0] part[4][32];
    bit valid[4][32];
    bit touched[32];
  endclass

  class fl_grant_error;
    int unsigned era = 0;
    line_addr_t line = '0;
    longint t = 0;
  endclass

  // Ingress verdicts
  typedef enum int {
    IV_EXECUTE,
    IV_UNSUPPORTED,
    IV_POISON
  } ingress_verdict_e;

  class fl_ref_model;
    // Build and feature bits, set by the testbench
    bit has_fp = 1'b1;
    bit fp_present = 0;
    bit acc_present = 0;
    bit bar_present = 0;
    bit mon_present = 0;

    int unsigned errors = 0;
    int unsigned max_messages = 40;
    string first_error;
    int unsigned era = 0;
    bit flushed = 0;
    bit era_cut[int unsigned];
    bit lost_line[longint];

    fl_epoch epochs[longint];
    fl_grant_error grant_errors[$];
    int unsigned last_ordered_seq[int];
    int unsigned responses = 0;
    int unsigned commits = 0;
    int unsigned replayed = 0;

    // Barriers and monitors
    fl_sync_model sync = new();

    // Registers as written through APB
    logic [3:0] ftz = '0;
    logic [7:0] sticky_sel = '0;
    int unsigned sticky_gen[int];
    fp_flags_t sticky_base[int];
    fp_flags_t drain_base = '0;

    // Hold windows in CTRL, each from the cycle it was seen on APB or in reset
    longint hold_log_time[$];
    int unsigned hold_log_value[$];

    function void error(string msg);
      errors++;
      if (first_error == "") first_error = msg;
      if (errors <= max_messages) $display("ERROR model: %s", msg);
    endfunction

    static function longint epoch_key(int unsigned era, epoch_t epoch);
      return (longint'(era) << EPOCH_W) | longint'(epoch);
    endfunction

    static function string req_name(fl_req r);
      return $sformatf("rid %0d txn %0d %s%s%s size %0d addr 0x%0h%s", r.flit.rid, r.flit.txn,
                       r.flit.opcode.name(), r.flit.fetch ? " fetch" : "",
                       r.flit.vec ? " vec" : "", r.flit.size, r.flit.addr,
                       r.flit.vec ? $sformatf(" mask 0x%016h", r.flit.mask) : "");
    endfunction

    // A request lost at a reset may have committed without a response
    function void note_lost(fl_req r);
      lost_line[(longint'(era) << LINE_ADDR_W) | longint'(r.flit.addr[47:6])] = 1'b1;
    endfunction

    // Reset of the unit and its partners
    function void note_reset();
      era_cut[era] = 1'b1;
      era++;
      last_ordered_seq.delete();
      ftz = '0;
      sticky_sel = '0;
      sticky_gen.delete();
      sticky_base.delete();
      drain_base = '0;
    endfunction

    // Register writes the testbench made. FTZ is written only while the unit is idle.
    function void note_reg_write(logic [11:0] addr, logic [31:0] value);
      if (addr == REG_FTZ && has_fp) ftz = value[3:0];
      if (addr == REG_STICKY_SEL) sticky_sel = value[7:0];
      if (addr == REG_DRAIN_FLAGS && has_fp) begin
        fp_flags_t current = drain_flags_expected();
        foreach (epochs[key]) epochs[key].drains_consumed = epochs[key].drains.size();
        drain_base = current & ~fp_flags_t'(value[4:0]);
      end
      if (addr == REG_STICKY && has_fp) begin
        int rid = int'(sticky_sel);
        sticky_base[rid] = sticky_expected(rid) & ~fp_flags_t'(value[4:0]);
        sticky_gen[rid] = current_sticky_gen(rid) + 1;
      end
    endfunction

    function void note_hold_window(longint t, int unsigned window);
      if (hold_log_value.size() > 0 && hold_log_value[$] == window) return;
      hold_log_time.push_back(t);
      hold_log_value.push_back(window);
    endfunction

    // Shortest hold window in force at any cycle from one cycle to another
    function int unsigned shortest_hold_window(longint from, longint to);
      int unsigned shortest = '1;
      foreach (hold_log_time[i]) begin
        bit ends_before = i + 1 < hold_log_time.size() && hold_log_time[i+1] <= from;
        if (hold_log_time[i] > to) break;
        if (!ends_before && hold_log_value[i] < shortest) shortest = hold_log_value[i];
      end
      return shortest == '1 ? 0 : shortest;
    endfunction

    function int unsigned current_sticky_gen(int rid);
      return sticky_gen.exists(rid) ? sticky_gen[rid] : 0;
    endfunction

    // Ops whose flags go to the sticky flags of their requester
    static function bit sticky_source(req_flit_t f);
      return is_fp_op(f.opcode) && !f.fetch;
    endfunction

    // Sticky flags of one requester. Valid while the unit is idle, because it replays
    // every line from the responses seen so far.
    function fp_flags_t sticky_expected(int rid);
      fp_flags_t value = sticky_base.exists(rid) ? sticky_base[rid] : '0;
      int unsigned gen = current_sticky_gen(rid);
      if (!has_fp) return '0;
      replay_all();
      foreach (epochs[key]) begin
        fl_epoch e = epochs[key];
        if (e.era != era) continue;
        foreach (e.ops[c]) begin
          fl_req r = e.ops[c];
          if (r.flit.rid == req_id_t'(rid) && r.sticky_gen == gen && r.replayed &&
              sticky_source(r.flit) && r.want_status == ST_OK)
            value |= r.want_flags;
        end
      end
      return value;
    endfunction

    // Expected value of the registers the model follows
    function logic [31:0] reg_expected(logic [11:0] addr);
      if (addr == REG_FTZ) return {28'd0, ftz};
      if (addr == REG_STICKY_SEL) return {24'd0, sticky_sel};
      if (addr == REG_STICKY) return {27'd0, sticky_expected(int'(sticky_sel))};
      if (addr == REG_DRAIN_FLAGS) return {27'd0, drain_flags_expected()};
      return '0;
    endfunction

    function void note_grant(epoch_t epoch, line_addr_t line, line_data_t data,
                             line_poison_t poison, longint t);
      fl_epoch e;
      longint key = epoch_key(era, epoch);
      if (epochs.exists(key)) begin
        error($sformatf("grant epoch %0d logged twice", epoch));
        return;
      end
      e = new();
      e.era = era;
      e.epoch = epoch;
      e.line = line;
      e.start_data = data;
      e.start_poison = poison;
      e.t_grant = t;
      epochs[key] = e;
    endfunction

    function void note_grant_error(line_addr_t line, longint t);
      fl_grant_error g = new();
      g.era = era;
      g.line = line;
      g.t = t;
      grant_errors.push_back(g);
    endfunction

    function void note_release(epoch_t epoch, line_addr_t line, home_c_kind_e kind,
                               line_data_t data, line_poison_t poison, longint t);
      longint key = epoch_key(era, epoch);
      fl_epoch e;
      if (!epochs.exists(key)) begin
        error($sformatf("release of line 0x%0h names unknown epoch %0d", line, epoch));
        return;
      end
      e = epochs[key];
      if (e.released) error($sformatf("epoch %0d of line 0x%0h released twice", epoch, line));
      e.released = 1'b1;
      e.t_release = t;
      e.release_kind = kind;
      e.release_data = data;
      e.release_poison = poison;
    endfunction

    // Request checks
    static function bit mask_uniform(byte_mask_t mask, int unsigned size_bytes);
      for (int i = 0; i < LINE_BYTES; i += size_bytes) begin
        logic [15:0] part = 16'(mask >> i) & 16'((17'd1 << size_bytes) - 1);
        if (part != 16'd0 && part != 16'((17'd1 << size_bytes) - 1)) return 1'b0;
      end
      return 1'b1;
    endfunction

    static function bit opcode_known(logic [4:0] code);
      return code inside {[5'd0 : 5'd9], [5'd16 : 5'd20], 5'd24, 5'd25, [5'd28 : 5'd31]};
    endfunction

    static function size_e fmt_size(fp_fmt_e fmt);
      unique case (fmt)
        FMT_FP64: return SZ_8;
        FMT_FP32: return SZ_4;
        default: return SZ_2;
      endcase
    endfunction

    // Size, alignment and mask rules shared by integer and FP ops
    static function bit shape_ok(req_flit_t f);
      int unsigned bytes = 1 << f.size;
      if (f.size > SZ_16) return 1'b0;
      if (!f.vec) return (f.addr % bytes) == 0;
      if (f.opcode == OP_CAS) return 1'b0;
      return f.addr[5:0] == 6'd0 && f.mask != '0 && mask_uniform(f.mask, bytes);
    endfunction

    function ingress_verdict_e ingress_verdict(fl_req r, bit credit_held);
      req_flit_t f = r.flit;
      int unsigned bytes = 1 << f.size;
      bit poisoned = 1'b0;

      if (!opcode_known(f.opcode)) return IV_UNSUPPORTED;
      if (f.acc) begin
        if (f.opcode != OP_FADD || f.fetch || f.fmt == FMT_FP64) return IV_UNSUPPORTED;
        if (!has_fp || !acc_present) return IV_UNSUPPORTED;
      end

      if (is_fp_op(f.opcode)) begin
        if (!has_fp || !fp_present) return IV_UNSUPPORTED;
        if (f.size != fmt_size(f.fmt) || f.rm > RM_RMM || !shape_ok(f)) return IV_UNSUPPORTED;
      end else if (is_int_op(f.opcode)) begin
        if (!shape_ok(f)) return IV_UNSUPPORTED;
      end else if (f.opcode == OP_READ) begin
        if (f.vec) return IV_UNSUPPORTED;
        if (f.size > SZ_64) return IV_UNSUPPORTED;
        if ((f.addr % bytes) != 0) return IV_UNSUPPORTED;
      end else if (f.opcode == OP_DRAIN) begin
        if (!has_fp || !acc_present) return IV_UNSUPPORTED;
      end else if (f.opcode inside {OP_BAR_INIT, OP_BAR_ARRIVE}) begin
        bar_init_arg_t init = f.arg;
        if (!bar_present) return IV_UNSUPPORTED;
        if (f.opcode == OP_BAR_INIT &&
            (init.participants == '0 || init.participants > 11'(MAX_PARTICIPANTS)))
          return IV_UNSUPPORTED;
      end else if (f.opcode inside {OP_MON_ARM, OP_MON_DISARM}) begin
        if (!mon_present) return IV_UNSUPPORTED;
      end

      if (f.credit && !credit_held) return IV_UNSUPPORTED;

      for (int b = 0; b < req_beats(f); b++) if (r.poison[b] != '0) poisoned = 1'b1;
      if (poisoned) return IV_POISON;
      return IV_EXECUTE;
    endfunction

    static function int unsigned expected_beats(req_flit_t f);
      if (f.opcode == OP_READ) return f.size == SZ_64 ? 2 : 1;
      if (f.opcode == OP_DRAIN || is_sync_op(f.opcode) || !f.fetch) return 0;
      return f.vec ? 2 : 1;
    endfunction

    // Bytes of the line an op touches
    static function byte_mask_t target_bytes(req_flit_t f);
      byte_mask_t m = '0;
      int unsigned bytes = 1 << f.size;
      if (f.vec) return f.mask;
      for (int i = 0; i < bytes; i++) m[(f.addr[5:0] + i) % LINE_BYTES] = 1'b1;
      return m;
    endfunction

    static function line_poison_t chunks_of(byte_mask_t m);
      line_poison_t p;
      for (int c = 0; c < LINE_POISON_W; c++) p[c] = |m[c*8+:8];
      return p;
    endfunction

    // Integer ALU on one element of 1 to 16 bytes
    static function logic [127:0] int_apply(opcode_e op, int unsigned bytes, logic [127:0] old,
                                            logic [127:0] a, logic [127:0] swap,
                                            output bit cas_fail);
      logic [127:0] m = bytes == 16 ? '1 : ((128'd1 << (8 * bytes)) - 128'd1);
      logic [127:0] old_x;
      logic [127:0] a_x;
      logic [127:0] result;
      int unsigned top = 8 * bytes - 1;
      old = old & m;
      a = a & m;
      swap = swap & m;
      old_x = old[top] ? (old | ~m) : old;
      a_x = a[top] ? (a | ~m) : a;
      cas_fail = 1'b0;
      unique case (op)
        OP_ADD: result = old + a;
        OP_CLR: result = old & ~a;
        OP_XOR: result = old ^ a;
        OP_SET: result = old | a;
        OP_SMIN: result = ($signed(old_x) < $signed(a_x)) ? old : a;
        OP_SMAX: result = ($signed(old_x) > $signed(a_x)) ? old : a;
        OP_UMIN: result = (old < a) ? old : a;
        OP_UMAX: result = (old > a) ? old : a;
        OP_SWAP: result = a;
        OP_CAS: begin
          cas_fail = old != a;
          result = cas_fail ? old : swap;
        end
        default: result = old;
      endcase
      return result & m;
    endfunction

    static function logic [127:0] get_bytes(line_data_t line, int unsigned offset,
                                            int unsigned bytes);
      logic [127:0] v = '0;
      for (int i = 0; i < bytes; i++) v[i*8+:8] = line[((offset + i) % LINE_BYTES)*8+:8];
      return v;
    endfunction

    static function line_data_t put_bytes(line_data_t line, int unsigned offset,
                                          int unsigned bytes, logic [127:0] v);
      for (int i = 0; i < bytes; i++) line[((offset + i) % LINE_BYTES)*8+:8] = v[i*8+:8];
      return line;
    endfunction

    // Fetch data as it leaves on DAT out, with the poison of every returned chunk
    static function void fetch_image(req_flit_t f, line_data_t line, line_poison_t poison,
                                     output line_data_t data, output line_poison_t data_poison);
      int unsigned bytes = 1 << f.size;
      int unsigned offset = f.addr[5:0];
      if (f.vec || bytes == LINE_BYTES) begin
        data = line;
        data_poison = poison;
        return;
      end
      data = '0;
      data_poison = '0;
      for (int i = 0; i < bytes; i++) begin
        data[i*8+:8] = line[((offset + i) % LINE_BYTES)*8+:8];
        if (poison[((offset + i) % LINE_BYTES) / 8]) data_poison[i/8] = 1'b1;
      end
    endfunction

    // One FP element through the C reference
    static function logic [63:0] fp_apply(req_flit_t f, logic [3:0] ftz, logic [63:0] old,
                                          logic [63:0] operand, inout fp_flags_t flags);
      int raised = 0;
      int unsigned width = 8 << fmt_size(f.fmt);
      logic [63:0] keep = width == 64 ? '1 : (64'd1 << width) - 64'd1;
      logic [63:0] result = ref_fp_op("op", int'(f.opcode), int'(f.fmt), int'(f.rm),
                                      int'(ftz[f.fmt]), old & keep, operand & keep, raised);
      flags |= fp_flags_t'(raised[4:0]);
      return result & keep;
    endfunction

    // Executes one op on a line image. Returns the status, the fetch image and the FP flags.
    static function status_e execute(fl_req r, ref line_data_t line, ref line_poison_t poison,
                                     output line_data_t fetched, output fp_flags_t flags);
      req_flit_t f = r.flit;
      int unsigned bytes = 1 << f.size;
      int unsigned offset = f.addr[5:0];
      line_data_t operand = {r.data[1], r.data[0]};
      bit fp = is_fp_op(f.opcode);
      bit fail;
      bit any_fail = 1'b0;

      fetched = '0;
      flags = '0;
      if ((chunks_of(target_bytes(f)) & poison) != '0) begin
        fetched = line;
        return ST_ERR_POISON;
      end

      if (f.opcode == OP_READ) begin
        fetched = '0;
        for (int i = 0; i < bytes; i++) fetched[i*8+:8] = line[(offset+i)*8+:8];
        return ST_OK;
      end

      if (!f.vec) begin
        logic [127:0] old = get_bytes(line, offset, bytes);
        logic [127:0] a = operand[127:0];
        logic [127:0] swap = operand[255:128];
        logic [127:0] result;
        if (fp) result = 128'(fp_apply(f, r.ftz, old[63:0], a[63:0], flags));
        else result = int_apply(f.opcode, bytes, old, a, swap, fail);
        fetched[127:0] = old;
        line = put_bytes(line, offset, bytes, result);
        return !fp && fail ? ST_CAS_FAIL : ST_OK;
      end

      fetched = line;
      for (int e = 0; e < LINE_BYTES; e += bytes) begin
        if (f.mask[e]) begin
          logic [127:0] old = get_bytes(line, e, bytes);
          logic [127:0] a = get_bytes(operand, e, bytes);
          logic [127:0] result;
          fail = 1'b0;
          if (fp) result = 128'(fp_apply(f, r.ftz, old[63:0], a[63:0], flags));
          else result = int_apply(f.opcode, bytes, old, a, '0, fail);
          any_fail |= fail;
          line = put_bytes(line, e, bytes, result);
        end
      end
      return any_fail ? ST_CAS_FAIL : ST_OK;
    endfunction

    // Pipeline responses of one ordered stream leave RSP in stream order
    function void note_rsp_flit(fl_req r, bit credit_held);
      int rid = int'(r.flit.rid);
      if (!r.flit.ordered || is_sync_op(r.flit.opcode) ||
          ingress_verdict(r, credit_held) != IV_EXECUTE)
        return;
      if (last_ordered_seq.exists(rid) && r.id <= last_ordered_seq[rid])
        error($sformatf("%s: ordered request %0d answered after request %0d of its stream",
                        req_name(r), r.id, last_ordered_seq[rid]));
      last_ordered_seq[rid] = r.id;
    endfunction

    // The wire carries cidx modulo 2^16. Far fewer than 2^15 ops of one line are in flight,
    // so we take the index nearest to the highest one seen in the epoch.
    static function int unwrap_cidx(fl_epoch e, cidx_t cidx);
      int index = int'(cidx);
      if (e.top_cidx >= 0)
        index = e.top_cidx + int'($signed(16'(cidx - 16'(e.top_cidx))));
      if (index > e.top_cidx) e.top_cidx = index;
      return index;
    endfunction

    // Response as seen at the ports
    function void note_response(fl_req r, bit credit_held, longint t);
      ingress_verdict_e verdict = ingress_verdict(r, credit_held);
      rsp_flit_t s = r.rsp;
      string name = req_name(r);
      bit flagged = is_fp_op(r.flit.opcode) && r.flit.fetch ||
                    acc_present && r.flit.opcode inside {OP_READ, OP_DRAIN};
      bit barrier = r.flit.opcode inside {OP_BAR_INIT, OP_BAR_ARRIVE};
      responses++;
      r.ftz = ftz;
      r.sticky_gen = current_sticky_gen(int'(r.flit.rid));
      sync.on_response(r.flit, s, t);

      // Flags of a fetch form that executed are checked by the replay
      if (s.flags != '0 && !(flagged && s.status == ST_OK && verdict == IV_EXECUTE))
        error($sformatf("%s: FP flags 0x%0h on a %s response", name, s.flags,
                        flagged ? s.status.name() : "store or integer"));
      if (s.sync_info != '0 && !barrier)
        error($sformatf("%s: sync_info 0x%0h on a non-barrier response", name, s.sync_info));

      unique case (verdict)
        IV_UNSUPPORTED: begin
          if (s.status != ST_ERR_UNSUPPORTED || s.epoch != '0 || s.cidx != '0 || s.beats != 0)
            error($sformatf("%s: expected ERR_UNSUPPORTED (seq 0, 0 beats), seen %s epoch %0d cidx %0d beats %0d",
                            name, s.status.name(), s.epoch, s.cidx, s.beats));
          return;
        end
        IV_POISON: begin
          if (s.status != ST_ERR_POISON || s.epoch != '0 || s.cidx != '0 || s.beats != 0)
            error($sformatf("%s: poisoned operand, expected ERR_POISON (seq 0, 0 beats), seen %s epoch %0d cidx %0d beats %0d",
                            name, s.status.name(), s.epoch, s.cidx, s.beats));
          return;
        end
        default: ;
      endcase

      // The sync model checks the content of barrier and monitor responses
      if (is_sync_op(r.flit.opcode)) begin
        if (s.epoch != '0 || s.cidx != '0 || s.beats != 0)
          error($sformatf("%s: epoch %0d cidx %0d beats %0d on a barrier or monitor response",
                          name, s.epoch, s.cidx, s.beats));
        return;
      end

      if (s.status == ST_ERR_HOME) begin
        bit seen = 1'b0;
        foreach (grant_errors[i])
          if (grant_errors[i].era == era && grant_errors[i].line == r.flit.addr[47:6] &&
              grant_errors[i].t + 2 >= r.t_complete())
            seen = 1'b1;
        if (!seen) error($sformatf("%s: ERR_HOME without a grant error for its line", name));
        if (s.epoch != '0 || s.cidx != '0 || s.beats != 0)
          error($sformatf("%s: ERR_HOME with epoch %0d cidx %0d beats %0d", name, s.epoch, s.cidx,
                          s.beats));
        return;
      end

      if (!(s.status inside {ST_OK, ST_CAS_FAIL, ST_ERR_POISON})) begin
        error($sformatf("%s: unexpected status %s", name, s.status.name()));
        return;
      end
      if (s.beats != expected_beats(r.flit))
        error($sformatf("%s: %0d data beats, expected %0d", name, s.beats,
                        expected_beats(r.flit)));

      begin
        longint key = epoch_key(era, s.epoch);
        fl_epoch e;
        int index;
        if (!epochs.exists(key)) begin
          error($sformatf("%s: response names epoch %0d, which no grant had", name, s.epoch));
          return;
        end
        e = epochs[key];
        if (e.line != r.flit.addr[47:6]) begin
          error($sformatf("%s: epoch %0d belongs to line 0x%0h", name, s.epoch, e.line));
          return;
        end
        index = unwrap_cidx(e, s.cidx);
        if (index < 0) begin
          error($sformatf("%s: commit index %0d of epoch %0d lies before the grant", name,
                          s.cidx, s.epoch));
          return;
        end
        if (e.ops.exists(index)) begin
          error($sformatf("%s: commit index %0d (%0d unwrapped) of epoch %0d used twice", name,
                          s.cidx, index, s.epoch));
          return;
        end
        e.ops[index] = r;
        commits++;
      end
    endfunction

    // Accumulate mode

    static function fp_fmt_e wide_fmt(fp_fmt_e fmt);
      return fmt == FMT_FP32 ? FMT_FP64 : FMT_FP32;
    endfunction

    static function bit is_acc_add(req_flit_t f);
      return f.acc && f.opcode == OP_FADD;
    endfunction

    static function void acc_open(fl_acc_state st, line_data_t line, fp_fmt_e fmt,
                                  round_mode_e rm, bit ftz);
      int unsigned bytes = 1 << fmt_size(fmt);
      st.open = 1'b1;
      st.fmt = fmt;
      st.rm = rm;
      st.ftz = ftz;
      st.n = 0;
      for (int e = 0; e < LINE_BYTES / bytes; e++) begin
        st.part[0][e] = ref_fp_widen(int'(fmt), int'(ftz),
                                     64'(get_bytes(line, e * bytes, bytes)));
        st.valid[0][e] = 1'b1;
        for (int p = 1; p < 4; p++) st.valid[p][e] = 1'b0;
        st.touched[e] = 1'b0;
      end
    endfunction

    // One accumulate add into partial n mod 4. Returns the flags of the partial adds.
    static function fp_flags_t acc_add(fl_acc_state st, fl_req r);
      req_flit_t f = r.flit;
      int unsigned bytes = 1 << fmt_size(st.fmt);
      int unsigned p = st.n % 4;
      line_data_t operand = {r.data[1], r.data[0]};
      fp_flags_t flags = '0;
      for (int e = 0; e < LINE_BYTES / bytes; e++) begin
        logic [63:0] x;
        if (f.vec ? !f.mask[e*bytes] : (e * bytes != int'(f.addr[5:0]))) continue;
        x = ref_fp_widen(int'(st.fmt), int'(st.ftz),
                         64'(get_bytes(operand, f.vec ? e * bytes : 0, bytes)));
        if (st.valid[p][e]) begin
          int raised = 0;
          st.part[p][e] = ref_fp_op("part", int'(OP_FADD), int'(wide_fmt(st.fmt)), int'(RM_RNE),
                                    0, st.part[p][e], x, raised);
          flags |= fp_flags_t'(raised[4:0]);
        end else begin
          st.part[p][e] = x;
          st.valid[p][e] = 1'b1;
        end
        st.touched[e] = 1'b1;
      end
      st.n++;
      return flags;
    endfunction

    // (P0 + P1) + (P2 + P3) over the touched elements, rounded once to the storage format
    static function line_data_t acc_combine(fl_acc_state st, line_data_t line,
                                           output fp_flags_t flags);
      int unsigned bytes = 1 << fmt_size(st.fmt);
      int wide = int'(wide_fmt(st.fmt));
      line_data_t image = line;
      flags = '0;
      for (int e = 0; e < LINE_BYTES / bytes; e++) begin
        logic [63:0] low = st.part[0][e];
        logic [63:0] high = '0;
        bit high_valid = 1'b0;
        logic [63:0] result;
        int raised = 0;
        if (!st.touched[e]) continue;
        if (st.valid[1][e]) begin
          low = ref_fp_op("tree", int'(OP_FADD), wide, int'(RM_RNE), 0, low, st.part[1][e],
                          raised);
          flags |= fp_flags_t'(raised[4:0]);
        end
        if (st.valid[2][e] && st.valid[3][e]) begin
          high = ref_fp_op("tree", int'(OP_FADD), wide, int'(RM_RNE), 0, st.part[2][e],
                           st.part[3][e], raised);
          flags |= fp_flags_t'(raised[4:0]);
          high_valid = 1'b1;
        end else if (st.valid[2][e] || st.valid[3][e]) begin
          high = st.valid[2][e] ? st.part[2][e] : st.part[3][e];
          high_valid = 1'b1;
        end
        result = ref_fp_narrow_add(wide, int'(st.fmt), int'(st.rm), int'(st.ftz), low, 1, high,
                                   int'(high_valid), raised);
        flags |= fp_flags_t'(raised[4:0]);
        image = put_bytes(image, e * bytes, bytes, 128'(result));
      end
      return image;
    endfunction

    // Replays one epoch in commit order, records what each op should have returned, and
    // with report set compares it with what was seen. An index without a response is a
    // drain of an accumulate line. Returns 0 at an index that is missing otherwise.
    function bit replay_epoch(fl_epoch e, bit report, ref int unsigned last_seq[line_addr_t],
                              output line_data_t line, output line_poison_t poison);
      fl_acc_state st = new();
      int last = -1;
      string where = $sformatf("line 0x%0h era %0d epoch %0d", e.line, e.era, e.epoch);
      line = e.start_data;
      poison = e.start_poison;
      foreach (e.ops[c]) begin
        e.ops[c].replayed = 1'b0;
        if (c > last) last = c;
      end
      e.drains.delete();
      e.drain_index.delete();

      for (int c = 0; c <= last; c++) begin
        fl_req r;
        req_flit_t f;
        line_data_t fetched;
        line_data_t view;
        line_data_t want;
        line_poison_t want_poison;
        fp_flags_t flags;
        status_e status;
        line_data_t got;

        if (!e.ops.exists(c)) begin
          if (st.open) begin
            line = acc_combine(st, line, flags);
            st.open = 1'b0;
            e.drains.push_back(flags);
            e.drain_index.push_back(c);
            continue;
          end
          if (report && !era_cut.exists(e.era))
            error($sformatf("%s: commit index %0d missing (%0d responses)", where, c,
                            e.ops.size()));
          return 1'b0;
        end
        r = e.ops[c];
        f = r.flit;
        if (report) begin
          if (last_seq.exists(e.line) && r.port_seq <= last_seq[e.line])
            error($sformatf("%s cidx %0d: %s committed out of acceptance order", where, c,
                            req_name(r)));
          last_seq[e.line] = r.port_seq;
        end

        // Ops other than a matching accumulate add, READ and DRAIN find the line drained
        if (st.open && !(f.opcode inside {OP_READ, OP_DRAIN}) &&
            !(is_acc_add(f) && f.fmt == st.fmt && f.rm == st.rm)) begin
          if (report)
            error($sformatf("%s cidx %0d: %s on an accumulate line without a drain index before it",
                            where, c, req_name(r)));
          line = acc_combine(st, line, flags);
          st.open = 1'b0;
        end

        view = line;
        if (st.open && f.opcode == OP_READ) view = acc_combine(st, line, flags);
        else flags = '0;
        fetch_image(f, view, poison, want, want_poison);

        if (is_acc_add(f)) begin
          status = (chunks_of(target_bytes(f)) & poison) != '0 ? ST_ERR_POISON : ST_OK;
          if (status == ST_OK) begin
            if (!st.open) acc_open(st, line, f.fmt, f.rm, r.ftz[f.fmt]);
            flags = acc_add(st, r);
          end
        end else if (f.opcode == OP_DRAIN) begin
          status = ST_OK;
          if (st.open) begin
            line = acc_combine(st, line, flags);
            st.open = 1'b0;
          end
        end else if (f.opcode == OP_READ && st.open) begin
          fp_flags_t none;
          status = execute(r, view, poison, fetched, none);
          if (status != ST_OK) e.drains.push_back(flags);
        end else begin
          status = execute(r, line, poison, fetched, flags);
        end
        r.want_status = status;
        r.want_flags = flags;
        r.replayed = 1'b1;
        if (!report) continue;

        replayed++;
        if (r.rsp.status != status) begin
          error($sformatf("%s cidx %0d: %s status %s, expected %s", where, c, req_name(r),
                          r.rsp.status.name(), status.name()));
          continue;
        end
        if (r.rsp.flags != response_flags(r))
          error($sformatf("%s cidx %0d: %s flags 0x%02h, expected 0x%02h%s", where, c,
                          req_name(r), r.rsp.flags, response_flags(r), fp_operands(r, want)));
        if (r.rsp.beats == 0) continue;
        got = {r.rsp_data[1], r.rsp_data[0]};
        if (r.rsp.beats == 1) begin
          want[511:256] = '0;
          want_poison[7:4] = '0;
          got[511:256] = '0;
        end
        if (got !== want)
          error($sformatf("%s cidx %0d: %s fetch data byte %0d is 0x%02h, expected 0x%02h%s",
                          where, c, req_name(r), first_diff(got, want),
                          got[first_diff(got, want)*8+:8], want[first_diff(got, want)*8+:8],
                          fp_operands(r, want)));
        if ({r.rsp_poison[1], r.rsp_poison[0]} !== want_poison)
          error($sformatf("%s cidx %0d: %s fetch poison 0x%02h, expected 0x%02h", where, c,
                          req_name(r), {r.rsp_poison[1], r.rsp_poison[0]}, want_poison));
      end

      // The drain before a release takes the index after the last response
      if (st.open && e.released) begin
        fp_flags_t flags;
        line = acc_combine(st, line, flags);
        e.drains.push_back(flags);
        e.drain_index.push_back(last + 1);
      end
      return 1'b1;
    endfunction

    function void replay_all();
      int unsigned last_seq[line_addr_t];
      foreach (epochs[key]) begin
        line_data_t line;
        line_poison_t poison;
        void'(replay_epoch(epochs[key], 1'b0, last_seq, line, poison));
      end
    endfunction

    // Drains of the current era that no response answered, for the monitor checks. The
    // sync model sees only responses and notices, so it cannot place these by itself.
    function void add_drain_triggers();
      int unsigned last_seq[line_addr_t];
      foreach (epochs[key]) begin
        fl_epoch e = epochs[key];
        line_data_t line;
        line_poison_t poison;
        if (e.era != era) continue;
        void'(replay_epoch(e, 1'b0, last_seq, line, poison));
        foreach (e.drain_index[i]) begin
          int c = e.drain_index[i];
          longint t_first = e.ops.exists(c - 1) ? e.ops[c-1].t_sent : e.t_grant;
          if (e.ops.exists(c + 1)) sync.note_drain(e.line, t_first, e.ops[c+1].t_done);
          else if (e.released) sync.note_drain(e.line, t_first, e.t_release);
        end
      end
    endfunction

    // Flags a response must carry
    static function fp_flags_t response_flags(fl_req r);
      if (r.want_status != ST_OK) return '0;
      if (is_fp_op(r.flit.opcode) && r.flit.fetch && !r.flit.acc) return r.want_flags;
      if (r.flit.opcode inside {OP_READ, OP_DRAIN}) return r.want_flags;
      return '0;
    endfunction

    // DRAIN_FLAGS of the current era, from the drains no response answered. A drain counts
    // from the response after its index, so a clear must not fall between the two.
    function fp_flags_t drain_flags_expected();
      fp_flags_t value = drain_base;
      if (!has_fp) return '0;
      replay_all();
      foreach (epochs[key])
        if (epochs[key].era == era)
          foreach (epochs[key].drains[i])
            if (i >= epochs[key].drains_consumed) value |= epochs[key].drains[i];
      return value;
    endfunction

    // Replays every epoch in commit order
    function void check_all();
      int unsigned last_seq[line_addr_t];
      int unsigned current_era = '1;
      string log_path;
      string test_name = "";
      int unsigned seed = 0;

      if ($value$plusargs("fplog=%s", log_path)) begin
        void'($value$plusargs("test=%s", test_name));
        void'($value$plusargs("seed=%d", seed));
        fp_log_fd = $fopen(log_path, "w");
        fp_log_lines = 0;
        if (fp_log_fd == 0) error($sformatf("cannot open FP log %s", log_path));
        else $fdisplay(fp_log_fd, "fplog %s %s %0d", test_name, has_fp ? "F" : "I", seed);
      end

      foreach (epochs[key]) begin
        fl_epoch e = epochs[key];
        line_data_t line;
        line_poison_t poison;
        string where = $sformatf("line 0x%0h era %0d epoch %0d", e.line, e.era, e.epoch);

        if (e.era != current_era) begin
          last_seq.delete();
          current_era = e.era;
        end
        if (!replay_epoch(e, 1'b1, last_seq, line, poison)) continue;

        if (lost_line.exists((longint'(e.era) << LINE_ADDR_W) | longint'(e.line))) continue;
        if (e.released) begin
          if (e.release_kind inside {HC_WB_DIRTY, HC_RACK_DATA}) begin
            if (e.release_data !== line) begin
              error($sformatf("%s: released data differs from replay (first byte %0d)", where,
                              first_diff(e.release_data, line)));
              dump_epoch(e, line);
            end
            if (e.release_poison !== poison)
              error($sformatf("%s: released poison 0x%0h, expected 0x%0h", where,
                              e.release_poison, poison));
          end else if (line !== e.start_data) begin
            error($sformatf("%s: released clean (%s) but replay changed byte %0d", where,
                            e.release_kind.name(), first_diff(e.start_data, line)));
          end
        end else if (flushed && e.era == era && !era_cut.exists(e.era)) begin
          error($sformatf("%s: never released after the final recall sweep", where));
        end
      end

      if (fp_log_fd != 0) begin
        $fdisplay(fp_log_fd, "end %0d", fp_log_lines);
        $fclose(fp_log_fd);
        fp_log_fd = 0;
      end
      add_drain_triggers();
    endfunction

    // Old value and operand of a scalar FP op, for failure messages
    static function string fp_operands(fl_req r, line_data_t old_image);
      if (!is_fp_op(r.flit.opcode) || r.flit.vec) return "";
      return $sformatf(" (fmt %0d rm %0d ftz 0x%0h, old 0x%0h, operand 0x%0h)", r.flit.fmt,
                       r.flit.rm, r.ftz, old_image[63:0] & ((64'd1 << (8 << r.flit.size)) - 1),
                       r.data[0][63:0] & ((64'd1 << (8 << r.flit.size)) - 1));
    endfunction

    // Details for a failure report
    function void dump_epoch(fl_epoch e, line_data_t replayed);
      $display("  grant at %0d, %0d ops, released %s", e.t_grant, e.ops.size(),
               e.release_kind.name());
      foreach (e.ops[c])
        $display("  cidx %0d: %s sent %0d answered %0d %s operand %0h", c, req_name(e.ops[c]),
                 e.ops[c].t_sent, e.ops[c].t_done, e.ops[c].rsp.status.name(),
                 {e.ops[c].data[1], e.ops[c].data[0]});
      $display("  grant    %0h", e.start_data);
      $display("  replayed %0h", replayed);
      $display("  released %0h", e.release_data);
    endfunction

    static function int first_diff(line_data_t a, line_data_t b);
      for (int i = 0; i < LINE_BYTES; i++) if (a[i*8+:8] !== b[i*8+:8]) return i;
      return -1;
    endfunction
  endclass

endpackage
