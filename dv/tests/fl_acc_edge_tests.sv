// Accumulate recall and drain rules at the ports while other accumulate lines stay busy
package fl_acc_edge_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_acc_review_tests_pkg::*;
  import fl_acc_recall_tests_pkg::*;
  import fl_recall_edge_tests_pkg::*;

  localparam int unsigned HOT_RID = 10;
  localparam int unsigned HOT_LINES = 2;
  localparam int unsigned EDGE_FILL_RID = 24;

  class fl_acc_edge_tests extends fl_recall_edge_tests;
    line_addr_t hot_line[HOT_LINES];
    fp_fmt_e hot_fmt[HOT_LINES];
    round_mode_e hot_rm[HOT_LINES];
    // Share of cycles in which a hot requester may send, drawn per trial so that seeds
    // differ in how the hot adds fall around the recalls
    int unsigned hot_pct = 100;

    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Common steps

    // Commit indices left without a response between two answered ops of one epoch, which
    // are drains, or -1 when the two are not in one epoch
    function int drain_gaps(fl_req first, fl_req second);
      longint key;
      fl_epoch e;
      int count = 0;
      if (!first.done || !second.done || first.rsp.epoch == '0 ||
          first.rsp.epoch != second.rsp.epoch)
        return -1;
      key = fl_ref_model::epoch_key(env.model.era, first.rsp.epoch);
      if (!env.model.epochs.exists(key)) return -1;
      e = env.model.epochs[key];
      for (int c = int'(first.rsp.cidx) + 1; c < int'(second.rsp.cidx); c++)
        if (!e.ops.exists(c)) count++;
      return count;
    endfunction

    // Hot lines accumulate in their own format and rounding mode from their own requesters
    task open_hot_lines(int unsigned base, fp_fmt_e fmt0, round_mode_e rm0, fp_fmt_e fmt1,
                        round_mode_e rm1);
      hot_fmt[0] = fmt0;
      hot_rm[0] = rm0;
      hot_fmt[1] = fmt1;
      hot_rm[1] = rm1;
      for (int h = 0; h < int'(HOT_LINES); h++) begin
        hot_line[h] = line_at(base + h);
        env.requester(HOT_RID + h).window = 64;
        fill_line(HOT_RID + h, hot_line[h], term_image(hot_fmt[h]));
      end
      wait_idle();
      for (int h = 0; h < int'(HOT_LINES); h++)
        void'(submit(make_acc(HOT_RID + h, hot_fmt[h], hot_rm[h], hot_line[h], 0,
                              acc_term(hot_fmt[h]))));
      wait_idle();
    endtask

    // With heavy set, every second add to hot line 1 is two-pass
    task send_hot_adds(int unsigned count, bit heavy);
      for (int i = 0; i < int'(count); i++)
        for (int h = 0; h < int'(HOT_LINES); h++) begin
          int unsigned elements = LINE_BYTES / (1 << fp_size(hot_fmt[h]));
          if (heavy && h == 1 && i % 2 == 1)
            void'(submit(make_acc_vec(HOT_RID + h, hot_fmt[h], hot_rm[h], hot_line[h], '1,
                                      term_image(hot_fmt[h]))));
          else
            void'(submit(make_acc(HOT_RID + h, hot_fmt[h], hot_rm[h], hot_line[h],
                                  (i * 5 + h) % elements, acc_term(hot_fmt[h]))));
        end
    endtask

    function bit others_pending();
      foreach (env.requesters[i])
        if ((i < HOT_RID || i >= HOT_RID + HOT_LINES) && env.requesters[i].pending.size() > 0)
          return 1'b1;
      return 1'b0;
    endfunction

    task hold_hot_adds(bit held);
      for (int h = 0; h < int'(HOT_LINES); h++)
        env.requester(HOT_RID + h).send_pct = held ? 0 : hot_pct;
    endtask

    // Holds the hot requesters back until nothing else waits for REQ and a credit is free,
    // so the next request submitted leaves at the next edge and a recall asked with it
    // meets its header exactly
    task clear_req_channel();
      longint start = env.now;
      hold_hot_adds(1'b1);
      while ((env.staged != null || env.req_credits == 0 || others_pending()) &&
             env.now - start < 2000)
        cycles(1);
    endtask

    // As send_around_recall. For a setting of 0 or less the hot requesters pause for the
    // few cycles the header needs to leave.
    task send_probe_around_recall(fl_req r, fl_req behind[$], line_addr_t line, int setting,
                                  output int gap);
      longint previous;
      longint sent;
      longint taken;
      if (setting <= 0) begin
        clear_req_channel();
        request_recall(line, previous);
        cycles(-setting);
      end
      void'(submit(r));
      foreach (behind[i]) void'(submit(behind[i]));
      wait_sent(r, sent);
      hold_hot_adds(1'b0);
      if (setting > 0) begin
        wait_until(sent + longint'(setting) - 1);
        request_recall(line, previous);
      end
      wait_recall(line, previous, taken);
      gap = int'(taken - sent);
    endtask

    // Recall offsets beside hot lines

    // A recall of one accumulate line taken at every cycle from 2 before to 13 after the
    // header of its opening add (event 0), its last add (event 1), a READ (event 2) or a
    // DRAIN (event 3), while two other accumulate lines take a stream of adds. The sweep goes
    // on to 52 cycles in steps of three, because beside the hot lines a READ or DRAIN lands
    // in the released epoch only when the recall comes later than that. Each event has two
    // forms:
    //   0: scalar opening, scalar last add, whole-line READ, DRAIN alone
    //   1: two-pass opening with three adds behind, two-pass last add, 4-byte READ with an
    //      add behind, DRAIN with an add behind that opens the line again
    // The last add ends runs of one to four adds, so it goes to each partial in turn.
    task test_acc_edge_recall_offsets();
      line_addr_t line = line_at(13000);
      int unsigned seen[int];
      int unsigned landed[4] = '{0, 0, 0, 0};
      int unsigned moved[4] = '{0, 0, 0, 0};
      int unsigned trial = 0;
      int unsigned hot_count = 40;
      string event_names[4] = '{"opening add", "last add", "READ", "DRAIN"};
      int settings[$];
      for (int setting = -2; setting <= 52; setting += setting < 13 ? 1 : 3)
        settings.push_back(setting);
      start_test();
      require_accumulate();
      void'($value$plusargs("hot_count=%d", hot_count));
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      env.requester(1).window = 64;
      open_hot_lines(13001, FMT_FP32, RM_RNE, FMT_BF16, RM_RUP);
      for (int event_kind = 0; event_kind < 4; event_kind++)
        for (int form = 0; form < 2; form++)
          foreach (settings[s]) begin
            int setting = settings[s];
            fp_fmt_e fmt = fp_fmt_e'(1 + trial % 3);
            round_mode_e rm = round_mode_e'(trial % 5);
            int unsigned run = 1 + trial % 4;
            fl_req fill;
            fl_req probe;
            fl_req behind[$];
            longint worst_before = env.recall_worst;
            int gap;
            trial++;

            // The line in normal mode with known data, and for events 1 to 3 open
            fill = submit(make_vec(1, OP_SWAP, 1'b0, SZ_8, line, '1, term_image(fmt)));
            wait_done(fill);
            if (event_kind != 0) begin
              fl_req opening = submit(make_acc(1, fmt, rm, line, 0, acc_term(fmt)));
              wait_done(opening);
            end
            hot_pct = $urandom_range(50, 100);
            hold_hot_adds(1'b0);
            send_hot_adds(hot_count, form == 1);

            unique case (event_kind)
              0: begin
                if (form == 0) begin
                  probe = make_acc(1, fmt, rm, line, 2, acc_term(fmt));
                end else begin
                  probe = make_acc_vec(1, fmt, rm, line, '1, term_image(fmt));
                  for (int i = 0; i < 3; i++)
                    behind.push_back(make_acc(1, fmt, rm, line, 3 + i, acc_term(fmt)));
                end
              end
              1: begin
                for (int i = 1; i < int'(run); i++)
                  void'(submit(make_acc(1, fmt, rm, line, i % 3 + 1, acc_term(fmt))));
                if (form == 0) probe = make_acc(1, fmt, rm, line, 2, acc_term(fmt));
                else probe = make_acc_vec(1, fmt, rm, line, '1, term_image(fmt));
              end
              2: begin
                for (int i = 0; i < 3; i++)
                  void'(submit(make_acc(1, fmt, rm, line, 1 + i, acc_term(fmt))));
                if (form == 0) begin
                  probe = make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0});
                end else begin
                  probe = make_req(1, OP_READ, 1'b1, SZ_4, {line, 6'd8});
                  behind.push_back(make_acc(1, fmt, rm, line, 4, acc_term(fmt)));
                end
              end
              default: begin
                for (int i = 0; i < 3; i++)
                  void'(submit(make_acc(1, fmt, rm, line, 1 + i, acc_term(fmt))));
                probe = make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0});
                if (form == 1) behind.push_back(make_acc(1, fmt, rm, line, 5, acc_term(fmt)));
              end
            endcase
            send_probe_around_recall(probe, behind, line, setting, gap);
            wait_idle();
            wait_home_quiet();

            seen[(event_kind * 2 + form) * 1000 + gap]++;
            if (probe.done && probe.rsp.epoch == fill.rsp.epoch) landed[event_kind]++;
            else moved[event_kind]++;
            $display("fl_tb: %s form %0d %s %s, recall %0d cycles after the header, probe at (%0d, %0d) flags 0x%02h, fill at (%0d, %0d), worst recall %0d",
                     event_names[event_kind], form, fmt.name(), rm.name(), gap, probe.rsp.epoch,
                     probe.rsp.cidx, probe.rsp.flags, fill.rsp.epoch, fill.rsp.cidx,
                     env.recall_worst > worst_before ? env.recall_worst : worst_before);
          end

      show_gaps(seen, "probe");
      for (int event_kind = 0; event_kind < 4; event_kind++) begin
        $display("fl_tb: %s in the released epoch %0d times, after it %0d",
                 event_names[event_kind], landed[event_kind], moved[event_kind]);
        if (landed[event_kind] == 0 || moved[event_kind] == 0)
          env.error($sformatf("cover: the recall never crossed the %s",
                              event_names[event_kind]));
      end
      expect_gaps(seen, 8, 0, 12, "event and form");
      $display("fl_tb: worst recall %0d cycles, bound %0d", env.recall_worst, RECALL_BOUND);
      finish_accumulate('{1, HOT_RID, HOT_RID + 1}, "after recalls beside hot lines");
    endtask

    // Ninth opening beside recalls of other lines

    // Lines 0 to 7 of a group accumulate with line 0 the least recently used and line 1 next.
    // Line 8 opens while the home recalls the lines in recalled, all at once, so B brings
    // them in consecutive cycles from the setting on (counted from the opening header). With
    // hot set, lines 6 and 7 take adds from before the opening until after the recalls.
    //
    // The line that gives up its slot is the least recently used line not being drained,
    // and a line whose recall starts near the choice may be taken either way. We never
    // recall lines 0 and 1 together, so among the lines not recalled only the first of them
    // in use order may show a drain index.
    task ninth_beside_recalls(int unsigned base, int unsigned recalled[$], bit hot,
                              string what);
      int unsigned seen[int];
      int unsigned victims[int];
      int unsigned opened_first = 0;
      int unsigned freed_first = 0;
      int allowed = -1;
      bit is_recalled[8];
      int settings[$];

      foreach (is_recalled[i]) is_recalled[i] = 1'b0;
      foreach (recalled[k]) is_recalled[recalled[k]] = 1'b1;
      for (int i = 0; i < 8 && allowed < 0; i++) if (!is_recalled[i]) allowed = i;
      for (int setting = -26; setting <= 40; setting += (setting < -6 || setting >= 36) ? 4 : 1)
        settings.push_back(setting);

      foreach (settings[s]) begin
        int setting = settings[s];
        fp_fmt_e fmt = fp_fmt_e'(1 + s % 3);
        round_mode_e rm = round_mode_e'(s % 5);
        line_addr_t targets[$];
        fl_req earlier[9];
        fl_req later[9];
        fl_req opening;
        int unsigned drains;
        int victim = -1;
        int victim_count = 0;
        int gap;
        longint first_taken = -1;
        longint first_ack = -1;
        string where = $sformatf("%s, setting %0d", what, setting);

        foreach (recalled[k]) targets.push_back(line_at(base + recalled[k]));

        // Every line in normal mode, then lines 0 to 7 open in turn and 1 to 7 are used
        // again
        for (int i = 0; i < 9; i++)
          void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line_at(base + i), 6'd0})));
        wait_idle();
        for (int i = 0; i < 8; i++) begin
          void'(submit(make_acc(1, fmt, rm, line_at(base + i), 0, acc_term(fmt))));
          wait_idle();
        end
        for (int i = 1; i < 8; i++) begin
          void'(submit(make_acc(1, fmt, rm, line_at(base + i), 1, acc_term(fmt))));
          wait_idle();
        end
        for (int i = 0; i < 9; i++) begin
          earlier[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(base + i), 6'd0}));
          wait_idle();
        end
        read_count(REG_CNT_DRAIN, drains);

        // Hot adds keep lines 6 and 7 the most recently used, in their own key
        hot_pct = $urandom_range(50, 100);
        hold_hot_adds(1'b0);
        if (hot)
          for (int i = 0; i < 30; i++)
            for (int h = 0; h < 2; h++)
              void'(submit(make_acc(HOT_RID + h, fmt, rm, line_at(base + 6 + h), 2 + i % 4,
                                    acc_term(fmt))));
        opening = make_acc(2, fmt, rm, line_at(base + 8), 3, acc_term(fmt));
        send_around_recalls(opening, targets, setting, gap);
        wait_idle();
        wait_home_quiet();
        foreach (targets[k]) begin
          longint taken = env.recall_taken[targets[k]];
          longint acked = ack_time(targets[k], taken);
          if (first_taken < 0 || taken < first_taken) first_taken = taken;
          if (acked >= 0 && (first_ack < 0 || acked < first_ack)) first_ack = acked;
        end
        seen[gap]++;
        for (int i = 0; i < 9; i++) begin
          later[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(base + i), 6'd0}));
          wait_idle();
        end

        // A line not recalled shows a drain only as an index left in its own epoch
        if (drain_gaps(opening, later[8]) != 0)
          env.error($sformatf("%s: ninth line shows %0d drain indices between its opening (%0d, %0d) and the READ (%0d, %0d)",
                              where, drain_gaps(opening, later[8]), opening.rsp.epoch,
                              opening.rsp.cidx, later[8].rsp.epoch, later[8].rsp.cidx));
        for (int i = 0; i < 8; i++) begin
          int found;
          if (is_recalled[i]) continue;
          found = drain_gaps(earlier[i], later[i]);
          if (found < 0) env.error($sformatf("%s: line %0d left its epoch", where, i));
          if (found > 0) begin
            victim = i;
            victim_count += found;
          end
        end
        victims[victim]++;
        if (victim_count > 1)
          env.error($sformatf("%s: %0d drain indices over the lines not recalled", where,
                              victim_count));
        else if (victim_count == 1 && victim != allowed)
          env.error($sformatf("%s: line %0d gave up its slot, only line %0d may", where, victim,
                              allowed));

        // A slot was free once an acknowledge had left
        if (first_ack >= 0 && first_ack < opening.t_sent && victim_count != 0)
          env.error($sformatf("%s: line %0d drained although a recall ended at %0d, before the opening at %0d",
                              where, victim, first_ack, opening.t_sent));
        if (first_ack >= 0 && first_ack < opening.t_sent) freed_first++;

        // An opening answered before any recall took the least recently used line
        if (opening.done && opening.t_done < first_taken) begin
          opened_first++;
          if (victim != (is_recalled[0] ? -1 : 0))
            env.error($sformatf("%s: the opening finished at %0d before the first recall at %0d, victim line %0d",
                                where, opening.t_done, first_taken, victim));
        end
        expect_count_step(REG_CNT_DRAIN, drains, recalled.size() + victim_count, where);
        $display("fl_tb: %s %s, first recall %0d cycles after the opening header, first acknowledge %0d, opening answered at %0d, victim line %0d",
                 where, fmt.name(), gap, first_ack - opening.t_sent,
                 opening.t_done - opening.t_sent, victim);
      end
      foreach (victims[v]) $display("fl_tb: %s, victim line %0d in %0d cases", what, v,
                                    victims[v]);
      if (!victims.exists(-1) || !victims.exists(allowed))
        env.error($sformatf("cover: %s, the opening never both found a free slot and drained line %0d",
                            what, allowed));
      if (opened_first == 0)
        env.error($sformatf("cover: %s, the opening was never answered before the recalls",
                            what));
      if (freed_first == 0)
        env.error($sformatf("cover: %s, no acknowledge left before the opening header", what));
      for (int setting = -6; setting <= 36; setting++)
        if (!seen.exists(setting))
          env.error($sformatf("cover: %s, no first recall taken %0d cycles after the opening header",
                              what, setting));
    endtask

    // As send_around_recall, with several lines recalled at once
    task send_around_recalls(fl_req r, line_addr_t lines[$], int setting, output int gap);
      longint previous[$];
      longint sent;
      longint taken;
      foreach (lines[k])
        previous.push_back(env.recall_taken.exists(lines[k]) ? env.recall_taken[lines[k]] : -1);
      if (setting <= 0) begin
        clear_req_channel();
        foreach (lines[k]) env.recall_request[lines[k]] = 1'b1;
        cycles(-setting);
      end
      void'(submit(r));
      wait_sent(r, sent);
      hold_hot_adds(1'b0);
      if (setting > 0) begin
        wait_until(sent + longint'(setting) - 1);
        foreach (lines[k]) env.recall_request[lines[k]] = 1'b1;
      end
      wait_recall(lines[0], previous[0], taken);
      gap = int'(taken - sent);
      for (int k = 1; k < lines.size(); k++) wait_recall(lines[k], previous[k], taken);
    endtask

    task test_acc_edge_ninth_recalls();
      int unsigned forms = 5;
      start_test();
      require_accumulate();
      void'($value$plusargs("forms=%d", forms));
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int h = 0; h < 2; h++) env.requester(HOT_RID + h).window = 64;
      if (forms > 0) ninth_beside_recalls(13100, '{2, 5}, 1'b0, "lines 2 and 5 recalled");
      if (forms > 1) ninth_beside_recalls(13120, '{1, 3, 6}, 1'b0, "lines 1, 3 and 6 recalled");
      if (forms > 2) ninth_beside_recalls(13140, '{0, 4}, 1'b0, "lines 0 and 4 recalled");
      if (forms > 3)
        ninth_beside_recalls(13160, '{3, 4}, 1'b1, "lines 3 and 4 recalled beside hot adds");
      if (forms > 4)
        ninth_beside_recalls(13180, '{0, 2, 5}, 1'b1, "lines 0, 2 and 5 recalled beside hot adds");
      finish_accumulate('{1, 2, HOT_RID, HOT_RID + 1}, "after ninth openings beside recalls");
    endtask

    // Eight accumulate lines recalled back to back under held RSP credits or a held C

    // Modes:
    //   0: RSP credits spent and withheld, C ready. The recall bound applies to every recall.
    //   1: C held, RSP credits flowing, adds still arriving.
    //   2: both held.
    // In modes 1 and 2 the buffer is full, and asking for new lines while C is held queues
    // releases on C ahead of the recalls. While C is held the specification bounds no
    // recall by cycles. It bounds the releases that may leave ahead of the acknowledges
    // after a long stall, the order of C per line and the holds of B, which the test checks
    // at the end over the whole run.
    task eight_held_round(int unsigned base, int unsigned round, int unsigned mode,
                          int unsigned delay, int unsigned releases, fp_fmt_e fmt,
                          round_mode_e rm, output longint worst, output int unsigned drained);
      bit c_held = mode != 0;
      bit rsp_held = mode != 1;
      line_addr_t lines[$];
      line_addr_t filler = line_at(base + 8);
      int unsigned recall_start;
      int unsigned c_start;
      int unsigned b_held_before;
      longint last_sent = 0;
      longint stop;
      fl_req stuck[$];
      string where = $sformatf("round %0d mode %0d delay %0d releases %0d %s", round, mode,
                               delay, releases, fmt.name());

      for (int i = 0; i < 8; i++) lines.push_back(line_at(base + i));
      worst = 0;
      drained = 0;
      recall_all_lines("recall before a round", 1'b1);

      // A full buffer in the modes that hold C: 24 integer lines, then the eight
      // accumulate lines, used last
      if (c_held) begin
        for (int i = 0; i < 24; i++)
          void'(submit(make_scalar(EDGE_FILL_RID + i % 4, OP_ADD, 1'b0, SZ_8,
                                   {line_at(base + 16 + i), 6'd0}, 128'h1)));
        wait_idle();
      end
      if (rsp_held) begin
        void'(submit(make_scalar(FILL_RID, OP_ADD, 1'b0, SZ_8, {filler, 6'd0}, 128'h1)));
        wait_idle();
      end
      foreach (lines[i]) fill_line(1 + i, lines[i], term_image(fmt));
      wait_idle();
      foreach (lines[i]) void'(submit(make_acc_vec(1 + i, fmt, rm, lines[i], '1, term_image(fmt))));
      wait_idle();
      cycles(HELD_CREDITS + 20);

      // The unit spends its RSP credits, then adds, READs and DRAINs of the eight lines
      // issue until egress is full and wait behind it
      if (rsp_held) fill_egress(filler, 0);
      for (int k = 0; k < 4; k++)
        foreach (lines[i]) begin
          fl_req r;
          if (k == 2 && rsp_held)
            r = make_req(1 + i, i < 4 ? OP_READ : OP_DRAIN, 1'b1, SZ_64, {lines[i], 6'd0});
          else if (k == 1)
            r = make_acc_vec(1 + i, fmt, rm, lines[i], i % 2 == 1 ? '1 : 64'h0000_0000_FFFF_FFFF,
                             term_image(fmt));
          else
            r = make_acc(1 + i, fmt, rm, lines[i], (i + k) % 4, acc_term(fmt));
          stuck.push_back(submit(r));
        end

      if (c_held) begin
        // C held from the first of these headers, then new lines push releases into C
        wait_sent(stuck[0], last_sent);
        env.home_c_ready_pct = 0;
        for (int i = 0; i < int'(releases); i++)
          void'(submit(make_scalar(EDGE_FILL_RID, OP_ADD, 1'b0, SZ_8,
                                   {line_at(base + 48 + i), 6'd0}, 128'h1)));
      end
      foreach (stuck[i]) begin
        longint t;
        wait_sent(stuck[i], t);
        if (t > last_sent) last_sent = t;
      end
      wait_until(last_sent + longint'(delay));

      b_held_before = env.b_held_time.size();
      recall_start = env.recall_log.size();
      c_start = env.c_log.size();
      env.recall_worst = 0;
      recall_together(lines);

      // Hold C long enough that every acknowledge is ready when it opens
      if (c_held) begin
        stop = env.now + longint'(RECALL_BOUND) + 40 + longint'($urandom_range(0, 40));
        while (env.now < stop) cycles(1);
        env.home_c_ready_pct = round % 2 == 0 ? 100 : 40;
      end

      // RSP credits stay withheld until every acknowledge has been taken
      if (rsp_held) begin
        longint start = env.now;
        while (env.now - start < 1000) begin
          int unsigned acked = 0;
          foreach (lines[i]) if (ack_index(lines[i], -1, c_start) >= 0) acked++;
          if (acked == 8) break;
          cycles(1);
        end
        env.rsp_credit_pct = 100;
      end
      wait_idle();
      wait_home_quiet();
      env.home_c_ready_pct = 100;
      cycles(20);
      if (!c_held) worst = env.recall_worst;

      // Every line recalled once and acknowledged
      foreach (lines[i]) begin
        int r = -1;
        int ack;
        for (int j = recall_start; j < env.recall_log.size() && r < 0; j++)
          if (env.recall_log[j] == lines[i]) r = j;
        if (r < 0) begin
          env.error($sformatf("%s: line %0d was never recalled", where, i));
          continue;
        end
        ack = ack_index(lines[i], env.recall_log_time[r], c_start);
        if (ack < 0) env.error($sformatf("%s: no acknowledge for the recall of line %0d", where, i));
        else if (env.c_log[ack].kind == HC_RACK_DATA) drained++;
      end

      // Without releases no recall can be answered RACK_NOTHELD, so B must take every one
      if (releases == 0 && env.b_held_time.size() != b_held_before)
        env.error($sformatf("%s: B held the recalls of owned lines for %0d cycles", where,
                            env.b_held_time.size() - b_held_before));
      $display("fl_tb: %s, %0d lines answered RACK_DATA, worst recall %0d cycles%s", where,
               drained, env.recall_worst, c_held ? " (C held, not bounded)" : "");
    endtask

    task eight_held_rounds(int unsigned base, int unsigned rounds, int unsigned delay_step,
                           bit with_releases, string what);
      int unsigned round = 0;
      int unsigned all_drained[3] = '{0, 0, 0};
      int unsigned release_then_not_held;
      int unsigned stretches;
      int unsigned storms;
      int unsigned behind;
      longint worst = 0;
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      env.recall_bound_c_ready_only = 1'b1;
      env.requester(FILL_RID).window = 128;
      for (int i = 1; i <= 8; i++) env.requester(i).window = 16;
      for (int mode = 0; mode < 3; mode++)
        for (int trial = 0; trial < (mode == 0 ? 13 : int'(rounds)); trial++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
          round_mode_e rm = round_mode_e'(round % 5);
          int unsigned delay = mode == 0 ? trial : delay_step * trial;
          int unsigned releases = with_releases && mode != 0 ? trial % 5 : 0;
          longint round_worst;
          int unsigned drained;
          eight_held_round(base + 64 * round, round, mode, delay, releases, fmt, rm, round_worst,
                           drained);
          round++;
          if (round_worst > worst) worst = round_worst;
          if (drained == 8) all_drained[mode]++;
        end
      check_c_order(release_then_not_held);
      check_ack_order(stretches, storms, behind);
      $display("fl_tb: %s, rounds with all eight lines answered RACK_DATA: %0d with RSP held, %0d with C held, %0d with both",
               what, all_drained[0], all_drained[1], all_drained[2]);
      $display("fl_tb: %s, worst recall with RSP credits held %0d cycles, bound %0d, %0d stretches of C held checked, %0d with several recalls open, %0d releases right behind the acknowledges, %0d releases followed by RACK_NOTHELD, %0d recalls bounded, %0d not bounded",
               what, worst, RECALL_BOUND, stretches, storms, behind, release_then_not_held,
               env.cnt_bound_ready, env.cnt_bound_unchecked + env.cnt_bound_stalled);
      for (int mode = 0; mode < 3; mode++)
        if (all_drained[mode] == 0)
          env.error($sformatf("cover: %s, mode %0d never drained all eight recalled lines", what,
                              mode));
      if (storms < rounds)
        env.error($sformatf("cover: %s, only %0d stretches of C held ended with several recalls open",
                            what, storms));
    endtask

    task test_acc_edge_eight_held();
      start_test();
      require_accumulate();
      eight_held_rounds(60000, 8, 5, 1'b0, "eight lines");
      finish_accumulate('{1, 2, 3, 4, 5, 6, 7, 8}, "after eight recalls under held channels");
    endtask

    // As above, with up to four new lines asked for while C is held, so releases wait in C
    // ahead of the acknowledges
    task test_acc_edge_eight_releases();
      start_test();
      require_accumulate();
      eight_held_rounds(14000, 8, 3, 1'b1, "eight lines behind releases");
      finish_accumulate('{1, 2, 3, 4, 5, 6, 7, 8}, "after eight recalls behind releases");
    endtask

    // Adds refused for poison on a line in normal mode

    // The line is written with FP32 subnormals except in its poisoned chunk 7. An add to
    // chunk 7 is refused under the FTZ value refused_ftz, FTZ is then set to open_ftz, and
    // four adds to elements 0 to 3 open the line. The refused add never opened it, so only
    // open_ftz may decide whether the line values and operands are flushed.
    task refused_open_round(line_addr_t line, logic [3:0] refused_ftz, logic [3:0] open_ftz,
                            string what);
      byte_mask_t clean = 64'h00FF_FFFF_FFFF_FFFF;
      logic [31:0] operands[4] = '{32'h8000_0F0F, 32'h0020_0F0F, 32'h0010_0F0F, 32'h8000_0F0F};
      logic [31:0] kept[4] = '{32'h8030_0F0F, 32'h0050_0F10, 32'h801F_F0F3, 32'h002F_F0F4};
      logic [31:0] flushed[4] = '{32'h8000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000};
      bit flush = open_ftz[1];
      line_data_t image = '0;
      fl_req fill;
      fl_req refused;
      fl_req adds[4];
      fl_req read;

      // Subnormals 0x0030_00nn, negative in elements 0 and 2
      for (int e = 0; e < 14; e++)
        image[32*e+:32] = (e == 0 || e == 2 ? 32'h8000_0000 : 32'h0) | 32'h0030_0000 | 32'(e);
      set_ftz(refused_ftz);
      env.force_poison[line] = 8'h80;
      fill = submit(make_vec(1, OP_SWAP, 1'b0, SZ_4, line, clean, image));
      wait_idle();
      refused = submit(make_acc(1, FMT_FP32, RM_RNE, line, 15, 64'h0000_0F0F));
      wait_idle();

      set_ftz(open_ftz);
      foreach (adds[e]) adds[e] = submit(make_acc(1, FMT_FP32, RM_RNE, line, e, operands[e]));
      read = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
      wait_idle();

      expect_status(fill, ST_OK);
      expect_status(refused, ST_ERR_POISON);
      expect_flags(refused, FL_NONE, what);
      foreach (adds[e]) expect_status(adds[e], ST_OK);
      expect_drains(refused, adds[0], 0, $sformatf("%s, opening after the refused add", what));
      expect_status(read, ST_OK);
      expect_flags(read, FL_NONE, what);
      for (int e = 0; e < 4; e++)
        expect_element(read, e, FMT_FP32, flush ? flushed[e] : kept[e],
                       $sformatf("%s, FTZ 0x%01h at the refusal and 0x%01h at the opening", what,
                                 refused_ftz, open_ftz));
      for (int e = 4; e < 8; e++)
        expect_element(read, e, FMT_FP32, image[32*e+:32], $sformatf("%s, untouched", what));
      expect_sticky(1, FL_NONE, what);
    endtask

    task test_acc_edge_refused_open_ftz();
      start_test();
      require_accumulate();
      refused_open_round(line_at(13300), 4'h0, 4'hF, "flush set after the refused add");
      refused_open_round(line_at(13301), 4'hF, 4'h0, "flush cleared after the refused add");
      set_ftz(4'h0);
      finish_accumulate('{1}, "after the refused openings");
    endtask

    // Lines 0 to 7 accumulate, opened in that order, so line 0 is the least recently used.
    // An add refused for poison on line 8 in normal mode does not open it and must drain no
    // line. Only the opening add on line 8 that follows later may take line 0's slot.
    task test_acc_edge_refused_open_victim();
      logic [63:0] one = fp_const(FMT_FP32, FK_ONE);
      line_data_t image = '0;
      line_addr_t lines[9];
      fl_req opens[8];
      fl_req reads[8];
      fl_req refused;
      fl_req later_op;
      fl_req opening;
      fl_req victim_read;
      int unsigned drains;
      start_test();
      require_accumulate();
      foreach (lines[i]) lines[i] = line_at(13320 + i);
      for (int e = 0; e < 16; e++) image[32*e+:32] = one;

      // Eight lines open in turn
      for (int i = 0; i < 8; i++) fill_line(1, lines[i], image);
      wait_idle();
      foreach (opens[i]) begin
        opens[i] = submit(make_acc(1, FMT_FP32, RM_RNE, lines[i], 0, one));
        wait_idle();
      end

      // Line 8 owned in normal mode, then the refused add
      env.force_poison[lines[8]] = 8'h80;
      void'(submit(make_req(1, OP_READ, 1'b1, SZ_8, {lines[8], 6'd0})));
      wait_idle();
      read_count(REG_CNT_DRAIN, drains);
      refused = submit(make_acc(1, FMT_FP32, RM_RNE, lines[8], 15, one));
      wait_idle();
      foreach (reads[i]) begin
        reads[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {lines[i], 6'd0}));
        wait_idle();
      end

      foreach (opens[i]) expect_status(opens[i], ST_OK);
      expect_status(refused, ST_ERR_POISON);
      expect_flags(refused, FL_NONE, "refused add");
      foreach (reads[i]) begin
        string what = $sformatf("line %0d after the refused add on line 8", i);
        expect_status(reads[i], ST_OK);
        expect_drains(opens[i], reads[i], 0, what);
        expect_element(reads[i], 0, FMT_FP32, 64'h4000_0000, what);
      end
      expect_count_step(REG_CNT_DRAIN, drains, 0, "refused add on line 8");

      // Line 8 never opened, so an integer op on it takes no drain index
      read_count(REG_CNT_DRAIN, drains);
      later_op = submit(make_scalar(1, OP_ADD, 1'b0, SZ_4, {lines[8], 6'd0}, 128'h1));
      wait_idle();
      expect_status(later_op, ST_OK);
      expect_drains(refused, later_op, 0, "integer op after the refused add");
      expect_count_step(REG_CNT_DRAIN, drains, 0, "integer op on line 8");

      // A clean add on line 8 is the ninth opening and drains line 0
      opening = submit(make_acc(1, FMT_FP32, RM_RNE, lines[8], 1, one));
      wait_idle();
      victim_read = submit(make_req(1, OP_READ, 1'b1, SZ_4, {lines[0], 6'd0}));
      wait_idle();
      expect_status(opening, ST_OK);
      expect_drains(reads[0], victim_read, 1, "line 0 after the ninth opening");
      expect_element(victim_read, 0, FMT_FP32, 64'h4000_0000, "line 0 after its drain");
      expect_count_step(REG_CNT_DRAIN, drains, 1, "ninth opening");
      finish_accumulate('{1}, "after the refused add beside eight lines");
    endtask

    // Ordered and unordered streams across recalls

    // Requesters 1 to 3 send ordered streams and 4 and 5 unordered ones over four accumulate
    // lines, each with its own format and rounding mode, and two integer lines. Accumulate
    // adds (a few in another key), integer ops, direct FP ops, READs and DRAINs mix on the
    // accumulate lines, and the home recalls a line every 8 to 40 cycles, so lines are
    // recalled while accumulating, acquired again and opened again. Some rounds trickle RSP
    // credits or delay headers. Variant I refuses the accumulate adds, DRAINs and FP ops in
    // the middle of the streams.
    task test_acc_edge_streams();
      line_addr_t acc_lines[4];
      line_addr_t int_lines[2];
      fp_fmt_e line_fmt[4];
      round_mode_e line_rm[4];
      fl_req sent[$];
      int unsigned rounds = 16;
      int unsigned per_round = 400;
      int unsigned recalls = 0;
      int unsigned reopened = 0;
      int unsigned ordered_reacquired = 0;
      int unsigned ordered_refused = 0;
      int unsigned accumulating_recalls = 0;
      start_test();
      void'($value$plusargs("rounds=%d", rounds));
      void'($value$plusargs("per_round=%d", per_round));
      for (int i = 0; i < 4; i++) begin
        acc_lines[i] = line_at(15000 + i);
        line_fmt[i] = fp_fmt_e'(1 + i % 3);
        line_rm[i] = round_mode_e'((2 * i + 1) % 5);
      end
      foreach (int_lines[i]) int_lines[i] = line_at(15010 + i);
      for (int rid = 1; rid <= 5; rid++) env.requester(rid).window = 32;
      env.home_latency_min = 20;
      env.home_latency_max = 60;

      for (int round = 0; round < int'(rounds); round++) begin
        longint start;
        env.rsp_credit_pct = round % 4 == 3 ? $urandom_range(15, 50) : 100;
        env.hdr_lag_pct = round % 3 == 2 ? $urandom_range(5, 30) : 0;
        for (int i = 0; i < int'(per_round); i++) begin
          int unsigned rid = 1 + $urandom_range(0, 4);
          bit ordered = rid <= 3;
          int unsigned pick = $urandom_range(0, 99);
          int unsigned index = $urandom_range(0, 3);
          line_addr_t line = acc_lines[index];
          fp_fmt_e fmt = line_fmt[index];
          round_mode_e rm = line_rm[index];
          int unsigned elements = LINE_BYTES / (1 << fp_size(fmt));
          fl_req r;
          if ($urandom_range(0, 99) < 4) begin
            fmt = fp_fmt_e'($urandom_range(1, 3));
            rm = round_mode_e'($urandom_range(0, 4));
            elements = LINE_BYTES / (1 << fp_size(fmt));
          end
          if (pick < 20) begin
            r = random_int_op(rid, int_lines[$urandom_range(0, 1)], ordered, 20, 20);
          end else if (pick < 55) begin
            r = make_acc(rid, fmt, rm, line, $urandom_range(0, elements - 1),
                         $urandom_range(0, 9) == 0 ? fp_random(fmt) : acc_term(fmt));
          end else if (pick < 65) begin
            r = make_acc_vec(rid, fmt, rm, line, $urandom_range(0, 1) == 1 ? '1 :
                             random_element_mask(fp_size(fmt)), term_image(fmt));
          end else if (pick < 75) begin
            r = random_int_op(rid, line, ordered, 20, 0);
          end else if (pick < 88) begin
            size_e size = size_e'($urandom_range(0, 6));
            int unsigned bytes = 1 << size;
            r = make_req(rid, OP_READ, 1'b1, size,
                         {line, 6'(($urandom_range(0, 63) / bytes) * bytes)});
          end else if (pick < 94) begin
            r = make_req(rid, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0});
          end else begin
            r = make_fp(rid, OP_FADD, 1'b1, fmt, rm, line, $urandom_range(0, elements - 1),
                        acc_term(fmt));
          end
          r.flit.ordered = ordered;
          sent.push_back(submit(r));
        end

        // Recalls while the streams run
        start = env.now;
        while (env.busy() != 0 && env.now - start < 200000) begin
          line_addr_t line;
          cycles($urandom_range(8, 40));
          line = $urandom_range(0, 4) == 0 ? int_lines[$urandom_range(0, 1)] :
                 acc_lines[$urandom_range(0, 3)];
          if (env.owned_lines.exists(line)) begin
            env.recall_request[line] = 1'b1;
            recalls++;
          end
        end
        wait_idle();
        wait_home_quiet();
        env.rsp_credit_pct = 100;
        env.hdr_lag_pct = 0;
      end

      // Cover: ordered requests that had to acquire their line again, refusals inside
      // ordered streams, and accumulate lines opened again after a recall that drained them
      foreach (sent[i]) begin
        fl_req r = sent[i];
        longint key;
        if (!r.done || !r.flit.ordered) continue;
        if (r.rsp.status == ST_ERR_UNSUPPORTED) ordered_refused++;
        if (r.rsp.epoch == '0) continue;
        key = fl_ref_model::epoch_key(env.model.era, r.rsp.epoch);
        if (env.model.epochs.exists(key) && env.model.epochs[key].t_grant > r.t_sent)
          ordered_reacquired++;
      end
      env.model.replay_all();
      foreach (acc_lines[i]) begin
        fl_epoch history[$];
        foreach (env.model.epochs[key])
          if (env.model.epochs[key].line == acc_lines[i]) history.push_back(env.model.epochs[key]);
        foreach (history[k]) begin
          fl_epoch e = history[k];
          int top = -1;
          bit drained_at_release;
          foreach (e.ops[c]) if (c > top) top = c;
          drained_at_release = e.released && e.drain_index.size() > 0 &&
                               e.drain_index[e.drain_index.size() - 1] > top;
          if (drained_at_release) accumulating_recalls++;
          if (drained_at_release && k + 1 < history.size()) begin
            fl_epoch next = history[k+1];
            bit opened = 1'b0;
            foreach (next.ops[c])
              if (fl_ref_model::is_acc_add(next.ops[c].flit) && next.ops[c].rsp.status == ST_OK)
                opened = 1'b1;
            if (opened) reopened++;
          end
        end
      end
      $display("fl_tb: %0d requests, %0d recalls asked, %0d releases of accumulating lines, %0d epochs opened again after one, %0d ordered requests waited for a grant of their line, %0d ordered requests refused",
               sent.size(), recalls, accumulating_recalls, reopened, ordered_reacquired,
               ordered_refused);
      if (ordered_reacquired < 20)
        env.error($sformatf("cover: only %0d ordered requests waited for a grant of their line",
                            ordered_reacquired));
      if (has_fp && reopened < 20)
        env.error($sformatf("cover: only %0d accumulate lines opened again after a drained release",
                            reopened));
      if (!has_fp && ordered_refused < 100)
        env.error($sformatf("cover: only %0d refusals inside ordered streams", ordered_refused));
      finish_accumulate('{1, 2, 3, 4, 5}, "after the streams");
    endtask

    virtual task run_test(string name);
      case (name)
        "acc_edge_recall_offsets": test_acc_edge_recall_offsets();
        "acc_edge_ninth_recalls": test_acc_edge_ninth_recalls();
        "acc_edge_eight_held": test_acc_edge_eight_held();
        "acc_edge_eight_releases": test_acc_edge_eight_releases();
        "acc_edge_streams": test_acc_edge_streams();
        "acc_edge_refused_open_ftz": test_acc_edge_refused_open_ftz();
        "acc_edge_refused_open_victim": test_acc_edge_refused_open_victim();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
