=============
Design Review
=============

The plan was reviewed before any design work by working concrete cases
through it, a second review added the R2 rows, and a review of the FP,
accumulate, barrier and monitor units and their seams added DR-15 to DR-20.
A review of the registered accumulate issue added DR-21 to DR-25, and a test
of that change found DR-26. A directed test of grant errors found DR-27 in
the specification. A review of the accumulate stop registered in the
manager added DR-28 to DR-30, and a random run found DR-31 in the
specification. The layout of the accumulate slot logic found DR-32, and a
port test of the fields that requests ignore found DR-33. A review of the
accumulate manager found DR-34 with a probe of its unit testbench. The
fifth layout of the accumulate slot logic found DR-35, and the layout of
the FP datapath found DR-36. Each row
below is a fault shown with a failing case, the fix that is now part of the
design, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Add A to line L issues at *t* and writes at *t* + 3. Add C to L
       issues at *t* + 2 and reads the RAM after A has left EX but before
       its write lands, so A's update is lost. Accumulate add n + 4 issued
       a cycle late, an integer op right behind an FP op on the same bytes
       and an FP op right behind an integer op fail the same way.
     - High
     - The WB register is forwarded by slot into EX and F1, and RD takes
       the WB write data or the landed register on a row match. Every op
       behind an FP op on its line waits four cycles, whatever bytes it
       touches (DR-15). Only an accumulate add behind an accumulate add goes
       back to back, because it takes the next of four partials.
     - ``dr01_same_line_gaps`` (integer and READ pairs and triples at gaps
       0 to 7), ``rand_hot_lines``, ``fp_dr15_gaps`` (FP and integer pairs
       at gaps 0 to 7), ``fp_rand_hot``. Pipeline model counterexamples P1
       and P2 in ``dr01_same_line_gaps``, P3 in ``fp_p3_fp_gap``.
       ``acc_dr16_drain_gaps`` and ``acc_fetch_in_flight`` for accumulate
       adds followed by other ops.
   * - DR-2
     - An FP op issued at *c* and an integer op to another line issued at
       *c* + 3 both reach WB at *c* + 6, and one write, commit or response
       is lost.
     - High
     - IS reserves a WB cycle per op and holds an op whose cycle is taken
     - ``dr02_wb_slots`` for integer streams, and the line buffer checker's
       ``a_issue_wb_slot_free`` (no issue into a taken WB cycle), and
       ``fp_p4_wb_slots`` for FP and integer ops meeting in WB (pipeline
       model counterexample P4).
   * - DR-3
     - Holding D until the first op issues deadlocks. Ordered O1 to line Y
       and O2 to line X, the grant of X arrives first and waits for O2, O2
       waits for O1, and O1 waits for the grant of Y behind it.
     - High
     - A grant is written into the line RAM when D is accepted, and
       accepting D never waits for an op
     - ``dr03_grant_order`` (reverse grants, then grants under hot-line
       traffic), ``unit.tracker`` reverse_grants. The message model's
       deadlock check (Protocol models) passes.
   * - DR-4
     - Partials seeded with -0 turn an exact +0 sum into -0 under RDN, and a
       combine rewrites elements no mask covered (an integer word
       0xFFFF_FFFF in an FP32 line comes back as 0x7FC0_0000).
     - High
     - P0 is the widened line, P1 to P3 start empty and are passed through,
       and only touched elements are written
     - ``acc_dr04_foreign_bytes`` in every rounding mode and
       ``acc_dr04_signed_zero``
   * - DR-5
     - Nine lines take turns in eight accumulate slots. Each slot eviction
       rounds a line with no trace in the commit numbers, so a replay cannot
       tell which partial later adds used.
     - High
     - Every drain takes a commit index, so a gap marks it
     - ``acc_dr05_slot_rotation`` and ``acc_nine_lines`` with per-line
       replay
   * - DR-6
     - At 0.55 offered load on distinct lines the trackers fill in bursts.
       After the first RETRY every newcomer is retried, each accepted op
       costs two headers and three RSP flits, and throughput falls to 0.33
       per cycle with no way out of retry. One hot line falls the same way
       after a recall, with a home of 140 to 200 cycles.
     - High
     - Headers wait a hold window before RETRY, and grants ride on RSP flits
       to the same requester. A newcomer behind an owed credit is held like
       one that finds no tracker, and takes a tracker from the cycle after
       the owed queue has emptied.
     - ``dr06_distinct_rate`` at a 100-cycle home with saturating
       requesters, reporting rate and retries, and ``hot_line_recall_rate``
       at several home latencies up to 200 cycles
   * - DR-7
     - Ordered r1 from B is retried and B is granted a credit. Ordered r2
       arrives while nothing is owed and takes a free tracker, so r2
       commits before r1.
     - High
     - Count of retried requests not yet resent per requester, and ordered
       requests without the credit bit are retried while it is nonzero
     - ``dr07_ordered_retry``, ``m4_ordered_free_tracker``,
       ``rand_retry_storm``. Message model counterexample M4, and M6 in
       ``m6_retry_order``.
   * - DR-8
     - Waiting for the ordered predecessor to commit caps one ordered
       requester at 0.25 integer ops per cycle on a hot line, and the second
       of two ordered buffer-hit fetches takes 9 to 10 cycles.
     - High
     - An ordered op issues once its predecessor has issued. Barrier and
       monitor requests still wait for commit.
     - ``dr08_ordered_hot`` and ``target_hot_line`` (rate and latency,
       ordered and unordered)
   * - DR-9
     - ARM(X) waits in the monitor queue while X's grant lands. The set
       still looks empty, so X is not marked watched, the next atomic makes
       no lookup and the waiter never wakes.
     - High
     - A set counts as occupied from the moment an ARM enters the queue
     - ``mon_arm_queued_grant`` (ARM waiting while its line is granted, then
       an atomic with the wake checked), and the monitor unit testbench
   * - DR-10
     - With SNP credits withheld the monitor queue fills. A commit on a
       watched line cannot queue its lookup and the wake is missed, and
       notices held on B block the recalls behind them, so no recall bound
       holds.
     - High
     - A full queue sets a pending broadcast, B is never held for a notice,
       and the recall bound counts from B valid
     - ``mon_full_queue`` (SNP credits withheld while atomics hit watched
       lines and notices flood, recall bounds checked), ``unit.monitor``
       test ``queue_full``
   * - DR-11
     - The last ARRIVE reads the barrier at *t* and the sweeper reads it at
       *t* + 1, and both write. The generation closes twice, with a
       completed and a timed-out wake.
     - Medium
     - Every read-modify-write of a barrier entry, the sweeper's included,
       blocks other accesses to it until the write lands
     - ``bar_timeout_race``, sweeping the last arrival across the deadline
       cycle by cycle, the barrier checker's one-wake-per-generation
       assertion, and ``unit.barrier`` test ``race``
   * - DR-12
     - Recall acks go first on C. A RACK_NOTHELD for X overtakes X's queued
       dirty writeback, and the home serves stale data.
     - Medium
     - C messages of one line keep their order, and a recall turns a
       queued writeback of its line into the recall ack
     - ``dr12_recall_vs_evict`` with C backpressured, ``m5_recall_sweep``.
       Message model counterexample M5.
   * - DR-13
     - The block alone is reset while it owns lines. The home still records
       it as owner, and the next acquire of such a line waits for a release
       that never comes.
     - High
     - The home link and the fabric interface are reset with the block, and
       the specification says what every port does in reset
     - ``dr13_reset_partners``, ``reset_first_access``, ``rand_reset``
   * - DR-14
     - The one-cycle EX loop (128-bit add, element segmentation, min and max
       select, forwarding mux) is estimated at 2.1 to 2.4 ns against 2.5 ns.
     - Low
     - Synthesize the ALU with its forwarding path early and restructure it
       if it misses
     - Synthesis of the line buffer alone at the slow corner, +1,111 ps on
       the EX stage (``make synth SYN_DESIGN=fl_line_buffer``)
   * - R2-1
     - The home recalls each line right after granting it. The recall stops
       issue before the acquiring request can issue, the request acquires
       again, and the same happens for ever.
     - High
     - Grant-first-op rule. The acquiring head issues with priority before
       the recall stops issue, unless its ordered stream holds it. The
       recall bound includes this wait.
     - ``r2_1_recall_after_grant`` and ``m3_recall_each_grant`` with a home
       model that recalls on every E. Message model counterexample M3.

   * - R2-2
     - A credit grant rides on whatever RSP flit leaves next, so it reaches
       a requester that was not owed it. That requester resends nothing and
       the owed one waits for ever.
     - High
     - A grant rides only on a flit to the same requester, otherwise it
       leaves as a CREDIT flit, which the RSP bandwidth budget counts
     - ``r2_2_grant_two_requesters`` with several requesters retried at
       once. Message model counterexample M7.
   * - R2-3
     - An ordered integer op issues one cycle after its ordered FP
       predecessor. The FP op reaches WB six cycles after IS and the integer
       op three, so the integer op commits first.
     - High
     - IS holds an ordered op until its WB cycle falls after its
       predecessor's, whatever the lines
     - ``fp_r23_ordered_fp_then_int``. Pipeline model counterexample P5 in
       ``fp_p5_ordered``.

   * - R2-4
     - A set has overflowed and an ARM for it is still in the queue. A
       lookup clears the set and its occupancy, the ARM is written later
       into a set that looks empty, and its waiter is never woken.
     - High
     - Queued ARMs are counted apart from stored entries. Clearing a set
       removes only stored entries and the overflow flag, and a set is
       occupied while either count is nonzero.
     - ``mon_overflow_queued_arm``, and ``unit.monitor`` test
       ``overflow_clear``
   * - R2-5
     - Credits are granted only when a tracker frees, one per cycle. When
       two trackers free in one cycle, one of them gets no grant and stays
       idle, because newcomers are retried while anyone is owed. After
       enough such cycles one tracker carries all traffic while 63 are
       idle.

     - High
     - Grant an owed credit in every cycle in which a free unreserved
       tracker exists
     - ``r2_5_retry_no_lock``, and ``pinned_hot_line`` for the
       requirement's case of 64 trackers pinned by one hot line while
       another requester retries
   * - DR-15
     - An FP32 fetch-add to bytes 0 to 3 of line L issues at 10 and reaches
       WB at 16. An integer fetch-XOR to bytes 8 to 15 of L, accepted after
       it, issues at 11 and reaches WB at 14. It commits first, and its
       whole-line image misses the FP add.
     - High
     - Ops on one line reach WB in issue order whatever bytes they touch.
       Any op behind an FP op on its line issues at least four cycles after
       it, except an accumulate add behind an accumulate add, which takes
       the next partial and reaches WB in issue order anyway.
     - ``fp_dr15_gaps`` (FP then integer on disjoint and shared bytes at
       every gap 0 to 7). Pipeline model counterexample P8.
   * - DR-16
     - Scalar FP32 accumulate adds go to one element once per cycle. Add 1
       stores into empty P1 at its WB, but add 5 reads the valid bit four
       cycles after add 1 issued, sees the element empty and overwrites it.
     - High
     - Valid and touched bits are set when the add passes RD, before any
       later add reads them
     - ``unit.acc_manager``, ``acc_target_hot_line`` (scalar FP32 adds to
       one element every cycle with exact replay of every drain) and
       ``acc_recall_sweep`` (recalls landing 0 to 7 cycles after the last
       adds) and ``acc_dr16_drain_gaps`` (DRAIN, READ and other ops 0 to 7
       cycles after the last adds)
   * - DR-17
     - A hot accumulate line issues FP ops every cycle. An integer op wants
       WB cycle *t* + 3, which the FP op issued three cycles earlier always
       holds, so integer ops and READs starve.
     - High
     - In a cycle in which a short op is held only because its WB cycle is
       taken, and the two IS cycles before started long ops or accumulate
       passes, no long op issues. In the first cycle whose WB is free after
       such a hold, short ops go first
     - ``fp_dr17_int_beside_fp`` (integer fetch latency beside an FP stream
       to other lines, with a bound), ``unit.tracker`` test ``fp_hot``.
       Pipeline model counterexample P9.
   * - DR-18
     - Eight accumulate lines recalled in cycles 0 to 7 need 48 combine
       passes on the one FP datapath, so the last ack leaves about 52
       cycles after its recall, against a bound of 32
     - High
     - The recall bound is restated as 80 cycles with a step-by-step budget
       in the architecture, and drain passes go ahead of new ops at IS
     - ``acc_recall_eight`` recalls eight accumulate lines back to back
       in FP32, FP16 and BF16. Its worst recall took 61 cycles against 80
       (seed 1), 62 once the manager registered the stop, and the testbench checks the bound on every recall of
       every test.
   * - DR-19
     - Set S is empty, and the grant of L and ARM(L) arrive in one cycle.
       The grant reads occupancy 0, the ARM misses the owned-line check,
       and L stays unwatched. A commit's clear of the watched bit beating an
       ARM's set in the same cycle fails the same way.
     - High
     - A grant's watched bit counts ARMs entering the queue for its set in
       the same cycle, and an ARM's set wins over a lookup's clear
     - ``mon_arm_grant_same_cycle`` and ``mon_arm_commit_same_cycle``
       (ARM swept around the grant and through a commit stream, wake
       checked), ``unit.monitor`` test ``same_cycle``
   * - DR-20
     - FTZ is read at drain time, so an FP16 sum of 2^-20 drains to 0x0010
       or to +0 depending on whether a recall lands before or after an FTZ
       write made while the unit was idle
     - Medium
     - The FTZ bit of the storage format is latched at opening with the
       rounding mode
     - ``acc_mode_changes`` (FTZ written while a line is open) and
       ``acc_ftz`` (FTZ at widening and at the final rounding)
   * - DR-21
     - The manager sees a tracker issue one cycle late. A two-pass add is
       followed by a drain request, and the combine frame is decided while
       the half 1 pass is still in RD, before it sets the half 1 touched
       bits, so the frame leaves half 1 out and the add's upper bytes are
       lost.
     - High
     - No decision is made on a line slot while an add pass of its
       accumulate slot is in the manager's RD, the half 1 pass included
     - ``dr21_two_pass_then_drain``. ``unit.acc_manager`` issues two-pass adds
       with drains, READs and other ops right behind them.
   * - DR-22
     - The first add after an opening issues in the stop cycle of a recall.
       One cycle later the slot still reads as not live, so it is freed
       without a pass, and the line is released without the add.
     - High
     - The rule of DR-21 covers every decision, freeing a slot that is not
       live included
     - ``dr22_first_add_recall``. ``acc_recall_sweep`` recalls at every cycle
       after the last adds.
   * - DR-23
     - A poisoned add X and add Y right behind it take the same partial.
       Add Z four adds later matches Y in F4 and X in WB, and if the landed
       register wins, Z adds onto the partial without Y.
     - Medium
     - A poisoned add has no write tag, and the F4 match goes ahead of the
       WB match
     - ``dr23_poison_hot_acc``. ``unit.acc_manager`` and ``acc_poison``
       send adds that touch poisoned chunks on hot lines.
   * - DR-24
     - The manager registers the tracker issue before the release read's
       bank block gates it. A blocked DRAIN then takes the kept flags,
       and a blocked two-pass add injects a half 1 pass with no request.
     - Medium
     - The manager registers the final issue valid, after the bank block
     - ``dr24_drain_beside_release``. The manager takes the same issue valid as
       the line buffer, and ``acc_open_beside_release`` puts release reads
       beside accumulate traffic.
   * - DR-25
     - Use for the least recently used order is counted when an add
       reaches RD, one cycle after its issue, so a ninth line opening in
       that cycle can choose the slot that was just used.
     - Low
     - A slot with an add in the manager's RD is not chosen as victim
     - ``dr25_lru_victim``. ``acc_nine_lines`` and
       ``acc_dr05_slot_rotation`` rotate more lines than slots.
   * - DR-26
     - An accumulate add at the head of a slot that waits for its first op
       after a grant asks for an opening. The slot is stopped and released
       before the manager has cleared the request, and the manager then
       opens accumulate mode on a slot that is no longer owned and injects
       its passes there.
     - High
     - The release of a slot waits while a request of the trackers for it is
       pending
     - ``acc_open_beside_release`` (found by the line buffer checker's
       ``a_fill_idle_slot``)
   * - DR-27
     - A scalar request to a line whose acquire ends in a grant error has
       its header six cycles before the D transfer and its operand beat
       four cycles behind the header. It is answered ST_OK after a new
       acquire, where the specification promised ST_ERR_HOME because it
       counted the window of either outcome from the header. Ingress
       accepts a request only once its last operand beat is in. No data is
       lost.
     - Low
     - The specification counts the window from the later of the header
       and the last operand beat, and says when ingress accepts a request.
       The RTL is unchanged.
     - ``grant_error_race`` (headers 3 to 6 cycles ahead of D, lane-wise
       probes and probes whose beat lags the header)
   * - DR-28
     - Eight accumulate lines, each just granted with its first add held
       until the first-op wait ends, are recalled in cycles 0 to 7 and
       stopped in cycles 10 to 17. Line 1 gets a two-pass add in its stop
       cycle and is settled only in cycle 12, where line 2 wins the round
       robin, and every later frame finds a line ahead of it. Line 1 is
       drained last and its acknowledge is valid in cycle 75, or 77 when two
       opening passes take the bank of its release read. The Recall bound
       table gave 72, because it assumed drains in recall order and
       subtracted the seven cycles between the first and the last recall.
     - Low
     - The table counts this case from the first recall. RECALL_BOUND = 80
       holds for this case. DR-34 later replaced the round robin with recall
       order, so the drain order given here no longer holds and the worst
       case found is the one under DR-34.
     - ``unit.acc_manager`` replays the manager's part: stops in cycles 10
       to 17 and drains starting every six cycles from 14. Since DR-34 they
       go in the order 1 to 8 and line 8's release hold drops in cycle 71
       (before, 2 to 8 and then 1, with line 1's dropping in 71).
       ``acc_recall_eight`` checks the bound at the ports but does not
       build this case. ``acc_recall_after_add``, ``acc_recall_at_open``,
       ``acc_recall_lru_victim``, ``acc_recall_slot_taken``,
       ``acc_recall_with_probe`` and ``acc_recall_eight_ninth`` sweep
       recalls across the cycles that the registered stop moves.
   * - DR-29
     - With the release hold forced high by the raw stop in the stop's first
       cycle, a path runs from the home interface's stop flop through the
       manager into the release pick. Each unit run times only its own part
       against 500 ps port budgets (1,500 ps for the feed-through in the
       manager and 2,000 ps after the hold in the home interface), so both
       can pass while the whole path misses 2.5 ns.
     - Medium
     - The term is left out. A slot whose hold is low when the stop is
       raised has nothing for the manager to do, which the checker asserts
       (``a_release_unseen_clean``, ``a_stale_stop_clean``).
     - ``unit.acc_manager`` (a clean line is not held in its first stop
       cycle) and the assertions in every run with the manager. A Yosys
       cone of ``fl_acc_slots`` showed that ``hif_acc_stop_i`` reached only
       its own flop. Since DR-34 it also reaches the drain age matrix
       through one gate, still only flops.
   * - DR-30
     - A snapshot frame is decided at *T* - 6, and the stop of another
       settled line is raised at *T*. The manager sees it at *T* + 1 and
       *T* + 2, seven and eight cycles after the frame, where no frame may
       start, so the drain starts three cycles later than with the stop
       taken straight in, where the architecture said one.
     - Low
     - The architecture gives the three cycles. The bound is not affected,
       because no such frame comes first in its worst case.
     - ``unit.acc_manager``: the drain behind that frame injects its first
       pass at *T* + 5
   * - DR-31
     - Requester 7 sends an ordered MON_DISARM of line L, which waits behind
       earlier requests of its stream, and 310 cycles later an unordered
       MON_ARM of L. The ARM enters the monitor queue at once and is
       answered, the DISARM is applied after it and removes the new entry
       (it is answered 24 cycles after the ARM), and an atomic and notices
       of L that follow wake nobody. The
       sync model counted a wake as owed because it let only a DISARM sent
       after the ARM remove its entry, and it failed ``mix_random_all``
       seed 3 of variant F (seeds 78 and 152 before the registered stop). The
       specification gave the order of the two requests as free in its set
       rule, while its same-line rule could be read as covering them.
     - Low
     - The specification says that barrier and monitor requests are outside
       the same-line order and that an ARM may be passed by an earlier
       DISARM still unanswered at its header, unless both are in one
       ordered stream. The sync model owes no wake in that case. The RTL is
       unchanged.
     - ``mon_arm_passes_disarm`` (an ordered DISARM held behind an atomic
       on a held line, an unordered ARM passing it, and the same pair in one
       stream), three histories of ``sync_model_selftest``
   * - DR-32
     - After layout of ``fl_acc_slots`` (``make pnr-acc_slots``), 34
       endpoints miss 2.5 ns by up to 17.2 ps. Each path runs from the
       registered stop through the slot pick, the next state of the
       records and the hold logic into the tracker holds, about 2.3 ns of
       logic in one cycle. Synthesis of the whole block had +324.6 ps
       before placement.
     - Medium
     - The holds are loaded from the next state before the action of the
       pick, which reaches them one cycle later through the records. A hold
       that an action ends drops one cycle later. A hold that an action
       starts is already up through the request behind it, except for a
       victim, whose line slot is held only two cycles after the choice, so
       the pick drains a victim only once its tracker hold is up. The worst
       recall found is not moved by this change (see DR-34), because its
       holds end at WB.
     - ``unit.acc_manager`` (release hold of a line opened at the stop
       drops in *T* + 12, the last of the eight stops in cycle 71, adds to a
       victim in the cycle after its choice), ``a_drain_held`` in every
       test with the manager, the pipeline model with
       ``VICTIM_WAITS_HOLD`` and ``DRAIN_AFTER_RD``. The layout run has not been made again.
   * - DR-33
     - A BAR_INIT of barrier 9 for three participants is sent with ``vec``
       1, mask 0 and ``size`` 6, fields that a barrier request ignores.
       Ingress gives it a tracker with an empty byte mask, and the ingress
       checker's ``a_alloc_touches_bytes`` stops the run at cycle 375
       (``port_sync_fields`` seed 1, both variants). A BAR_ARRIVE with
       ``size`` 7 does the same (seed 7). Decode took the byte mask of every
       request from ``vec``, ``mask``, ``size`` and the offset, so any DRAIN,
       barrier or monitor request with ``size`` 7, or with ``vec`` 1 and an
       empty mask, had no bytes, and the unused fields of all three went on
       to the tracker as sent.
     - Medium
     - Decode clears ``fetch``, ``vec``, ``size``, ``fmt``, ``rm`` and the
       offset of DRAIN, barrier and monitor requests and gives them byte 0
       as a nominal target. It passes ``arg`` on for barrier requests only.
       The checker is unchanged. The layout of ``ingress_decode`` has not
       been made again.
     - ``port_sync_fields`` and ``port_drain_fields`` in both variants. The
       ``ingress_fields`` proof (two DRAIN, barrier, monitor or READ
       requests that differ only in ignored fields decode alike, in both
       variants) and ``ingress_head_bytes`` in the ``fabric_ingress`` proof.
   * - DR-34
     - Lines 1 and 3 to 8 are accumulating and are recalled in cycles 0 to
       6. Line 1 has a two-pass add in 9 and is stopped in 10. Line 9, just
       granted, asks for an opening in 10 and gets the last accumulate slot
       in 11, when no stopped line is settled, and its open frame keeps the
       drains out until 17. Line 2 chooses a victim in 13, which moves the
       round-robin pointer past it. Lines 3 to 8 are stopped in 11 to 16 and
       line 9 in 19. The drains go in line order 3 to 9 and then 1, and
       line 1's acknowledge comes 80 cycles after its recall, 82 with two
       opening passes in the bank of its release read. The Recall bound
       table had assumed that no frame of another kind comes ahead of the
       drains.
     - Medium
     - Recall drains, and eviction drains among themselves, are granted in
       the order of the lines' recalls or stops, from an age matrix over the
       line slots, instead of round robin. The worst case found is 77
       cycles with the opening passes, two snapshot frames and a third
       frame ahead of eight drains, which leaves three cycles of margin. It
       was found by a read-only review and is not yet built by a test. With
       one snapshot frame ahead the figure is 75.
     - ``unit.acc_manager``: the case above (worst 70 cycles), the snapshot
       case (75), eight stops with no frame ahead (line 8's release hold
       dropping in 71) and a line recalled first and stopped last (drains
       2, 3, 1, 4 to 8), each checked against RECALL_BOUND. 77 victim cases
       check the tracker hold in the two cycles after the choice. No
       top-level test builds these cases.
   * - DR-35
     - After layout of ``fl_acc_slots`` with the holds of DR-32 and the age
       matrix of DR-34 (``make pnr-acc_slots``), 626 endpoints miss 2.5 ns
       by up to 68.7 ps at the slow corner. The paths run from the add
       flags of RD (``u_issue.add_slot_rd_o``) into the frame records
       (``u_frames.frame_q``), and from the registered stop
       (``hif_acc_stop_q``) into the next-IS busy flop
       (``u_frames.next_busy_o``), through the wanted actions, the class
       and age filter, the round robin, the AND-OR after the grant and the
       frame or record update. Synthesis gave +635.6 ps before placement,
       so wires cost about 700 ps on these paths.
     - Medium
     - The pick registers its requests, one per class, and grants one in
       the next cycle, when the records and frames take the action. The
       round robin of the last class moves into the request cycle. The
       grant cycle drops a drain whose line has an add in RD and a request
       of the last class whose line has been stopped since, and grants an
       opening or a victim choice that no longer fits with no effect. Every
       action comes one cycle later, so a drain starts one cycle later
       after a stop and the worst recall found rises from 77 to 78 cycles
       (see the Recall bound section of the architecture).
     - ``unit.acc_manager``: the decision timing case (open passes four and
       five cycles after the request, next_busy one cycle ahead, first add
       nine cycles after it, snapshot pass four cycles after its request)
       and the stop cases with their new cycles, which fail with the
       decision taken one cycle early or late. The checker's
       ``a_no_grant_twice``, ``a_drain_settled``, ``a_open_finds_free_slot``
       and ``a_frame_spacing`` in every test with the manager. The flow
       taken to the end of global routing on ``fl_acc_slots`` gives
       +533.9 ps of setup slack at the slow corner (see Blocks in the
       architecture). No detailed route has been made.
   * - DR-36
     - ``make pnr-fp_datapath`` places the eight ``fp_lane`` blocks and
       routes with positive setup and hold slack, but the input buffer of
       ``lb_fp_ctrl_i[11]`` (a BUFx5) drives one net to all eight blocks,
       and its slew is 331.6 ps against the 320 ps limit, so the run fails
       its check. A second run with repairs aimed 20% below the limit
       failed on four max-slew violations. The pass valid and every bit of
       the control went to all eight lanes.
     - Medium
     - The valid and control reach ``fl_fp_datapath`` as one copy per
       lane, loaded from flops of their own in the line buffer and the
       accumulate manager, and the datapath keeps its stage valids and pass
       controls per lane. A copy drives only its lane block and that lane's
       bypass bytes and result packing. Every copy is an ``fl_keep_reg``,
       because Yosys merges equal flops even when their signals carry
       ``keep``. Stages, results and flags are unchanged.
     - ``a_lane_copies_equal`` in the datapath checker, in
       ``unit.fp_datapath``, ``unit.line_buffer``, ``unit.acc_manager``, the
       ``fp_`` and ``acc_target`` and ``acc_rows`` tests and ``int_scalar``
       in both variants. A Yosys netlist of ``fl_fp_datapath`` with the
       lanes as black boxes shows every input bit reaching one lane. The
       layout run has not been made again.

Closure review
==============

A read of the finished RTL, proofs, coverage exclusions and planted faults
found no fault with a failing case. It left the items below, each with the
run that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Action
     - Run
   * - CI time on a 2-core machine was never measured
     - Mutant baselines run on the binaries of ``make bins``, and the line
       buffer testbench compiles to a third of its C++
     - ``.ci/run`` under ``taskset -c 0,1`` (test plan, CI run time)
   * - ``make regress`` predated the registered accumulate issue and the
       late bank block
     - Rerun twice, and three failing seeds became directed runs
     - ``make regress`` (test plan, Regression)
   * - Bounded proofs did not show that their depth reaches the events they
       guard
     - A cover run beside each bounded proof, with the step each cover is
       first reached
     - ``make formal`` (test plan, Formal proofs)
   * - No proof covered one response per issued op in egress
     - Bounded egress proof at 4 entries, with its twins in the egress
       checker
     - ``make formal``, ``make test``
   * - Ports kept only under lint waivers
     - Removed with their wiring, and the accumulate slot table split by
       function
     - ``make lint``, ``make elab``
