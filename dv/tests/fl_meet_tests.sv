// Top-level tests of requests that meet on one line, register or queue
package fl_meet_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_sync_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_sync_tests_pkg::*;
  import fl_port_tests_pkg::*;

  // One element of a lane-wise FP case, result by hand
  typedef struct {
    logic [63:0] line_value;
    logic [63:0] operand;
    logic [63:0] result;
    fp_flags_t   flags;
  } lane_case_t;

  // Lane-wise FP request and its expected line
  class fl_lane_check;
    fl_req op;
    fl_req read;
    line_data_t image;
    line_data_t expected;
    fp_flags_t flags;
    string what;
  endclass

  class fl_meet_tests extends fl_port_tests;
    localparam int unsigned NUM_SOURCES = 3;
    localparam int unsigned SRC_INGRESS = 0;
    localparam int unsigned SRC_PIPE = 1;
    localparam int unsigned SRC_HOME = 2;

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Common steps

    task write_ftz(logic [3:0] value);
      wait_idle();
      write_reg(REG_FTZ, {28'd0, value});
    endtask

    task read_error_log(output logic [31:0] status, output logic [31:0] info,
                        output line_addr_t line, output logic [31:0] total);
      logic [31:0] low;
      logic [31:0] high;
      cycles(4);
      read_reg(REG_ERR_STATUS, status);
      read_reg(REG_ERR_INFO, info);
      read_reg(REG_ERR_LINE_LO, low);
      read_reg(REG_ERR_LINE_HI, high);
      read_reg(REG_ERR_COUNT, total);
      line = line_addr_t'({high[9:0], low});
    endtask

    function bit overlaps(int unsigned offset, int unsigned bytes, int unsigned chunk);
      return offset < 8 * chunk + 8 && offset + bytes > 8 * chunk;
    endfunction

    // Error log: reports of several units in one cycle

    line_addr_t poisoned_line;
    int unsigned trial_count = 0;

    // Each source taking part reports one error, at its own cycle after a common start. The
    // trial returns the cycle each error showed at the ports and the source the log captured.
    task error_trial(bit use_ingress, bit use_pipe, bit use_home, int at_ingress, int at_pipe,
                     int at_home, output longint seen[NUM_SOURCES], output int captured);
      fl_req refused = null;
      fl_req poisoned = null;
      fl_req head = null;
      line_addr_t home_line = line_at(31000 + trial_count);
      line_addr_t refused_line = line_at(30500 + trial_count % 97);
      line_addr_t logged_line;
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] total;
      int unsigned expected = 32'(use_ingress) + 32'(use_pipe) + 32'(use_home);
      longint start;
      trial_count++;
      foreach (seen[s]) seen[s] = -1;
      captured = -1;
      clear_error_log();

      // Grant error held until its cycle
      if (use_home) begin
        int unsigned acquires = env.cnt_acquire;
        env.hold_line[home_line] = 1'b1;
        env.latency_of_line[home_line] = 20;
        env.force_error[home_line] = 1;
        head = submit(make_scalar(23, OP_ADD, 1'b1, SZ_8, {home_line, 6'd0}, 128'h1));
        while (env.cnt_acquire == acquires) @(posedge vif.clk);
        cycles(30);
      end

      start = env.now + 16;
      fork
        if (use_ingress) begin
          wait_until(start + at_ingress);
          refused = submit(make_scalar(21, OP_ADD, 1'b1, SZ_8, {refused_line, 6'd4}, 128'h1));
        end
        if (use_pipe) begin
          wait_until(start + at_pipe);
          poisoned = submit(make_scalar(22, OP_ADD, 1'b1, SZ_8, {poisoned_line, 6'd0}, 128'h1));
        end
        if (use_home) begin
          wait_until(start + at_home);
          env.hold_line.delete(home_line);
        end
      join
      wait_idle();
      if (head != null) wait_done(head);

      // Cycles at the ports
      if (refused != null) begin
        seen[SRC_INGRESS] = refused.t_complete();
        expect_status(refused, ST_ERR_UNSUPPORTED);
      end
      if (poisoned != null) begin
        seen[SRC_PIPE] = poisoned.t_complete();
        expect_status(poisoned, ST_ERR_POISON);
      end
      if (head != null) begin
        expect_status(head, ST_ERR_HOME);
        foreach (env.model.grant_errors[i])
          if (env.model.grant_errors[i].line == home_line) seen[SRC_HOME] = env.model.grant_errors[i].t;
      end

      // Count and captured fields
      read_error_log(status, info, logged_line, total);
      if (total != expected || status[1:0] != {expected > 1, 1'b1})
        env.error($sformatf("trial %0d: ERR_COUNT %0d and ERR_STATUS 0x%0h after %0d errors reported at %0d, %0d and %0d",
                            trial_count, total, status, expected, seen[SRC_INGRESS],
                            seen[SRC_PIPE], seen[SRC_HOME]));
      if (refused != null && info[3:0] == ERRC_UNSUPPORTED) captured = SRC_INGRESS;
      if (poisoned != null && info[3:0] == ERRC_POISON_LINE) captured = SRC_PIPE;
      if (head != null && info[3:0] == ERRC_HOME_GRANT) captured = SRC_HOME;
      unique case (captured)
        SRC_INGRESS:
          if (info[15:8] != 8'd21 || info[25:16] != 10'(refused.flit.txn) || logged_line != refused_line)
            env.error($sformatf("trial %0d: ERR_INFO 0x%08h line 0x%0h, captured refusal was rid 21 txn %0d line 0x%0h",
                                trial_count, info, logged_line, refused.flit.txn, refused_line));
        SRC_PIPE:
          if (info[15:8] != 8'd22 || info[25:16] != 10'(poisoned.flit.txn) ||
              logged_line != poisoned_line)
            env.error($sformatf("trial %0d: ERR_INFO 0x%08h line 0x%0h, captured poisoned line was rid 22 txn %0d line 0x%0h",
                                trial_count, info, logged_line, poisoned.flit.txn, poisoned_line));
        SRC_HOME:
          if (info[15:8] != 8'd23 || info[25:16] != 10'(head.flit.txn) || logged_line != home_line)
            env.error($sformatf("trial %0d: ERR_INFO 0x%08h line 0x%0h, captured grant error was rid 23 txn %0d line 0x%0h",
                                trial_count, info, logged_line, head.flit.txn, home_line));
        default:
          env.error($sformatf("trial %0d: ERR_INFO 0x%08h names no error of the trial", trial_count,
                              info));
      endcase
      if (vif.irq !== 1'b1)
        env.error($sformatf("trial %0d: irq_o low with an error captured and IRQ_ENABLE set",
                            trial_count));
    endtask

    // Two sources swept across each other. The first is captured while the second comes late
    // enough, and the second once it comes early enough, so the outcome must switch once along
    // the sweep.
    task sweep_pair(int unsigned first, int unsigned second, int low, int high);
      string names[NUM_SOURCES] = '{"ingress", "pipeline", "home"};
      int first_won[longint];
      int second_won[longint];
      longint earliest_first = 1000;
      longint last_second = -1000;
      for (int delta = low; delta <= high; delta++) begin
        longint seen[NUM_SOURCES];
        int captured;
        int at[NUM_SOURCES] = '{0, 0, 0};
        longint offset;
        at[second] = delta;
        error_trial(first == SRC_INGRESS || second == SRC_INGRESS,
                    first == SRC_PIPE || second == SRC_PIPE,
                    first == SRC_HOME || second == SRC_HOME, at[SRC_INGRESS], at[SRC_PIPE],
                    at[SRC_HOME], seen, captured);
        offset = seen[second] - seen[first];
        if (captured == int'(first)) begin
          first_won[offset]++;
          if (offset < earliest_first) earliest_first = offset;
        end else if (captured == int'(second)) begin
          second_won[offset]++;
          if (offset > last_second) last_second = offset;
        end
      end
      $display("fl_tb: %s against %s: %s captured up to offset %0d, %s from offset %0d",
               names[first], names[second], names[second], last_second, names[first],
               earliest_first);
      if (first_won.size() == 0 || second_won.size() == 0)
        env.error($sformatf("%s against %s: the sweep did not see both captures", names[first],
                            names[second]));
      if (last_second >= earliest_first) begin
        foreach (first_won[k])
          $display("fl_tb:   %s %0d cycles after %s: %s captured", names[second], k, names[first],
                   names[first]);
        foreach (second_won[k])
          $display("fl_tb:   %s %0d cycles after %s: %s captured", names[second], k, names[first],
                   names[second]);
        env.error($sformatf("%s against %s: %s captured at offset %0d but %s at offset %0d",
                            names[first], names[second], names[second], last_second,
                            names[first], earliest_first));
      end
    endtask

    task test_meet_err_log_same_cycle();
      longint seen[NUM_SOURCES];
      int captured;
      int counts[4] = '{0, 0, 0, 0};
      start_test();
      write_reg(REG_IRQ_ENABLE, 1);

      // Owned line, first chunk poisoned
      poisoned_line = line_at(30000);
      env.force_poison[poisoned_line] = 8'h01;
      void'(submit(make_scalar(22, OP_ADD, 1'b0, SZ_8, {poisoned_line, 6'd8}, 128'h1)));
      wait_idle();

      sweep_pair(SRC_INGRESS, SRC_PIPE, -16, 14);
      sweep_pair(SRC_INGRESS, SRC_HOME, -12, 14);
      sweep_pair(SRC_PIPE, SRC_HOME, -8, 18);

      // All three near each other
      for (int trial = 0; trial < 40; trial++) begin
        error_trial(1'b1, 1'b1, 1'b1, $urandom_range(0, 8), $urandom_range(0, 4),
                    $urandom_range(0, 12), seen, captured);
        counts[captured + 1]++;
      end
      $display("fl_tb: three errors per trial: ingress captured %0d, pipeline %0d, home %0d, none %0d",
               counts[1], counts[2], counts[3], counts[0]);
      clear_error_log();
      cycles(3);
      if (vif.irq !== 1'b0) env.error("irq_o still set after ERR_STATUS was cleared");
      finish_test();
    endtask

    // Credit grants while the fabric holds back every output credit

    // Ordered streams of six requesters against pinned trackers
    task retried_streams(int unsigned base, output fl_req stream[$]);
      stream.delete();
      for (int i = 0; i < 10; i++)
        for (int rid = 2; rid <= 7; rid++) begin
          line_addr_t line = line_at(base + $urandom_range(0, 7));
          bit ordered = rid != 7 && $urandom_range(0, 9) < 8;
          fl_req r;
          if (fp_built() && $urandom_range(0, 3) == 0) r = random_fp_op(rid, line, ordered, 20);
          else r = random_int_op(rid, line, ordered, 20, 10);
          stream.push_back(submit(r));
        end
    endtask

    task check_stream_order(fl_req stream[$]);
      for (int rid = 2; rid <= 6; rid++) begin
        fl_req last = null;
        foreach (stream[i]) begin
          fl_req r = stream[i];
          if (r.flit.rid != req_id_t'(rid) || !r.flit.ordered || !r.done) continue;
          if (env.model.ingress_verdict(r, r.flit.credit) != IV_EXECUTE) continue;
          if (last != null && r.t_rsp < last.t_rsp)
            env.error($sformatf("rid %0d: ordered %s answered at %0d before %s at %0d", rid,
                                fl_ref_model::req_name(r), r.t_rsp, fl_ref_model::req_name(last),
                                last.t_rsp));
          last = r;
        end
      end
    endtask

    function int unsigned retried_requesters();
      int unsigned n = 0;
      for (int rid = 2; rid <= 7; rid++) if (env.requester(rid).retry_count > 0) n++;
      return n;
    endfunction

    task test_meet_grants_rsp_held();
      fl_req pinned[$];
      fl_req stream[$];
      fl_req after[$];
      logic [31:0] value;
      int unsigned retries_before;
      env.out_credit_budget_on = 1'b1;
      set_budgets(0, 0, 0);
      start_test();
      write_reg(REG_CTRL, 8);

      // Each round starts from a reset, so the unit holds no output credit
      for (int round = 0; round < 3; round++) begin
        if (round > 0) begin
          env.out_credit_budget_on = 1'b1;
          set_budgets(0, 0, 0);
          reset_unit();
          cycles(30);
          write_reg(REG_CTRL, 8);
        end
        pinned.delete();
        pin_trackers(1, 1'b0, pinned, 32000 + 100 * round);
        for (int rid = 2; rid <= 7; rid++) begin
          env.requester(rid).retry_count = 0;
          env.requester(rid).grant_count = 0;
        end
        retried_streams(32500 + 100 * round, stream);
        cycles(400);
        release_holds();
        cycles(400);

        // Round 2 lets a few RSP flits out, so some RETRY flits are seen, and then resets the
        // unit with the other RETRY flits and the grants still waiting for RSP
        if (round == 2) begin
          int unsigned seen_before = env.cnt_retry;
          set_budgets(12, 0, 0);
          cycles(100);
          $display("fl_tb: round 2: %0d RETRY flits among 12 RSP flits before the reset",
                   env.cnt_retry - seen_before);
          if (env.cnt_retry == seen_before)
            env.error("round 2: no RETRY flit left before the reset");
          foreach (env.requesters[rid]) env.requesters[rid].pending.delete();
          reset_unit();
          env.out_credit_budget_on = 1'b0;
          env.rsp_credit_pct = 100;
          env.dato_credit_pct = 100;
          cycles(30);
          read_reg(REG_CNT_RETRY, value);
          if (value != 0) env.error($sformatf("CNT_RETRY reads %0d after the reset", value));
          retries_before = env.cnt_retry;
          for (int i = 0; i < 24; i++)
            after.push_back(submit(make_scalar(2 + i % 3, OP_ADD, 1'(i % 2), SZ_8,
                                               {line_at(32900 + i % 5), 6'(8 * (i % 8))},
                                               128'(i + 1), '0, i % 3 != 2)));
          wait_idle();
          if (env.cnt_retry != retries_before)
            env.error($sformatf("%0d RETRY flits after the reset with every tracker free",
                                env.cnt_retry - retries_before));
          foreach (after[i]) expect_status(after[i], ST_OK);
          break;
        end

        // Credits back slowly or in bursts
        env.out_credit_budget_on = 1'b0;
        if (round == 0) begin
          env.rsp_credit_pct = 4;
          env.dato_credit_pct = 4;
        end else begin
          for (int burst = 0; burst < 12; burst++) begin
            env.rsp_credit_pct = 0;
            env.dato_credit_pct = 0;
            cycles(150);
            env.rsp_credit_pct = 40;
            env.dato_credit_pct = 40;
            cycles(40);
          end
          env.rsp_credit_pct = 100;
          env.dato_credit_pct = 100;
        end
        wait_idle();
        check_stream_order(stream);
        $display("fl_tb: round %0d: %0d requesters retried while the unit held no RSP credit",
                 round, retried_requesters());
        if (retried_requesters() < 4)
          env.error($sformatf("round %0d: only %0d requesters were retried", round,
                              retried_requesters()));
        env.rsp_credit_pct = 100;
        env.dato_credit_pct = 100;
      end
      finish_test();
    endtask

    // 128-bit compare-and-swap chains beside lane-wise adds on one line

    function logic [127:0] random_wide();
      return {$urandom(), $urandom(), $urandom(), $urandom()};
    endfunction

    // A mask of elements of the given size that keeps clear of the 16-byte blocks in avoid
    function byte_mask_t mask_without(size_e size, byte_mask_t avoid);
      byte_mask_t m;
      do begin
        m = random_element_mask(size) & ~avoid;
      end while (m == '0);
      return m;
    endfunction

    task test_meet_cas128_lane_adds();
      line_addr_t line = line_at(33500);
      line_data_t image;
      fl_req chain_cas[$];
      fl_req failing_cas[$];
      int unsigned ok = 0;
      start_test();
      for (int i = 0; i < LINE_W / 32; i++) image[i*32+:32] = $urandom();
      void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, '1, image)));
      wait_idle();

      for (int round = 0; round < 32; round++) begin
        int unsigned first = 16 * (round % 4);
        int unsigned second = first ^ 16;
        byte_mask_t first_block = byte_mask_t'(16'hFFFF) << first;
        byte_mask_t second_block = byte_mask_t'(16'hFFFF) << second;
        byte_mask_t chains = first_block | second_block;
        logic [127:0] value[2];
        int unsigned gap = round % 8;
        value[0] = fl_ref_model::get_bytes(image, first, 16);
        value[1] = fl_ref_model::get_bytes(image, second, 16);

        for (int step = 0; step < 8; step++) begin
          logic [127:0] next = random_wide();
          logic [127:0] other = random_wide();
          line_data_t operand;
          size_e size;
          fl_req r;

          // Two chains, one requester each
          r = make_scalar(1, OP_CAS, 1'($urandom_range(0, 1)), SZ_16, {line, 6'(first)},
                          value[0], next, 1'($urandom_range(0, 1)));
          chain_cas.push_back(submit(r));
          value[0] = next;
          r = make_scalar(6, OP_CAS, 1'($urandom_range(0, 1)), SZ_16, {line, 6'(second)},
                          value[1], other, 1'($urandom_range(0, 1)));
          chain_cas.push_back(submit(r));
          value[1] = other;

          // Zero adds through the chained bytes
          for (int i = 0; i < LINE_W / 32; i++) operand[i*32+:32] = $urandom();
          operand = fl_ref_model::put_bytes(operand, first, 16, '0);
          if ($urandom_range(0, 1))
            void'(submit(make_vec(1, OP_ADD, 1'($urandom_range(0, 1)), SZ_16, line,
                                  mask_without(SZ_16, chains) | first_block, operand)));
          operand = fl_ref_model::put_bytes(operand, second, 16, '0);
          if ($urandom_range(0, 1))
            void'(submit(make_vec(6, OP_ADD, 1'($urandom_range(0, 1)), SZ_8, line,
                                  mask_without(SZ_8, chains) | second_block, operand)));

          // Others on the rest of the line
          size = size_e'($urandom_range(0, 3));
          void'(submit(make_vec(2, INT_OPS[$urandom_range(0, 7)], 1'($urandom_range(0, 1)), size,
                                line, mask_without(size, chains), operand)));
          if ($urandom_range(0, 2) == 0)
            void'(submit(make_scalar(3, OP_ADD, 1'b1, SZ_16, {line, 6'(first)}, '0)));
          if ($urandom_range(0, 2) == 0)
            void'(submit(make_req(3, OP_READ, 1'b1, size_e'($urandom_range(4, 6)),
                                  {line, 6'(0)})));
          if ($urandom_range(0, 3) == 0) begin
            r = make_scalar(4, OP_CAS, 1'b1, SZ_16, {line, 6'(second)}, value[1] ^ 128'h1, '0);
            failing_cas.push_back(submit(r));
          end
          if (fp_built() && $urandom_range(0, 1))
            void'(submit(make_fp_vec(5, OP_FADD, 1'($urandom_range(0, 1)), FMT_FP64,
                                     round_mode_e'($urandom_range(0, 4)), line,
                                     mask_without(SZ_8, chains), fp_image(FMT_FP64))));
          if (round % 8 == 7 && step == 4) env.recall_request[line] = 1'b1;
          cycles(gap);
        end
        wait_idle();
        image = '0;
        begin
          fl_req probe = submit(make_req(3, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
          wait_done(probe);
          image = {probe.rsp_data[1], probe.rsp_data[0]};
        end
        if (fl_ref_model::get_bytes(image, first, 16) != value[0] ||
            fl_ref_model::get_bytes(image, second, 16) != value[1])
          env.error($sformatf("round %0d: chained bytes hold 0x%032h and 0x%032h, expected 0x%032h and 0x%032h",
                              round, fl_ref_model::get_bytes(image, first, 16),
                              fl_ref_model::get_bytes(image, second, 16), value[0], value[1]));
      end
      foreach (chain_cas[i]) begin
        expect_status(chain_cas[i], ST_OK);
        if (chain_cas[i].rsp.status == ST_OK) ok++;
      end
      foreach (failing_cas[i]) expect_status(failing_cas[i], ST_CAS_FAIL);
      $display("fl_tb: %0d of %0d chained CAS succeeded, %0d meant to fail", ok, chain_cas.size(),
               failing_cas.size());
      finish_test();
    endtask

    // Grant errors under ordered streams and same-line chains

    task test_meet_grant_error_stream();
      localparam int unsigned BARRIER = 60;
      fl_req r;
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] total;
      line_addr_t logged;
      int unsigned arrivals = 0;
      sync_start(1'b1, 1'b1);
      run_and_wait(bar_init(1, BARRIER, 1000, 0));

      for (int round = 0; round < 8; round++) begin
        line_addr_t x = line_at(34000 + 10 * round);
        line_addr_t y = line_at(34001 + 10 * round);
        line_addr_t z = line_at(34002 + 10 * round);
        int unsigned acquires = env.cnt_acquire;
        bit stream_heads = round % 2 == 0;
        fl_req head;
        fl_req doomed[$];
        fl_req fine[$];
        fl_req arm;
        fl_req late;
        longint t_error = -1;
        int from;
        int found;
        clear_error_log();
        env.latency_of_line[x] = 90;
        env.latency_of_line[y] = 20;
        env.force_error[x] = 1;

        // Acquiring request, the stream's own in even rounds
        if (stream_heads) head = make_scalar(2, OP_ADD, 1'b1, SZ_8, {x, 6'd0}, 128'h1, '0, 1'b1);
        else head = make_scalar(3, OP_XOR, 1'b0, SZ_4, {x, 6'd4}, 128'h3);
        doomed.push_back(submit(head));
        while (env.cnt_acquire == acquires) @(posedge vif.clk);

        if (!stream_heads)
          doomed.push_back(submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {x, 6'd0}, 128'h1, '0, 1'b1)));
        fine.push_back(submit(bar_arrive(2, BARRIER, 16'd0, 1'b1)));
        arrivals++;
        arm = submit(mon_req(2, OP_MON_ARM, z, 1'b1));
        fine.push_back(arm);
        fine.push_back(submit(make_scalar(2, OP_SWAP, 1'b1, SZ_4, {y, 6'd8}, 128'(round), '0,
                                          1'b1)));
        doomed.push_back(submit(make_req(2, OP_READ, 1'b1, SZ_16, {x, 6'd16}, 1'b1)));
        fine.push_back(submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {y, 6'd0}, 128'h5, '0, 1'b1)));
        fine.push_back(submit(mon_req(2, OP_MON_DISARM, line_at(34009), 1'b1)));

        // Same-line chain of other requesters
        doomed.push_back(submit(make_scalar(3, OP_CAS, 1'b1, SZ_16, {x, 6'd32}, '0, '1)));
        doomed.push_back(submit(make_vec(4, OP_SET, 1'b1, SZ_4, x, 64'h00FF_0000_0000_F0F0, '1)));
        doomed.push_back(submit(make_req(3, OP_READ, 1'b0, SZ_64, {x, 6'd0})));
        if (fp_built()) begin
          r = make_fp(4, OP_FADD, 1'b1, FMT_FP32, RM_RDN, x, 3, 64'h3F80_0000);
          doomed.push_back(submit(r));
          if (acc_built()) begin
            r = make_fp(5, OP_FADD, 1'b0, FMT_BF16, RM_RNE, x, 9, 64'h3F80);
            r.flit.acc = 1'b1;
            doomed.push_back(submit(r));
            doomed.push_back(submit(make_req(5, OP_DRAIN, 1'b0, SZ_1, {x, 6'd0})));
          end
        end
        wait_idle();

        foreach (env.model.grant_errors[i])
          if (env.model.grant_errors[i].line == x) t_error = env.model.grant_errors[i].t;
        foreach (doomed[i]) begin
          if (doomed[i].t_complete() + 3 >= t_error)
            env.error($sformatf("round %0d: %s completed at %0d, too close to the grant error at %0d",
                                round, fl_ref_model::req_name(doomed[i]),
                                doomed[i].t_complete(), t_error));
          expect_status(doomed[i], ST_ERR_HOME);
        end
        foreach (fine[i]) expect_status(fine[i], ST_OK);
        if (fine[0].done && info_of(fine[0]).arrival != 11'(arrivals - 1))
          env.error($sformatf("round %0d: arrival index %0d, expected %0d", round,
                              info_of(fine[0]).arrival, arrivals - 1));

        // One log entry, the acquiring request
        read_error_log(status, info, logged, total);
        if (status[1:0] != 2'b01 || info[3:0] != ERRC_HOME_GRANT || total != 1 ||
            info[15:8] != 8'(head.flit.rid) || info[25:16] != 10'(head.flit.txn) || logged != x)
          env.error($sformatf("round %0d: error log status 0x%0h info 0x%08h line 0x%0h count %0d, expected one grant error of rid %0d txn %0d line 0x%0h",
                              round, status, info, logged, total, head.flit.rid, head.flit.txn, x));

        // New acquire, and the wake of the ARM
        env.latency_of_line.delete(x);
        from = env.snp_log.size();
        late = submit(make_scalar(4, OP_ADD, 1'b1, SZ_8, {x, 6'd0}, 128'h2));
        run_and_wait(add_to(6, z));
        wait_mon_wake(z, 2, from, 500, found);
        wait_done(late);
        expect_status(late, ST_OK);
      end
      sync_finish();
    endtask

    // Lane-wise FP edges on sparse masks

    function lane_case_t add_lane(fp_fmt_e fmt, round_mode_e rm, bit ftz, int unsigned kind);
      logic [63:0] sign = fp_sign(fmt);
      logic [63:0] one = fp_const(fmt, FK_ONE);
      logic [63:0] max = fp_const(fmt, FK_MAX);
      logic [63:0] inf = fp_const(fmt, FK_INF);
      logic [63:0] min_norm = fp_const(fmt, FK_MIN_NORM);
      logic [63:0] min_sub = fp_const(fmt, FK_MIN_SUB);
      logic [63:0] max_sub = fp_const(fmt, FK_MAX_SUB);
      logic [63:0] x = (one | 64'h3) + (64'd2 << man_bits(fmt));
      logic [63:0] exact_zero = rm == RM_RDN ? sign : '0;
      bit to_inf = rm inside {RM_RNE, RM_RUP, RM_RMM};
      bit to_neg_inf = rm inside {RM_RNE, RM_RDN, RM_RMM};
      lane_case_t c;
      unique case (kind)
        0: c = '{x, x ^ sign, exact_zero, FL_NONE};
        1: c = '{64'd0, sign, exact_zero, FL_NONE};
        2: c = '{sign, sign, sign, FL_NONE};
        3: c = '{min_sub | sign, min_norm, ftz ? min_norm : max_sub, FL_NONE};
        4: c = '{max, max, to_inf ? inf : max, FL_OF | FL_NX};
        5: c = '{max | sign, max | sign, (to_neg_inf ? inf : max) | sign, FL_OF | FL_NX};
        6: c = '{min_norm | 64'd1, min_norm | sign, ftz ? 64'd0 : min_sub,
                 ftz ? FL_UF | FL_NX : FL_NONE};
        default: c = '{fp_const(fmt, FK_SNAN), one, fp_const(fmt, FK_QNAN), FL_NV};
      endcase
      return c;
    endfunction

    function lane_case_t minmax_lane(fp_fmt_e fmt, opcode_e op, bit ftz, int unsigned kind);
      logic [63:0] sign = fp_sign(fmt);
      logic [63:0] one = fp_const(fmt, FK_ONE);
      logic [63:0] inf = fp_const(fmt, FK_INF);
      logic [63:0] min_sub = fp_const(fmt, FK_MIN_SUB);
      logic [63:0] snan = fp_const(fmt, FK_SNAN);
      logic [63:0] qnan = fp_const(fmt, FK_QNAN);
      logic [63:0] payload = fp_const(fmt, FK_QNAN, 1'b1) | 64'h5;
      bit low = op inside {OP_FMIN, OP_FMINNUM};
      bit number = op inside {OP_FMINNUM, OP_FMAXNUM};
      lane_case_t c;
      unique case (kind)
        0: c = '{64'd0, sign, low ? sign : 64'd0, FL_NONE};
        1: c = '{sign, 64'd0, low ? sign : 64'd0, FL_NONE};
        2: c = '{inf | sign, inf, low ? inf | sign : inf, FL_NONE};
        3: c = '{min_sub | sign, 64'd0, low ? (ftz ? sign : min_sub | sign) : 64'd0, FL_NONE};
        4: c = '{snan, one, number ? one : qnan, FL_NV};
        5: c = '{one | sign, snan, number ? one | sign : qnan, FL_NV};
        6: c = '{payload, one | sign, number ? one | sign : qnan, FL_NONE};
        default: c = '{snan, payload, qnan, FL_NV};
      endcase
      return c;
    endfunction

    fl_lane_check lane_checks[$];
    int unsigned lane_lines = 0;

    // Fill, one lane-wise fetch op and a READ. Elements cycle through the kinds given and two
    // outside the mask, a signaling NaN and bits that are no FP value.
    task lane_request(int unsigned rid, opcode_e op, fp_fmt_e fmt, round_mode_e rm, bit ftz,
                      int unsigned kinds[$], string what);
      fl_lane_check check = new();
      int unsigned bytes = 1 << fp_size(fmt);
      int unsigned slots = kinds.size() + 2;
      line_addr_t line = line_at(35000 + lane_lines++);
      line_data_t operand = '0;
      byte_mask_t mask = '0;
      logic [63:0] results[32];
      check.image = '0;
      check.flags = '0;
      for (int e = 0; e < LINE_BYTES / bytes; e++) begin
        int unsigned slot = e % slots;
        lane_case_t c;
        if (slot < kinds.size()) begin
          c = op == OP_FADD ? add_lane(fmt, rm, ftz, kinds[slot]) :
                              minmax_lane(fmt, op, ftz, kinds[slot]);
          for (int i = 0; i < bytes; i++) mask[e*bytes+i] = 1'b1;
          check.flags |= c.flags;
        end else if (slot == kinds.size()) begin
          c = '{fp_const(fmt, FK_SNAN) | 64'h2, fp_const(fmt, FK_SNAN), 64'd0, FL_NONE};
          c.result = c.line_value;
        end else begin
          c = '{{$urandom(), $urandom()} & fp_keep(fmt), fp_const(fmt, FK_SNAN, 1'b1), 64'd0,
                FL_NONE};
          c.result = c.line_value;
        end
        check.image = fl_ref_model::put_bytes(check.image, e * bytes, bytes, 128'(c.line_value));
        operand = fl_ref_model::put_bytes(operand, e * bytes, bytes, 128'(c.operand));
        results[e] = c.result;
      end
      check.expected = check.image;
      if (fp_built())
        for (int e = 0; e < LINE_BYTES / bytes; e++)
          check.expected = fl_ref_model::put_bytes(check.expected, e * bytes, bytes,
                                                   128'(results[e]));
      else check.flags = '0;
      check.what = $sformatf("%s %s %s rm %0d ftz %0d", what, fmt.name(), op.name(), rm, ftz);
      void'(submit(make_vec(rid, OP_SWAP, 1'b0, SZ_8, line, '1, check.image)));
      check.op = submit(make_fp_vec(rid, op, 1'b1, fmt, rm, line, mask, operand));
      check.read = submit(make_req(rid, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
      lane_checks.push_back(check);
    endtask

    task check_lanes();
      wait_idle();
      foreach (lane_checks[i]) begin
        fl_lane_check c = lane_checks[i];
        line_data_t fetched = {c.op.rsp_data[1], c.op.rsp_data[0]};
        line_data_t after = {c.read.rsp_data[1], c.read.rsp_data[0]};
        if (!c.op.done || !c.read.done) continue;
        if (!fp_built()) begin
          expect_status(c.op, ST_ERR_UNSUPPORTED);
        end else begin
          expect_status(c.op, ST_OK);
          if (fetched != c.image)
            env.error($sformatf("%s: fetch byte %0d is 0x%02h, the line held 0x%02h", c.what,
                                fl_ref_model::first_diff(fetched, c.image),
                                fetched[fl_ref_model::first_diff(fetched, c.image)*8+:8],
                                c.image[fl_ref_model::first_diff(fetched, c.image)*8+:8]));
        end
        if (c.op.rsp.flags != c.flags)
          env.error($sformatf("%s: flags 0x%02h, expected 0x%02h", c.what, c.op.rsp.flags, c.flags));
        if (after != c.expected)
          env.error($sformatf("%s: byte %0d of the line is 0x%02h afterwards, expected 0x%02h",
                              c.what, fl_ref_model::first_diff(after, c.expected),
                              after[fl_ref_model::first_diff(after, c.expected)*8+:8],
                              c.expected[fl_ref_model::first_diff(after, c.expected)*8+:8]));
      end
      lane_checks.delete();
    endtask

    // FP16 even and BF16 odd elements of one line
    task mixed_half_lanes(logic [3:0] ftz);
      line_addr_t line = line_at(35000 + lane_lines++);
      line_data_t image = '0;
      line_data_t expected = '0;
      line_data_t operand = '0;
      byte_mask_t even = '0;
      fp_flags_t flags[2] = '{FL_NONE, FL_NONE};
      fl_req ops[2];
      fl_req read;
      for (int e = 0; e < 32; e++) begin
        fp_fmt_e fmt = e % 2 ? FMT_BF16 : FMT_FP16;
        lane_case_t c = add_lane(fmt, RM_RNE, ftz[fmt], e % 4 < 2 ? 3 : 6);
        image = fl_ref_model::put_bytes(image, 2 * e, 2, 128'(c.line_value));
        expected = fl_ref_model::put_bytes(expected, 2 * e, 2, 128'(c.result));
        operand = fl_ref_model::put_bytes(operand, 2 * e, 2, 128'(c.operand));
        flags[e % 2] |= c.flags;
        if (e % 2 == 0) even[2*e+:2] = 2'b11;
      end
      if (!fp_built()) begin
        expected = image;
        flags = '{FL_NONE, FL_NONE};
      end
      void'(submit(make_vec(7, OP_SWAP, 1'b0, SZ_8, line, '1, image)));
      wait_idle();
      ops[0] = submit(make_fp_vec(7, OP_FADD, 1'b1, FMT_FP16, RM_RNE, line, even, operand));
      ops[1] = submit(make_fp_vec(7, OP_FADD, 1'b1, FMT_BF16, RM_RNE, line, ~even, operand));
      read = submit(make_req(7, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
      wait_idle();
      foreach (ops[i]) begin
        expect_status(ops[i], fp_built() ? ST_OK : ST_ERR_UNSUPPORTED);
        if (ops[i].rsp.flags != flags[i])
          env.error($sformatf("FTZ 0x%0h: %s half of the mixed line raised 0x%02h, expected 0x%02h",
                              ftz, i ? "BF16" : "FP16", ops[i].rsp.flags, flags[i]));
      end
      if ({read.rsp_data[1], read.rsp_data[0]} != expected)
        env.error($sformatf("FTZ 0x%0h: mixed FP16 and BF16 line differs at byte %0d", ftz,
                            fl_ref_model::first_diff({read.rsp_data[1], read.rsp_data[0]},
                                                     expected)));
    endtask

    task test_meet_fp_lane_edges();
      opcode_e min_max[4] = '{OP_FMIN, OP_FMAX, OP_FMINNUM, OP_FMAXNUM};
      start_test();
      for (int f = 0; f < 4; f++) begin
        fp_fmt_e fmt = fp_fmt_e'(f);
        for (int batch = 0; batch < 3; batch++) begin
          logic [3:0] ftz = batch == 0 ? 4'h0 : batch == 1 ? 4'(1 << f) : ~4'(1 << f);
          bit own = ftz[f] && fp_built();
          write_ftz(ftz);
          for (int rm = 0; rm <= 4; rm++) begin
            lane_request(1 + rm % 3, OP_FADD, fmt, round_mode_e'(rm), own, '{0, 1, 2, 3},
                         "exact zeros");
            lane_request(1 + rm % 3, OP_FADD, fmt, round_mode_e'(rm), own, '{4, 5, 6},
                         "overflow and tiny");
            lane_request(1 + rm % 3, OP_FADD, fmt, round_mode_e'(rm), own, '{7, 0},
                         "signaling NaN");
          end
          foreach (min_max[o]) begin
            round_mode_e rm = round_mode_e'($urandom_range(0, 4));
            lane_request(4, min_max[o], fmt, rm, own, '{0, 1, 2, 3}, "zeros and infinities");
            lane_request(5, min_max[o], fmt, rm, own, '{4, 5}, "signaling NaN");
            lane_request(6, min_max[o], fmt, rm, own, '{6}, "quiet NaN");
            lane_request(4, min_max[o], fmt, rm, own, '{7}, "two NaNs");
          end
          check_lanes();
        end
      end

      // FP16 and BF16 on one line with the FTZ bit of one of them
      foreach (min_max[k]) begin
        logic [3:0] ftz = k == 0 ? 4'b0100 : k == 1 ? 4'b1000 : k == 2 ? 4'b0011 : 4'b1100;
        write_ftz(ftz);
        mixed_half_lanes(fp_built() ? ftz : 4'h0);
      end
      write_ftz(4'h0);
      finish_test();
    endtask

    // Poison on each chunk of a line, and on operand bytes no element uses

    task test_meet_poison_chunks();
      fl_req hit[$];
      fl_req miss[$];
      fl_req avoiding[$];
      int unsigned avoided_chunk[$];
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] total;
      line_addr_t logged;
      int unsigned errors = 0;
      start_test();
      clear_error_log();
      for (int k = 0; k < 8; k++) begin
        line_addr_t line = line_at(36000 + k);
        byte_mask_t chunk_bytes = byte_mask_t'(64'hFF) << (8 * k);
        fl_req r;
        env.force_poison[line] = 8'(1 << k);

        // Scalars at and beside the chunk
        for (int s = 0; s <= 4; s++) begin
          int unsigned bytes = 1 << s;
          int offsets[$] = '{8 * k, 8 * k + 8 - bytes, 8 * k - bytes, 8 * k + 8};
          foreach (offsets[i]) begin
            int offset = offsets[i] < 0 ? 0 : offsets[i] > 64 - int'(bytes) ? 64 - bytes : offsets[i];
            offset = (offset / int'(bytes)) * int'(bytes);
            r = make_scalar(1 + i % 3, INT_OPS[$urandom_range(0, 7)], 1'($urandom_range(0, 1)),
                            size_e'(s), {line, 6'(offset)}, random_value(bytes));
            if (overlaps(offset, bytes, k)) hit.push_back(submit(r));
            else miss.push_back(submit(r));
          end
        end
        hit.push_back(submit(make_scalar(2, OP_CAS, 1'b1, SZ_16, {line, 6'(16 * (k / 2))},
                                         random_value(16), random_value(16))));
        miss.push_back(submit(make_scalar(2, OP_CAS, 1'b1, SZ_8, {line, 6'(8 * (k ^ 1))},
                                          random_value(8), random_value(8))));
        hit.push_back(submit(make_req(3, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
        r = make_req(3, OP_READ, 1'b1, SZ_32, {line, k < 4 ? 6'd0 : 6'd32});
        hit.push_back(submit(r));
        r = make_req(3, OP_READ, 1'b1, SZ_32, {line, k < 4 ? 6'd32 : 6'd0});
        miss.push_back(submit(r));

        // Lane-wise clear of, inside and on one byte
        r = make_vec(4, OP_XOR, 1'b1, SZ_8, line, ~chunk_bytes, random_beat());
        miss.push_back(submit(r));
        avoiding.push_back(r);
        avoided_chunk.push_back(k);
        hit.push_back(submit(make_vec(4, OP_ADD, 1'b0, SZ_4, line, chunk_bytes, '1)));
        hit.push_back(submit(make_vec(4, OP_SWAP, 1'b1, SZ_1, line,
                                      byte_mask_t'(1) << (8 * k + $urandom_range(0, 7)), '0)));

        // Poisoned operand bytes nothing uses
        r = make_scalar(5, OP_ADD, 1'b1, SZ_4, {line, 6'(8 * (k ^ 1))}, 128'h1);
        r.poison[0] = 4'b1000;
        hit.push_back(submit(r));
        r = make_scalar(5, OP_CAS, 1'b1, SZ_4, {line, 6'(8 * (k ^ 1))}, 128'h1, 128'h2);
        r.poison[0] = 4'b0010;
        hit.push_back(submit(r));
        r = make_vec(5, OP_SET, 1'b0, SZ_8, line, 64'h0000_0000_FF00_00FF & ~64'(chunk_bytes),
                     '1);
        r.poison[1] = 4'b0100;
        hit.push_back(submit(r));
        r = make_scalar(5, OP_SWAP, 1'b0, SZ_1, {line, 6'(8 * (k ^ 1) + 3)}, 128'h7);
        r.poison[0] = 4'b0100;
        hit.push_back(submit(r));
      end
      wait_idle();

      foreach (hit[i]) expect_status(hit[i], ST_ERR_POISON);
      foreach (miss[i])
        if (!(miss[i].flit.opcode == OP_CAS && miss[i].rsp.status == ST_CAS_FAIL))
          expect_status(miss[i], ST_OK);
      foreach (avoiding[i])
        if (avoiding[i].done && {avoiding[i].rsp_poison[1], avoiding[i].rsp_poison[0]} !=
                                8'(1 << avoided_chunk[i]))
          env.error($sformatf("%s: fetch poison 0x%02h, the line is poisoned in chunk %0d only",
                              fl_ref_model::req_name(avoiding[i]),
                              {avoiding[i].rsp_poison[1], avoiding[i].rsp_poison[0]},
                              avoided_chunk[i]));
      foreach (hit[i]) if (hit[i].rsp.status == ST_ERR_POISON) errors++;

      // Error log
      read_error_log(status, info, logged, total);
      $display("fl_tb: %0d poisoned requests, %0d clean ones, ERR_COUNT %0d", hit.size(),
               miss.size(), total);
      if (total != errors || status[1:0] != 2'b11 ||
          !(info[3:0] inside {ERRC_POISON_LINE, ERRC_POISON_OPERAND}))
        env.error($sformatf("error log status 0x%0h info 0x%08h count %0d after %0d poisoned requests",
                            status, info, total, errors));
      finish_test();
    endtask

    // A barrier timeout overdue while wakes cannot leave, against the last arrival. Requests
    // that close nothing are answered at once while the wakes are held.

    task test_meet_bar_timeout_wakes_held();
      localparam int unsigned BARRIER = 77;
      localparam int unsigned WIDE_BARRIER = 78;
      localparam int unsigned FRESH_BARRIER = 79;
      // Every held close keeps its tracker, so more fillers would leave the probes none
      localparam int unsigned FILLERS = 48;
      localparam int unsigned FIRST_FILLER = 100;
      localparam int unsigned WATCHED = 48;
      int unsigned won[int];
      int unsigned lost[int];
      int unsigned broadcasts = 0;
      int unsigned held_trials = 0;
      int unsigned n = 37000;
      int unsigned trial = 0;
      int previous_timed_out = -1;
      line_addr_t watched[$];
      logic [15:0] generation;
      logic [15:0] wide_generation;
      fl_req init;
      sync_start(1'b1, 1'b1);
      sync().wake_slack = 8192;
      env.snp_credit_cap = 1;
      init = bar_init(1, BARRIER, 2, 1);
      run_and_wait(init);
      generation = info_of(init).generation;
      init = bar_init(1, WIDE_BARRIER, MAX_PARTICIPANTS, 0);
      run_and_wait(init);
      wide_generation = info_of(init).generation;

      // One-participant barriers as wake fillers
      for (int b = 0; b < FILLERS; b++) void'(submit(bar_init(1, FIRST_FILLER + b, 1, 0)));
      for (int i = 0; i < WATCHED; i++) watched.push_back(fresh_line(n));
      wait_idle();

      for (int delta = -60; delta <= 36; delta += 4) begin
        fl_req arms[$];
        fl_req fillers[$];
        fl_req probes[$];
        fl_req first;
        fl_req last;
        longint release_at;
        int unsigned held = 0;
        int found;
        int from = env.snp_log.size();

        // Watched lines, one requester each
        foreach (watched[i]) arms.push_back(submit(mon_req(10 + i, OP_MON_ARM, watched[i])));
        foreach (arms[i]) wait_done(arms[i]);

        first = submit(bar_arrive(2, BARRIER, generation));
        wait_done(first);
        expect_info(first, ST_OK, generation, 0, 0);

        // Fill the wake and monitor queues
        env.snp_credit_pct = 0;
        cycles(20);
        for (int b = 0; b < FILLERS; b++)
          fillers.push_back(submit(bar_arrive(100 + b, FIRST_FILLER + b, generation)));
        foreach (watched[i]) void'(submit(add_to(90, watched[i])));

        // Timeout falls due with wakes held
        release_at = first.t_sent + 1024 + 400 + $urandom_range(0, 7);

        // Stale arrival, first arrival of its generation and INIT without arrivals
        wait_until(release_at - 150);
        probes.push_back(bar_arrive(4, BARRIER, generation + 16'd2));
        probes.push_back(bar_arrive(4, WIDE_BARRIER, wide_generation));
        probes.push_back(bar_init(4, FRESH_BARRIER, 2, 0));
        expect_prompt_answers(probes, BAR_ANSWER_BOUND);
        expect_info(probes[0], ST_BAR_STALE, generation, 0, previous_timed_out);
        expect_info(probes[1], ST_OK, wide_generation, int'(trial), 0);
        expect_info(probes[2], ST_OK, 16'd0, 0, 0);
        fork
          begin
            wait_until(release_at);
            foreach (fillers[i]) if (!fillers[i].done) held++;
            env.snp_credit_pct = 100;
          end
          begin
            wait_until(release_at + delta);
            last = submit(bar_arrive(3, BARRIER, generation));
          end
        join
        if (held > 0) held_trials++;
        wait_idle();
        found = -1;
        for (int k = 0; k < 6000 && found < 0; k++) begin
          found = find_bar_wake(BARRIER, generation, from);
          if (found < 0) @(posedge vif.clk);
        end
        if (found < 0) begin
          env.error($sformatf("no wake for generation %0d", generation));
          break;
        end
        if (last.rsp.status == ST_OK) begin
          won[delta]++;
          previous_timed_out = 0;
          expect_info(last, ST_OK, generation, 1, 0);
          if (env.snp_log[found].timed_out)
            env.error($sformatf("generation %0d: last arrival accepted but the wake says timed out",
                                generation));
        end else begin
          lost[delta]++;
          previous_timed_out = 1;
          expect_info(last, ST_BAR_STALE, generation + 16'd1, 0, 1);
          if (!env.snp_log[found].timed_out)
            env.error($sformatf("generation %0d: last arrival stale but the wake says completed",
                                generation));
        end
        for (int i = from; i < env.snp_log.size(); i++)
          if (env.snp_log[i].kind == WAKE_BROADCAST && env.snp_log[i].line == '0) broadcasts++;
        $display("fl_tb: last arrival %0d cycles from the release of wakes: %s, %0d filler arrivals unanswered at the release",
                 delta, last.rsp.status == ST_OK ? "accepted" : "stale", held);
        generation++;
        trial++;
        cycles(200);
      end

      $display("fl_tb: %0d pending broadcasts, filler arrivals held in %0d trials", broadcasts,
               held_trials);
      if (won.size() == 0 || lost.size() == 0)
        env.error("the sweep did not see both outcomes of the race");
      if (broadcasts == 0 && held_trials == 0)
        env.error("neither the monitor queue nor the barrier arrivals ever backed up, so the wake queue may not have filled");
      sync_finish();
    endtask

    // Refusals while every tracker is pinned and credits are owed

    task test_meet_refusals_pinned();
      fl_req pinned[$];
      fl_req refused[$];
      fl_req poisoned[$];
      fl_req retried[$];
      fl_req r;
      fl_req owed;
      fl_req probe;
      fl_req first_error = null;
      line_addr_t line = line_at(38000);
      line_data_t image;
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] total;
      line_addr_t logged;
      int unsigned errors = 0;
      size_e sizes[4] = '{SZ_8, SZ_4, SZ_2, SZ_2};
      sync_start(1'b1, 1'b1);
      write_reg(REG_CTRL, 8);
      for (int i = 0; i < LINE_W / 32; i++) image[i*32+:32] = $urandom();
      void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, '1, image)));
      wait_idle();
      clear_error_log();

      // Trackers pinned, rid 2 owed
      pin_trackers(1, 1'b0, pinned, 38100);
      env.requester(2).hold_resend = 1'b1;
      owed = submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {line_at(38090), 6'd0}, 128'h1, '0, 1'b1));
      while (owed.retries == 0 && !owed.done && env.now < max_cycles) @(posedge vif.clk);
      if (owed.done) env.error("ordered request accepted with every tracker pinned");

      // Every FP form, and malformed ones
      foreach (FP_OPS[o])
        for (int f = 0; f < 4; f++)
          for (int form = 0; form < 4; form++) begin
            fp_fmt_e fmt = fp_fmt_e'(f);
            bit vec = form[1];
            bit ordered = form[0];
            if (vec) r = make_fp_vec(ordered ? 2 : 3, FP_OPS[o], 1'(f % 2), fmt,
                                     round_mode_e'($urandom_range(0, 4)), line,
                                     random_element_mask(sizes[f]), fp_image(fmt), ordered);
            else r = make_fp(ordered ? 2 : 3, FP_OPS[o], 1'(o % 2), fmt,
                             round_mode_e'($urandom_range(0, 4)), line,
                             $urandom_range(0, 64 / (1 << sizes[f]) - 1), fp_random(fmt), ordered);
            if (fp_built()) retried.push_back(submit(r));
            else refused.push_back(submit(r));
            r = make_fp(ordered ? 2 : 3, FP_OPS[o], 1'b1, fmt, round_mode_e'(5 + form % 3), line,
                        0, fp_random(fmt), ordered);
            if (form == 3) r.flit.size = size_e'((sizes[f] + 1) % 5);
            if (form == 2) r.poison[0] = 4'b0001;
            refused.push_back(submit(r));
          end

      // Accumulate requests and DRAIN
      r = make_fp(2, OP_FADD, 1'b0, FMT_BF16, RM_RUP, line, 7, 64'h3F80, 1'b1);
      r.flit.acc = 1'b1;
      if (acc_built()) retried.push_back(submit(r));
      else refused.push_back(submit(r));
      r = make_req(2, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0}, 1'b1);
      if (acc_built()) retried.push_back(submit(r));
      else refused.push_back(submit(r));
      r = make_fp(2, OP_FADD, 1'b0, FMT_FP64, RM_RNE, line, 1, 64'h3FF0_0000_0000_0000, 1'b1);
      r.flit.acc = 1'b1;
      refused.push_back(submit(r));
      r = make_fp(4, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 1, 64'h3F80_0000);
      r.flit.acc = 1'b1;
      r.poison[0] = 4'b0001;
      refused.push_back(submit(r));

      // Integer refusals, forged credit, poison
      refused.push_back(submit(make_scalar(2, OP_ADD, 1'b1, SZ_16, {line, 6'd8}, 128'h1, '0,
                                           1'b1)));
      refused.push_back(submit(make_vec(2, OP_CAS, 1'b1, SZ_8, line, '1, '0, 1'b1)));
      r = make_scalar(2, OP_XOR, 1'b1, SZ_4, {line, 6'd0}, 128'h1, '0, 1'b1);
      r.flit.credit = 1'b1;
      r.credit_forged = 1'b1;
      refused.push_back(submit(r));
      r = make_scalar(2, OP_SWAP, 1'b1, SZ_8, {line, 6'd0}, 128'h1, '0, 1'b1);
      r.poison[0] = 4'b0100;
      poisoned.push_back(submit(r));
      r = bar_init(5, 3, 0, 0, 1'b1);
      refused.push_back(submit(r));
      r = bar_init(2, 3, 1025, 0, 1'b1);
      refused.push_back(submit(r));

      // Answered while pinned
      foreach (refused[i]) wait_for(refused[i], 3000);
      foreach (poisoned[i]) wait_for(poisoned[i], 3000);
      foreach (refused[i]) begin
        if (!refused[i].done)
          env.error($sformatf("%s: no refusal while every tracker was pinned",
                              fl_ref_model::req_name(refused[i])));
        expect_status(refused[i], ST_ERR_UNSUPPORTED);
      end
      foreach (poisoned[i]) expect_status(poisoned[i], ST_ERR_POISON);

      env.requester(2).hold_resend = 1'b0;
      release_holds();
      wait_idle();
      foreach (retried[i]) if (retried[i].retries == 0)
        env.error($sformatf("%s: accepted while credits were owed", fl_ref_model::req_name(retried[i])));

      // Line unchanged in variant I
      probe = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
      wait_done(probe);
      if (!fp_built() && {probe.rsp_data[1], probe.rsp_data[0]} != image)
        env.error($sformatf("refused FP requests changed byte %0d of the line",
                            fl_ref_model::first_diff({probe.rsp_data[1], probe.rsp_data[0]}, image)));

      // Error log
      foreach (refused[i]) begin
        if (refused[i].rsp.status == ST_ERR_UNSUPPORTED) errors++;
        if (first_error == null || refused[i].port_seq < first_error.port_seq) first_error = refused[i];
      end
      foreach (poisoned[i]) begin
        if (poisoned[i].rsp.status == ST_ERR_POISON) errors++;
        if (poisoned[i].port_seq < first_error.port_seq) first_error = poisoned[i];
      end
      read_error_log(status, info, logged, total);
      if (total != errors || status[1:0] != 2'b11 || info[15:8] != 8'(first_error.flit.rid) ||
          info[25:16] != 10'(first_error.flit.txn))
        env.error($sformatf("error log status 0x%0h info 0x%08h count %0d, expected %0d errors with the first from %s",
                            status, info, total, errors, fl_ref_model::req_name(first_error)));
      sync_finish();
    endtask

    // One requester at the limit of 255 retried requests outstanding

    task test_meet_retry_counter_limit();
      localparam int unsigned LIMIT = 255;
      localparam int unsigned OTHERS = 5;
      fl_req pinned[$];
      fl_req burst[$];
      fl_req other[$];
      fl_req probe[$];
      fl_requester q;
      fl_requester r3;
      logic [31:0] value;
      start_test();
      write_reg(REG_CTRL, 8);
      q = env.requester(2);
      r3 = env.requester(3);
      q.window = LIMIT + 16;

      for (int round = 0; round < 2; round++) begin
        int unsigned base2 = q.retry_count;
        int unsigned base3 = r3.retry_count;
        int unsigned log_start;
        int unsigned grants[int];
        int unsigned turn = 0;
        fl_req last = null;
        pinned.delete();
        burst.delete();
        other.delete();
        probe.delete();

        // 255 retried for rid 2, five for rid 3
        pin_trackers(1, 1'b0, pinned, 39000 + 100 * round);
        q.hold_resend = 1'b1;
        r3.hold_resend = 1'b1;
        for (int i = 0; i < LIMIT; i++)
          burst.push_back(submit(make_scalar(2, OP_ADD, 1'(i % 2), SZ_8,
                                             {line_at(39500 + i % 12), 6'(8 * (i % 8))},
                                             128'(i + 1), '0, i % 3 != 0)));
        while (q.retry_count - base2 < LIMIT && env.now < max_cycles) @(posedge vif.clk);
        for (int i = 0; i < OTHERS; i++)
          other.push_back(submit(make_scalar(3, OP_XOR, 1'b1, SZ_4, {line_at(39520 + i), 6'd0},
                                             128'h3, '0, 1'b1)));
        while (r3.retry_count - base3 < OTHERS && env.now < max_cycles) @(posedge vif.clk);
        $display("fl_tb: round %0d: %0d RETRY flits to rid 2 and %0d to rid 3", round,
                 q.retry_count - base2, r3.retry_count - base3);

        // Grants while resends are held
        log_start = env.grant_log.size();
        release_holds();
        cycles(600);
        q.hold_resend = 1'b0;
        r3.hold_resend = 1'b0;
        wait_idle();

        // Grant rotation
        for (int i = log_start; i < env.grant_log.size(); i++) begin
          int unsigned rid = env.grant_log[i];
          grants[rid]++;
          if (turn < 2 * OTHERS) begin
            if (rid != (turn % 2 == 0 ? 2 : 3))
              env.error($sformatf("round %0d: grant %0d went to rid %0d, expected rid %0d", round,
                                  turn, rid, turn % 2 == 0 ? 2 : 3));
            turn++;
          end
        end
        if (!grants.exists(2) || grants[2] != LIMIT || !grants.exists(3) || grants[3] != OTHERS)
          env.error($sformatf("round %0d: %0d grants to rid 2 and %0d to rid 3, expected %0d and %0d",
                              round, grants.exists(2) ? grants[2] : 0,
                              grants.exists(3) ? grants[3] : 0, LIMIT, OTHERS));
        foreach (burst[i]) begin
          expect_status(burst[i], ST_OK);
          if (burst[i].retries != 1)
            env.error($sformatf("%s retried %0d times", fl_ref_model::req_name(burst[i]),
                                burst[i].retries));
          if (!burst[i].flit.ordered) continue;
          if (last != null && burst[i].t_rsp < last.t_rsp)
            env.error($sformatf("ordered %s answered before %s", fl_ref_model::req_name(burst[i]),
                                fl_ref_model::req_name(last)));
          last = burst[i];
        end
        foreach (other[i]) expect_status(other[i], ST_OK);

        // Counts back to zero
        for (int i = 0; i < 6; i++)
          probe.push_back(submit(make_scalar(2 + i % 3, OP_ADD, 1'b1, SZ_8,
                                             {line_at(39530 + i), 6'd0}, 128'h1, '0, 1'b1)));
        wait_idle();
        foreach (probe[i])
          if (probe[i].retries != 0)
            env.error($sformatf("round %0d: %s retried after every retried request was resent",
                                round, fl_ref_model::req_name(probe[i])));
      end
      read_reg(REG_CNT_RETRY, value);
      if (value != env.cnt_retry)
        env.error($sformatf("CNT_RETRY reads %0d, %0d RETRY flits seen", value, env.cnt_retry));
      finish_test();
    endtask

    // Random traffic on hot lines while output channels black out

    function fl_req blackout_request(int unsigned rid, line_addr_t line);
      bit ordered = $urandom_range(0, 2) == 0;
      int unsigned pick = $urandom_range(0, 99);
      fl_req r;
      if (!fp_built() && pick >= 8 && pick < 36) pick = 99;
      if (pick < 4) begin
        r = make_scalar(rid, OP_ADD, 1'b1, SZ_8, {line, 6'd4}, 128'h1, '0, ordered);
      end else if (pick < 8) begin
        r = random_int_op(rid, line, ordered, 25, 0);
        r.poison[$urandom_range(0, req_beats(r.flit) - 1)] = 4'($urandom_range(1, 15));
      end else if (pick < 22 && fp_built()) begin
        r = random_fp_op(rid, line, ordered, 30);
      end else if (pick < 36 && acc_built()) begin
        fp_fmt_e fmt = fp_fmt_e'(1 + line % 3);
        int unsigned bytes = 1 << fp_size(fmt);
        if ($urandom_range(0, 3) == 0)
          r = make_fp_vec(rid, OP_FADD, 1'b0, fmt, round_mode_e'(line % 5), line,
                          random_element_mask(fp_size(fmt)), fp_image(fmt), ordered);
        else
          r = make_fp(rid, OP_FADD, 1'b0, fmt, round_mode_e'(line % 5), line,
                      $urandom_range(0, LINE_BYTES / bytes - 1), fp_random(fmt), ordered);
        r.flit.acc = 1'b1;
      end else if (pick < 39) begin
        r = make_req(rid, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0}, ordered);
      end else if (pick < 45) begin
        r = mon_req(rid, $urandom_range(0, 3) == 0 ? OP_MON_DISARM : OP_MON_ARM, line, ordered);
      end else if (pick < 53) begin
        r = make_scalar(rid, OP_CAS, 1'($urandom_range(0, 1)), SZ_16,
                        {line, 6'(16 * $urandom_range(0, 3))}, random_value(16),
                        random_value(16), ordered);
      end else begin
        r = random_int_op(rid, line, ordered, 25, 12);
      end
      return r;
    endfunction

    task test_meet_rand_blackouts();
      line_addr_t lines[$];
      bit running = 1'b1;
      int unsigned blackouts = 0;
      int unsigned count = 4000;
      logic [31:0] value;
      sync_start(1'b0, 1'b1);
      void'($value$plusargs("requests=%d", count));
      write_reg(REG_CTRL, $urandom_range(1, 32));
      for (int i = 0; i < 20; i++) lines.push_back(line_at(40000 + 3 * i));
      env.grant_error_pct = 2;
      env.grant_poison_pct = 2;
      env.core_rate_permille = 15;
      env.notice_lines = lines;
      env.notice_flood_pct = 1;
      env.hdr_lag_pct = 20;
      env.dat_lag_pct = 20;
      env.home_c_ready_pct = 70;
      for (int rid = 1; rid <= 8; rid++) env.requester(rid).window = 64;

      fork
        // Traffic, most of it on four hot lines
        begin
          for (int i = 0; i < count; i++) begin
            line_addr_t line = lines[$urandom_range(0, 3) == 0 ? $urandom_range(4, 19) :
                                     $urandom_range(0, 3)];
            void'(submit(blackout_request(1 + $urandom_range(0, 7), line)));
          end
          while (env.busy() > 0 && env.now < max_cycles - 100000) cycles(100);
          running = 1'b0;
        end

        // Output channels black out in any combination, then come back
        while (running) begin
          int unsigned dark = $urandom_range(1, 7);
          env.rsp_credit_pct = $urandom_range(50, 100);
          env.dato_credit_pct = $urandom_range(50, 100);
          env.snp_credit_pct = $urandom_range(50, 100);
          cycles($urandom_range(100, 600));
          if (!running) break;
          if (dark[0]) env.rsp_credit_pct = 0;
          if (dark[1]) env.dato_credit_pct = 0;
          if (dark[2]) env.snp_credit_pct = 0;
          blackouts++;
          cycles($urandom_range(200, 1500));
        end
      join
      env.rsp_credit_pct = 100;
      env.dato_credit_pct = 100;
      env.snp_credit_pct = 100;
      wait_idle();
      $display("fl_tb: %0d blackouts, %0d RETRY flits, %0d grant errors", blackouts, env.cnt_retry,
               env.cnt_grant_error);

      // Flag registers against the model once every line is back home
      env.notice_flood_pct = 0;
      recall_all_lines("recall before the flag registers", 1'b1);
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== env.model.reg_expected(REG_DRAIN_FLAGS))
        env.error($sformatf("DRAIN_FLAGS reads 0x%02h, model 0x%02h", value,
                            env.model.reg_expected(REG_DRAIN_FLAGS)));
      for (int rid = 1; rid <= 8; rid++) begin
        write_reg(REG_STICKY_SEL, rid);
        read_reg(REG_STICKY, value);
        if (value !== env.model.reg_expected(REG_STICKY))
          env.error($sformatf("STICKY of rid %0d reads 0x%02h, model 0x%02h", rid, value,
                              env.model.reg_expected(REG_STICKY)));
      end
      sync_finish();
    endtask

    virtual task run_test(string name);
      case (name)
        "meet_err_log_same_cycle": test_meet_err_log_same_cycle();
        "meet_grants_rsp_held": test_meet_grants_rsp_held();
        "meet_cas128_lane_adds": test_meet_cas128_lane_adds();
        "meet_grant_error_stream": test_meet_grant_error_stream();
        "meet_fp_lane_edges": test_meet_fp_lane_edges();
        "meet_poison_chunks": test_meet_poison_chunks();
        "meet_bar_timeout_wakes_held": test_meet_bar_timeout_wakes_held();
        "meet_refusals_pinned": test_meet_refusals_pinned();
        "meet_retry_counter_limit": test_meet_retry_counter_limit();
        "meet_rand_blackouts": test_meet_rand_blackouts();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
