// Shared state of the top-level testbench
package fl_tb_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;

  class fl_requester;
    int unsigned rid = 0;
    fl_req pending[$];
    fl_req retried[$];
    int unsigned grants = 0;
    int unsigned outstanding = 0;
    // Requests in flight or retried, kept well below the 255 retried requests allowed
    int unsigned window = 64;
    int unsigned send_pct = 100;
    bit send_while_retrying = 1'b1;
    bit hold_resend = 0;
    int unsigned next_txn = 0;
    int unsigned retry_count = 0;
    int unsigned grant_count = 0;
    int unsigned completed = 0;
    int unsigned last_retry_seq = 0;
    // RETRY flits and resends with a real credit since the last reset. Resends wait here
    // by port order until a later RETRY has counted them.
    int unsigned retries_seen = 0;
    int unsigned resends_counted = 0;
    int unsigned resend_seq[$];

    function new(int unsigned rid);
      this.rid = rid;
    endfunction

    // Keeps retried requests in their original order
    function void add_retried(fl_req r);
      int i = retried.size();
      while (i > 0 && retried[i-1].id > r.id) i--;
      retried.insert(i, r);
    endfunction
  endclass

  class fl_env;
    fl_ref_model model;
    fl_requester requesters[int];
    fl_req outstanding[int];
    bit txn_busy[int];
    longint now = 0;
    int unsigned next_id = 0;
    int unsigned port_seq = 0;
    int unsigned errors = 0;
    int unsigned max_messages = 40;
    string first_error;
    bit trace = 0;

    // Fabric knobs
    int unsigned rsp_credit_pct = 100;
    int unsigned dato_credit_pct = 100;
    int unsigned snp_credit_pct = 100;
    // SNP credits the unit may hold at once, so a withheld supply runs dry quickly
    int unsigned snp_credit_cap = 63;
    snp_flit_t snp_log[$];
    longint snp_log_time[$];
    int unsigned dat_lag_pct = 0;
    int unsigned hdr_lag_pct = 0;
    fl_req staged;

    // Home knobs
    bit home_fixed_latency = 0;
    int unsigned home_latency_min = 20;
    int unsigned home_latency_max = 200;
    int unsigned home_a_ready_pct = 100;
    int unsigned home_c_ready_pct = 100;
    int unsigned home_e_ready_pct = 100;
    int unsigned grant_poison_pct = 0;
    int unsigned grant_error_pct = 0;
    int unsigned core_rate_permille = 0;
    int unsigned core_write_pct = 50;
    int unsigned recall_after_grant_pct = 0;
    int unsigned latency_of_line[line_addr_t];
    bit hold_line[line_addr_t];
    line_poison_t force_poison[line_addr_t];
    int unsigned force_error[line_addr_t];
    bit recall_request[line_addr_t];
    // Cycle the last recall of each line was taken on B
    longint recall_taken[line_addr_t];
    bit home_quiet = 0;
    bit recall_all_request = 0;
    bit stray_recall[line_addr_t];
    bit stray_recalls = 0;
    int unsigned grant_log[$];
    line_addr_t notice_request[$];
    int unsigned notice_flood_pct = 0;
    line_addr_t notice_lines[$];
    line_data_t mem_data[line_addr_t];
    line_poison_t mem_poison[line_addr_t];
    int unsigned e_stall_cycles = 0;
    bit owned_lines[line_addr_t];
    home_c_t c_log[$];
    longint c_log_time[$];
    longint c_log_valid_time[$];
    // The release valid on C at the last edge, if any
    line_addr_t c_valid_line = '0;
    bit c_valid_release = 0;

    // Stretches of RECALL_BOUND cycles or more with C ready low, first and last cycle
    longint c_held_start[$];
    longint c_held_end[$];

    // Recalls taken on B, and whether the home recorded the line as owned then
    line_addr_t recall_log[$];
    longint recall_log_time[$];
    bit recall_log_owned[$];

    // Cycles a recall was held on B, and for each RACK_NOTHELD the cycles its recall was
    // accepted and its acknowledge taken on C
    longint b_held_time[$];
    longint not_held_accepted[$];
    longint not_held_taken[$];
    int unsigned b_held_fewest = 0;
    int unsigned b_held_most = 0;

    // Check the recall bound only on recalls during which C was ready whenever valid
    bit recall_bound_c_ready_only = 0;
    int unsigned cnt_bound_ready = 0;
    int unsigned cnt_bound_stalled = 0;
    int unsigned cnt_bound_unchecked = 0;

    // Link credits the fabric holds
    int unsigned req_credits = 0;
    int unsigned dat_credits = 0;
    int unsigned req_credits_total = 0;
    longint req_first_credit = 0;
    int unsigned dat_credits_total = 0;

    // Output credits of the reset tests. With credit_noise_in_reset the fabric pulses every
    // output credit while the unit is in reset and does not count those pulses. With
    // out_credit_budget_on it gives exactly the budgets, one pulse per cycle from the first
    // cycle after reset, instead of drawing credits by percentage.
    bit credit_noise_in_reset = 0;
    bit out_credit_budget_on = 0;
    int unsigned rsp_budget = 0;
    int unsigned dato_budget = 0;
    int unsigned snp_budget = 0;

    // Flits taken from each output channel since the last reset
    int unsigned rsp_flits = 0;
    int unsigned dato_flits = 0;
    int unsigned snp_flits = 0;

    // Port rules of the first cycles after a reset, checked by fl_tb when a test asks
    bit check_reset_ports = 0;
    int unsigned reset_releases_checked = 0;
    int unsigned reset_b_waiting = 0;

    // Observed counts
    int unsigned cnt_acquire = 0;
    int unsigned cnt_recall = 0;
    int unsigned cnt_evict = 0;
    int unsigned cnt_notice = 0;
    int unsigned cnt_retry = 0;
    int unsigned cnt_commit = 0;
    int unsigned cnt_grant = 0;
    int unsigned cnt_grant_error = 0;
    int unsigned cnt_rsp = 0;
    longint last_rsp_time = 0;
    longint first_rsp_time = 0;
    epoch_t epoch_count = '0;
    int unsigned home_owned = 0;
    int unsigned home_busy = 0;
    longint recall_worst = 0;

    // Grant ack cover counts
    int unsigned cnt_e_stall = 0;
    int unsigned cnt_quick_release = 0;
    int unsigned cnt_id_reuse = 0;

    function new();
      model = new();
    endfunction

    function void error(string msg);
      errors++;
      if (first_error == "") first_error = msg;
      if (errors <= max_messages) $display("ERROR [%0d] %s", now, msg);
    endfunction

    function int unsigned total_errors();
      return errors + model.errors + model.sync.errors;
    endfunction

    function string first_failure();
      if (first_error != "") return first_error;
      return model.first_error != "" ? model.first_error : model.sync.first_error;
    endfunction

    // A recall may be held on B only while the queue of not-held acknowledges is full. Its
    // depth is not given at the ports, but a full queue holds at least one acknowledge whose
    // recall was accepted and whose RACK_NOTHELD has not yet been taken on C.
    function void check_b_holds();
      int unsigned bad = 0;
      b_held_fewest = 0;
      b_held_most = 0;
      foreach (b_held_time[h]) begin
        int unsigned open_count = 0;
        foreach (not_held_accepted[n])
          if (not_held_accepted[n] < b_held_time[h] && not_held_taken[n] >= b_held_time[h])
            open_count++;
        if (h == 0 || open_count < b_held_fewest) b_held_fewest = open_count;
        if (open_count > b_held_most) b_held_most = open_count;
        if (open_count == 0 && bad++ < 4)
          error($sformatf("recall held on B at cycle %0d with no not-held acknowledge outstanding",
                          b_held_time[h]));
      end
      if (b_held_time.size() > 0)
        $display("fl_tb: recall held on B for %0d cycles, with %0d to %0d not-held acknowledges outstanding",
                 b_held_time.size(), b_held_fewest, b_held_most);
    endfunction

    function fl_requester requester(int unsigned rid);
      if (!requesters.exists(rid)) requesters[rid] = new(rid);
      return requesters[rid];
    endfunction

    static function int key(int unsigned rid, int unsigned txn);
      return int'(rid) * 1024 + int'(txn);
    endfunction

    // Queues a request on its requester
    function fl_req submit(fl_req r);
      fl_requester q = requester(r.flit.rid);
      r.id = next_id++;
      r.era = model.era;
      r.t_first = now;
      q.pending.push_back(r);
      return r;
    endfunction

    function int unsigned busy();
      int unsigned n = outstanding.size() + (staged != null);
      foreach (requesters[i]) n += requesters[i].pending.size() + requesters[i].retried.size();
      return n;
    endfunction

    function bit credit_held(int unsigned rid);
      return requesters.exists(rid) && requesters[rid].grants > 0;
    endfunction

    // Everything in flight is lost at a reset
    function void note_reset();
      foreach (outstanding[k]) begin
        outstanding[k].lost = 1'b1;
        model.note_lost(outstanding[k]);
      end
      outstanding.delete();
      txn_busy.delete();

      // A request chosen but not yet sent goes back to its queue
      if (staged != null) begin
        if (staged.flit.credit) staged.lost = 1'b1;
        else requester(staged.flit.rid).pending.push_front(staged);
        staged = null;
      end
      foreach (requesters[i]) begin
        requesters[i].retried.delete();
        requesters[i].grants = 0;
        requesters[i].outstanding = 0;
        requesters[i].retry_count = 0;
        requesters[i].grant_count = 0;
        requesters[i].retries_seen = 0;
        requesters[i].resends_counted = 0;
        requesters[i].resend_seq.delete();
      end
      epoch_count = '0;
      model.add_drain_triggers();
      model.sync.on_reset(now);
      model.note_reset();
    endfunction
  endclass

  fl_env env;

  localparam opcode_e INT_OPS[10] = '{OP_ADD, OP_CLR, OP_XOR, OP_SET, OP_SMIN, OP_SMAX, OP_UMIN,
                                      OP_UMAX, OP_SWAP, OP_CAS};

  // STICKY_SEL holds a requester ID, which is 8 bits in the product and only
  // REQ_W bits at the reduced sizes of the gate-level top.
