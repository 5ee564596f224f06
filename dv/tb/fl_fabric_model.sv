// Requesters, link credits and response collection on the fabric side

// The models keep their own bookkeeping in variables updated with blocking assignments.
/* verilator lint_off BLKSEQ */
module fl_fabric_model
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  output logic       req_valid_o,
  output req_flit_t  req_flit_o,
  input  logic       req_credit_i,

  output logic       dat_valid_o,
  output dat_flit_t  dat_flit_o,
  input  logic       dat_credit_i,

  input  logic       rsp_valid_i,
  input  rsp_flit_t  rsp_flit_i,
  output logic       rsp_credit_o,

  input  logic       dato_valid_i,
  input  dato_flit_t dato_flit_i,
  output logic       dato_credit_o,

  input  logic       snp_valid_i,
  input  snp_flit_t  snp_flit_i,
  output logic       snp_credit_o
);

  localparam int unsigned OUT_CREDIT_MAX = (1 << OUT_CREDIT_W) - 1;

  int unsigned rsp_given;
  int unsigned dato_given;
  int unsigned snp_given;
  int unsigned rr_next;
  // Rising edges since rst_ni rose, counted up to 2, where the unit leaves reset
  int unsigned edges_since_reset;
  dat_flit_t dat_queue[$];
  fl_req dat_owner[$];
  fl_req beat_wait[$];
  dato_flit_t beat_queue[$];

  // A header with credit 0 gets RETRY at once only when it is ordered and its requester
  // has a retried request unsent. Any other RETRY comes after the hold window. Ingress
  // decides in header order, so the unsent count it used is the RETRY flits already seen
  // less the real resends sent ahead of this header.
  function automatic void check_retry_time(fl_requester q, fl_req r);
    int unsent;
    longint waited = env.now - r.t_sent;
    int unsigned window;
    while (q.resend_seq.size() > 0 && q.resend_seq[0] < r.port_seq) begin
      void'(q.resend_seq.pop_front());
      q.resends_counted++;
    end
    unsent = int'(q.retries_seen) - int'(q.resends_counted);
    q.retries_seen++;
    if (r.flit.ordered && unsent > 0) return;

    // A CTRL write near the header's arrival may or may not apply to it
    window = env.model.shortest_hold_window(r.t_sent - 2, env.now);
    if (waited < longint'(window))
      env.error($sformatf("RETRY for rid %0d txn %0d %0d cycles after its header, inside a hold window of %0d, with %0d retried requests of the requester unsent",
                          r.flit.rid, r.flit.txn, waited, window, unsent));
  endfunction

  // Response handling
  function automatic void finish(fl_req r);
    fl_requester q = env.requester(r.flit.rid);
    r.done = 1'b1;
    r.t_done = env.now;
    env.outstanding.delete(fl_env::key(r.flit.rid, r.flit.txn));
    env.txn_busy.delete(fl_env::key(r.flit.rid, r.flit.txn));
    if (q.outstanding > 0) q.outstanding--;
    q.completed++;
    env.cnt_rsp++;
    if (env.first_rsp_time == 0) env.first_rsp_time = env.now;
    env.last_rsp_time = env.now;
    env.model.note_response(r, r.flit.credit && !r.credit_forged, env.now);
  endfunction

  function automatic void take_rsp(rsp_flit_t f);
    fl_requester q;
    fl_req r;
    int k = fl_env::key(f.rid, f.txn);

    if (f.credit_grant) begin
      q = env.requester(f.rid);
      env.grant_log.push_back(f.rid);
      q.grants++;
      q.grant_count++;
    end

    if (f.kind == RSP_CREDIT) begin
      rsp_flit_t bare = '0;
      bare.kind = RSP_CREDIT;
      bare.rid = f.rid;
      bare.credit_grant = 1'b1;
      if (f != bare) env.error($sformatf("CREDIT flit to rid %0d with other fields set", f.rid));
    end else if (!env.outstanding.exists(k)) begin
      env.error($sformatf("%s for rid %0d txn %0d, which is not outstanding", f.kind.name(),
                          f.rid, f.txn));
    end else begin
      r = env.outstanding[k];
      if (f.kind == RSP_RETRY) begin
        q = env.requester(f.rid);
        if (f.status != ST_OK || f.beats != 0 || f.flags != '0 || f.epoch != '0 || f.cidx != '0)
          env.error($sformatf("RETRY for rid %0d txn %0d has status %s beats %0d epoch %0d cidx %0d",
                              f.rid, f.txn, f.status.name(), f.beats, f.epoch, f.cidx));
        if (r.flit.credit)
          env.error($sformatf("RETRY for rid %0d txn %0d, a resend with a granted credit", f.rid,
                              f.txn));
        if (env.model.ingress_verdict(r, 1'b0) != IV_EXECUTE)
          env.error($sformatf("RETRY for rid %0d txn %0d, which ingress must refuse", f.rid, f.txn));
        if (!r.flit.credit) check_retry_time(q, r);
        if (q.retry_count > 0 && r.port_seq < q.last_retry_seq)
          env.error($sformatf("RETRY flits of rid %0d out of request order", f.rid));
        q.last_retry_seq = r.port_seq;
        if (r.retries == 0) r.t_retry = env.now;
        r.retries++;
        env.cnt_retry++;
        q = env.requester(f.rid);
        q.retry_count++;
        env.outstanding.delete(k);
        if (q.outstanding > 0) q.outstanding--;
        r.sent = 1'b0;
        q.add_retried(r);
      end else if (f.kind == RSP_COMP) begin
        env.model.note_rsp_flit(r, r.flit.credit && !r.credit_forged);
        r.rsp = f;
        r.t_rsp = env.now;
        r.beats_seen = 0;
        r.rsp_data[0] = '0;
        r.rsp_data[1] = '0;
        r.rsp_poison[0] = '0;
        r.rsp_poison[1] = '0;
        if (f.beats == 0) finish(r);
        else beat_wait.push_back(r);
      end else begin
        env.error($sformatf("RSP flit of unknown kind %0d", f.kind));
      end
    end

    // A grant may overtake its RETRY, never an unrelated request
    if (f.credit_grant) begin
      q = env.requester(f.rid);
      if (q.grants > q.retried.size() + q.outstanding)
        env.error($sformatf("credit grant to rid %0d, which has %0d granted and %0d retried",
                            f.rid, q.grants, q.retried.size()));
    end
  endfunction

  // Fetch beats follow their responses in order
  function automatic void match_beats();
    while (beat_wait.size() > 0 && beat_queue.size() > 0) begin
      fl_req r = beat_wait[0];
      dato_flit_t b = beat_queue.pop_front();
      bit last_expected = r.beats_seen + 1 == r.rsp.beats;
      if (b.rid != r.flit.rid)
        env.error($sformatf("DAT out beat for rid %0d while rid %0d txn %0d waits for data", b.rid,
                            r.flit.rid, r.flit.txn));
      if (b.last != last_expected)
        env.error($sformatf("DAT out beat %0d of rid %0d txn %0d has last=%0d", r.beats_seen,
                            r.flit.rid, r.flit.txn, b.last));
      r.rsp_data[r.beats_seen] = b.data;
      r.rsp_poison[r.beats_seen] = b.poison;
      r.beats_seen++;
      if (r.beats_seen == r.rsp.beats) begin
        void'(beat_wait.pop_front());
        finish(r);
      end
    end
  endfunction

  // Picks the next request for the REQ channel
  function automatic fl_req pick_request();
    int ids[$];
    int n;
    foreach (env.requesters[i]) ids.push_back(i);
    n = ids.size();
    for (int j = 0; j < n; j++) begin
      fl_requester q = env.requesters[ids[(rr_next+j)%n]];
      fl_req r = null;
      if (q.retried.size() > 0 && q.grants > 0 && !q.hold_resend) begin
        r = q.retried.pop_front();
        q.grants--;
        r.flit.credit = 1'b1;
      end else if (q.pending.size() > 0 && q.outstanding + q.retried.size() < q.window &&
                   (q.send_while_retrying || q.retried.size() == 0) &&
                   $urandom_range(0, 99) < q.send_pct) begin
        int unsigned txn = q.next_txn;
        int tries = 0;
        while (env.txn_busy.exists(fl_env::key(q.rid, txn)) && tries < 1024) begin
          txn = (txn + 1) % 1024;
          tries++;
        end
        if (tries >= 1024) continue;
        r = q.pending.pop_front();
        r.flit.txn = txn_id_t'(txn);
        env.txn_busy[fl_env::key(q.rid, txn)] = 1'b1;
        q.next_txn = (txn + 1) % 1024;
      end
      if (r != null) begin
        rr_next = (rr_next + j + 1) % n;
        return r;
      end
    end
    return null;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
      req_flit_o <= '0;
      dat_valid_o <= 1'b0;
      dat_flit_o <= '0;
      rsp_credit_o <= env.credit_noise_in_reset;
      dato_credit_o <= env.credit_noise_in_reset;
      snp_credit_o <= env.credit_noise_in_reset;
      edges_since_reset = 0;
      env.rsp_flits = 0;
      env.dato_flits = 0;
      env.snp_flits = 0;
      env.req_credits = 0;
      env.dat_credits = 0;
      env.req_credits_total = 0;
      env.dat_credits_total = 0;
      rsp_given = 0;
      rr_next = 0;
      dato_given = 0;
      snp_given = 0;
      dat_queue.delete();
      dat_owner.delete();
      beat_wait.delete();
      beat_queue.delete();
    end else begin
      if (edges_since_reset < 2) edges_since_reset++;

      // Link credits from the unit
      env.model.sync.now = env.now;
      if (req_credit_i) begin
        env.req_credits++;
        if (env.req_credits_total == 0) begin
          env.req_first_credit = env.now;
          env.model.sync.note_out_of_reset(env.now);
        end
        env.req_credits_total++;
        if (env.req_credits > REQ_CREDITS)
          env.error($sformatf("REQ credits held by the fabric exceed %0d", REQ_CREDITS));
      end
      if (dat_credit_i) begin
        env.dat_credits++;
        env.dat_credits_total++;
        if (env.dat_credits > DAT_CREDITS)
          env.error($sformatf("DAT credits held by the fabric exceed %0d", DAT_CREDITS));
      end

      // Flits from the unit
      if (rsp_valid_i) begin
        if (rsp_given == 0) env.error("RSP flit sent without a credit");
        else rsp_given--;
        env.rsp_flits++;
        if (env.trace)
          $display("[%0d] RSP %s rid %0d txn %0d %s epoch %0d cidx %0d beats %0d grant %0d", env.now,
                   rsp_flit_i.kind.name(), rsp_flit_i.rid, rsp_flit_i.txn, rsp_flit_i.status.name(),
                   rsp_flit_i.epoch, rsp_flit_i.cidx, rsp_flit_i.beats, rsp_flit_i.credit_grant);
        take_rsp(rsp_flit_i);
      end
      if (dato_valid_i) begin
        if (dato_given == 0) env.error("DAT out flit sent without a credit");
        else dato_given--;
        env.dato_flits++;
        beat_queue.push_back(dato_flit_i);
      end
      if (snp_valid_i) begin
        if (snp_given == 0) env.error("SNP flit sent without a credit");
        else snp_given--;
        env.snp_flits++;
        if (!env.model.mon_present && !env.model.bar_present)
          env.error($sformatf("wake of kind %s with no barrier or monitor in the build",
                              snp_flit_i.kind.name()));
        if (env.trace)
          $display("[%0d] SNP %s line 0x%0h barrier %0d generation %0d timed_out %0d targets %0h",
                   env.now, snp_flit_i.kind.name(), snp_flit_i.line, snp_flit_i.barrier,
                   snp_flit_i.generation, snp_flit_i.timed_out, snp_flit_i.targets);
        env.snp_log.push_back(snp_flit_i);
        env.snp_log_time.push_back(env.now);
        env.model.sync.on_wake(snp_flit_i, env.now);
      end
      match_beats();

      // Credits to the unit
      rsp_credit_o <= 1'b0;
      dato_credit_o <= 1'b0;
      snp_credit_o <= 1'b0;
      if (env.credit_noise_in_reset && edges_since_reset < 2) begin
        // The unit samples these at or before the edge that ends its reset, so they count
        // for nothing
        rsp_credit_o <= 1'b1;
        dato_credit_o <= 1'b1;
        snp_credit_o <= 1'b1;
      end else if (env.out_credit_budget_on) begin
        if (env.rsp_budget > 0 && rsp_given < OUT_CREDIT_MAX) begin
          rsp_credit_o <= 1'b1;
          rsp_given++;
          env.rsp_budget--;
        end
        if (env.dato_budget > 0 && dato_given < OUT_CREDIT_MAX) begin
          dato_credit_o <= 1'b1;
          dato_given++;
          env.dato_budget--;
        end
        if (env.snp_budget > 0 && snp_given < OUT_CREDIT_MAX) begin
          snp_credit_o <= 1'b1;
          snp_given++;
          env.snp_budget--;
        end
      end else begin
        if (rsp_given < OUT_CREDIT_MAX && $urandom_range(0, 99) < env.rsp_credit_pct) begin
          rsp_credit_o <= 1'b1;
          rsp_given++;
        end
        if (dato_given < OUT_CREDIT_MAX && $urandom_range(0, 99) < env.dato_credit_pct) begin
          dato_credit_o <= 1'b1;
          dato_given++;
        end
        // SNP credits start with the first REQ credit, because pulses while the unit is still
        // in reset are lost and a small cap would then run dry for good
        if (snp_given < OUT_CREDIT_MAX && snp_given < env.snp_credit_cap &&
            env.req_credits_total > 0 && $urandom_range(0, 99) < env.snp_credit_pct) begin
          snp_credit_o <= 1'b1;
          snp_given++;
        end
      end

      // Request headers. The next request is chosen early, so its operand beats can go
      // ahead of its header.
      if (env.staged == null) begin
        env.staged = pick_request();
        if (env.staged != null)
          for (int b = 0; b < req_beats(env.staged.flit); b++) begin
            dat_queue.push_back({env.staged.data[b], env.staged.poison[b]});
            dat_owner.push_back(b == req_beats(env.staged.flit) - 1 ? env.staged : null);
          end
      end
      req_valid_o <= 1'b0;
      if (env.staged != null && env.req_credits > 0 && $urandom_range(0, 99) >= env.hdr_lag_pct)
      begin
        automatic fl_req r = env.staged;
        automatic fl_requester q = env.requester(r.flit.rid);
        env.staged = null;
        env.req_credits--;
        req_valid_o <= 1'b1;
        req_flit_o <= r.flit;
        if (env.trace) $display("[%0d] REQ %s", env.now + 1, fl_ref_model::req_name(r));
        r.sent = 1'b1;
        r.sends++;
        r.t_sent = env.now + 1;
        r.port_seq = env.port_seq++;
        r.era = env.model.era;
        if (r.flit.credit && !r.credit_forged) q.resend_seq.push_back(r.port_seq);
        env.model.sync.on_request(r.flit, r.t_sent);
        q.outstanding++;
        if (env.outstanding.exists(fl_env::key(r.flit.rid, r.flit.txn)))
          env.error($sformatf("testbench reused rid %0d txn %0d", r.flit.rid, r.flit.txn));
        env.outstanding[fl_env::key(r.flit.rid, r.flit.txn)] = r;
      end

      // Operand beats
      dat_valid_o <= 1'b0;
      if (env.dat_credits > 0 && dat_queue.size() > 0 && $urandom_range(0, 99) >= env.dat_lag_pct) begin
        env.dat_credits--;
        dat_valid_o <= 1'b1;
        dat_flit_o <= dat_queue.pop_front();
        if (dat_owner[0] != null) dat_owner[0].t_beats = env.now + 1;
        void'(dat_owner.pop_front());
      end
    end
  end

endmodule