`ifdef FL_REDUCED_SIZES
  localparam logic [31:0] STICKY_SEL_MASK = 32'(NUM_REQ - 1);
`else
  localparam logic [31:0] STICKY_SEL_MASK = 32'hFF;
`endif

  // APB4 master
  class fl_apb_master;
    localparam int unsigned WAIT_LIMIT = 64;
    virtual fl_tb_if vif;
    int unsigned wait_cycles = 0;
    bit timed_out = 0;

    function new(virtual fl_tb_if vif);
      this.vif = vif;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Setup and access phases, driven after the rising edge
    task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strb : 4'h0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge vif.clk);
        wait_cycles++;
      end while (!vif.pready && wait_cycles < WAIT_LIMIT);
      timed_out = !vif.pready;
      rdata = vif.prdata;
      err = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      if (timed_out) env.error($sformatf("APB access to 0x%03h never completed", addr));
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data, output bit err);
      transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data, output bit err,
               input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, err);
    endtask
  endclass

  // Request builders
  function automatic fl_req make_req(int unsigned rid, opcode_e op, bit fetch, size_e size,
                                     logic [PADDR_W-1:0] addr, bit ordered = 1'b0);
    fl_req r = new();
    r.flit = '0;
    r.flit.opcode = op;
    r.flit.fetch = fetch;
    r.flit.size = size;
    r.flit.rid = req_id_t'(rid);
    r.flit.addr = addr;
    r.flit.ordered = ordered;
    r.data[0] = '0;
    r.data[1] = '0;
    r.poison[0] = '0;
    r.poison[1] = '0;
    return r;
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t b;
    for (int i = 0; i < BEAT_W / 32; i++) b[i*32+:32] = $urandom();
    return b;
  endfunction

  // Small values make compare results and carries more interesting
  function automatic logic [127:0] random_value(int unsigned bytes);
    logic [127:0] v = {$urandom(), $urandom(), $urandom(), $urandom()};
    unique case ($urandom_range(0, 5))
      0: v = '0;
      1: v = '1;
      2: v = 128'($urandom_range(0, 3));
      3: v = ~128'($urandom_range(0, 3));
      4: v = 128'(1) << (8 * bytes - 1);
      default: ;
    endcase
    return bytes == 16 ? v : v & ((128'd1 << (8 * bytes)) - 1);
  endfunction

  function automatic fl_req make_scalar(int unsigned rid, opcode_e op, bit fetch, size_e size,
                                        logic [PADDR_W-1:0] addr, logic [127:0] value,
                                        logic [127:0] swap = '0, bit ordered = 1'b0);
    fl_req r = make_req(rid, op, fetch, size, addr, ordered);
    r.data[0] = {swap, value};
    if (op != OP_CAS) r.data[0][255:128] = '0;
    return r;
  endfunction

  function automatic fl_req make_vec(int unsigned rid, opcode_e op, bit fetch, size_e size,
                                     line_addr_t line, byte_mask_t mask, line_data_t operand,
                                     bit ordered = 1'b0);
    fl_req r = make_req(rid, op, fetch, size, {line, 6'd0}, ordered);
    r.flit.vec = 1'b1;
    r.flit.mask = mask;
    r.data[0] = operand[255:0];
    r.data[1] = operand[511:256];
    return r;
  endfunction

  function automatic byte_mask_t random_element_mask(size_e size);
    byte_mask_t m = '0;
    int unsigned bytes = 1 << size;
    for (int e = 0; e < LINE_BYTES; e += bytes)
      if ($urandom_range(0, 1)) for (int i = 0; i < bytes; i++) m[e+i] = 1'b1;
    if (m == '0) for (int i = 0; i < bytes; i++) m[i] = 1'b1;
    return m;
  endfunction

  // A random well-formed integer op or READ on a line
  function automatic fl_req random_int_op(int unsigned rid, line_addr_t line, bit ordered,
                                          int unsigned vec_pct = 15, int unsigned read_pct = 10);
    opcode_e ops[10] = '{OP_ADD, OP_CLR, OP_XOR, OP_SET, OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX,
                         OP_SWAP, OP_CAS};
    size_e size = size_e'($urandom_range(0, 4));
    int unsigned bytes = 1 << size;
    fl_req r;
    if ($urandom_range(0, 99) < read_pct) begin
      size = size_e'($urandom_range(0, 6));
      bytes = 1 << size;
      r = make_req(rid, OP_READ, 1'($urandom_range(0, 1)), size,
                   {line, 6'(($urandom_range(0, 63) / bytes) * bytes)}, ordered);
    end else if ($urandom_range(0, 99) < vec_pct) begin
      line_data_t operand;
      for (int i = 0; i < LINE_BYTES; i += bytes)
        operand = fl_ref_model::put_bytes(operand, i, bytes, random_value(bytes));
      r = make_vec(rid, ops[$urandom_range(0, 8)], 1'($urandom_range(0, 1)), size, line,
                   random_element_mask(size), operand, ordered);
    end else begin
      opcode_e op = ops[$urandom_range(0, 9)];
      r = make_scalar(rid, op, 1'($urandom_range(0, 1)), size,
                      {line, 6'(($urandom_range(0, 63) / bytes) * bytes)}, random_value(bytes),
                      random_value(bytes), ordered);
    end

    // Fields the opcode does not use must be ignored
    r.flit.fmt = fp_fmt_e'($urandom_range(0, 3));
    r.flit.rm = round_mode_e'($urandom_range(0, 7));
    r.flit.arg = $urandom();
    if (!r.flit.vec) r.flit.mask = {$urandom(), $urandom()};
    return r;
  endfunction

endpackage
