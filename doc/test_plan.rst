=========
Test Plan
=========

Flufftail-AMO is verified mainly at the top level. The testbench in
``dv/tb`` drives every port of ``fl_amo`` from behavioural models. The fabric
model plays any number of requesters with ordered and unordered streams,
link credits, backpressure and resends. The home model keeps a snoop filter
and memory, grants with latencies from 20 to 200 cycles, recalls lines on
behalf of a core, sends home-write notices, and can inject grant errors and
poisoned grants. An APB master reaches the registers. Every test runs from
random initial state with assertions on, in variant F and variant I unless
it needs FP ops or accumulate mode, in which case it runs in variant F only. The
bound checkers of ``rtl/chk`` are in every top-level build and in the unit
testbenches named below.

Expected values come from the transaction-level model in ``dv/model``, which
was written from the Interface Specification. At the end of each test the
unit is drained, every owned line is recalled, and the model replays the
history of every line in commit order. The replay checks each status, fetch
data and poison, the commit sequence numbers and the data released on C.

Seven units have testbenches of their own, because their corner cases are
hard to reach from the ports: the tracker, the line buffer, the integer ALU,
the FP datapath, the accumulate manager, the barrier unit and the monitor
unit with its table. They share the rules of the top-level tests and run several seeds
each, and all but the integer ALU's bind the units' checkers.

To run one test by hand, make the venv of ``.ci/run`` once (``make clean``
removes it), build the top level of a variant and give ``dv/run_tests.py
--only`` part of a run label (``<test>.<variant>.s<seed>`` or
``unit.<unit>.s<seed>``). ``JOBS`` should be kept small on a shared machine.

.. code-block:: sh

   python3 -m venv build/fpref_venv
   build/fpref_venv/bin/pip install softfloatpy==1.2.3.post1
   make JOBS=2 build/top_f/Vfl_tb      # top level of variant F, top_i for I
   python3 dv/run_tests.py --only int_scalar.F --jobs 1

The script prints ``PASS``, ``FAIL`` or ``KNOWN`` (listed in
``dv/tests/known_failures.txt``) for each check, each ``TARGET`` line with
its verdict and ``N passed, N failed``, and fails on any failure not listed.

Checks in every test
====================

These checks run in every top-level test, whatever its stimulus. A test
adds its own checks and cover points on top of them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Model
     - Checks
   * - Fabric model
     - REQ and DAT credits never exceed 8 and 16 and all come back at rest.
       No flit leaves without a credit. RETRY and CREDIT flits have the
       specified fields. RETRY flits of one requester leave in request order.
       A header with ``credit`` 0 gets RETRY no sooner than the hold window
       after it arrived, unless it is ordered and its requester still has a
       retried request unsent. The window is read from the CTRL writes seen
       on APB, and the shortest one in force while the header waited is used.
       A credit grant goes only to a requester that was retried, and grants
       equal RETRY flits at the end. Fetch beats follow their responses in
       order with the right ``last`` bits.
   * - Home model
     - E is valid in the cycle D is accepted, with the same id, and D is never
       taken while E ready is low. No acquire id is reused while in flight,
       and no line is acquired twice or while owned. Every C message matches
       the home's record of the line, so a release before its grant ack, a
       RACK_NOTHELD ahead of the release, or a RACK_DATA for a line already
       released is an error. Valid and payload on A and C stay stable until
       taken. No notice is held on B after the first three cycles out of reset. Every recall is acknowledged within
       RECALL_BOUND cycles, less the cycles C was not ready and the other
       recall acks that went first. Grant latency is drawn from 20 to 200
       cycles by default: a line among the 256 most recently acquired hits in
       the LLC (lowest quarter of the range), others come from memory (upper
       half). Some tests use a fixed 100 cycles.
   * - Reference model
     - Ingress verdicts, statuses, beat counts, FP flags and ``sync_info``
       are 0 on integer responses, ordered streams answer in stream order,
       and the per-line replay described above.
   * - ``fl_tb``
     - No output is active while ``rst_ni`` is low, control outputs are never
       X out of reset, and a watchdog ends a hung run.

The model's FP arithmetic is checked on the operands the tests really
produced. When the testbench gets ``+fplog=<file>``, the model writes one line
for every FP result of its final replay: direct operations, accumulate
partial adds, the inner adds of each combine, widening, and the outer add
that rounds a combine to the storage format. ``dv/run_tests.py`` gives every
top-level run its own log (``build/fplog/<run>.txt``), and ``make test`` then
runs ``dv/fpref/check_log.py`` on the folder. It compares FP16, FP32 and FP64
results and flags with softfloatpy bit for bit, and BF16 results, widening
and every narrowing with exact rationals, in every rounding mode and with FTZ
applied as the Interface Specification says. A mismatch, a line that does not
parse, a log cut short or an empty set of logs fails the step.
``dv/fpref/README.rst`` lists the line kinds and how softfloatpy was probed.

Coverage of the specification
=============================

Unit tests are named ``unit.<unit>:<test>``. The last column names the bound
checkers of the units that take part in the rule, by file. The proof twins
(``rtl/chk/*_proof_chk.sv``, see Formal proofs), ``fl_monitor_table_chk.sv``,
``fl_fifo_chk.sv`` (every ``fl_fifo``, also in the barrier and monitor unit
builds) and ``fl_home_rack_order_chk.sv`` are bound in every top-level build
as well and are not repeated there.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Rule
     - Tests
     - Checkers of the units
   * - Integer operations, scalar
     - ``int_scalar``, ``cas_sizes``, ``unit.int_alu``: scalars, cas,
       carry_chains, random
     -
   * - Integer operations, lane-wise
     - ``int_vec``, ``retry_vec_operands``, ``unit.int_alu``: lane_ops,
       byte_masks, pass_through
     -
   * - Sizes, alignment and READ
     - ``read_sizes``, ``int_scalar``, ``err_cases``
     - ``fl_fabric_ingress_chk.sv``
   * - Format errors
     - ``err_cases``, ``fp_unsupported``
     - ``fl_fabric_ingress_chk.sv``
   * - Fields that an opcode ignores
     - ``port_sync_fields``, ``port_drain_fields``, the ``ingress_fields``
       proof (see Formal proofs)
     - ``fl_fabric_ingress_chk.sv``
   * - Poison on operands and lines
     - ``poison_operand``, ``poison_grant``, ``acc_poison``,
       ``unit.line_buffer``: poison (DRAIN on poisoned lines included)
     - ``fl_line_buffer_chk.sv``
   * - Grant error
     - ``grant_error``, ``err_log``, ``unit.tracker``: grant_error,
       ``unit.line_buffer``: err_home
     - ``fl_home_if_chk.sv``
   * - Commit sequence numbers
     - Every test through the replay, ``recall_mid_chain`` for many epochs
       of one line
     -
   * - Same-line order and forwarding
     - ``dr01_same_line_gaps``, ``rand_hot_lines``, ``target_hot_line``,
       ``unit.line_buffer``: gap_sweep, gap_interleaved, mixed_slots,
       ``unit.tracker``: hot_stream, hot_pinned
     - ``fl_line_buffer_chk.sv``, ``fl_tracker_chk.sv``
   * - Ordered streams
     - ``dr03_grant_order``, ``dr08_ordered_hot``, ``m6_retry_order``,
       ``unit.tracker``: ordered, reverse_grants
     - ``fl_tracker_chk.sv``
   * - Retry, hold window and credit grants
     - ``hold_expire``, ``pinned_hot_line``, ``dr07_ordered_retry``,
       ``m4_ordered_free_tracker``, ``r2_2_grant_two_requesters``,
       ``r2_5_retry_no_lock``, ``rand_retry_storm``, ``retry_grant_rotation``
       (four requesters owed one to four credits each, whose grants must go
       round them in the order of their first RETRY), ``retry_refused_resend``
       (resends refused for poison or format give back their credit and
       reserved tracker, and a forged credit changes no count),
       ``port_hold_window``, ``port_requester_ids`` (see Single rules at the
       ports), ``hot_line_recall_rate`` (newcomers held behind an owed
       credit)
     - ``fl_fabric_ingress_chk.sv``
   * - Egress order and output credits
     - ``rand_backpressure``, ``rand_dato_starved``, ``m6_retry_order``,
       ``ingress_response_order`` (refusals, poisoned operands, forged
       credits and RETRY flits of two requesters leave RSP in header order
       while RSP credits trickle back), ``port_rsp_line_order``,
       ``port_reset_credits``, every test with fetches
     - ``fl_egress_chk.sv``
   * - Home handshake and grant ack
     - ``m1_release_after_ack``, ``m2_ack_reuse``, every test through the
       home model
     - ``fl_home_if_chk.sv``
   * - Evictions and C order
     - ``evict_pressure``, ``dr12_recall_vs_evict``, ``m5_recall_sweep``,
       ``recall_not_held``, ``grant_during_hot_bank`` (grants keep landing
       while a hot line writes one bank every cycle), ``release_clean`` (lines
       reached only by READ, failed CAS, refusals on a poisoned chunk or
       DRAIN outside accumulate mode go back EVICT_CLEAN or RACK_CLEAN, and
       lines that were added to go back dirty), ``recall_ack_priority`` (with
       C held low while new lines push dirty lines out, a recall
       acknowledge leaves behind at most the message already valid on C),
       ``recall_storm_c_held`` (described below)
     - ``fl_home_if_chk.sv``
   * - Recall and recall bound
     - ``recall_mid_chain``, ``r2_1_recall_after_grant``,
       ``m3_recall_each_grant``, ``p6_recall_at_issue``,
       ``p7_release_same_bank``, ``rand_recall_storm``,
       ``unit.line_buffer``: release_interleave
     - ``fl_home_if_chk.sv``, ``fl_line_buffer_chk.sv``
   * - Reset
     - ``dr13_reset_partners``, ``reset_first_access``, ``rand_reset``, ``mix_reset``,
       ``reset_port_rules``, ``port_reset_credits``, ``unit.tracker``: reset,
       ``unit.line_buffer``: reset_mid
     - All
   * - Registers and error log
     - ``apb_regs``, ``err_log``, ``csr_counters``, ``port_wide_lines``
       (line fields of the log)
     - ``fl_csr_chk.sv``
   * - Line addresses above bit 22
     - ``port_wide_lines``
     - All
   * - Variant I refusals and FEATURES
     - ``fp_unsupported``, ``apb_regs``
     -
   * - Random mixes
     - ``rand_traffic``, ``rand_home100``, ``unit.tracker``: random,
       ``unit.line_buffer``: random
     - All
   * - FP operations, rounding, flags, FTZ and NaNs
     - ``fp_corner``, ``fp_ftz``, ``fp_underflow_modes``, ``fp_ops_sweep``,
       ``fp_sticky``, ``fp_malformed``, ``fp_poison``, ``unit.fp_datapath`` (vectors from
       the C reference, which ``make fpref`` checks against softfloatpy and
       exact rationals)
     - ``fl_fp_datapath_chk.sv``, ``fl_lb_long_pipe_chk.sv``
   * - FP mixed with integer ops
     - ``fp_dr15_gaps``, ``fp_p3_fp_gap``, ``fp_p4_wb_slots``,
       ``fp_p5_ordered``, ``fp_r23_ordered_fp_then_int``,
       ``fp_dr17_int_beside_fp``, ``fp_rand_mix``, ``fp_rand_hot``,
       ``fp_rand_backpressure``
     - All
   * - Accumulate mode, combine order and drains
     - ``unit.acc_manager`` (the manager with the FP lanes and the C
       reference, a decision timing case and directed stop cases),
       ``acc_example``, ``acc_end_events`` (every row of the
       table of events that end accumulate mode), ``acc_mode_changes``,
       ``acc_ftz``, ``acc_flags``, ``acc_poison``, ``acc_nine_lines``,
       ``acc_fetch_in_flight``, ``acc_open_beside_release``,
       ``acc_recall_sweep``, ``acc_recall_eight``, ``acc_cidx_wrap``,
       ``acc_dr16_drain_gaps``, ``acc_rand_mix``,
       ``dr21_two_pass_then_drain``, ``dr22_first_add_recall``,
       ``dr23_poison_hot_acc``, ``dr24_drain_beside_release``,
       ``dr25_lru_victim``, ``acc_rows_pow2``, ``acc_rows_slots``,
       ``acc_rows_interleave``, ``acc_rows_refused_two_pass``,
       ``acc_rows_refused_other_key``, ``acc_rows_refused_back_to_back``
       (see Partial rows of accumulate lines),
       ``acc_edge_refused_open_ftz``, ``acc_edge_refused_open_victim``
       (adds refused for poison on a line in normal mode, see Accumulate
       lines beside busy neighbours),
       ``unit.line_buffer``: open_beside_release
     - ``fl_acc_manager_chk.sv``
   * - An accumulate add answered ST_ERR_POISON opens nothing
     - ``unit.acc_manager`` (refused openings in the random part and three
       directed cases), ``acc_rand_mix``, ``acc_mode_changes`` (see Refused
       accumulate openings)
     - ``fl_acc_manager_chk.sv``, ``fl_tracker_chk.sv``
   * - Recalls of accumulate lines beside adds, openings, slot evictions,
       READ and DRAIN
     - ``acc_recall_after_add``, ``acc_recall_at_open``,
       ``acc_recall_lru_victim``, ``acc_recall_slot_taken``,
       ``acc_recall_with_probe``, ``acc_recall_eight_ninth``,
       ``acc_recall_refused_add`` (see Recalls of accumulate lines)
     - ``fl_acc_manager_chk.sv``, ``fl_home_if_chk.sv``,
       ``fl_egress_chk.sv``
   * - The same rules while other accumulate lines are busy, under held RSP
       credits or a held C, and in ordered streams
     - ``acc_edge_recall_offsets``, ``acc_edge_ninth_recalls``,
       ``acc_edge_eight_held``, ``acc_edge_eight_releases``,
       ``acc_edge_streams`` (see Accumulate lines beside busy neighbours)
     - ``fl_acc_manager_chk.sv``, ``fl_home_if_chk.sv``,
       ``fl_egress_chk.sv``, ``fl_tracker_chk.sv``
   * - Barriers
     - ``bar_stale_uninit``, ``bar_init_pending``, ``bar_many_participants``,
       ``bar_timeout_race``, ``bar_timeout_frame_sweep``, ``bar_after_reset``,
       ``bar_generation_wrap``, ``bar_arrive_reserved``, ``sync_ordered_mix``,
       ``sync_rand``, ``sync_counters``, ``port_sync_fields``, ``unit.barrier``
     - ``fl_barrier_chk.sv``
   * - Only a close of a generation waits for wake room
     - ``bar_close_waits_alone``: 96 one-participant barriers are closed by
       requester 2 while SNP credits are withheld, until the closes stop
       being answered. A first arrival, a stale arrival and an INIT without
       arrivals from requester 3 must then each be answered within 32 cycles
       of its header. An INIT that closes the barrier of the first arrival
       follows. Every close, the INIT's included, must complete with one
       wake once credits return. The sync model checks the same bound on the answers
       of the requests a test marks, and ``meet_bar_timeout_wakes_held``
       applies it too (see Requests that meet).
     - ``fl_barrier_chk.sv``
   * - Monitors and wakes
     - ``mon_wake_basic``, ``mon_overflow``, ``mon_overflow_queued_arm``,
       ``mon_full_queue``, ``mon_arm_grant_same_cycle``,
       ``mon_arm_queued_grant``, ``mon_arm_commit_same_cycle``,
       ``mon_snp_credit_return``, ``mon_arm_repeat`` (repeated ARMs of one
       line take one way, so a set of four requesters does not overflow, and
       monitor requests send no acquire), ``mon_arm_passes_disarm`` (an
       unordered ARM passes an ordered DISARM of the same line held by its
       stream, and with both in the stream the ARM must wake), ``sync_rand``,
       ``port_mon_sets``, ``port_sync_fields``, ``unit.monitor``
     - ``fl_monitor_chk.sv``
   * - Registers in both variants, busy and first-cycle accesses
     - ``reg_reset_values``, ``reg_access``, ``reg_first_cycle``,
       ``reg_sticky``, ``reg_sticky_race``, ``reg_drain_flags``,
       ``reg_drain_race``, ``reg_err_codes``, ``reg_err_race``,
       ``reg_counters``, ``reg_busy``
     - ``fl_csr_chk.sv``
   * - Every opcode and form at random
     - ``mix_random_all``, ``mix_distinct_rate``, ``mix_reset``
     - All
   * - Poisoned chunks on accumulate lines at random, with FTZ rewritten
       between bursts
     - ``mix_acc_poison``: twelve lines, three in five granted with one to
       three poisoned chunks, take 30 bursts of accumulate adds in FP32,
       FP16 and BF16 in every rounding mode (scalar and lane-wise, a share
       aimed at poisoned chunks), READ, DRAIN, swaps of subnormal and small FP values, integer
       and FP ops from three to six requesters, while the home recalls lines
       now and then. FTZ is written between bursts, with the unit idle and
       no recall under way. Some lines get an add refused for poison as
       their last op before the write and an add of the same format and mode
       after it, so a line opened at the refused add instead of the next
       one would show the old FTZ. STICKY is checked at every idle point. After
       every sixth burst every line is recalled, DRAIN_FLAGS is checked, and
       the home redraws the poison of a third of the lines. The test
       requires refused adds on lines in normal mode, on open lines and in
       another mode, an opening under another FTZ right after a refused add,
       and slot evictions (a drain index before a READ, a DRAIN or an add in
       the open format and mode).
     - ``fl_acc_manager_chk.sv``, ``fl_line_buffer_chk.sv``
   * - Sync reference model self-check
     - ``sync_model_selftest`` (scripted histories, bad ones must be
       flagged)
     -
   * - Grant-first-op rule while egress holds the first op
     - ``recall_first_op_egress_held``, ``recall_worst_first_op``,
       ``recall_worst_acc_first_op``
     - ``fl_home_if_chk.sv``, ``fl_egress_chk.sv``
   * - Recall bound near the worst cases of the Architecture's count
     - ``recall_worst_acc_first_op``, ``recall_worst_acc_frame_ahead``,
       ``recall_worst_first_op`` (see Worst recall waits)
     - ``fl_home_if_chk.sv``, ``fl_acc_manager_chk.sv``,
       ``fl_egress_chk.sv``
   * - Recall between the issue and WB of FP ops
     - ``fp_recall_at_issue``
     - ``fl_home_if_chk.sv``, ``fl_lb_long_pipe_chk.sv``
   * - Changes of accumulate mode while output credits are withheld
     - ``acc_mode_change_held_egress``
     - ``fl_acc_manager_chk.sv``, ``fl_egress_chk.sv``
   * - Monitors on lines that are evicted or recalled
     - ``mon_evicted_line``
     - ``fl_monitor_chk.sv``, ``fl_home_if_chk.sv``
   * - Ordered streams with barrier and monitor requests across a retry
     - ``sync_ordered_retry``
     - ``fl_fabric_ingress_chk.sv``, ``fl_barrier_chk.sv``,
       ``fl_monitor_chk.sv``
   * - A grant error and requests arriving around its D transfer
     - ``grant_error_race``, ``grant_error_early`` (requests complete 3 to
       11 cycles before the D transfer, in four shapes, must get
       ST_ERR_HOME, and each grant error counts once in ERR_COUNT)
     - ``fl_home_if_chk.sv``, ``fl_tracker_chk.sv``

Recalls of accumulate lines
---------------------------

These tests move a recall of an accumulate line across the cycles in which
the accumulate manager is busy with the same line or with the slot it holds.
The home model records the cycle in which each recall is taken on B, so a
test knows how many cycles after a request header its recall arrived (a
negative gap means the recall came first). Each test prints every trial and
fails when a planned gap never occurred or when the recall never crossed the
request it is swept against. Grants take 20 cycles (20 to 40 in
``acc_recall_eight_ninth``), so a recalled line comes back quickly. The
home model holds every recall to RECALL_BOUND, the replay checks the data,
commit sequence numbers and flags of every response and release, and each
test ends by comparing STICKY and DRAIN_FLAGS with the model after a recall
of every line. Every format of accumulate mode and every rounding mode
appear in each test.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``acc_recall_after_add``
     - An open line takes one to four more adds from one requester, so the
       last add goes to each of the four partials in turn. The last add is
       scalar, lane-wise on one half or two-pass, and the recall is taken 0
       to 13 cycles after its header. For each shape the last add must land
       in the released epoch at some gaps and in the next epoch at others.
       ``acc_recall_sweep`` covers FP32 scalar runs only and does not
       measure the gap.
   * - ``acc_recall_at_open``
     - The recall is taken from 6 cycles before to 36 cycles after the
       header of the add that opens a line. The add is alone, has three
       adds right behind it, is two-pass, or comes in another format to a
       line that is already accumulating, so that it drains the line and
       opens it again. The opening add lands in the released epoch only
       when the recall is taken 10 or more cycles after its header, or 24
       or more when it changes the format. ``dr22_first_add_recall`` covers
       the first three shapes from the header on.
   * - ``acc_recall_lru_victim``
     - Lines 0 to 7 accumulate with line 0 the least recently used, and a
       ninth line opens while the home recalls line 0, the recall taken
       from 26 cycles before to 40 cycles after the opening header (every
       second cycle past 12), while the opening is answered about 33 cycles
       after its header. READ
       probes before and after show which other line left a drain index.
       Only line 1 may, none may once the recall acknowledge has left C
       before the opening header, and none may when the opening was answered
       before the recall was taken. CNT_DRAIN must rise by one more than the
       number of such drains, and the ninth line must still be accumulating.
       A free slot, line 1 drained and an opening answered first must each
       occur.
   * - ``acc_recall_slot_taken``
     - As ``acc_recall_lru_victim`` with line 3 recalled, so the opening
       takes either the slot line 3 gives up or that of line 0. Only line 0
       may be drained, it must be when the opening was answered before the
       recall was taken, and it must not be once the acknowledge has left C
       before the opening header. The same three cases must occur.
   * - ``acc_recall_with_probe``
     - A READ of the whole line or a DRAIN follows three adds to an open
       line, with the recall taken from 5 cycles before to 24 cycles after
       its header. In round 1 the fabric returns no RSP credits until 40
       cycles after the recall, and a burst of 56 to 91 store adds to
       another line first spends the 63 credits the unit holds, so either
       the probe's response or its issue waits on egress when the recall
       comes. The probe must land in the released epoch at some gaps and
       after it at others. Whether a probe was held after its combine is
       not visible at the ports, because a dropped snapshot and a probe
       that never issued look the same.
   * - ``acc_recall_eight_ninth``
     - Eight lines take lane-wise and scalar adds and are recalled in eight
       consecutive cycles while a ninth line opens, its header from 2 cycles
       before to 10 cycles after the first recall. In round 1 the adds are
       still arriving when the recalls start, and the opening header then
       leaves when the REQ queue lets it. The worst recall must stay within
       RECALL_BOUND, and in round 0 the ninth line must still be
       accumulating afterwards.
   * - ``acc_recall_refused_add``
     - An accumulate add to a line in normal mode is refused on its
       poisoned chunk 7, scalar, lane-wise on half 1 or two-pass, and the
       line is recalled from 4 cycles before to 24 cycles after its header.
       In every shape the recall must come before the add (which is then
       refused at index 0 of the next epoch, because the grant brings the
       poison back), while the add is in flight, and after its response.
       CNT_DRAIN must not move until the line is released. FTZ is then
       flipped while the unit is idle, the home grants the line clean with a
       subnormal in its last element, and four adds, the second of them
       two-pass, must open it at index 0, read the new FTZ and drain to
       exact sums.

``recall_storm_c_held`` runs 30 rounds of random integer traffic over 56
lines, more than the 32 line slots hold, so lines are evicted all the time.
In each round C is first ready for 80 to 320 cycles, with one to four
recalls, and then held low for 130 to 580 cycles. While it is held,
writebacks and evictions pile up in the unit and a burst of 4 to 12 recalls
arrives, one every 1 to 4 cycles, followed in half of the rounds by a second
burst of 2 to 8. Each recall picks a line that the home records as
owned, the owned line that the test used least recently (the likeliest next
victim), the line whose release is valid on C, a line released in the last
few C messages, or a line never granted. C then stays low for at least
RECALL_BOUND + 40 cycles after the last recall, so every acknowledge is
ready when it opens. The home model's own recalls are switched off while C
is held.

The test checks every C message of the run. A recall of a line that the home
records as owned must be answered by RACK_DATA or RACK_CLEAN, unless a
release of the line was already valid on C when the recall was taken, in
which case that release leaves first and RACK_NOTHELD follows it. A recall
of a line that is not owned gets RACK_NOTHELD. For every stretch of C held
that qualifies under the rule of the Interface Specification (Recalls), the
test counts the writebacks and evictions taken after the stretch and
applies the three limits of that rule. It checks the recall bound only on
recalls during which C was ready whenever it was valid, since the
specification gives no bound otherwise, and counts the others. The reference
model replays every epoch as in any test. ``+storm_kinds=2`` limits the
recalls to owned lines, which keeps the queue of not-held acknowledges from
filling and B from being held.

Accumulate lines beside busy neighbours
---------------------------------------

The tests above recall an accumulate line while nothing else accumulates
(``acc_recall_after_add``, ``acc_recall_at_open``, ``acc_recall_with_probe``),
or beside a ninth opening with one other line recalled
(``acc_recall_slot_taken``). ``acc_recall_eight`` and
``recall_edge_acc_eight`` recall eight lines with RSP credits flowing and C
ready, and in form 4 of the latter RSP credits are held only while the lines
wait for their first add, before they accumulate. ``acc_rand_mix`` mixes
accumulate, FP and integer traffic at random, with few recalls per line. The
five tests of ``dv/tests/fl_acc_edge_tests.sv`` add what these leave out:
other accumulate lines busy in the same cycles, several recalls beside one
opening, held RSP credits and a held C under eight accumulate recalls, and
ordered streams that cross recalls. They look only at the ports, so they
hold whatever cycle the unit takes a decision in inside. The home model
checks the recall bound on every recall during which C was ready whenever it
was valid, the replay checks the results, flags and commit order of every
line, and each test ends by comparing STICKY and DRAIN_FLAGS with the model
after a recall of every line. Two more tests of the file check that an add
refused for poison on a line in normal mode opens nothing, so neither the
FTZ value it meets nor the eight slots it finds in use can matter.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``acc_edge_recall_offsets``
     - One line is recalled at every cycle from 2 before to 13 after the
       header of its opening add, its last add, a READ or a DRAIN, and then
       every third cycle up to 52, while two other lines (FP32 under RNE and
       BF16 under RUP) take 40 accumulate adds each from their own
       requesters, which send in 50% to 100% of cycles as drawn for each
       trial. Each event has two forms: a scalar opening, or a two-pass
       one with three adds behind, a scalar or two-pass last add that ends
       runs of one to four adds (so it lands in each partial), a whole-line
       READ, or a 4-byte one with an add behind, and a DRAIN alone, or with an
       add behind that opens the line again. When the recall is asked before
       the header, the hot requesters pause for the few cycles the header
       needs to leave, so that gap 0 is reached. Every gap from 0 to 12 must
       occur for each of the eight forms, and each kind of event must land in
       the released epoch in some trials and after it in others.
   * - ``acc_edge_ninth_recalls``
     - As ``acc_recall_slot_taken``, with two or three lines recalled at
       once, so that B brings them in consecutive cycles, the first from 26
       cycles before to 40 cycles after the opening header of a ninth line
       (every cycle from 6 before to 36 after). The groups are lines 2 and 5,
       lines 1, 3 and 6, lines 0 and 4, and, while lines 6 and 7 take 30 adds
       each (sent as in ``acc_edge_recall_offsets``), lines 3 and 4 and lines
       0, 2 and 5. Lines 0 and 1 are never
       recalled together, so among the lines not recalled only the first in
       use order may show a drain index (line 0, or line 1 when line 0 is
       recalled), and at most one. None may once an acknowledge has left C
       before the opening header, the least recently used line must be
       drained when the opening was answered before the first recall,
       CNT_DRAIN must rise by the number of lines recalled plus any such
       drain, and the ninth line must still be accumulating. A free slot, a
       drained line and an opening answered first must each occur in every
       group.
   * - ``acc_edge_eight_held``
     - Eight lines accumulate and are recalled at once, so the recalls come
       in eight consecutive cycles. In 13 rounds the unit has first spent
       its RSP credits, which the fabric withholds until all eight
       acknowledges are taken, and each line has an add, a lane-wise add, a
       READ (lines 0 to 3) or DRAIN (lines 4 to 7) and one more add waiting,
       some of them issued and held by egress. The recalls come 0 to 12
       cycles after the last of those headers, and the recall bound applies
       to every recall. In 8 rounds C is held instead, from the first of four
       adds per line, with the buffer full (24 integer lines and the eight
       accumulate lines), and the recalls come 0 to 35 cycles after the last
       add header. In 8 more rounds both are held. C stays held for
       RECALL_BOUND + 40 to RECALL_BOUND + 80 cycles after the recalls and
       then opens, ready in every cycle or in about 40% of cycles. The
       specification bounds no recall by cycles while C is held, so these
       rounds check only what it does bound: B takes every recall without a
       hold, since none can be answered RACK_NOTHELD, C keeps its order per
       line, and no more releases leave ahead of the acknowledges than the
       rule of a long stall allows (as in ``recall_storm_c_held``). Every line
       must be acknowledged, and in each mode some round must see all eight
       answered RACK_DATA.
   * - ``acc_edge_eight_releases``
     - The rounds of ``acc_edge_eight_held`` on other lines, with the recalls
       0 to 21 cycles after the last add header in the rounds that hold C,
       and with 0 to 4 new lines asked for while C is held, so the unit
       releases lines of the full buffer and those releases wait in C beside
       the acknowledges. B may then be held only as the Recalls rule allows,
       which the check on B in every test judges.
   * - ``acc_edge_streams``
     - Requesters 1 to 3 send ordered streams and requesters 4 and 5
       unordered ones, 6,400 requests in 16 rounds, over four accumulate
       lines, each with its own format and rounding mode, and two integer
       lines. On the accumulate lines about half the requests are scalar or
       lane-wise accumulate adds (one in 25 in another format or rounding
       mode), and the rest integer ops, READs of 1 to 64 bytes, DRAINs and
       direct FP fetch adds. The home recalls one of the six lines every 8 to
       40 cycles, so lines are recalled while accumulating, acquired again
       and opened again. In every fourth round RSP credits come back in 15%
       to 50% of cycles, and in every third round headers lag. The reference
       model checks the response order of each ordered stream and the replay
       the commit order of each line. The test fails when fewer than 20
       ordered requests waited for a grant of their line, or, in variant F,
       fewer than 20 lines opened accumulate mode again in the epoch after a
       release that drained them. In variant I the accumulate adds, DRAINs
       and FP ops are refused inside the streams, and at least 100 ordered
       requests must be refused.
   * - ``acc_edge_refused_open_ftz``
     - A line is granted with chunk 7 poisoned, and a lane-wise swap writes
       FP32 subnormals into bytes 0 to 55 (0x0030_00nn in element n, negative
       in elements 0 and 2). An FP32 accumulate add to offset 60 is refused
       with FTZ 0, FTZ is written to 0xF while the unit is idle, and four
       FP32 adds under RNE with subnormal operands then open the line at
       elements 0 to 3. The first of them must take the index right after
       the refusal. A READ of bytes 0 to 31 must return 0x8000_0000, +0, +0
       and +0 in elements 0 to 3, elements 4 to 7 as written, and flags 0,
       and STICKY must stay 0. A second line is refused with FTZ 0xF and
       opened with FTZ 0, and must return the exact sums 0x8030_0F0F,
       0x0050_0F10, 0x801F_F0F3 and 0x002F_F0F4.
   * - ``acc_edge_refused_open_victim``
     - Lines 0 to 7 each open with one FP32 add of 1.0 to 1.0, in that
       order, so line 0 is the least recently used. Line 8 is acquired in
       normal mode by a READ of bytes 0 to 7 with chunk 7 poisoned, and an
       FP32 accumulate add to its offset 60 is refused. READs of bytes 0 to
       3 of lines 0 to 7 must then return 2.0 with no drain index after each
       line's add, and CNT_DRAIN must not move. An integer add on line 8 must
       take the index right after the refusal. A clean add on line 8 then
       opens it as the ninth line, and a READ of line 0 must show one drain
       index and CNT_DRAIN must rise by 1.

The five tests were run on the RTL of commit 261484c. We built both
top-level binaries with ``make JOBS=2`` and ran ``python3 dv/run_tests.py
--jobs 2 --only acc_edge_`` (14 runs). Twelve passed, and
``check_log.py`` found no mismatch in their 928,424 FP checks.
``acc_edge_eight_releases`` failed with both seeds and is listed in
``dv/tests/known_failures.txt``. In its round 14 the home held C, the buffer
was full and one new line was asked for. The line was granted under acquire
id 0 while the release that made room for it waited in C, and the same id
was used again for another line after C opened. When the recall sweep at the
start of round 15 reached the new line, the bound checker assertion
``a_home_recall_clear`` stopped the run, in the cycle after the
acknowledge of the line recalled just before it. ``acc_edge_eight_held`` runs
the same rounds on other lines with no new line asked for while C is held,
and passed.

In the passing runs, ``acc_edge_recall_offsets`` met every gap from 0 to 12
in all eight forms. Its opening add landed in the released epoch in 33 of
58 trials, from a gap of 10 cycles on, the last add in 49, from a gap of 2,
and READ and DRAIN in 21 or 22, from gaps of 19 and 22. The worst recall
took 34 cycles. In ``acc_edge_ninth_recalls`` the line first in use order
among those not recalled was drained in 45 of 49 trials when line 0 was not
recalled and in 9 when it was, no other line was drained, and the worst
recall took 37 cycles. ``acc_edge_eight_held`` saw all eight lines answered
RACK_DATA in every round, a worst recall of 59 cycles with RSP credits
withheld (bound 80), and 16 stretches of C held with eight recalls open,
all within the limits. ``acc_edge_streams`` made 1,301 to 1,322 recalls
per run in variant F, 500 to 547 of them followed by an opening in the next
epoch of the line, and in variant I refused 2,108 to 2,165 ordered requests
inside the streams. ``make test`` and the other rows were not run on this
commit.

The same 14 runs, and the 96 other runs whose names contain ``acc_`` or
``recall`` (the accumulate manager's unit tests among them), were also run on
the RTL of commit 8db0966, which registers the requests of the accumulate
pick and grants them a cycle later. All 96 passed, and ``check_log.py`` found
no mismatch in the 1,486,705 FP checks of the passing runs. Of the new tests,
``acc_edge_eight_releases`` failed as above, and ``acc_edge_eight_held``,
which passes on commit 261484c, failed with both seeds. The C-held round 13
ends with two of its accumulate lines opened again by adds that had waited
behind the recalls, and the recall sweep that starts round 14 then recalls
those two and 23 integer lines in consecutive cycles with C ready (one
integer line had been evicted). The assertion ``a_home_recall_clear``
stopped the run in the cycle after the 24th acknowledge, before that of the
last line recalled, an integer line granted in round 13 before C was held. The other new tests passed there,
with recalls up to one cycle longer than on commit 261484c.

The fault was in the assertion, not in the design. We traced seed 1 of
``acc_edge_eight_held`` on commit ea1bb76, where ``acc_edge_eight_releases``
stops in the same sweep. Its 25 recalls are taken in cycles 11609 to 11633,
the two accumulate lines first. Recall acknowledges leave in the order in
which their lines were stopped, so the 23 integer lines wait in that order
behind the two drains. The drain hold of the second accumulate line ends in
cycle 11633, its acknowledge is valid on C in 11637, and the others follow
one per cycle with C ready. The last line recalled saw no hold, busy slot or
stalled C in any cycle of its own wait, and its acknowledge left in 11660,
27 cycles after its recall with 23 acknowledges ahead of it. The Recall
bound of the Interface Specification gives one cycle for each acknowledge
ahead, and
the assertion gave none, so it now adds one cycle for each recall
acknowledge of another line taken on C during the wait (see Formal proofs).
We did not rebuild commit 261484c to trace why its run stayed within 24
cycles.

With that change, the four runs of ``acc_edge_eight_held`` and
``acc_edge_eight_releases`` passed and were taken off the known failures,
and ``check_log.py`` found no mismatch in their 163,154 FP checks. Both tests
saw a worst recall of 60 cycles with RSP credits withheld (bound 80). The
other runs whose names contain ``acc_edge_`` or ``recall``, and
``dr12_recall_vs_evict`` and ``dr22_first_add_recall``, passed as well (42
in variant F and 24 in variant I), as did ``unit.acc_manager`` (three
seeds). The rest of the list was not run with this change.

The two tests of refused adds fail on the RTL of commit d278376, before the
manager refused such openings: there the refused add opened accumulate mode,
so in ``acc_edge_refused_open_ftz`` the first line returned the unflushed
sums (element 0 read 0x8030_0F0F where 0x8000_0000 was expected) and the
second line zeros where the exact sums were expected, and in
``acc_edge_refused_open_victim`` line 0 was drained at the refusal and the
later clean opening of line 8 drained no line. Both pass on the current RTL
(``python3 dv/run_tests.py --only acc_edge_`` in variant F, with the other
accumulate edge tests).

Partial rows of accumulate lines
--------------------------------

The pipeline model keeps every partial at 0 at rest, so it cannot tell an add
that reads the wrong partial from one that reads the right one. Three
top-level tests check this at the ports with operands that are powers of two.
Each element draws them from a window of exponents whose every sum the
storage format holds exactly (2^-17 to 2^6 for FP32, 2^-24 to 2^-14 for FP16
and 2^0 to 2^7 for BF16), so a READ or a drained element tells which adds it
holds. A lost add, an add that read a partial before the previous add of
that partial landed, a leak from another half or another line and a combine
that misses a partial all change such a sum.

Exact sums do not depend on the partial an add took, so most elements also
get a pair of big values of opposite sign (2^60 for FP32, 2^15 for FP16 and
2^40 for BF16). The line value and a later add, or two adds, carry the pair,
and they sit in one partial or in the two partials of one inner add. In a
wide partial sum the big value absorbs every window value, and the pair then
cancels to +0. The window values that vanish are therefore exactly those
that shared a partial, or an inner add, with the pair. An add in the wrong
partial, adds counted from n = 1, or a tree that pairs P0 with P2 then
changes some element. For example, an FP32 element whose line value is 2^60
and whose add 4 carries -2^60 loses the window value of add 0 and keeps
those of adds 1, 2, 3 and 5. If add 1 landed in P0, its value would vanish
too. The reference model computes every expected value.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``acc_rows_pow2``
     - One line takes 30 runs of 10 to 20 adds from one requester, in FP32,
       FP16 and BF16 and every rounding mode. An add is lane-wise over both
       halves (two passes) or over one half, or scalar on one of three hot
       elements, so that runs of scalar adds meet their partial through
       forwarding. Two READs of random size fall among the adds, and a run
       ends in DRAIN, a recall, an integer op or the next fill. The last six
       runs use a line whose last chunk is poisoned, with refused scalar and
       lane-wise adds among the planned ones, which must not move the
       partial. The test also replays every run in the model with one fault
       planted: an add into the next partial, a lost add, the second pass of
       a two-pass add into the next partial, adds counted from n = 1, and
       P1 and P2 swapped in the tree. It fails when a kind of fault changes
       the drained line in fewer than half of its trials, and prints the
       counts.
   * - ``acc_rows_slots``
     - Ten lines, two more than the accumulate slots, take planned runs of 8
       to 14 adds in four rounds, each line from its own requester and the
       lines interleaved at random with a few READs. Openings keep draining
       the least recently used line, so slots change hands in mid-run and a
       line opens again with its partials empty. In rounds 1 and 3 the home
       also recalls lines while their adds arrive. Each line ends with DRAIN
       and READ, READ alone or nothing. Only a slot taken by an opening
       leaves a drain index between two adds of one format and rounding
       mode, and the test fails when the replay finds fewer than ten such
       indices or the home took fewer than four recalls during the runs.
   * - ``acc_rows_interleave``
     - One line runs through six rounds of six segments of 6 to 14 planned
       adds, with a READ of 1 to 64 bytes after about one add in four. A
       segment ends in an add of another format or rounding mode, which
       drains the line and opens it again, or in DRAIN, an integer op or a
       direct FP op. Variant I refuses these requests in ``fp_unsupported``,
       ``acc_rand_mix`` and ``acc_cidx_wrap``, so this test is listed for
       variant F only.
   * - ``acc_rows_refused_two_pass``
     - A two-pass add, its mask over both halves, is refused on a line in
       normal mode whose chunk 7 is poisoned. FTZ of the add's format is
       then flipped while the unit is idle, and four adds open the line and
       are drained. The probe must show the new FTZ, and the refused add
       must leave no drain index and no step in CNT_DRAIN. Twelve rounds
       cover FP32, FP16 and BF16 with FTZ turned on and off. In the last six,
       eight other lines are open first, and READ probes must show none of
       them drained for the refused add and the least recently used one
       drained for the opening.
   * - ``acc_rows_refused_other_key``
     - An FP32 RNE accumulate line takes a refused add of another format or
       rounding mode, scalar, lane-wise on half 1 or two-pass. Its drain
       must take the index just before the refused add, and a READ behind
       it must take none. FTZ is then flipped while the unit is idle, and the
       line opens again with the refused add's key, with FP32 RNE or with a
       third key, where the probe must show the new FTZ. In the nine crowded
       rounds seven other lines are open beside it. An eighth then opens and
       must find the slot that the drain freed, so no line is drained, and
       the opening that follows drains the least recently used of the eight.
   * - ``acc_rows_refused_back_to_back``
     - A refused add (scalar, lane-wise on half 1 or two-pass) and the
       opening add of the same key leave one requester back to back, with
       six more adds behind them, and in half of the rounds a second
       refused add comes right after the opening. The opening must take the
       index right after the refused add, the probe must match the FTZ in
       force, and with eight other lines open exactly the least recently
       used one must be drained. The test fails when an opening header
       arrives more than four cycles after the refused one.

The last three tests share a probe of the FTZ bit that an opening reads, on
lines whose chunk 7 the home grants poisoned. Element 0 holds the smallest
subnormal and takes the smallest normal value as the opening add, element 1
holds the smallest normal and takes the smallest subnormal, and the elements
at bytes 16 and 40 take the same two pairs in one two-pass add. Element 2
holds 1.5 times the smallest normal and takes its negation. With the flush
the four pairs drain to the smallest normal and element 2 to +0, and the
DRAIN returns underflow and inexact. Without it the pairs drain to one unit
above the smallest normal and element 2 to half the smallest normal, and the
DRAIN returns no flag. Every sum is exact, so the rounding mode does not
matter, and the reference model checks every other byte.

On the RTL of commit d278376, before the manager refused such openings,
``acc_rows_refused_two_pass`` fails with both seeds: every opening flushed,
or did not, as FTZ stood when the two-pass add was refused, and in every
crowded round the refused add drained line 0 of the group. The other three
tests pass there too, because a refused add of another key already drained
its line as specified, an opening at the refused add reads the same FTZ and
drains the same victim as one at the add right behind it, and a spurious
opening that a recall drains touches nothing. All four pass with seeds 1
and 2 on the current RTL. In ``acc_rows_refused_back_to_back`` the opening
header comes one cycle after the refused one in all 18 rounds.

Refused accumulate openings
---------------------------

An accumulate add that meets a poisoned chunk of a line not in accumulate
mode must not open it. The tracker sends the chunks of the add with its
opening request, and the manager compares them with its own copy of the
line's poison, taken from the grant. A refused opening takes no accumulate
slot, latches no FTZ bit and chooses no victim. A line open with another key
is still drained. The manager marks the line slot refused, and the add then
issues with ``acc`` 0 as an ordinary FP add, which the line buffer answers
ST_ERR_POISON.

``unit.acc_manager`` fills every line slot at the start and again after each
recall, with one poisoned chunk on lines 0 and 1. One add in three to these
lines touches that chunk, and so does one READ or integer op in four. The
tracker model sends the chunks of each add with its opening and issues the
add with ``acc`` 0 once its line slot shows the refusal and is not in
accumulate mode. The reference leaves everything unchanged for such an add.
A poisoned add to a line already in accumulate mode is skipped as before, and
a poisoned READ there must send its snapshot flags to DRAIN_FLAGS. From the
refusal to the issue of its add, the line must not open and no opening pass
may read it. An add may go out with ``acc`` 0 only after a refusal and only
when it meets the poison. A seed that refuses no opening fails, as does one
without a poisoned two-pass add or a poisoned READ in accumulate mode.

Three directed cases then poison chunk 7 of line 0 and ask for the opening
of an add to bytes 56 to 63: with accumulate slots free, with all eight taken
by lines 2 to 9, and with line 0 open in another format. The refusal must
show in the cycle after the request. No pass may be injected, no other line
may change mode and no accumulate slot may be taken, except that the line
open in another format is drained exactly once. The add then issues with
``acc`` 0, and the refusal must be gone two cycles later. Between the last two
cases a clean opening of line 0 must drain a victim, so the case with all
slots taken would show a wrong victim choice.

The manager checker asserts that its poison copy agrees with the line
buffer's poison bit on the first pass of every add in RD
(``a_poison_copy_agrees``), that a line slot marked refused is granted no
opening or victim choice (``a_refused_opens_nothing``), and that a mark is
set only by an opening whose chunks meet the copy
(``a_refused_by_opening``). The tracker checker asserts that an accumulate
add goes out with ``acc`` 0 only when its line slot is refused and not in
accumulate mode (``a_plain_add_refused``), and that every accumulate add to a
line not in accumulate mode goes out that way (``a_add_off_mode_plain``).

We planted five faults by hand, each alone, in a scratch copy of
``fl_acc_slots.sv`` as it stood at commit 298ed32, where the issue cleared
the refusal in its own cycle and the fill went straight into the poison
copy. Each failed all three seeds of ``unit.acc_manager``. They were not
planted again in the current version.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Caught by
   * - No opening is ever refused
     - The reference (a line opened for a poisoned add)
   * - A refused opening is kept as an opening
     - ``a_refused_opens_nothing``
   * - The poison copy is taken one chunk off
     - ``a_poison_copy_agrees`` and the reference
   * - The issue does not clear the refusal
     - The tracker model (an add issued with ``acc`` 0 without a refusal)
   * - Any request kind that meets the poison is refused
     - ``a_refused_by_opening``

An accumulate add sent out with ``acc`` 0 to a line in accumulate mode,
planted in ``fl_trk_pick.sv``, failed ``a_plain_add_refused`` in the three
seeds of ``unit.tracker``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Target
     - Limit
     - Test
   * - Buffer-hit integer fetch latency
     - 8 cycles
     - ``target_int_latency``, ``dr08_ordered_hot`` (ordered pair)
   * - Distinct-line rate at a 100-cycle home
     - 0.55 per cycle
     - ``dr06_distinct_rate``
   * - Hot-line integer adds
     - 0.9 per cycle
     - ``target_hot_line``, ``dr08_ordered_hot``
   * - Hot-line integer adds after one recall of the line
     - 0.9 per cycle
     - ``hot_line_recall_rate``. Requesters 40 to 55 keep eight unordered
       store adds each in flight on one line, the home recalls it once, and
       the rate is measured from 2,000 to 8,000 cycles after the recall.
       The rows run homes of 20, 100, 140, 150 and 200 cycles
       (``+home_latency``), each seeded with its latency so that the run
       labels differ.
   * - FP fetch latency
     - 12 cycles
     - ``fp_target_latency`` (scalar and lane-wise)
   * - Hot-line accumulate-mode FP32 adds
     - 0.9 per cycle
     - ``acc_target_hot_line``
   * - BF16 accuracy of accumulate mode against exact sums
     - 4 times lower median error
     - ``make accuracy`` (10,000 reductions), and 512 reductions in
       ``make test``
   * - Distinct-line rate with every opcode and form
     - 0.55 per cycle
     - ``mix_distinct_rate``

Two kinds of traffic lower these rates and are left out of the target
tests. Integer fetches to a hot accumulate line take two issue cycles each,
so ``acc_target_hot_line`` measured 0.908 with one fetch every 22.8 cycles.
Accumulate adds mixed into the distinct-line traffic gave 0.555 at 2% and
0.523 at 5% of requests (``mix_distinct_rate +acc_pct=2`` and ``5``, run by
hand). With more than eight lines accumulating, one opening in a run of
``acc_rand_mix`` waited 586 cycles, which the test does not print.

Design review cases
===================

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Case
     - Tests
   * - DR-1
     - ``dr01_same_line_gaps`` covers integer and READ pairs and triples at
       gaps 0 to 7, ``fp_dr15_gaps`` FP and integer pairs, and
       ``acc_dr16_drain_gaps`` and ``acc_fetch_in_flight`` accumulate adds
       followed by other ops at gaps 0 to 7.
   * - DR-2
     - ``dr02_wb_slots`` for integer streams, ``fp_p4_wb_slots`` for
       integer and FP ops meeting in WB
   * - DR-3
     - ``dr03_grant_order``, ``unit.tracker``: reverse_grants
   * - DR-4, DR-5
     - ``acc_dr04_foreign_bytes``, ``acc_dr04_signed_zero``,
       ``acc_dr05_slot_rotation``, ``acc_nine_lines``
   * - DR-6
     - ``dr06_distinct_rate``, ``hot_line_recall_rate``
   * - DR-7
     - ``dr07_ordered_retry``, ``m4_ordered_free_tracker``
   * - DR-8
     - ``dr08_ordered_hot``
   * - DR-9
     - ``mon_arm_queued_grant``
   * - DR-10
     - ``mon_full_queue``
   * - DR-11
     - ``bar_timeout_race``, ``bar_timeout_frame_sweep``
   * - DR-12
     - ``dr12_recall_vs_evict``, ``m5_recall_sweep``
   * - DR-13
     - ``dr13_reset_partners``, ``reset_first_access``, ``rand_reset``
   * - DR-14
     - ``make synth SYN_DESIGN=fl_line_buffer``
   * - R2-1
     - ``r2_1_recall_after_grant``, ``m3_recall_each_grant``
   * - R2-2
     - ``r2_2_grant_two_requesters``, ``pinned_hot_line``
   * - R2-3
     - ``fp_r23_ordered_fp_then_int``, ``fp_p5_ordered``
   * - R2-4
     - ``mon_overflow_queued_arm``
   * - R2-5
     - ``r2_5_retry_no_lock``, ``pinned_hot_line``
   * - DR-15
     - ``fp_dr15_gaps``
   * - DR-16
     - ``unit.acc_manager``, ``acc_target_hot_line``, ``acc_recall_sweep``,
       ``acc_dr16_drain_gaps``
   * - DR-18
     - ``acc_recall_eight``
   * - DR-20
     - ``acc_ftz``, ``acc_mode_changes``
   * - DR-17
     - ``fp_dr17_int_beside_fp``, ``unit.tracker``: fp_hot
   * - DR-19
     - ``mon_arm_grant_same_cycle``, ``mon_arm_commit_same_cycle``
   * - DR-21
     - ``dr21_two_pass_then_drain`` opens a line with adds to half 0 only,
       then sends a 64-byte lane-wise add (two passes) and 1 to 8 cycles
       after its header a DRAIN, a READ or an integer fetch, in FP32, FP16
       and BF16. The half 1 pass holds IS in the cycle after the add, so the
       probe issues no earlier than two cycles behind it. The replay checks
       the combined line and the drain indices, and the test checks that the
       DRAIN and READ take no index of their own and the integer op one.
   * - DR-22
     - ``dr22_first_add_recall`` recalls a line 0 to 14 cycles after the
       header of the add that opens it, alone, with three adds right behind
       it, or as a two-pass add. The home model checks the recall bound and
       the replay checks the released data. In each of the three forms the
       opening add must land in the released epoch at some offsets and
       after it at others, so the recall crosses the add's issue.
   * - DR-23
     - ``dr23_poison_hot_acc`` keeps a line with a poisoned chunk 7 busy with
       adds from four requesters, 400 adds in about 465 cycles (the
       lane-wise ones carry two operand beats). One add in four touches chunk
       7 and is refused, and the clean adds gather on four elements with
       values that add exactly, so an add that takes a stale partial changes
       the result. The test requires at least 20 refused adds followed by
       five clean ones in commit order, which puts the add four behind the
       first clean one on its partial.
   * - DR-24
     - ``dr24_drain_beside_release`` sends DRAINs, two-pass adds and scalar
       adds to one FP16 or BF16 line while integer adds walk 160 other lines
       through the 32 line slots and the home recalls some of them, so
       release reads run beside the DRAINs (which bank each one reads is not
       visible at the ports). The test requires 100 evictions. The replay
       checks every DRAIN's flags and the drained data, and DRAIN_FLAGS is
       compared with the model at the end.
   * - DR-25
     - ``dr25_lru_victim`` fills all eight accumulate slots so that line 0
       is the least recently used, then adds to line 0 (scalar or two-pass)
       and opens a ninth line after a wait of 0 to 6 cycles from the add's
       header. The victim shows at the
       ports only as the drain index in its line's epoch, which READ probes
       before and after reveal. The test checks that exactly one line gave up
       its slot and that it was line 1, because the add to line 0 reaches the
       unit first. The cycle in which the victim is chosen, and so whether
       the add was in the manager's RD at that time, is not visible at the
       ports.
   * - DR-26
     - ``acc_open_beside_release`` opens accumulate mode on one FP16 line
       while the home recalls a second line, with the recall moved from 6
       cycles before to 10 cycles after the first add. In the second round
       the recalled line is accumulating too. The line buffer checker's
       ``a_fill_idle_slot`` fires if passes reach a slot that is no longer
       owned, and the replay checks the data.
   * - DR-27
     - ``grant_error_race``, ``grant_error_early``
   * - DR-28
     - ``unit.acc_manager`` ends with directed stop cases driven at the
       manager's ports. One of them raises eight stops in cycles 10 to 17
       on lines in accumulate mode with both halves touched, line 1 first
       with a two-pass add in cycle 9. The drains must start every six
       cycles from cycle 15 in the order 1 to 8, line 1's release hold must
       drop in cycle 30 and line 8's in cycle 72. No top-level test builds
       this case.
   * - DR-29
     - ``unit.acc_manager``: a stop on a clean line leaves its release hold
       low from the first cycle. The manager checker's
       ``a_release_unseen_clean`` and ``a_stale_stop_clean`` run in every
       test with the manager.
   * - DR-30
     - ``unit.acc_manager``: a snapshot frame is granted five cycles before
       the stop of another settled line, and that line's first drain pass
       must issue six cycles after its stop, two cycles later than with no
       frame ahead.
   * - DR-32
     - ``unit.acc_manager``: a line whose opening is granted in the cycle
       its stop is raised keeps its release hold through *T* + 12 and drops
       it in *T* + 13, one whose opening request comes a cycle later drops
       it in *T* + 4, and the last of the eight stops drops its release
       hold in cycle 72.
       The random part issues adds to a victim in the cycle after its choice
       (the manager checker's cover ``c_add_after_victim_choice``), and
       ``a_drain_held`` runs in every test with the manager. With the hold
       check of the victim drain removed in a copy of the pick,
       ``a_drain_held`` fails in all three seeds, and with that assertion
       also removed the data checks fail seeds 1 and 3. The pipeline model fails with ``VICTIM_WAITS_HOLD`` and
       ``DRAIN_AFTER_RD`` both false, and passes with either alone (see
       Protocol models).
   * - DR-34
     - ``unit.acc_manager`` runs the two cases of the Recall bound table of
       the architecture at the manager's ports, a late opening ahead of
       seven drains and a snapshot frame ahead of eight, and a case where
       line 1 is recalled first and stopped last. Each recall is taken as
       ten cycles before its stop (or two before its recall bit), each
       acknowledge as six cycles after the release hold drops, and every
       line must stay within RECALL_BOUND. The last case must drain in the
       order 2, 3, 1 and then 4 to 8. On the round-robin pick the late
       opening case failed in all three seeds (82 cycles). With the
       registered requests of DR-35 the cases give 70, 76 and 70 cycles at
       worst. 77 victim cases add to a victim in the two cycles after its
       choice or ask for a snapshot, behind a snapshot frame 0 to 10 cycles
       earlier, and check the tracker hold and that the first drain pass
       comes four or more cycles after the last add.
   * - DR-35
     - ``unit.acc_manager`` runs a decision timing case at the manager's
       ports. An opening asked for in cycle *P* must inject its passes in
       *P* + 4 and *P* + 5 with ``acc_trk_next_busy_o`` in *P* + 3 and
       *P* + 4, the line slot must take its first add in *P* + 9, and a
       snapshot asked for in *Q* must inject its first pass in *Q* + 4. The
       stop cases of DR-28, DR-30 and DR-32 check their cycles too. Faults
       were planted by hand, each alone in a scratch copy, and run in seeds
       1 to 3. With the pick, frames and slot records of the commit before
       the change, which grant an action in the cycle of its request (one
       cycle early), seeds 1 and 2 fail the decision timing case and the
       stop cases, and seed 3 stops earlier in its random part on
       ``a_no_grant_twice``. With a grant only for a request chosen in two
       cycles in a row (one cycle late), every seed passes the random part
       and fails the decision timing case and the stop cases. A second flop
       behind every registered request, with no other change, stops every
       seed on ``a_frame_spacing`` in cycle 85, and with the manager
       checker turned off it fails the data checks. The manager checker
       asserts that no line slot is granted in two cycles in a row
       (``a_no_grant_twice``), that a drain granted finds no add in RD
       (``a_drain_settled``), that an opening finds a free accumulate slot
       (``a_open_finds_free_slot``) and that frames keep their spacing
       (``a_frame_spacing``). Row M29 of the planted-fault table, whose
       stop case changed with this row, was planted again and fails all
       three seeds on the release hold of the opening granted at the stop.

Protocol model counterexamples
==============================

Each counterexample of the document Protocol models is a directed test. A
test marked as mapped already had the same stimulus and checks.

.. list-table::
   :header-rows: 1
   :widths: 7 27 66

   * - Case
     - Test
     - Stimulus and check
   * - M1
     - ``m1_release_after_ack``
     - E ready is held low for the first 3 cycles of every grant, 48 lines
       rotate through the 32 slots and 40% of grants are recalled at once.
       The home model checks that no C message of a line comes before its
       grant ack.
   * - M2
     - ``m2_ack_reuse``
     - 63 trackers are pinned on held lines, so each new request takes the
       one free tracker and its acquire reuses the id of the grant just
       before. E is held low for 4 cycles of every grant. The home model
       checks that no id is reused while its acquire is open.
   * - M3
     - ``r2_1_recall_after_grant``, ``m3_recall_each_grant``
     - The home recalls every line in the cycle after its grant ack.
       ``r2_1_recall_after_grant`` mixes ordered and unordered requests and
       checks that all 400 finish within the recall bound, so a starved
       atomic fails it. It cannot fail on an epoch without a commit, because
       a head held by its ordered stream may lose the line, and more than a
       third of its epochs end that way. ``m3_recall_each_grant`` sends
       unordered requests only and fails on any epoch that ends without a
       commit.
   * - M4
     - ``dr07_ordered_retry``, ``m4_ordered_free_tracker``
     - ``dr07_ordered_retry`` frees one tracker, so its second RETRY also
       follows from the hold window. ``m4_ordered_free_tracker`` frees two,
       one reserved for the granted credit, sets a hold window of 200 cycles
       and requires the RETRY within 100 cycles, which only the count of
       unsent retried requests explains.
   * - M5
     - ``m5_recall_sweep``, ``dr12_recall_vs_evict``
     - With the buffer full, each new line forces an eviction of the least
       recently used line, and that line is recalled 0 to 40 cycles after the
       new request, once with C ready and once with C held low from the new
       request until 10 cycles after the recall. Each trial is sorted into
       writeback then RACK_NOTHELD, a single recall ack, or eviction before
       the recall.
   * - M6
     - ``m6_retry_order``
     - Every tracker is pinned and RSP credits come back 15% of cycles.
       A requester sends 24 requests, 18 of them ordered, and all are
       retried. The fabric model checks the order of the RETRY flits and
       the test checks the order of the ordered completions.
   * - M7
     - ``r2_2_grant_two_requesters``, mapped
     - Two requesters are retried while the pinning requester's 64
       completions stream out. Every requester must end with as many grants
       as RETRY flits, so a grant on the wrong requester's flit fails.
   * - P1, P2
     - ``dr01_same_line_gaps``, mapped
     - Integer pairs and triples on one line at gaps 0 to 7 cycles, checked
       by the replay.
   * - P3, P4, P5
     - ``fp_p3_fp_gap``, ``fp_p4_wb_slots``, ``fp_p5_ordered``
     - FP ops three cycles apart on one line, FP and integer ops meeting
       in WB, and an ordered integer op one cycle behind an ordered FP op,
       each checked by the replay.
   * - P8, P9
     - ``fp_dr15_gaps``, ``fp_dr17_int_beside_fp``
     - FP then integer on disjoint bytes of one line at every gap, and an
       integer fetch's wait beside an FP stream.
   * - P10
     - ``acc_p10_landed_partial``
     - An open accumulate line in FP32, FP16 or BF16 takes runs of nine
       adds, one header per cycle, with one header held back by 0 to 3
       cycles at each position of the run. Adds four apart share a partial,
       so the pairs that straddle the gap arrive 4 to 7 cycles apart, and
       with seed 1 the headers of 180 such pairs are five cycles apart. Two
       rounds add small powers of two, which stay exact, so a lost add
       changes the READ after the run. The third uses values that round.
       A last part sends runs of 60 adds from four requesters while RSP
       credits trickle back, so egress stalls break the runs at random.
       The replay checks every READ, DRAIN and released line.
   * - P6
     - ``p6_recall_at_issue``
     - A burst of 8 fetch adds to one line, with the recall moved 0 to 15
       cycles from the first header, unordered and then with an ordered
       requester. The replay checks that RACK_DATA holds every op committed
       in the epoch.
   * - P7
     - ``p7_release_same_bank``
     - One line streams 1,500 adds while eight other lines are reacquired
       and recalled eight times, so their release reads meet the stream in
       both banks.

Cover points
============

A test whose cover point is missed fails, so a passing run shows the case
was reached.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Cover point
     - Minimum
   * - ``m1_release_after_ack``
     - Cycles with D valid and E ready low, and releases within 60 cycles of
       a grant whose E was delayed
     - 1 and 10
   * - ``m2_ack_reuse``
     - Acquires that reuse an id within 60 cycles of its delayed grant
     - 20
   * - ``m3_recall_each_grant``
     - Epochs without a commit (a failure, not a minimum)
     - 0
   * - ``m4_ordered_free_tracker``
     - RETRY of the second ordered request before the hold window ends
     - 1
   * - ``m5_recall_sweep``
     - For each C mode, a single recall ack and an eviction crossing the
       recall. With C held low, a writeback followed by RACK_NOTHELD.
     - 1 each
   * - ``m6_retry_order``
     - Requests of the burst retried
     - 24
   * - ``p6_recall_at_issue``
     - Recalls that split a burst across two epochs
     - 4
   * - ``p7_release_same_bank``
     - Dirty recall acks while the hot line streams
     - 16
   * - ``recall_mid_chain``
     - Epochs of the hot line
     - 3
   * - ``hold_expire``
     - RETRY after the hold window, for the reset window and for 16
     - 1 each
   * - ``pinned_hot_line``, ``r2_2_grant_two_requesters``,
       ``r2_5_retry_no_lock``, ``dr07_ordered_retry``
     - Requests retried
     - 1
   * - ``evict_pressure``, ``dr12_recall_vs_evict``
     - Evictions, and recalls next to them
     - 1
   * - ``acc_p10_landed_partial``
     - Pairs of adds on one partial whose headers are 4, 5 and 6 cycles
       apart
     - 20 each
   * - ``fp_recall_at_issue``
     - Recalls that split a burst of FP and integer ops, and recalls after
       the whole burst
     - 6 and 2
   * - ``recall_first_op_egress_held``
     - Epochs released without a commit while RSP credits were withheld
     - 8
   * - ``acc_mode_change_held_egress``
     - Changes of mode that met a recall while held
     - 3
   * - ``mon_evicted_line``
     - Evictions of watched lines
     - 24
   * - ``sync_ordered_retry``
     - Requests of the ordered stream retried
     - All but 3
   * - ``grant_error_race``
     - Probe headers 3 to 6 cycles before and after the grant error, and a
       probe whose lagging beat completes it more than 2 cycles before
     - 1 each
   * - ``grant_error_early``
     - For each of its four probe shapes, probes complete 3 to 8 cycles
       before the grant error
     - 1 each
   * - ``release_clean``
     - For each group, an eviction and a recall of its lines
     - 1 each
   * - ``recall_ack_priority``
     - Releases of other lines that leave C within 8 cycles after a recall
       acknowledge, over four trials
     - 4
   * - ``unit.acc_manager``
     - Poisoned two-pass adds, poisoned READs in accumulate mode, and
       refused openings whose adds issue with ``acc`` 0
     - 1 each
   * - ``recall_storm_c_held``
     - Stretches of C held that end with several recalls open, releases that
       leave within 8 cycles after the last acknowledge of such a stretch,
       releases followed by RACK_NOTHELD of their line (no minimum under
       ``+storm_kinds=2``), and recalls whose bound is checked
     - 15, 15, 4 and 20

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs in ``formal/``. Each proof has a
harness that wraps one unit, drives its inputs under the assumptions listed
below and keeps its own model of the unit's bookkeeping (owed counts, credits
with the fabric, tracker ages, lines the home counts as granted). Each
bounded proof file also holds a cover task at the same depth, run on the
same harness, which passes only if every cover statement of the harness is
reached within that depth. The covers name the events the proof is about,
so a passing cover run shows that the depth gets there. The target prints
one line per task (``tracker.proof``, ``tracker.cover``) with its result,
engine, depth and run time, and fails on anything but a pass, including a
task stopped at the 600-second time-out. The harnesses are built with
``FL_FORMAL_SIZES``, which sets 4 trackers, 2 line slots, 2 accumulate
slots, 2 barriers, 8 monitors, 4 requesters, 4 egress entries and an 8-bit
physical address, so four line addresses. Only the
proved units elaborate at these sizes. The line buffer takes its RAM row
from the slot bits above bit 0, which two slots do not have, and the
registers read 32 bits of a line address, so the whole block needs
``FL_REDUCED_SIZES`` (8 trackers, 4 slots), where it elaborates in slang.

Every property is also written as a concurrent assertion in a checker bound
to the unit (``rtl/chk/*_proof_chk.sv``). These twins run at full size in
every simulation build, where the model is rebuilt from the same events.
With them in, the tracker testbench passed its 36 runs, and 28 top-level
runs of variant F passed (the recall, eviction, retry, ordered, random,
mixed, accumulate recall and barrier tests) on a build made before
``a_home_recall_clear`` was added. With that twin as well, the 18 runs of
the recall, eviction, random and mixed tests among them passed again.
Variant I and the rest of the list were not run with the twins.

The egress twins are in ``rtl/chk/fl_egress_chk.sv``. Its older assertions
on response order, fetch data order, grants and wakes already state the
ordering properties of the egress proof, and the ``a_egress_*`` assertions
add the proof's waits and its bound on reserved entries. They count as the
harness does, except that a pipeline response is told from an ingress
response by the unit's pick (``pipe_take``), because real flits carry no
harness numbers. With them in, ``int_scalar``, ``err_cases``,
``rand_backpressure`` (seeds 1 and 2), ``rand_dato_starved`` (seeds 1 and
2), ``mon_full_queue``, ``mon_snp_credit_return``,
``bar_many_participants`` and ``sync_rand`` passed in both variants. Four
faults planted by hand in a copy of
``fl_egress.sv`` (an entry offered when all four are in use, a CREDIT flit
sent to the requester of the ingress response, a monitor wake taken without
an SNP credit, and a two-beat fetch whose first beat is marked last) each
failed the egress proof within 8 steps.

The stop proof (``home_stop``) runs the home interface harness with
``FL_STOP_DRAIN``, which leaves ``home_stop_is_drain`` as its only assertion,
and has no cover task. Its twin is ``a_stop_is_drain`` in the home interface
checker. It took 24 s (11 s of CPU time) in one ``make formal-home_stop`` run
at a load average of about 14. A copy of ``fl_home_if.sv`` whose stop flop
was loaded from the current slot state instead of the next one failed it.
A stop flop without reset was not tried against the proof.

The fields proof (``ingress_fields``) puts two decoders of each variant side
by side. The two requests share their opcode, ``acc``, ``ordered``, ``rid``
and ``txn``, and the fields their opcode uses: the line for DRAIN and
monitor requests, ``arg`` for barrier requests, and ``addr``, ``vec`` and
``size`` for READ. Every other field and the operand beats are free. A READ
keeps ``fetch``, ``fmt`` and ``rm`` in its allocation, where only the FP
lanes and the fetch data select read them, so its allocations are compared
without these three. The proof has no twin, because it compares two
requests. It took 12 s in one ``make formal-ingress_fields`` run at a load
average of about 12. Four faults planted by hand in copies of
``fl_ingress_decode.sv`` each failed it: the decode before DR-33, ``arg``
passed on for every opcode, monitor requests refused with ``size`` 7, and a
READ whose byte mask also took ``mask``. The decode before DR-33 also failed
``ingress_head_bytes`` in the ``fabric_ingress`` proof. With both added, a
``make formal FORMAL_JOBS=2`` run passed all 14 runs.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 12 10 20

   * - Property
     - Unit
     - Engine
     - Depth
     - Time
     - Twin
   * - A grant goes only to a requester that is owed a credit, so no owed
       credit is lost or granted twice
     - ``fl_ingress_retry``
     - abc pdr
     - unbounded
     - 108 s
     - ``a_retry_grant_owed``
   * - Credits are owed to some requester exactly when the unit says so
     - ``fl_ingress_retry``
     - abc pdr
     - unbounded
     - (same run)
     - ``a_retry_owed_any``
   * - Trackers reserved for granted credits equal grants less resends
     - ``fl_ingress_retry``
     - abc pdr
     - unbounded
     - (same run)
     - ``a_retry_reserved``
   * - An owed credit is granted in every cycle with a tracker free beyond
       those reserved and room for the grant
     - ``fl_ingress_retry``
     - abc pdr
     - unbounded
     - (same run)
     - ``a_retry_grant_now``
   * - While a requester is owed a credit, at most NUM_REQ - 1 grants go to
       other requesters before its own
     - ``fl_ingress_retry``
     - abc pdr
     - unbounded
     - (same run)
     - ``a_retry_grant_fair``
   * - Trackers reserved for granted credits never outnumber the free
       trackers, while the free count follows the allocations and releases
     - ``fl_ingress_retry``
     - abc pdr
     - unbounded
     - (same run)
     - ``a_retry_reserved_free``
   * - REQ and DAT credits with the fabric, in the buffers and waiting to be
       returned always add up to 8 and 16
     - ``fl_fabric_ingress``
     - smtbmc yices
     - unbounded (k-induction, k = 4)
     - 16 s
     - ``a_ingress_req_credits``, ``a_ingress_dat_credits``,
       ``a_ingress_req_held``, ``a_ingress_dat_held``
   * - Every accepted header leaves once, as an allocation or a response
     - ``fl_fabric_ingress``
     - smtbmc yices
     - unbounded (k-induction, k = 4)
     - (same run)
     - ``a_ingress_headers``, ``a_ingress_one_outcome``
   * - A newcomer takes a tracker only while no credit is owed and a tracker
       is free beyond those reserved. It gets RETRY only at the end of its
       hold window, unless rule 5 retries it at once, and at the end of the
       window it leaves in that cycle when RSP has room
     - ``fl_fabric_ingress``
     - smtbmc yices
     - unbounded (k-induction, k = 4)
     - (same run)
     - ``a_ingress_newcomer_room``, ``a_ingress_held_until_window``,
       ``a_ingress_window_end``
   * - A header that ingress does not refuse has at least one target byte
     - ``fl_fabric_ingress``
     - smtbmc yices
     - unbounded (k-induction, k = 4)
     - (same run)
     - ``a_alloc_touches_bytes`` (in ``fl_fabric_ingress_chk.sv``), which
       checks the allocation a cycle later
   * - Two DRAIN, barrier, monitor or READ requests that differ only in
       fields their opcode ignores get the same verdict and allocation and
       have no operand beats, in both variants
     - ``fl_ingress_decode``
     - smtbmc yices
     - unbounded (k-induction, k = 1)
     - 12 s
     - none
   * - A tracker issues once per allocation
     - ``fl_tracker``
     - abc bmc3
     - depth 9
     - 36 s
     - ``a_tracker_issue_once``
   * - No tracker issues while an older tracker of its line has not issued
     - ``fl_tracker``
     - abc bmc3
     - depth 9
     - (same run)
     - ``a_tracker_line_order``
   * - An ordered request issues after every older one of its stream, and
       after their commit when either has no line
     - ``fl_tracker``
     - abc bmc3
     - depth 9
     - (same run)
     - ``a_tracker_stream_order``
   * - An op issues only to an owned slot that holds its line, with its own
       line address
     - ``fl_tracker``
     - abc bmc3
     - depth 9
     - (same run)
     - ``a_tracker_issue_owned``, ``a_tracker_issue_line``
   * - The free tracker count matches the trackers in use
     - ``fl_tracker``
     - abc bmc3
     - depth 9
     - (same run)
     - ``a_tracker_free_count``
   * - No two slots hold one line, from grant until the release leaves on C
     - ``fl_home_if``
     - abc bmc3
     - depth 12
     - 47 s
     - ``a_home_one_holder``
   * - A slot holds a line only while the home counts it granted
     - ``fl_home_if``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_home_held_granted``
   * - No C message is presented while an older queued message of its line
       waits, so a recall ack never passes a release of its own line
     - ``fl_home_if``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_home_c_line_order``
   * - A message newly presented on C is a recall ack whenever the C queue
       holds one
     - ``fl_home_if``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_home_c_ack_first``
   * - A recall is acknowledged within 24 cycles when C is ready and no
       accumulate drain holds a slot, with ops still in flight (the twin
       adds one cycle per recall acknowledge ahead)
     - ``fl_home_if``
     - abc bmc3
     - depth 32
     - 66 s
     - ``a_home_recall_clear``
   * - Every RACK answers an open recall
     - ``fl_home_if``
     - simulation only
     - none
     - none
     - ``a_home_rack_for_recall``
   * - The accumulate stop of every slot equals the slot's drain state in
       every cycle, so the flop that drives it is an exact copy
     - ``fl_home_if``
     - abc pdr
     - unbounded
     - 24 s
     - ``a_stop_is_drain`` (in ``fl_home_if_chk.sv``)
   * - The accumulate manager acts on the stop and recall bits of the cycle
       before, and a slot whose release may go before the manager has seen
       its stop, or whose stop the manager still sees after the release, is
       clean
     - ``fl_acc_manager``
     - simulation only
     - none
     - none
     - ``a_stop_seen_next_cycle``, ``a_recall_seen_next_cycle``,
       ``a_release_unseen_clean``, ``a_stale_stop_clean``
   * - Every drain that the accumulate manager decides finds its line slot
       held towards the trackers or stopped, because the holds take the
       manager's action one cycle late
     - ``fl_acc_manager``
     - simulation only
     - none
     - none
     - ``a_drain_held``
   * - The accumulate manager grants a request one cycle after the records
       it was worked out from, so no line slot is granted twice in a row, a
       drain finds no add in RD, an opening finds a free accumulate slot
       and frames keep their spacing
     - ``fl_acc_manager``
     - simulation only
     - none
     - none
     - ``a_no_grant_twice``, ``a_drain_settled``,
       ``a_open_finds_free_slot``, ``a_frame_spacing``
   * - The accumulate manager's copy of the grant poison agrees with the
       line buffer on the first pass of every add, a line slot marked
       refused opens nothing and chooses no victim, and only an opening that
       meets the poison marks it
     - ``fl_acc_manager``
     - simulation only
     - none
     - none
     - ``a_poison_copy_agrees``, ``a_refused_opens_nothing``,
       ``a_refused_by_opening``
   * - An accumulate add goes out as an ordinary FP add exactly when its
       line slot is refused and not in accumulate mode
     - ``fl_tracker``
     - simulation only
     - none
     - none
     - ``a_plain_add_refused``, ``a_add_off_mode_plain``
   * - The beat buffer's count matches a plain queue of the beats pushed,
       the first beat is the oldest beat held and the second beat the next
       one
     - ``fl_ingress_beat_buffer``
     - abc pdr
     - unbounded
     - 37 s
     - ``a_beats_count``, ``a_beats_first``, ``a_beats_second``
   * - Every op reserved at IS and filled at WB leaves RSP exactly once, in
       fill order, and with RSP credits held waits at most 3 cycles
     - ``fl_egress``
     - abc bmc3
     - depth 12
     - 8 s
     - ``a_pipe_rsp_out``, ``a_egress_rsp_wait``
   * - Every ingress response leaves RSP once, in order
     - ``fl_egress``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_ingress_rsp_out``
   * - Fetch data beats leave in fill order with the right ``last`` bit,
       and with DAT out credits held wait at most EGR_ENTRIES + 3 cycles
     - ``fl_egress``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_dato_ordered``, ``a_egress_dato_wait``
   * - Reserved responses not yet seen on RSP never exceed EGR_ENTRIES + 1
       (the entries and the output flop)
     - ``fl_egress``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_egress_reserve_room``, ``a_beat_no_overflow``
   * - A flit with ``credit_grant`` goes to the requester of the oldest grant
       taken and not yet sent, a CREDIT flit has the fixed form, and with
       RSP credits held a grant waits at most 4 cycles
     - ``fl_egress``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_grant_flit_rid``, ``a_credit_flit_form``, ``a_grant_room``,
       ``a_egress_grant_wait``
   * - Every wake that enters a barrier or monitor queue while it has room
       leaves SNP once, in queue order, and with SNP credits held waits at
       most 2 cycles
     - ``fl_egress``
     - abc bmc3
     - depth 12
     - (same run)
     - ``a_bar_wake_out``, ``a_mon_wake_out``, ``a_snp_source``,
       ``a_egress_bar_wake_wait``, ``a_egress_mon_wake_wait``

The proof times in the table come from one ``make formal FORMAL_JOBS=2``
run on the shared 8-core machine at a load average of about 20, which took
2 minutes 20 seconds and 2 minutes 25 seconds of CPU time. At a load of 40
the same proofs took 4 minutes 12 seconds with ``FORMAL_JOBS=3``, and at a
load of 44 a run with ``FORMAL_JOBS=2`` stopped ``ingress_retry`` and
``tracker`` at the 600-second time-out, so the target failed as it should.
The times of the egress and recall bound proofs and of the cover tasks
come from a later ``make formal FORMAL_JOBS=1`` run at a load of about 25,
in which all ten tasks passed in 6 minutes 3 seconds and 3 minutes 51
seconds of CPU time. In that run the cover tasks took 28 s (``tracker``),
5 s (``home_if``), 17 s (``home_recall``) and 4 s (``egress``), the egress
proof 8 s, and the recall bound proof 66 s (48 s of CPU time), where it
took 6 s in an earlier run of the same kind, before it let ops stay in
flight. Together these add about 80 s of CPU time to the target.

A bounded proof at depth *k* shows that no trace of *k* cycles from reset
breaks the property. The tracker and home interface proofs are bounded
because abc pdr ran 10 to 15 minutes on each without an answer, and
k-induction fails without invariants on their chains and queues. The
egress proof is bounded because abc pdr had proved 6 of its 15 assertions
after 10 minutes. Their depths are what fits in the run time of CI, and each
further step costs two to three times the one before. At depth 12 the
``home_if`` proof never has two messages in the C queue, so simulation
assertions check the C queue order.

The cover runs show how far each depth gets. The table gives the step at
which each cover is first reached, counted from the reset cycle as step 0,
so a cover reached at step *n* needs depth *n* + 1.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Proof
     - Cover
     - First reached
   * - ``tracker`` (depth 9)
     - ``tracker_cover_line_pair``, ``tracker_cover_stream_pair``,
       ``tracker_cover_realloc``
     - Step 8. Two ops to one line are both issued and freed, two ops of
       one ordered stream likewise, and a freed tracker is allocated again,
       each in the last cycle of the proof
   * - ``home_if`` (depth 12)
     - ``home_cover_acquire``, ``home_cover_grant``,
       ``home_cover_recall``, ``home_cover_release``
     - Steps 3, 4, 5 and 11 for the acquire on A, its grant, a recall of
       the line and the release on C
   * - ``home_if`` (depth 12)
     - A second acquire of the same line
     - Not reached. A cover run at depth 14 first reached it at step 13,
       but the proof at depth 14 took 282 s of CPU time against 52 s at
       depth 12, so the proof stays at 12 and this cover is not in the
       harness
   * - ``home_recall`` (depth 32)
     - ``home_cover_recall_first_op``, ``home_cover_recall_in_flight``,
       ``home_cover_recall_late_ack``
     - Steps 5, 6 and 14. A recall arrives at a slot that trackers wait on
       before its first op, a recall arrives while the slot's ops are still
       in flight, and the watched line's recall is acknowledged after at
       least 8 cycles
   * - ``egress`` (depth 12)
     - ``egress_cover_grant_alone``, ``egress_cover_grant_rides``,
       ``egress_cover_two_beats``, ``egress_cover_wakes``,
       ``egress_cover_full``, ``egress_cover_wake_limit``,
       ``egress_cover_reuse``, ``egress_cover_rsp_wait``,
       ``egress_cover_grant_limit``, ``egress_cover_dato_wait``
     - Steps 3 (a CREDIT flit, a grant riding on a pipeline response), 4
       (a two-beat fetch, a barrier wake while a monitor wake waits), 5
       (all four entries reserved, a wake at its 2-cycle limit), 6 (an
       entry reused, a response waiting 2 cycles), 7 (a grant at its
       4-cycle limit) and 8 (fetch data waiting 2 cycles)
   * - ``ingress_beats`` (depth 20)
     - ``beats_cover_odd_pair``, ``beats_cover_full``,
       ``beats_cover_full_push_pop``, ``beats_cover_wrap_pair``
     - Steps 5 (two beats popped from an odd head), 17 (a full buffer, and
       a push with a pop while full) and 18 (two beats popped from place 15,
       wrapping to place 0). This cover run stands beside an unbounded
       proof and shows that the harness reaches the cases the two banks
       exist for

The egress depth does not reach a response waiting its full 3 cycles or
fetch data waiting behind entries without data for EGR_ENTRIES + 3 cycles,
so those two limits are upper bounds that the proof does not show to be
tight. A cover run found no wait of 3 cycles for either up to step 13.

We tried the tracker proof unbounded with k-induction (smtbmc yices). With
no invariants the induction step fails at once on the free tracker count.
We then added invariants that tie the tracker's state to the harness model:
valid and issued bits, line, requester and ordered bits, the age order,
each line chain link pointing to an older unissued tracker of its line, no
head with an older unissued tracker of its line, the WB frees of the harness
holding each issued tracker once, and the slot and acquire links. The
induction step then failed on the stream order property, and with that
property assumed, on issue once and on the line of the issued op. Closing it
needs invariants on the stream links, on the issue history that keeps a
short op behind a long op of its stream from reaching WB first, and on the
pick's own state. Each attempt took under 3 minutes, and we stopped after
these three, so the tracker proof stays bounded at depth 9.

The 24-cycle limit of the recall proof covers the home interface and ops
in flight, but no accumulate drain. It was chosen above the interface's own
waits and is not shown to be tight. RECALL_BOUND (80 cycles) also has to
cover accumulate drains. An op in flight keeps its slot busy from the cycle
after it touched the slot until its WB, so the harness lets a slot be busy
only within FP_WB_DEPTH (6) cycles of a touch. The twin
``a_home_recall_clear`` applies the limit to every recall whose wait saw
C and the release read ready, no slot held, and every busy slot touched by
an op at most FP_WB_DEPTH cycles earlier. The proof assumes this from reset
on with two slots, so few acknowledges can ever wait ahead of the watched
recall. The twin looks only at the recall's own wait, and at full size two
dozen acknowledges can be queued ahead of it by a drain that ended just
before. The twin therefore allows 24 cycles plus one for each recall
acknowledge of another line taken on C during the wait, as the Recall
bound of the Interface Specification does. The full bound is checked by the home
model and ``a_recall_bound``. With the twin in its first form, without that
allowance, ``rand_backpressure``, ``rand_dato_starved``, ``rand_traffic``,
``rand_home100``, ``rand_hot_lines``, ``fp_rand_backpressure``,
``acc_rand_mix``, ``recall_mid_chain``, ``recall_not_held``,
``dr12_recall_vs_evict``, ``acc_recall_sweep``, ``acc_recall_eight``,
``dr22_first_add_recall``, ``evict_pressure`` and ``int_scalar`` (seed 1
each) passed in variant F. Variant I was not run with it.

The harnesses assume the following of their environment.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Harness
     - Assumptions
   * - ``fl_ingress_retry_fv``
     - A header is either retried or consumes a granted credit, never both.
       A resend consumes only a credit that was granted. The model's owed
       count of a requester stays at most 3 (the design's counters are 8
       bits wide and move the same way at any value). The free tracker count
       is at most the number of trackers. A newcomer is allocated only while
       no credit is owed and a tracker is free beyond those reserved, never
       in a cycle with a retry or a resend. The reservation property is
       checked only while the free count has followed a model that counts
       allocations and releases.
   * - ``fl_fabric_ingress_fv``
     - The fabric sends a header or a beat only with a credit it holds.
       Everything else is free, including operand data, poison, the hold
       window and egress backpressure.
   * - ``fl_tracker_fv``
     - A grant note names a tracker with an acquire out and fills a free
       slot with that line, and no other slot holds the line. A slot is lost
       only while owned and is freed some cycles later. Urgent slots are
       owned. WB cycles are reserved as the line buffer does, and every
       issued tracker is freed at its WB cycle, three cycles after IS for a
       short op and six for a long one. Requests are integer adds, FP adds
       and barrier inits, and accumulate mode is left out.
   * - ``fl_home_if_fv``
     - Trackers send one acquire per id and per line and none for an owned
       line. Line buffer issues touch owned slots only, and release read
       data returns two cycles after the read. The home grants only acquires
       it received on A and recalls only a line it granted and has not seen
       released, once until the ack. For the recall bound (``FL_RECALL_BOUND``)
       C and the release read are always ready, no accumulate drain holds a
       slot, and a slot is busy only within 6 cycles (FP_WB_DEPTH) of an op
       that touched it.
   * - ``fl_egress_fv``
     - The tracker reserves an entry only while ``egr_trk_rsp_avail_o`` is
       high, and WB fills only reserved entries, with COMP responses of at
       most two beats. Ingress responses, credit grants and wakes are held
       until taken. Wakes enter a four-entry barrier or monitor queue only
       while it has room. The fabric never lets the unit hold more than 63
       credits on a channel. The harness numbers pipeline responses, ingress
       responses and wakes in fields that egress passes through (the low
       bits of ``txn``, bit 0 of ``epoch``, the low bits of each fetch beat
       and ``targets``), so only those bits of a flit are checked.
   * - ``fl_ingress_beat_buffer_fv``
     - Ingress pops at most two beats and never more than are held. Pushes
       are free, and a full buffer takes a push only with a pop in the same
       cycle. Reset comes in the first cycle only. The storage has no reset
       and starts at free values, so a later reset only leads back to a
       state the proof already covers. Each beat is one free bit repeated
       over its 260 bits, because the buffer never looks inside a beat, and
       the script folds the repeated storage flops into one per beat, so
       the proof runs at the full depth of 16 beats

The assumptions on the tracker's WB frees and the home's recall rules are
checked in simulation by ``a_tracker_free_once``, by the home model of the
testbench and by ``a_one_recall_per_line``.

Planted faults
==============

We check the tests themselves by planting faults in the RTL. The table
``dv/mutants/table.tsv`` holds 34 of them, the 30 of the unit shares and
four added to even the two classes. Every row is a deliberate test bug
that changes one line, with the old text, the new text and the test that
must catch it. ``make mutants`` plants each row alone in a copy of the
design, never in the product, builds the copy and runs the row's test on it.
A row is killed when a run prints a FAIL line or exits with an error, and
the testbench's cycle watchdog counts as one. A build error or a run past the
300 s wall-clock limit is no kill.

Every test of the table must also pass on the unchanged design. The target
depends on ``make bins`` and runs these baselines on its binaries, alongside
the first planted copies. A row that names a top-level test runs on the
variant I testbench when the test is listed for I and the line is not in an
FP or accumulate file, because that build is the smaller one. Each row
names its line, and the fault is planted there when that line holds the old
text. Otherwise the row is planted where the old text stands, provided it
occurs exactly once in the files of its unit, so a line that moved within its
unit still counts. The old text of M08 and M36 occurs more than once in its
file, so these two rows depend on their line numbers. Each copy is built once for all the seeds of its row, and its C++
compiles through ccache with the cache that ``make bins`` filled. Run one
at a time, a top-level row recompiled one to six of the 182 C++ files of the
variant I testbench and took the rest from the cache. Over a whole run
ccache served 69% of the compiles, so some rows recompile far more than
their own line needs.

Drawing rows
------------

``dv/mutants/draw.sh`` draws the lines. Each unit has a fixed share of the
30, split between control and datapath lines with the odd one going to
control. Its candidate lines are shuffled by ``shuf`` with a random source
seeded by the unit name, so a rerun on the same RTL draws the same lines.
Declarations, port lists, loop headers and the reset test of a flop are
never candidates. The fault on a line is the first operator, from a fixed
list shuffled per line, that applies to it. The operators swap ``==`` with
``!=``, ``&&`` with ``||`` and ``&`` with ``|``, turn ``^`` into ``&``,
move a comparison across its boundary (``<`` to ``<=``, ``>=`` to ``>``,
``>`` to ``>=``), flip a one-bit constant, turn ``+ 1'b1`` into ``- 1'b1`` and
back, and drop a ``~`` or ``!``.

The table is committed before its rows run. A row leaves it only when it no
longer builds or its line is gone, and later draws only add rows. Option
``-r`` draws one row of a given class in place of a row whose line is gone,
and ``-x`` leaves out a file whose lines are about to move. Option ``-a``
adds one row of a given class to a unit that already has rows, and only
while the table has fewer rows of that class than of the other. Rows M33 to
M36 were drawn with ``-x`` on the tracker, tracker pick and FP datapath top
files, which were being changed at the time.

Six rows have left the table, each because its old text was gone from every
file of its unit. The text went with an RTL change, and the row was removed
in a later commit of the table.

.. list-table::
   :header-rows: 1
   :widths: 8 18 12 18 18 14

   * - Row
     - Unit
     - Class
     - Text gone in
     - Row removed in
     - Replaced by
   * - M03
     - ``fl_tracker``
     - datapath
     - d4d07bb
     - 88820e0
     - M33
   * - M04
     - ``fl_tracker``
     - datapath
     - d4d07bb
     - 88820e0
     - M34
   * - M06
     - ``fl_line_buffer``
     - control
     - e9f14ab
     - 43ff5bb
     - M31
   * - M11
     - ``fl_fabric_ingress``
     - control
     - e9f14ab
     - 43ff5bb
     - M32
   * - M20
     - ``fl_csr``
     - control
     - d4d07bb
     - 88820e0
     - M36
   * - M21
     - ``fl_fp_datapath``
     - control
     - d4d07bb
     - 88820e0
     - M35

Row M35 was drawn from the datapath pool although M21, which it replaced,
was a control row. The rows M03 and M33 plant the same fault on the same
tracker line, renamed and moved to ``fl_trk_acquire.sv``.

Control and datapath
--------------------

The shares alone give 16 control and 14 datapath rows, because the odd row
of the line buffer (3) and of the registers (1) goes to control. When the
home interface was drawn, its files had no datapath candidate line, so
``draw.sh`` took all four of its rows from control and printed a note.
That made 18 and 12, and the datapath replacement M35 of control row M21
made 17 and 13. No row could leave for this, so ``draw.sh -a datapath``
added four datapath rows. The home interface, whose release logic now sits
in ``fl_home_release.sv``, has three datapath candidate lines, and they
became M37 to M39. The fourth, M40, went to the line buffer, the larger of
the two units whose odd row went to control. The table now has 17 rows of
each class.

Rows
----

The table has 17 control rows and 17 datapath rows. A test named
``unit.<name>`` runs every seed of that unit testbench until one fails. The
other tests are top-level tests, and every one of them runs on the variant I
testbench here.

.. list-table::
   :header-rows: 1
   :widths: 8 24 12 34 22

   * - Row
     - File
     - Class
     - Test
     - Result
   * - M01
     - ``fl_tracker.sv``
     - control
     - ``unit.tracker``
     - Killed
   * - M02
     - ``fl_trk_pick.sv``
     - control
     - ``unit.tracker``
     - Killed
   * - M05
     - ``fl_line_buffer.sv``
     - control
     - ``unit.line_buffer``
     - Killed
   * - M07
     - ``fl_lb_response.sv``
     - datapath
     - ``unit.line_buffer``
     - Killed
   * - M08
     - ``fl_int_alu.sv``
     - control
     - ``unit.int_alu``
     - Killed
   * - M09
     - ``fl_int_alu.sv``
     - datapath
     - ``unit.int_alu``
     - Killed
   * - M10
     - ``fl_fabric_ingress.sv``
     - control
     - ``err_cases``
     - Killed
   * - M12
     - ``fl_ingress_decode.sv``
     - datapath
     - ``int_scalar``
     - Killed
   * - M13
     - ``fl_ingress_decode.sv``
     - datapath
     - ``cas_sizes``
     - Killed
   * - M14
     - ``fl_home_if.sv``
     - control
     - ``csr_counters``
     - Killed
   * - M15
     - ``fl_home_release.sv``
     - control
     - ``rand_recall_storm``
     - Killed
   * - M16
     - ``fl_home_if.sv``
     - control
     - ``r2_1_recall_after_grant``
     - Killed
   * - M17
     - ``fl_home_if.sv``
     - control
     - ``grant_during_hot_bank``
     - Killed
   * - M18
     - ``fl_egress.sv``
     - control
     - ``rand_dato_starved``
     - Killed
   * - M19
     - ``fl_egress.sv``
     - datapath
     - ``rand_backpressure``
     - Killed
   * - M22
     - ``fl_fp_round.sv``
     - control
     - ``unit.fp_datapath``
     - Killed
   * - M23
     - ``fl_fp_unpack.sv``
     - datapath
     - ``unit.fp_datapath``
     - Killed
   * - M24
     - ``fl_fp_normalize.sv``
     - datapath
     - ``unit.fp_datapath``
     - Killed
   * - M25
     - ``fl_barrier.sv``
     - control
     - ``unit.barrier``
     - Killed
   * - M26
     - ``fl_barrier.sv``
     - datapath
     - ``unit.barrier``
     - Killed
   * - M27
     - ``fl_monitor_table.sv``
     - control
     - ``unit.monitor``
     - Killed by ``a_compare_after_pop`` (see below)
   * - M28
     - ``fl_monitor_table.sv``
     - datapath
     - ``unit.monitor``
     - Killed
   * - M29
     - ``fl_acc_frames.sv``
     - control
     - ``unit.acc_manager``
     - Killed (waived until the directed stop cases)
   * - M30
     - ``fl_acc_slots.sv``
     - datapath
     - ``unit.acc_manager``
     - Killed
   * - M31
     - ``fl_lb_data_ram.sv``
     - control
     - ``unit.line_buffer``
     - Killed
   * - M32
     - ``fl_ingress_retry.sv``
     - control
     - ``rand_retry_storm``
     - Survives, proved equivalent by eqy at reduced sizes
   * - M33
     - ``fl_trk_acquire.sv``
     - datapath
     - ``unit.tracker``
     - Killed
   * - M34
     - ``fl_trk_acquire.sv``
     - datapath
     - ``unit.tracker``
     - Killed
   * - M35
     - ``fl_fp_unpack.sv``
     - datapath
     - ``unit.fp_datapath``
     - Killed
   * - M36
     - ``fl_csr.sv``
     - control
     - ``reg_err_codes``
     - Killed
   * - M37
     - ``fl_home_release.sv``
     - datapath
     - ``rand_recall_storm``
     - Killed by ``a_home_rack_for_recall``
   * - M38
     - ``fl_home_release.sv``
     - datapath
     - ``rand_recall_storm``
     - Killed by ``a_release_held``
   * - M39
     - ``fl_home_release.sv``
     - datapath
     - ``rand_recall_storm``
     - Killed by ``a_home_c_ack_first``
   * - M40
     - ``fl_lb_response.sv``
     - datapath
     - ``unit.line_buffer``
     - Killed

The last ``make mutants`` run, in the 2-core CI run under "CI run time"
below, killed 28 rows, proved M32 equivalent and waived
M29. It took 22.5 minutes and 48 CPU-minutes with two rows at a time.
Rows M37 to M40 came later and were run on their own with ``python3
dv/mutants/run.py --id``, which gave the results above. The first build of
M37 had a compile terminated by the memory guard of another job on the
machine, so M37 was run a second time, and its test failed as listed.

Survivors
---------

M27 resets the compare stage's valid flop to 1, so the table compares one
op of unknown content in the first cycle after reset. After the monitor
began registering the tracker's request, the unit tests no longer saw that
op, and M27 survived a run of ``.ci/run``. Any entry or wake it makes is one
the specification allows (a spurious wake), so the checker
``fl_monitor_table_chk`` now asserts that the compare stage holds an op only
in the cycle after a pop and never in the first cycle after reset
(``a_compare_after_pop``), which kills it in ``unit.monitor``.

A row that survives its test gets a new test or an equivalence proof, and
at most two rows may be waived, each with its reason in
``dv/mutants/waivers.txt``. The rows proved equivalent are listed in
``dv/mutants/proofs.txt`` with the module that holds the line and the nets
that eqy must leave unpaired. When such a row survives, ``make mutants``
reruns its proof on the current text with ``dv/mutants/prove.sh``, and a
proof that fails, ends undecided or runs past 1,200 s leaves the row failed.

The script plants the row in a copy and elaborates the module from both
trees. On both sides the RAMs become flops, the asynchronous resets become
plain inputs (``async2sync``) and every flop starts at zero (``setundef
-init -zero``). eqy then pairs the nets of equal name, cuts the module into
partitions between paired nets and proves each partition by SAT induction,
or by the ``abc pdr`` engine of SymbiYosys where the induction does not
close. A fault in a reset value makes its flop differ between the two
sides, so that net and the nets it reaches, up to the point where the sides
agree again, must stay unpaired, and the partition holding them is proved
as a whole. Because reset is a free input and both sides start from the
same all-zero state, the proof covers every sequence of resets and inputs
at the module's ports from that state. A power-up state other than zero,
in the RAM words for example, is not covered. Without the zero start eqy
would let the two sides begin in different states, and no fault in a reset
value could be proved this way.

Row M32 changes the reset value of the bypass flop of the retry queue banks
from 0 to 1. The flop is loaded on every clock after reset, and the queue
head it selects is taken only when the queue holds an entry, which needs a
push after reset. Its proof leaves ``bank_bypass_q``, ``queue_head_rid``,
``queue_pop`` and ``queue_count_q`` unpaired, so the partition of the
candidate register also holds the queue count that keeps the head unused
in the first cycle after reset. At the reduced sizes of
``FL_REDUCED_SIZES`` (16 requesters) the command

.. code-block:: sh

   dv/mutants/prove.sh -r M32 fl_ingress_retry bank_bypass_q queue_head_rid queue_pop queue_count_q

proves all 182 partitions, four of them by pdr, in 90 s on the loaded
machine (46 CPU-seconds). At full size (256 requesters) the proof did not
finish, so it stands for the reduced sizes only. Run by hand, eqy was still
cutting the flattened module into partitions after 10 minutes. With the
hierarchy kept (``read_slang --keep-hierarchy``) the cut took 16.5 minutes,
and in the next 14 minutes, with two jobs at low priority, 318 of the 840
partitions were proved before the run was stopped. Three of the four
partitions that pdr proves at the reduced sizes were among them, and the
one holding ``queue_head_q`` was not reached. Most of the rest are the 256
words of the owed counts and of the unsent-count RAM. Each of them is the
same logic on both sides, but it is not proved. To check that the unpaired
partition can fail, a reset value of 1 for ``queue_count_q`` was planted in
a scratch copy and proved with the same nets unpaired, and eqy failed the
four partitions that pdr had proved for M32.

Row M29 was waived until the directed stop cases of ``unit.acc_manager``
came in. It makes the first of the two open passes of an accumulate frame
the last one, so the accumulator becomes running at the write-back of the
first pass, one cycle early. With the stop cases in, ``unit.acc_manager``
seed 1 reports one error on it, so the row is now killed and no row is
waived. Which check fails was not looked into.

Accumulate partial faults
-------------------------

The pipeline model keeps every partial row of an accumulate line at 0 at
rest, so it cannot tell an add that reads the wrong row from a correct one.
To see whether the simulations can, six faults of that kind were planted by
hand, each alone in a copy of the design at commit 45bd7f2, and each copy
was built as variant F. Every copy ran the 33 accumulate runs of variant F
in the test lists (the rows whose name begins with ``acc_``), seeds 1 to 3
of ``mix_random_all`` and seeds 1 to 3 of ``unit.acc_manager``. The
unchanged copy passed all 39 runs.

.. list-table::
   :header-rows: 1
   :widths: 30 16 30 24

   * - Fault
     - Line
     - New text
     - Runs that fail
   * - A half 1 add reads the partial row of half 0
     - ``fl_acc_datapath.sv:123``
     - ``ram_rd_row = {rd_pass_i.acc, rd_pass_i.half &&
       (rd_pass_i.kind != PASS_ADD)};``
     - 21 of 39
   * - A partial due from the pass in F4 is taken from the landed
       register, which holds the add before it
     - ``fl_acc_datapath.sv:192``
     - ``return SRC_LANDED;``
     - 28 of 39
   * - The forwarding tag of a read ignores the half, so a pass takes the
       row of the other half or misses its own
     - ``fl_acc_datapath.sv:205``
     - ``tag_a_rd.row = {rd_pass_i.acc, 1'b0};``
     - 22 of 39
   * - A partial being written at WB is read from the RAM, which still
       holds the old value
     - ``fl_acc_datapath.sv:198``
     - ``return SRC_RAM;``
     - 38 of 39
   * - The combine leaves P3 out
     - ``fl_acc_datapath.sv:248``
     - ``b_units = (rd_pass_i.partial[1] ? '0 : valid_rd[1]) &
       touched_rd;``
     - 31 of 39
   * - A combine of a line touched only in half 1 runs half 0, so the sums
       of half 1 are never written
     - ``fl_acc_frames.sv:53``
     - ``lead_half = 1'b0;``
     - 14 of 39

Every fault was killed, and in every case by ``unit.acc_manager`` (all
three seeds), by ``acc_rand_mix`` (all four seeds) and by
``acc_dr05_slot_rotation`` seed 1. The last fault is the one the directed
tests see least. To show it, a test must add only into bytes 32 to 63 of a
line and then read, drain or recall it. Among the directed tests only
``acc_dr05_slot_rotation`` seed 1, ``acc_fetch_in_flight``,
``acc_open_beside_release`` and ``acc_cidx_wrap`` failed on it, and none of
the recall tests did. ``acc_target_hot_line`` passed against all six
faults, and ``acc_example``, ``acc_dr04_signed_zero``, ``acc_ftz``,
``acc_recall_lru_victim`` and ``acc_recall_slot_taken`` against five.

The partial-row tests (``acc_rows_pow2``, ``acc_rows_slots`` and
``acc_rows_interleave``, five runs) came later. They were run against the
first and the last fault of the table, the two that the earlier tests see
least, on copies of main at 285377c, and all five runs failed on each. They
were not run against the other four faults.

Coverage
========

Every simulation build counts lines, branches and cover points, so the runs
of ``make test`` collect coverage as they go. ``dv/run_tests.py`` gives each
run its own file, ``build/cov/<run>.dat``, and ``make coverage`` merges them
with ``verilator_coverage``, writes annotated sources to
``build/coverage/annotated`` and prints the table below. It runs ``make
test`` first only when there is no run file at all.

``make coverage`` fails when a unit or the total is below 90% of its lines or
of its branches, when a cover point is below its minimum or missing, when a
run of the test list left no file (a listed known failure is only reported),
or when an exclusion no longer matches a line.

Lines and branches
------------------

Lines and branches are counted in ``rtl/*.sv`` and ``rtl/prim``. The
testbench and the bound checkers are compiled with line coverage off
(``dv/coverage/coverage.vlt``), which keeps their cover points. Both
variants and the unit testbenches count, so a line that only variant I
elaborates is reached by the variant I runs. A line is hit when any block on
it ran in any run, and each arm of an ``if`` or ``case`` is a branch.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one range of lines
with its reason per row. A line that no test reaches gets a test. We exclude
only lines that no legal input can reach, such as a defensive default, and
say why.

The figures below come from the ``make coverage`` step of one run of
``.ci/run`` on a clean clone, over every run of the test list in both
variants and every unit testbench (the accuracy run of ``make test`` and the
failing run of the known failure list, which leaves no file, were not
included). Every cover point reached its minimum in that run, including the
underflow bins of every format and rounding mode (``fp_underflow_modes``) and
``c_timeout_ahead_of_last_arrival`` (``bar_timeout_frame_sweep``).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines
     - Branches
   * - Accumulate manager
     - 359 of 371
     - 170 of 172
   * - Barrier
     - 98 of 98
     - 44 of 44
   * - Egress
     - 81 of 81
     - 64 of 64
   * - FP datapath
     - 186 of 186
     - 92 of 92
   * - Home interface
     - 160 of 160
     - 119 of 120
   * - Ingress
     - 128 of 131
     - 96 of 96
   * - Integer ALU
     - 100 of 100
     - 30 of 30
   * - Line buffer
     - 161 of 161
     - 100 of 100
   * - Monitor
     - 94 of 94
     - 64 of 64
   * - Primitives
     - 15 of 15
     - 28 of 28
   * - Registers
     - 129 of 129
     - 61 of 62
   * - Top
     - 12 of 12
     - none
   * - Tracker
     - 159 of 159
     - 64 of 64
   * - Total
     - 1,682 of 1,697 (99.1%)
     - 932 of 936 (99.6%)

Verilator counts the statement lines of procedural blocks, so continuous
assignments have no line of their own. The three ingress lines not reached
include the size-to-mask default for a size field of 7, which needs a test.
The register branch no test reaches is the saturation of ERR_COUNT.

Cover points of the coverage build
----------------------------------

The points at the ports are sampled by ``fl_cov`` (``dv/tb/fl_cov.sv``),
which is bound to ``fl_amo`` in the top-level builds. It pairs each response
with its request by requester and transaction and counts completions with
ST_OK or ST_CAS_FAIL. It follows accumulate lines the same way, from the
first completed accumulate add to the event that ends the mode. Points that
need internal signals are cover modules in ``rtl/chk`` bound to the FP lanes,
the accumulate manager and the barrier unit. Verilator merges the points of
a generate loop, so the per-case points are covergroup bins.

The first column is the end of the point's name in the coverage file, with
``*`` for any text. The minimum holds for every point the pattern matches.

.. list-table::
   :header-rows: 1
   :widths: 36 50 14

   * - Point
     - Case
     - Minimum
   * - ``cg_op_shape.int_scalar.*``
     - Scalar integer op for each opcode, form and size SZ_1 to SZ_16 (100
       bins)
     - 1
   * - ``cg_op_shape.int_lanes.*``
     - Lane-wise integer op for each opcode but OP_CAS, form and element
       size (90 bins)
     - 1
   * - ``cg_op_shape.fp.*``
     - FP op outside accumulate mode for each opcode, form and format,
       scalar and lane-wise (80 bins)
     - 1
   * - ``cg_op_shape.acc.*``
     - Accumulate add in FP32, FP16 and BF16, scalar and lane-wise
     - 1
   * - ``cg_op_shape.read_size.*``
     - READ of each size from SZ_1 to SZ_64
     - 1
   * - ``u_cov.c_drain``
     - DRAIN
     - 1
   * - ``cg_fp_mode.fadd_rounding.*``
     - FADD in each format and rounding mode
     - 1
   * - ``cg_fp_mode.flush.*``
     - FP op in each format with its FTZ bit 0 and 1, the bit as last written
       over APB before the request arrived
     - 1
   * - ``cg_fp_flags.invalid_by_mode.*``
     - Invalid raised by the FP lanes, for each result format and rounding
       mode
     - 1
   * - ``cg_fp_flags.overflow_by_mode.*``
     - Overflow, likewise
     - 1
   * - ``cg_fp_flags.underflow_by_mode.*``
     - Underflow, likewise
     - 1
   * - ``cg_fp_flags.inexact_by_mode.*``
     - Inexact, likewise. Divide by zero has no point, because no operation
       raises it.
     - 1
   * - ``cg_fp_flags.negated_fmt.*``
     - ``x + (-x)`` under RDN for a finite nonzero x, in each format
     - 1
   * - ``u_fl_fp_datapath_cov.c_snan_fmin``
     - Signaling NaN into OP_FMIN
     - 1
   * - ``u_fl_fp_datapath_cov.c_snan_fminnum``
     - Signaling NaN into OP_FMINNUM
     - 1
   * - ``u_fl_fp_datapath_cov.c_snan_fmax``
     - Signaling NaN into OP_FMAX
     - 1
   * - ``u_fl_fp_datapath_cov.c_snan_fmaxnum``
     - Signaling NaN into OP_FMAXNUM
     - 1
   * - ``u_cov.c_acc_read``
     - READ of an accumulate line (snapshot)
     - 1
   * - ``u_cov.c_acc_drain``
     - DRAIN of an accumulate line
     - 1
   * - ``u_cov.c_acc_recall``
     - Recall of an accumulate line
     - 1
   * - ``u_cov.c_acc_eviction``
     - Eviction of an accumulate line
     - 1
   * - ``u_cov.c_acc_other_format``
     - Accumulate add in another format
     - 1
   * - ``u_cov.c_acc_other_rounding``
     - Accumulate add in another rounding mode
     - 1
   * - ``u_cov.c_acc_int_op``
     - Integer op on an accumulate line
     - 1
   * - ``u_cov.c_acc_fp_op``
     - Direct FP op on an accumulate line
     - 1
   * - ``u_cov.c_acc_ninth_line``
     - A ninth line opens accumulate mode
     - 1
   * - ``u_acc_manager_cov.c_recall_partials_in_adder``
     - Recall of an accumulate line within 8 cycles of a pass injected for
       it, so its partials are still in the FP lanes
     - 1
   * - ``u_barrier_cov.c_last_arrival_at_deadline``
     - The last arrival closes a generation in the sweeper tick that would
       time it out
     - 1
   * - ``u_barrier_cov.c_timeout_ahead_of_last_arrival``
     - The sweeper times out a generation and an ARRIVE to the same barrier
       reads the entry later in the same frame
     - 1
   * - ``u_cov.c_retry_all_trackers_pinned``
     - RETRY to another requester while every tracker is busy and 64 open
       requests name one line
     - 1
   * - ``u_cov.c_grant_on_credit_flit``
     - Owed credit granted on a CREDIT flit
     - 1
   * - ``u_cov.c_grant_on_completion``
     - Owed credit granted on a COMP or RETRY flit
     - 1
   * - ``u_cov.c_broadcast_wake``
     - Broadcast wake after a monitor set overflow
     - 1
   * - ``u_cov.c_poison_operand``
     - ST_ERR_POISON for a poisoned operand beat
     - 1
   * - ``u_cov.c_poison_line``
     - ST_ERR_POISON from a poisoned line
     - 1
   * - ``u_cov.c_poison_grant``
     - Grant with poisoned data
     - 1

Two of these points need a word. An FADD of two values of one format whose
result is tiny is exact, because both operands are whole multiples of the
smallest subnormal. The FP lanes therefore raise underflow on a direct add
only when FTZ flushes the result. ``fp_underflow_modes`` sends tiny sums in
every format and rounding mode, scalar and lane-wise fetch forms, first with
FTZ off (exact subnormal, no flag) and then on (a zero of the result's sign
with underflow and inexact).

``c_timeout_ahead_of_last_arrival`` used to count the sweeper's compare of
a closing timeout in the same cycle as an ARRIVE to the same barrier in its
read stage. The barrier frame rules out that cycle. The sweeper reads in
phase 0 and compares in phase 1, which is the phase in which a request
reads, and a request that names the entry the sweeper read in its frame is
moved to phase 3, after the sweeper's write. ``bar_timeout_race`` and
``bar_timeout_frame_sweep`` move the last arrival across the deadline one
cycle at a time, on five barriers with timeouts of one to three periods,
which lands it in every phase of the frame, and the old condition was never
seen. The point now counts the nearest race that can happen: the sweeper
times out a generation, and an ARRIVE to the same barrier reads the entry in
the three cycles left in that frame. In the sweep tests that arrival would
have completed the generation, and it is answered ST_BAR_STALE with
``timed_out`` 1. The old condition stays in
``fl_barrier_cov`` as the assertion ``a_no_arrival_read_beside_sweep_close``,
so a run that reached it would fail.

Limits of the current tests
===========================

The tests see only the ports, so some cases are reached without being
identified. A drain whose touched bytes a store overwrites before any
fetch, READ or release shows nowhere at the ports, so the model cannot check
it. Which unit's error the log keeps when several report in one cycle cannot
be told at the ports, because the cycle in which a unit reports is not
visible. ``meet_err_log_same_cycle`` checks only that every report counts,
that the captured fields belong to one error and that the capture moves from
one unit to the other once as their errors are swept across each other. The
saturation of ERR_COUNT and the wrap of the counters are not tested. ``m5_recall_sweep`` cannot tell a queued eviction turned into
the recall ack from a recall that came before the eviction started, because
both give one RACK_DATA. ``p7_release_same_bank`` does not know which bank a
line sits in and relies on eight lines covering both. ``m2_ack_reuse``
depends on 63 pinned trackers leaving exactly one free.

Some rules of the Interface Specification have no test of their own yet.
The epoch skipping 0 when it wraps needs 2^24 grants and is out of reach in
simulation. That ingress makes no new credit grant while three grants wait
for RSP is not visible at the ports. ``meet_grants_rsp_held`` frees trackers
while the unit holds no RSP credit and four or more requesters are owed, so a
lost or extra grant shows as a count that does not match or a hang, but a
fourth grant kept correctly would pass as well. That a recall is held on B only while the queue
of not-held acknowledges is full is checked in part, as the Recall edges
section says.
``reset_port_rules`` checks the port rules of the first cycles after each of
seven resets made in mid-traffic: one REQ and one DAT credit pulse per cycle
from the first cycle (8 and 16 in all), B and D ready low and PREADY high in
the first cycle, and a recall or notice waiting on B taken in the second.
``bar_arrive_reserved`` sends BAR_ARRIVE with ``arg[31:24]`` set and checks
that no acquire reaches the home.
``recall_ack_priority`` cannot see which releases were queued inside the
unit when the recall came, so its cover counts releases that leave right
behind the acknowledge.
``recall_storm_c_held`` checks the recall bound only on recalls during
which C was ready whenever it was valid, and the acknowledge order only
after stretches of C held with no recall taken in their last RECALL_BOUND
cycles, because the specification states each rule only there. Whether a
recall held on B was held because the queue of not-held acknowledges was
full cannot be seen at the ports, which is why the check of every test
(see Recall edges) asks only that some not-held acknowledge be outstanding.
The specification gives no depth for that queue.

The accumulate recall tests place a recall against request headers, not
against the cycle in which the manager takes the stop, picks a victim or
opens a slot, because those cycles are not visible at the ports. They sweep
enough cycles on both sides of each outcome to cross it, and a shift of the
internal timing by a cycle or two moves the crossing without losing it.
The Interface Specification lets a ninth opening drain either the recalled
line or the next least recently used one when the recall starts within a
few cycles of the choice. ``acc_recall_lru_victim`` accepts the next line
(line 1) until the recall acknowledge has left C.

A victim drained for an add refused before its line opens shows at the
ports only through the drain index it leaves on the victim's line.
``acc_edge_refused_open_victim`` and ``acc_rows_refused_two_pass`` check
that index, but ``mix_acc_poison`` does not, because its model does not
follow which line gives up its slot.

What was run
============

The refusal of accumulate openings for poison (see Refused accumulate
openings) was run on the current RTL before the whole run of ``.ci/run``
in the README, with ``make JOBS=4 bins`` and ``python3 dv/run_tests.py
--jobs 4`` over every row of both variants except ``mix_acc_poison``: 634
passed, none known to fail, and ``check_log.py`` matched 2,798,901 FP
results. ``unit.acc_manager`` had 66, 55 and 36 refused openings in its
three seeds, of which 11, 12 and 8 found the line open with another key and
14, 14 and 11 found no accumulate slot free. ``mix_acc_poison`` was run
afterwards in its four seeds. ``make formal`` was run for the tracker
proof and cover only, which passed.

The send-back of barrier closes that find no wake room, and the tests of
barrier requests that close nothing, were run on commit 45283af without a
whole run of ``.ci/run``. Both top levels were built with ``make JOBS=2
build/top_f/Vfl_tb build/top_i/Vfl_tb``, and ``dv/run_tests.py --jobs 2
--only`` was given ``bar_``, ``mon_`` and ``sync_``, which also take in
``meet_bar_timeout_wakes_held``, ``port_mon_sets`` and
``port_sync_fields``. All 66 results of the two variants passed, and
``unit.barrier`` passed its three seeds. The FP logs of these runs hold no
FP results. No other test, ``make test`` or any other target was run on
that commit. Built with the RTL of commit 3cf8973, before the send-back,
the same testbench failed ``bar_close_waits_alone`` and both seeds of
``meet_bar_timeout_wakes_held`` in both variants, because the requests that
close nothing were answered 265 to 389 cycles after their headers, once SNP
credits returned.

The last run of ``.ci/run`` was made on a clean clone of commit 01a544a
with an empty HOME, under ``taskset -c 0,1`` and without ``nice``, beside
two layout runs that filled memory and used about 12 GB of swap. It has
lint, elaboration and the proofs beside the builds and tests, and it passed
every step in 43 minutes 21 s: ``make fpref`` 57 s, ``make -j2 bins`` 958
s, ``make test`` 758 s (610 results passed, none failed, no known failure
left), ``make lint`` 31 s, ``make elab`` 43 s and ``make formal`` 274 s
(all 14 runs) beside them, ``make coverage`` 5 s (99.2% of lines and 99.6%
of branches, no cover point below its minimum) and ``make mutants`` 814 s
(33 rows killed and M32 proved equivalent with eqy, none waived).
``check_log.py`` found no mismatch in 2,777,105 checks from 455 logs. Later
commits change documents only.

The run before it was made on a clean clone of commit ea1bb76,
on 2 cores as described under "CI run time". It passed ``make lint``,
``make fpref``, ``make -j2 bins``, ``make test`` (596 results passed, none
failed, and the four known failures of ``acc_edge_eight_held`` and
``acc_edge_eight_releases``), ``make elab``, ``make coverage`` (99.2% of
lines and 99.6% of branches, no cover point below its minimum), ``make
formal`` (all 14 runs) and ``make mutants`` (33 rows killed and M32 proved
equivalent with eqy, none waived) in 51 minutes 43 s. ``check_log.py``
found no mismatch in 2,048,789 checks from 441 logs.

The 2-core run before it, on commit a306485, passed every step in 100
minutes 53 s while memory was full and swapping because of the layout runs.
Its ``make mutants`` took 3,202 s.

The changes to ``.ci/run`` and ``dv/run_tests.py`` made after ea1bb76 were
tested without a whole run. The ``.ci/run`` logic was run with a stand-in
for ``make`` that passes, or fails in ``make lint``, ``make formal`` or
``make -j8 bins``. The run passed in the first case and failed in the
others, and the background steps finished and printed their output each
time. In a checkout of these changes, with the testbenches built by ``make -j2
JOBS=2 bins``, ``make lint``, ``make elab`` and ``make formal`` (``JOBS=2``)
ran beside ``make test JOBS=2``, all under ``nice`` on the loaded machine
without a CPU mask. Lint and elaboration were clean, all 14 proofs passed,
and ``dv/run_tests.py`` gave 596 results passed, none failed and the same
four known failures as the run on ea1bb76. Inside ``make test`` the log
check stopped at once, because that checkout's python3 had no softfloatpy,
so ``check_log.py`` was then run with a venv that has it. It found no
mismatch in 2,048,789 checks from 441 logs, the same count as the run on
ea1bb76. The times of this run are not comparable with the pinned run,
because its processes were not held to two cores.

Before that, the registered accumulate stop and the reordering C queue were
checked by three runs of ``.ci/run`` steps on clean clones with an empty HOME. The
first, on commit e80c68b under ``taskset -c 0,1`` with other work kept off
those cores, took 33 s for ``make lint``, 79 s for ``make fpref``, 1,278 s
for ``make -j2 bins`` and 905 s for ``make test``, which failed on
``mix_random_all`` seed 3 of variant F (a missed monitor wake, now a listed
known failure). The second, with all eight cores shared with one layout run,
passed ``make lint`` (37 s), ``make fpref`` (41 s), ``make -j8 bins`` (681 s),
``make test`` (410 s, 501 passed and the one known failure) and ``make elab``
(53 s), and then ``make coverage`` failed, because it accepted a missing
coverage file only for a known failure listed by test name. Once the report
also took a run label, ``make coverage``, ``make formal`` (12 runs) and
``make mutants`` (29 killed, M32 proved, none waived, 19 minutes) passed in
that clone. No single run of ``.ci/run`` passed from start to end before
this landing.

An earlier full run of ``.ci/run`` was made on a clean clone of commit a30ebb4,
whose RTL and tests were those of this document then, with an empty HOME, under
``taskset -c 0,1`` on the shared 8-core machine while its other work (five
layout runs) was kept off cores 0 and 1. It passed every step in 39.1
minutes, 17.7 of them in ``make mutants`` and 9.9 in building the
testbenches. ``make test`` passed 488 runs (153 unit and 335 top-level)
with none failed, and ``recall_ack_priority`` failed in both variants as its
known failure then said. ``check_log.py`` found no mismatch in 796,470 FP results
from 335 logs, ``make coverage`` counted 99.2% of lines and 99.7% of
branches with every cover point at its minimum, ``make formal`` passed all
twelve runs, and ``make mutants`` killed 28 rows, proved M32 equivalent and
waived M29. Its ccache line reported 2,114 hits in 2,751 compiles for the
planted copies.

Seven top-level tests were first run on their own, before that run:
``grant_error_early``, ``retry_grant_rotation``, ``retry_refused_resend``,
``release_clean``, ``ingress_response_order``, ``recall_ack_priority`` and
``mon_arm_repeat``. We built both binaries with ``make -j 2 JOBS=2 build/top_f/Vfl_tb
build/top_i/Vfl_tb`` and ran each test alone with ``python3 dv/run_tests.py
--build build --jobs 2 --only <test>`` (seed 1), and then by hand with
seeds 2 to 5 (seed 2 only for ``recall_ack_priority``), in both variants.
Six passed in all ten of their runs. ``recall_ack_priority`` failed in all
four of its runs and was listed in ``dv/tests/known_failures.txt`` until the
reordering C queue below. Once the recall had been taken on B, three or
four writebacks of other lines left C before its RACK_DATA, where only the
one already valid on C may. None of
the seven sends an FP operation, so ``check_log.py`` was not run on their
logs, and ``make test`` was not run.

The six accumulate recall tests (see Recalls of accumulate lines) came
later still. We built ``build/top_f/Vfl_tb`` with ``make JOBS=2`` and ran
each test by hand with seeds 1 to 3, first on the RTL of commit 60a1271 and
then with the registered accumulate stop of commit fde8bac merged. Each set
also ran ``acc_recall_eight`` (seed 1), ``acc_recall_sweep`` and
``dr22_first_add_recall`` (seeds 1 and 2) and ``acc_rand_mix`` (seeds 1 to
4). Every run passed in both sets, and ``check_log.py`` found no mismatch in
the 27 FP logs of either set. With the registered stop the worst recall
that the tests reported rose from 63 to 64 cycles (the bound is 80), and
the recall acknowledges of ``acc_recall_slot_taken`` left C one cycle later,
so line 0 was drained from one cycle earlier in its sweep. Variant I was not
built, and ``make test`` was not run.

The reordering C queue of the home interface came after those runs. With
it, ``make lint`` and ``make elab`` passed, and the runs of every test whose
name contains recall, evict, grant or release, of every ``rand_*`` test, of
``dr06_distinct_rate``, ``mix_distinct_rate``, ``acc_recall_eight``,
``acc_recall_sweep`` and ``dr22_first_add_recall`` passed, 62 in variant F
and 52 in variant I, ``recall_ack_priority`` included (one release of
another line ahead of each acknowledge, against three or four before). The
distinct-line rates stayed at 0.574 and 0.573 in variant F. The
``home_if`` proof and cover and the ``home_recall`` proof and cover passed,
the proofs in 103 s (40 s of CPU time) and 148 s at a load of about 18.
At depth 12 the ``home_if`` proof never has two messages in the C queue at
once, which a cover run first reached at step 12, so its two C queue
properties hold there without any reordering to check. ``make test`` was
not run.

``recall_storm_c_held`` came next, with a change to the home model that
logs recalls, C valid times and stretches of C held, and can limit the recall
bound check to recalls that saw C ready. Each run takes about 17,000 cycles
and under 10 s. On the RTL before the reordering C queue, seed 3
(``+storm_kinds=2``) failed the acknowledge order in both variants, with up
to four releases ahead of the first acknowledge after a stall, and passed
the per-line order checks. Seeds 1 and 2 stopped at the checker assertion
``a_recall_bound``. With the queue, seed 3 passes in both variants, and
seeds 1 and 2 still stop at ``a_recall_bound`` on a recall that the unit held
on B for about 270 cycles while C was held low. The specification gives
no bound there, and the assertion counted the wait on B even when C was
held during it. Once the checker carried a stall during the wait on B into
the recall's exemption, seeds 1 to 3 passed in both variants. Run by hand with assertions off
(``+verilator+noassert``), seeds 1, 2, 4 and 5 in variant F and seeds 1 and
2 in variant I passed every check of the test, and seeds 4 to 8 with
``+storm_kinds=2`` passed in variant F. With the changed home model, the 41
runs of every listed test whose name contains recall or evict passed in both
variants on both versions of the RTL, apart from ``recall_ack_priority``
before the queue. ``make test`` was not run.

``mon_arm_passes_disarm`` came with DR-31, whose fix is in the sync model
and the specification, with the RTL unchanged. We built both top-level
binaries with ``make JOBS=2`` and ran ``mix_random_all`` over seeds 1 to
200 in each variant (``dv/regress/regress.py`` with a one-line list). All
400 runs passed, seed 3 of variant F included. The 54 runs of
``dv/tests/sync_tests.txt`` and the 18 checks of ``unit.monitor`` passed. On
a copy of the testbench whose sync model still owed the wake,
``mon_arm_passes_disarm`` failed with missed wakes in rounds 0 and 1,
``sync_model_selftest`` rejected the new good history and seed 3 failed as
before. The RTL of commit 60a1271 with the new sync model passed seeds 3, 78
and 152. ``check_log.py`` was not run on these logs, and ``make test`` was
not run.

The tests of Partial rows of accumulate lines came last. We built
``build/top_f/Vfl_tb`` with ``make JOBS=2`` and ran them with ``python3
dv/run_tests.py --only acc_rows_ --jobs 2``. All five runs passed, in 33 s
for the five at a load of about 30. The faults that ``acc_rows_pow2``
plants in its replay of each run changed the drained line in these trials
(seed 1, then seed 2).

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Fault
     - Seed 1
     - Seed 2
   * - An add into the next partial
     - 309 of 435
     - 301 of 424
   * - A lost add
     - 407 of 435
     - 391 of 424
   * - The second pass of a two-pass add into the next partial
     - 64 of 75
     - 65 of 82
   * - Adds counted from n = 1
     - 30 of 30
     - 30 of 30
   * - P1 and P2 swapped in the tree
     - 29 of 30
     - 30 of 30

Each trial looks only at the drained line, so the READs among the adds can
show a fault that a trial misses. These faults were planted in the model's
replay, not in the RTL, and the tests have not yet been run against a fault
planted in the RTL. On the same binary ``acc_example``, ``acc_end_events``,
``acc_p10_landed_partial``, ``acc_recall_after_add``,
``dr21_two_pass_then_drain`` and ``acc_rand_mix`` (seed 1 each) passed, and
``check_log.py`` found no mismatch in the 154,697 checks of the 11 FP logs.
Variant I was not built to the end, so no test ran in it, and ``make test``
was not run. The check on slots taken in ``acc_rows_slots`` came after that.
With it, the five runs passed again on a new build, the replay found 27 and
20 drain indices between two adds of one key in seeds 1 and 2, and
``acc_example`` passed. ``check_log.py`` found no mismatch in those six FP
logs.

CI run time
-----------

``.ci/run`` should finish within 30 minutes on 8 cores and within 90 minutes
on 2 cores. It prints one ``time:`` line per step with the elapsed seconds
and the CPU seconds of the step's processes. Every job count follows
``nproc``, which honours the CPU affinity, so a run under ``taskset -c 6,7``
behaves as on a 2-core machine.

The last 2-core run was made on a clean clone of commit bb137b2 with an
empty HOME under ``taskset -c 0,1``, on a machine with no other build
running. It passed every step in 60 minutes 11 s. The foreground steps took
60 s (``make fpref``), 923 s (``make -j2 bins``), 931 s (``make test``) and
1,677 s (``make mutants``), and lint, elaboration and the proofs ran beside
them in 43 s, 48 s and 243 s. The last 8-core run, on a clean clone of
commit 8858acb with the same RTL and tests, took 28.1 minutes (see the
README). A 2-core run of commit 16f1f45, while layout runs used cores 2
to 7, took 48 minutes 2 s.

An earlier 2-core run, on commit 01a544a with lint, elaboration and the
proofs beside the builds, took 43 minutes 21 s (see "What was run"). The
2-core run before it was made on a clean clone of commit ea1bb76 with an
empty HOME, under ``taskset -c 6,7`` and without ``nice``, on the shared
8-core machine while layout runs used the other cores and were not kept off
6 and 7 (load average 5 to 16). Memory did not swap. It passed every step in
51 minutes 43 s. Its steps still ran one after another, as in the table.

The full run on commit 257d5ec used all eight cores of the shared machine,
beside layout runs and synthesis, and took 42.2 minutes, of which 15.6 went
to ``make bins``, 10.9 to ``make test`` and 10.9 to ``make mutants``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Elapsed (s)
     - CPU (s)
   * - Installs and venv
     - 9
     - not printed
   * - ``make lint``
     - 17
     - 16
   * - ``make fpref``
     - 34
     - 68
   * - ``make -j2 bins``
     - 814
     - 1,563
   * - ``make test``
     - 1,008
     - 1,423
   * - ``make elab``
     - 25
     - 24
   * - ``make coverage``
     - 7
     - 5
   * - ``make formal``
     - 193
     - 230
   * - ``make mutants``
     - 996
     - 1,429
   * - Total
     - 3,103
     - 4,758

``make test`` and ``make mutants`` used about 70% of the two cores, because
other jobs of the machine shared them. In ``make test`` the longest run was
``bar_generation_wrap`` in variant F (138 s), and the 462 runs that reached
``$finish`` took 1,908 s in all (the four known failures stop early).

In ``make mutants`` ccache served 3,975 of 4,378 compiles. Row M37 changes
Verilator's output for the variant I top so widely that almost none of its
C++ came from the cache, and its build took 523 s, of which 489 s were C++.
The other 33 rows took 6 to 88 s each from the start of Verilator to the
linked binary. Because the two cores were busy for the whole step, the
order of the rows did not lengthen it. On 8 cores M37 starts with the
second group of rows and will likely be the last to finish.

Since that run, two things changed, and neither changes a check:

* ``make lint``, ``make elab`` and ``make formal`` read only the RTL, so
  ``.ci/run`` starts them in the background before ``make fpref`` and
  prints their output and ``time:`` lines after ``make test``. A failure
  among them fails the run there. When a foreground step fails first, the
  run waits for them before it exits, so no proof is left running.
* ``dv/run_tests.py`` records the time of every run in
  ``build/logs/durations.txt`` and starts the longest runs first: by the
  times of an earlier run in the same build folder, or else the runs that
  raise ``+max_cycles``. The set of runs, their seeds and arguments, and the
  summary are unchanged, and only the order of the printed lines differs.

These were tested as described in "What was run". A whole ``.ci/run`` has
not been timed with them. The background steps took 235 s of elapsed time
and 270 CPU seconds in the run above, and ``make formal`` left the second
core idle for part of its 193 s, so on 2 cores we expect a run about 100 s
shorter. On 8 cores they overlap the C++ compiles of ``make bins``.

We replayed the measured run times on 8 workers in list order and in the
new order.
With the times of the run above, starting the long runs first shortens the
runs of ``make test`` from 269 s to 265 s with ``+max_cycles`` alone and to
239 s with the times of an earlier run. With the times of the unpinned run
described in "What was run", in which ``bar_generation_wrap`` took 192 s,
the figures are 274 s, 199 s and 193 s. On 2 workers the order makes no
difference. The 8-core run of commit 257d5ec, on the machine loaded
with layout runs, took 42.2 minutes, 15.6 of them in ``make bins``, 10.9 in
``make test`` and 10.9 in ``make mutants``.

The line buffer testbench used to call its per-cycle checks and drives
through ``step()`` from 64 places, and Verilator inlines a task at every
call, so its C++ came to 91 MB, more than the whole variant F testbench.
The checks and drives now run in one process that ``step()`` triggers. Its
C++ is 34 MB, and a planted line buffer row recompiles two or three files
in place of about 55.

Two earlier 2-core runs failed for reasons outside the project. Both had
some of their compiles of the top-level test package terminated by a memory
guard of another job on the machine, once in three mutant builds and once
in ``make bins``.

The top-level binaries were built with ``make build/top_f/Vfl_tb
build/top_i/Vfl_tb`` and the unit binaries with their Makefile targets, and
the whole list as it stood at commit 603deb5 was run with ``python3
dv/run_tests.py``. That list had 298 top-level runs, against the 349 of the
lists now, so the tests added since are not in the table below. Each run
uses ``+verilator+rand+reset+2 +verilator+seed+1`` and the seed of its line
in the test lists ``dv/tests/*_tests.txt`` or in the unit's ``seeds.txt``.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Runs
     - Passed
     - Failed
   * - Unit tests, 7 testbenches with their seeds and test groups
     - 153
     - 0
   * - Top-level tests, every line of the five lists in its variants
     - 298
     - 0
   * - ``make accuracy`` with 10,000 BF16 reductions (600 s)
     - 1
     - 0

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 50 25 25

   * - Target
     - Limit
     - Measured
   * - ``int_fetch_latency``
     - 8
     - 7 cycles
   * - ``fp_fetch_latency``
     - 12
     - 10 cycles
   * - ``fp_vec_fetch_latency``
     - 12
     - 12 cycles
   * - ``ordered_pair_fetch_latency``
     - 8
     - 7 cycles
   * - ``distinct_lines_rate``
     - 0.55
     - 0.574
   * - ``hot_line_unordered_rate``
     - 0.9
     - 0.997
   * - ``hot_line_ordered_rate``
     - 0.9
     - 0.997
   * - ``hot_line_acc_fp32_rate``
     - 0.9
     - 0.991
   * - ``hot_line_acc_fp32_vec64_rate`` (lane-wise requests, no target)
     - none
     - 0.497
   * - ``mix_distinct_lines_rate``
     - 0.55
     - 0.573 (F), 0.583 (I)
   * - ``bf16_acc_error_ratio``, 10,000 reductions
     - 4
     - 82.5

FP results against softfloatpy
------------------------------

``make test`` checks the FP log of every top-level run with
``dv/fpref/check_log.py``. The table gives the checks of one run of
``make test`` and of the run of ``make regress`` on commit 1ea5678 (see
Regression below), in which no result or flag differed. In that run of
``make test``, 434 unit and top-level runs passed and the one listed known
failure failed. ``sync_model_selftest`` writes no FP log
because it replays no atomic, and the BF16 reductions of ``make accuracy``
are not logged.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Results
     - ``make test``
     - ``make regress``
   * - FP16 add in the five modes, against softfloatpy
     - 16,543
     - 37,963
   * - FP32 add in the five modes, against softfloatpy
     - 13,586
     - 22,802
   * - FP64 add in the five modes, against softfloatpy
     - 6,659
     - 15,425
   * - FP16, FP32 and FP64 min and max, against softfloatpy's compares
     - 21,363
     - 38,001
   * - Accumulate partial adds (FP32 and FP64), against softfloatpy
     - 70,098
     - 53,159
   * - Inner adds of the combine tree (FP32 and FP64), against softfloatpy
     - 11,146
     - 13,967
   * - Narrowing to FP32 and FP16 in the five modes, against softfloatpy and exact rationals
     - 14,590
     - 48,932
   * - BF16 add in the five modes, against exact rationals
     - 17,681
     - 37,627
   * - BF16 min and max, against exact rationals
     - 11,282
     - 18,761
   * - Narrowing to BF16 in the five modes, against exact rationals
     - 17,827
     - 23,100
   * - Widening of FP16, BF16 and FP32 elements, against exact rationals
     - 310,130
     - 450,458
   * - All results (of which with FTZ set)
     - 540,085 (124,943)
     - 809,127 (272,127)

Regression
----------

``make regress`` (in ``dv/regress/regress.mk``, outside CI) runs the 15
random top-level tests of ``dv/regress/random_tests.txt`` in both variants
over seeds 1001 to 1010 and then checks their FP logs as ``make test`` does.
Between them these tests draw home latencies from 20 to 200 cycles, recall
lines on behalf of cores, retry requesters through the hold window, starve
the output credits and the home C channel, and reset the unit in
mid-traffic. ``REGRESS_FIRST_SEED`` moves the range of seeds, and
``REGRESS_JOBS`` (3 by default) sets how many runs go at once. The long list
``dv/regress/long_tests.txt`` runs ``rand_backpressure`` at five times and
``rand_recall_storm`` at ten times its usual number of requests, and
``rand_reset`` at ten times with ten resets. These three tests are integer
only, so the long list runs with ``REGRESS_FP_CHECK=0``. A run fails on any
check of the testbench, at its cycle watchdog, and after 900 seconds of
wall-clock time.

Seven more lists run the random and seeded tests at settings that stress ingress, the
home interface and the accumulate drains, through the plusargs the tests
already take. ``dv/regress/stress_credits.txt`` returns RSP and DAT out
credits in 2 to 8% of cycles while headers or operand beats lag, and
``stress_credits_slow.txt`` in 2 to 4%. ``stress_beats.txt`` sends lane-wise requests in number, with their beats
well ahead of or behind their headers. ``stress_acc.txt`` keeps accumulate
lines draining through recalls, evictions and slot rotation, and
``stress_recalls.txt`` recalls lines at up to 600 per 1,000 cycles beside
accumulate and FP traffic. ``stress_held.txt`` runs the seeded directed
tests that hold C, withhold output credits, pin the trackers or retry in
number (the recall storms, ``meet_rand_blackouts``, the retry rotation and
order tests, and the accumulate edge and row tests) over new seeds.
``stress_combined.txt`` puts the random tests under several of these at
once: recalls at 300 to 800 per 1,000 cycles, C ready in 10 to 25% of
cycles, scarce output credits and grant errors. A list names each test once, because a run is
labelled by its test, variant and seed alone. When the fabric returns RSP or
DAT out credits in fewer than 10% of cycles, the tests multiply their idle
waits by ten over that percentage (by five at 2%), because every response
then waits for its credit.

Runs on commit ea1bb76
~~~~~~~~~~~~~~~~~~~~~~

Commit ea1bb76 has the RTL of f9938c8, in which the accumulate pick
registers its requests (DR-35) and the FP datapath takes its valid and
control as one copy per lane (DR-36). Both top-level binaries were built
with ``make JOBS=2 build/top_f/Vfl_tb`` and ``make JOBS=2
build/top_i/Vfl_tb`` side by side under ``nice -n 10`` in 9 minutes. Every list was run
with ``make regress JOBS=2 REGRESS_JOBS=2`` under ``nice -n 10``, one list
at a time, while layout runs kept the 8-core machine at a load of 8 to 15.
The seeds 9001 and up had not been used before.

.. list-table::
   :header-rows: 1
   :widths: 34 16 8 8 16 12

   * - List
     - Seeds
     - Runs
     - Failed
     - FP results
     - Wall time
   * - ``random_tests.txt``
     - 9001 to 9020
     - 600
     - 0
     - 1,623,955
     - 20.1 min
   * - ``stress_acc.txt``
     - 9001 to 9020
     - 240
     - 0
     - 2,845,041
     - 5.5 min
   * - ``stress_held.txt``
     - 9001 to 9010
     - 280
     - 2
     - 4,667,520
     - 9.3 min
   * - ``stress_recalls.txt``
     - 9001 to 9016
     - 112
     - 0
     - 920,369
     - 4.7 min
   * - ``stress_combined.txt``
     - 9001 to 9006
     - 102
     - 0
     - 375,731
     - 4.2 min
   * - ``stress_beats.txt``
     - 9001 to 9003
     - 48
     - 0
     - 338,940
     - 2.9 min
   * - ``stress_credits.txt``
     - 9001 and 9002
     - 30
     - 0
     - 105,385
     - 6.0 min
   * - ``stress_credits_slow.txt``
     - 9001 and 9002
     - 30
     - 0
     - 103,350
     - 8.1 min, with the run stopped for 11.8 min more

Of the 1,442 runs, 1,440 passed. ``check_log.py`` found no mismatch in the
10,980,291 FP results. The model replayed 3,285,571 commits, the home model
sent 758,932 recalls, and the worst recall took 53 cycles
(``acc_recall_eight`` seed 9001 and ``acc_dr05_slot_rotation`` seed 9009,
variant F) against the bound of 80. The longest run lasted 263,864 cycles
(``mix_random_all`` variant F, seed 9002, with output credits in 3% of
cycles). In ``stress_combined.txt`` every test took the settings of its row
except ``rand_recall_storm``, which draws its own recall rate. The long
list was not run.

The one failure was a fault of the test, not of the design.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Run
     - Failure
     - Cause and fix
   * - ``recall_edge_storm_c_held`` seed 9007, F and I
     - Cover check at cycle 11,153: no acknowledge after the first was
       passed by three releases after a stall
     - The order and bound checks passed. At most two releases left ahead
       of any acknowledge after the first, which the Interface
       Specification (Recalls) allows, because three is a limit and not a
       required outcome. The 18 other runs of seeds 9001 to 9010 each
       showed such an acknowledge, so reaching the case depends on the
       seed. The test now
       runs up to 24 more rounds until it sees the case. Seed 9007 then
       passes after 29 rounds in both variants, and is a line of
       ``dv/tests/top_tests.txt``.

The fixed test passed seeds 1, 2 and 9007 in both variants and seeds 9001
to 9010 in variant F on a build of the fixed testbench, and every seed but
9007 ended after its 24 rounds. The other lists were not rerun on it, and
``make test`` was not run.

Runs on commit 4ecde7c
~~~~~~~~~~~~~~~~~~~~~~

Commit 4ecde7c has the registered accumulate stop and the reordering C
queue. Each list below was run once with ``make regress JOBS=2
REGRESS_JOBS=2`` under ``nice -n 10`` at a load of 12 to 25, and no run
failed. ``check_log.py`` found no mismatch in any FP log. Seeds 2001 to 2010
of the random list had been run before on older commits, so seeds 2011 to
2020 and the 8000 seeds are new.

.. list-table::
   :header-rows: 1

   * - List
     - Seeds
     - Runs
     - FP results checked
     - Wall time
   * - ``random_tests.txt``
     - 2001 to 2020
     - 600
     - 1,647,239
     - 61.1 min
   * - ``stress_recalls.txt``
     - 8001 to 8004
     - 28
     - 243,255
     - 4.2 min
   * - ``stress_acc.txt``
     - 8001 to 8004
     - 48
     - 583,548
     - 4.1 min
   * - ``stress_beats.txt``
     - 8001 to 8003
     - 48
     - 365,791
     - 8.9 min
   * - ``stress_credits.txt``
     - 8001 and 8002
     - 30
     - 134,265
     - 17.4 min
   * - ``stress_credits_slow.txt``
     - 8001 and 8002
     - 30
     - 131,709
     - 22.2 min
   * - ``long_tests.txt`` (``REGRESS_FP_CHECK=0``)
     - 8001 and 8002
     - 12
     - not checked (integer only)
     - 5.9 min

The random list replayed 1,403,162 commits with 186,718 recalls, and its
worst recall took 44 cycles (``acc_rand_mix`` variant F, seed 2018). In
the stress lists the worst recall took 58 cycles (``acc_recall_eight``
variant F, seed 8002). ``mix_random_all`` and ``sync_rand`` sent 10,201 ARMs
with no missed wake. Separately, ``mix_random_all`` passed seeds 1 to 200 in
both variants once the sync model had its rule for an ARM that passes an
earlier DISARM (DR-31). Note that ``make regress`` clears
``build/regress`` at each call, so the logs of one list must be copied
before the next is run.

Runs on commit 052bae8
~~~~~~~~~~~~~~~~~~~~~~

Commit 052bae8 has the home interface drive its accumulate stop from a flop
of its own and the ingress beat buffer hold its 16 beats in two banks of
eight. Neither was meant to change a cycle. Both top-level binaries were
built with ``make -j 2 JOBS=2 build/top_f/Vfl_tb build/top_i/Vfl_tb`` in
16 minutes at a load near 30, and every list was run with ``JOBS=2
REGRESS_JOBS=2`` under ``nice -n 10`` while layout runs and other builds
shared the machine. The last column of the table says whether a row ran on
the testbench of 052bae8 or on the one with the stretched idle wait, which
changes nothing else.

.. list-table::
   :header-rows: 1
   :widths: 40 12 7 7 12 9 13

   * - Command, each with ``JOBS=2 REGRESS_JOBS=2``
     - Seeds
     - Runs
     - Failed
     - FP results
     - Wall time
     - Testbench
   * - ``make regress REGRESS_SEEDS=2 REGRESS_FIRST_SEED=5001``
     - 5001 to 5002
     - 60
     - 0
     - 181,045
     - 2.5 min
     - 052bae8
   * - ``make regress REGRESS_SEEDS=8 REGRESS_FIRST_SEED=5003``
     - 5003 to 5010
     - 240
     - 0
     - 615,858
     - 7.8 min
     - 052bae8
   * - ``make regress REGRESS_FIRST_SEED=5011``
     - 5011 to 5020
     - 300
     - 0
     - 786,159
     - 7.2 min
     - stretched wait
   * - ``make regress REGRESS_SEEDS=5 REGRESS_FIRST_SEED=5021``
     - 5021 to 5025
     - 150
     - 0
     - 428,159
     - 3.9 min
     - stretched wait
   * - ``make regress REGRESS_LIST=dv/regress/long_tests.txt
       REGRESS_FP_CHECK=0 REGRESS_SEEDS=2 REGRESS_FIRST_SEED=6001``
     - 6001 to 6002
     - 12
     - 0
     - not checked
     - 3.7 min
     - 052bae8
   * - ``make regress REGRESS_LIST=dv/regress/long_tests.txt
       REGRESS_FP_CHECK=0 REGRESS_SEEDS=4 REGRESS_FIRST_SEED=6003``
     - 6003 to 6006
     - 24
     - 0
     - not checked
     - 6.3 min, with a second copy of the run beside it for 4 min
     - stretched wait
   * - ``make regress REGRESS_LIST=dv/regress/stress_beats.txt
       REGRESS_SEEDS=4 REGRESS_FIRST_SEED=7001``
     - 7001 to 7004
     - 64
     - 0
     - 458,980
     - 2.9 min
     - 052bae8
   * - The same with ``REGRESS_FIRST_SEED=7201``
     - 7201 to 7204
     - 64
     - 0
     - 466,243
     - 2.7 min
     - stretched wait
   * - ``make regress REGRESS_LIST=dv/regress/stress_acc.txt
       REGRESS_SEEDS=4 REGRESS_FIRST_SEED=7001``, with ``mix_distinct_rate F
       +acc_pct=50`` added to the list
     - 7001 to 7004
     - 52
     - 4
     - 1,254,640
     - 2.9 min
     - 052bae8
   * - The same with ``REGRESS_FIRST_SEED=7201``
     - 7201 to 7204
     - 52
     - 4
     - 1,278,251
     - 2.8 min
     - stretched wait
   * - ``make regress REGRESS_LIST=dv/regress/stress_recalls.txt
       REGRESS_SEEDS=4 REGRESS_FIRST_SEED=7301``, with ``mix_distinct_rate F
       +acc_pct=80 +requests=4000`` added to the list
     - 7301 to 7304
     - 32
     - 4
     - 736,142
     - 1.8 min
     - stretched wait
   * - ``make regress REGRESS_LIST=dv/regress/stress_credits.txt
       REGRESS_SEEDS=2 REGRESS_FIRST_SEED=7101``
     - 7101 to 7102
     - 30
     - 0
     - 100,709
     - 5.0 min
     - stretched wait
   * - The same with ``REGRESS_FIRST_SEED=7103``
     - 7103 to 7104
     - 30
     - 0
     - 75,303
     - 4.8 min
     - stretched wait
   * - ``make regress REGRESS_LIST=dv/regress/stress_credits_slow.txt
       REGRESS_SEEDS=4 REGRESS_FIRST_SEED=7001``
     - 7001 to 7004
     - 60
     - 19
     - 154,081
     - 20.4 min
     - 052bae8
   * - The same with ``REGRESS_SEEDS=2``
     - 7001 to 7002
     - 30
     - 0
     - 83,091
     - 7.5 min
     - stretched wait

The ten tests that measure the targets (``dr06_distinct_rate``,
``dr08_ordered_hot``, ``target_int_latency``, ``target_hot_line``,
``fp_dr17_int_beside_fp``, ``fp_target_latency``, ``acc_target_hot_line``,
``mix_distinct_rate``, ``retry_vec_operands`` and
``grant_during_hot_bank``) ran at seed 1 in 18 runs and gave exactly the
figures of the README, from 7 cycles of integer fetch latency to 0.991
accumulate adds per cycle. No run found a fault of the design, and
``check_log.py`` found no mismatch in the 6,778,168 FP results of these runs.
Over the 1,242 runs of the table, the targets and the checks below, the
model replayed 3,740,215 commits, the home model sent 1,120,404 recalls, the
unit released 1,319,381 lines by eviction, and the worst recall took 63
cycles (``acc_recall_eight``) against the bound of
80. The longest run lasted 603,456 cycles (``rand_backpressure``, seed
6005).

The fabric model sends operand beats ahead of a header only for the next
request, so the unit can hold all 16 beats only when nearly all of the
eight headers it holds are lane-wise. ``retry_vec_operands`` queues ten
lane-wise requests behind pinned trackers, which can fill it, and the random
lists reach it seldom. No test counts how often the buffer was full.

The failures were faults of the testbench or of settings that a test does
not support.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Run
     - Failure
     - Cause and fix
   * - ``rand_traffic`` seed 7002, F and I, ``+rsp_credit_pct=3
       +dato_credit_pct=3 +hdr_lag_pct=60``
     - 46 requests still open after 200,000 cycles
     - The fabric returned an RSP credit in 3% of cycles, and the 3,000
       requests and 2,326 RETRY flits needed them all. The last response
       came at cycle 201,720 and every other check passed. The idle wait of
       the tests was set for full-rate credits. It now stretches when either
       output credit rate is below 10%, and the seed is a line of
       ``dv/tests/top_tests.txt``. The other 18 failures of
       ``stress_credits_slow.txt`` (``rand_traffic``, ``rand_home100``,
       ``rand_retry_storm`` and ``fp_rand_mix``) were the same, each with
       this one error.
   * - ``mix_distinct_rate`` with ``+acc_pct=50``, seeds 7001 to 7004 and
       7201 to 7204, F
     - Rate target missed, 0.164 to 0.172 against 0.55
     - The target holds for the mix without accumulate adds, and the known
       issues give the rate with them. The replay found no error.
   * - ``mix_distinct_rate`` with ``+acc_pct=80 +requests=4000``, seeds 7301
       to 7304, F
     - Rate target missed (0.104 or 0.105), and in seeds
       7301 and 7304 no lane-wise FMINNUM or FMAX fetch executed
     - As above, and the shape check needs every form to execute, which 800
       requests outside accumulate mode do not give. The replay found no
       error.

After the change of the idle wait, the directed run passed in both
variants, the 30 runs of ``stress_credits_slow.txt`` at seeds 7001 and 7002
passed, and so did the 22 runs of the ``make test`` rows whose tests
withhold output credits (``recall_first_op_egress_held``,
``rand_backpressure``, ``rand_dato_starved``, ``fp_rand_backpressure``,
``acc_rand_mix`` and ``acc_mode_change_held_egress`` at seeds 1 and 2). The
rest of ``make test`` was not run on it.

The latest runs before were made on commit 1ea5678. Its issue path starts the line
and operand RAM reads and the chain updates from the tracker pick, its slot
LRU takes touches a cycle late, and its accumulate manager has its slot
table split by function. The later split of the FP datapath into lane
modules, the accumulate stop flop of the home interface and the two banks of
the ingress beat buffer were not run. Both top-level binaries were built
with ``make -j 2 JOBS=2 build/top_f/Vfl_tb build/top_i/Vfl_tb`` in 12.3
minutes, and the lists were run one after another with ``JOBS=2
REGRESS_JOBS=2`` while layout runs and other builds kept the 8-core machine
at a load of 11 to 27. The first five rows of the table used the top-level
testbench, model and tests of commit b9fdb87, which 1ea5678 leaves
unchanged, with the bound checkers of 1ea5678. The last row used the
testbench with the sync model fix described below.

.. list-table::
   :header-rows: 1
   :widths: 44 14 8 8 14 12

   * - Command, each with ``JOBS=2 REGRESS_JOBS=2``
     - Seeds
     - Runs
     - Failed
     - FP results
     - Wall time
   * - ``make regress``
     - 1001 to 1010
     - 300
     - 0
     - 809,127
     - 14.3 min
   * - ``make regress REGRESS_FIRST_SEED=2001``
     - 2001 to 2010
     - 300
     - 0
     - 828,745
     - 13.9 min
   * - ``make regress REGRESS_FIRST_SEED=3001``
     - 3001 to 3010
     - 300
     - 1
     - 804,665
     - 8.7 min
   * - ``make regress REGRESS_LIST=dv/regress/long_tests.txt
       REGRESS_FIRST_SEED=3001 REGRESS_FP_CHECK=0``
     - 3001 to 3010
     - 60
     - 0
     - not checked
     - 15.5 min
   * - ``make regress REGRESS_LIST=dv/regress/long_tests.txt
       REGRESS_FIRST_SEED=4001 REGRESS_FP_CHECK=0``
     - 4001 to 4010
     - 60
     - 0
     - not checked
     - 15.1 min
   * - ``make regress REGRESS_FIRST_SEED=3001``, fixed testbench
     - 3001 to 3010
     - 300
     - 0
     - 804,665
     - 9.6 min

``check_log.py`` found no mismatch in any FP result of these runs. Over the
900 runs of the random list, the model replayed 2,109,485 commits against
the grant and release data of their lines, the home model sent 288,323
recalls, the unit released 686,932 lines by eviction, and the worst recall
took 43 cycles against the bound of 80. The 120 long runs replayed
2,923,912 commits over 471,528 recalls, with a worst recall of 17 cycles.
The longest of them lasted 597,046 cycles (``rand_backpressure``), 130,077
(``rand_reset``) and 88,874 (``rand_recall_storm``). No run reached its
cycle watchdog or the wall-clock limit, and the replay found no data error
in any run.

The one failure was a fault of the sync model, not of the design.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Run
     - Failure
     - Cause and fix
   * - ``mix_random_all`` seed 3003, F
     - Sync model: missed wake for rid 6, which armed line 0x423e62 at
       cycle 7959 (answered at 7975) before a home-write notice of the line
       at 8012
     - A recall at 7991 found the line in accumulate mode. Its drain took
       commit index 6 of epoch 128 without a response, and the drain's
       lookup sent rid 6 a monitor wake at 8011 and freed its entry, as the
       Monitors section of the specification requires. The notice one cycle
       later found no entry. The sync model placed lookups only at responses
       and notices, so it did not count that wake as freeing the entry and
       still owed one for the notice. The reference model now passes every
       drain that no response answers to the sync model, as the window from
       the header of the op before it to the response of the op after it or
       to the release. A wake that such a drain can explain frees the entry
       as any other lookup does.

The failing seed is now a line of ``dv/tests/mix_tests.txt``, and
``sync_model_selftest`` has two new histories of the case, a good one with
the drain after the ARM and a bad one with the drain before it. On the fixed
testbench the failing run passes and the rerun in the last row of the table
passed. The 69 top-level runs of the test lists whose names begin with
``mix_``, ``sync_``, ``mon_`` or ``bar_`` passed as well, with
``sync_model_selftest`` in both variants among them, and ``check_log.py``
found no mismatch in the 279,969 FP results of their 67 logs. The runs of
the first five rows and the other test lists were not repeated on it.

The interface specification leaves one point of this case to reading. Its
wake guarantee promises a wake sent after each later atomic or notice,
while its lookup rule frees the entry at the first wake, so a requester
gets one wake per ARM. The testbench follows the lookup rule.

The run before was made on commit b9fdb87, which has the accumulate slot
table split and the testbench fixes in the table below, with ``JOBS=3`` and
``REGRESS_JOBS=3``. All 300 runs passed in 20.0 minutes and
``check_log.py`` found no mismatch in 809,127 FP results. The run before that, on commit a275856 with the
registered accumulate issue and the late bank block, took 17.3 minutes.
Of its 300 runs 297 passed and 3 failed, and ``check_log.py`` found no
mismatch in 809,095 FP results. None of the three failures was a fault of
the design, and each run is now a line of the test lists.

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Run
     - Failure
     - Cause and fix
   * - ``mix_random_all`` seed 1002, F
     - Shape check: no lane-wise FMINNUM fetch executed
     - The seed sent five such requests. One waited on a grant error and got
       ST_ERR_HOME, and four overlapped poisoned chunks and got
       ST_ERR_POISON, as the specification requires and the model expected.
       The mix now sends one request of each form it never executed to a
       clean line before the check.
   * - ``mix_random_all`` seed 1009, F
     - Shape check: no lane-wise FMINNUM store executed
     - The seed sent three such requests, and all three overlapped poisoned
       chunks and got ST_ERR_POISON. Fixed as for seed 1002.
   * - ``mix_reset`` seed 1007, I
     - Sync model: barrier 0 generation 0 timed out at cycle 1910 although
       no INIT gave it a timeout
     - A BAR_INIT sent at cycle 1705 closed the generation, which had
       arrivals, as timed out and sent its wake. The reset at cycle 1929
       then lost the INIT's answer. The model judged the cut era only by the
       INITs that were answered. It now allows a timed-out wake that follows
       the header of an INIT of the same barrier lost at the reset.

An earlier run, before those two design changes, failed only
``mix_random_all`` at seed 1007 in variant F, for the reason of seeds 1002
and 1009 above. That seed is also a line of ``dv/tests/mix_tests.txt``. On
the binaries of a275856, ``make regress REGRESS_FIRST_SEED=2001`` passed all
300 runs in 17.2 minutes with no mismatch in 828,745 FP results. The long
list over seeds 3001 to 3010, on the testbench with those fixes, passed all
60 runs in 31.4 minutes. After the fixes, the 145 top-level runs of the test
lists that hold every use of the changed testbench code passed again, with
no mismatch in 277,688 FP results.

Gate-level checks
-----------------

The reduced top (the sizes of ``FL_REDUCED_SIZES``) is synthesized as a
whole and checked in two ways. ``make gls-top`` starts the netlist from
unknown state in Icarus and requires its 13 control outputs to be known for
2,000 cycles after reset. ``make gls-top-test`` runs top-level tests on the
netlist under Verilator, once Yosys has rebuilt it from the Liberty cell
functions. Each gate-level run is compared with the RTL at the same sizes.
We build that testbench by hand with the flags of the ordinary top-level
build, the bound checkers included and coverage left out, and add
``-DFL_REDUCED_SIZES`` (and ``-GHAS_FP=0`` in variant I). Each test then
runs with the seed and plusargs that ``gls-top-test`` gives it,
``+verilator+rand+reset+2 +verilator+seed+1`` included. A run matches when
every line the testbench prints is the same on gates and RTL, which covers
the TEST line and the counts of responses, commits, retries, acquires,
grants, recalls and evictions.

The RTL of commit f9938c8 is unchanged up to ea1bb76, and these runs were
made on it. The variant I netlist was synthesized in a checkout of ea1bb76.
The variant F netlist was synthesized from f9938c8 in another checkout, and
its Verilator binary was built there by ``make gls-top-test GLS_VARIANT=F``
with the testbench of f9938c8, whose three tests and test lists are those
of ea1bb76 apart from eleven ``acc_edge_`` rows that came later.

.. list-table::
   :header-rows: 1
   :widths: 22 30 26 22

   * - Netlist
     - Target
     - Result on gates
     - Against RTL
   * - Variant I, 179,204 cells
     - ``make gls-top``
     - 13 control outputs known
     - Not compared
   * - Variant I
     - ``make gls-top-test`` (``int_scalar`` and ``apb_regs``, seed 1)
     - Both pass, 300 and 0 responses replayed
     - Every line the same
   * - Variant I
     - ``make gls-top-test-all`` (94 rows)
     - 83 pass, 11 fail
     - The same 11 fail, and every line of all 94 runs is the same
   * - Variant F, 360,251 cells
     - ``make gls-top-test GLS_VARIANT=F`` (``int_scalar``,
       ``fp_ops_sweep`` and ``acc_recall_sweep``, seed 1)
     - All pass, 300, 1,208 and 804 responses replayed
     - Every line the same, and the FP logs (``+fplog=``) of the two FP
       tests, 4,815 and 2,335 results, are equal byte for byte
   * - Variant F
     - The 168 rows of the variant F lists of f9938c8, run one by one on
       the binary above with the commands of ``gls-top-test-run``
     - 148 pass, 20 fail
     - The same 20 fail on the RTL of ea1bb76, and every line of all 168
       runs is the same

The failing rows fail because the tests assume the full sizes, and none of
them is in ``dv/tests/known_failures.txt``, since CI runs them at full size
only. Variant I fails these eleven runs.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Reason at the reduced sizes
   * - ``dr06_distinct_rate`` and ``r2_5_retry_no_lock``, seed 1
     - 8 trackers carry 0.069 requests per cycle, against the target of
       0.55, which needs the 64 trackers of the full size.
   * - ``recall_first_op_egress_held`` seed 2, ``release_clean`` seed 1,
       ``recall_edge_storm_c_held`` seed 1
     - Cover goals that the traffic of 8 trackers and 4 line slots does not
       reach (7 recalls ahead of a held first op against 8, READ lines
       never both evicted and recalled, no acknowledge passed by three
       releases).
   * - ``recall_edge_b_hold``, seeds 1 and 2
     - Each round owns 24 lines, but the reduced top holds 4, so most of
       the recalls of "owned" lines are answered RACK_NOTHELD and fill the
       not-held queue, which may hold B.
   * - ``reg_reset_values`` seed 1
     - A BAR_INIT is answered 103 cycles after reset, and the test expects
       the 256-cycle clear of 256 barriers.
   * - ``reg_err_codes`` seed 1 and ``reg_counters``, seeds 1 and 2
     - The tests build barrier arguments with the 8-bit barrier field of
       the full size, where the reduced sizes have a 4-bit field, and
       ``reg_counters`` uses barrier 40, beyond the 16 of the reduced
       sizes.

Variant F fails the same runs apart from ``reg_reset_values``, which
passes there, and fails ten more.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Reason at the reduced sizes
   * - ``acc_recall_lru_victim``, ``acc_recall_slot_taken``,
       ``acc_recall_eight_ninth``, ``acc_nine_lines``, ``dr25_lru_victim``
       and ``recall_edge_acc_eight`` (seed 1), ``acc_rows_slots`` (seeds 1
       and 2)
     - The tests are built around the eight accumulate slots of the full
       size, and the reduced top has 2.
   * - ``reg_sticky`` seed 1
     - It reads the STICKY flags of requester 204, beyond the 16 requesters
       of the reduced sizes.
   * - ``fp_dr17_int_beside_fp`` seed 1
     - 112 integer fetches are passed over by younger FP ops to other
       lines. Four line slots cannot hold the hot line beside the eight FP
       lines, so the probes wait for acquires of their line while FP ops to
       owned lines go ahead. The test now allows for this, see below.

``fp_dr17_int_beside_fp`` sends integer fetches (probes) to one hot line
while four requesters stream FP adds to eight other lines, and a probe is
passed over when an FP op sent after it is answered more than 8 cycles
before it. No probe may be passed over while its line stays owned, because
the pick is oldest ready first. With fewer than 9 line slots the unit keeps
evicting the hot line between probes, as the eviction policy allows for a
line with requests waiting, and a probe then waits for an acquire. Unordered
requests to different lines have no order in the Interface Specification
(Ordering), so at those sizes a probe whose epoch was granted after it was
sent is left out of the count. At the full size every probe is counted. In
an RTL run of 395809d at the reduced sizes, seed 1, 135 of the 136 probes
found the hot line not owned when they were accepted, and each of the 112
probes passed over waited for a grant of its line. With the rule, every
probe of seeds 1 to 3 at the reduced sizes waited for an acquire, so there
the count covers no probe and only the bound on the worst wait is checked.
The stream reaches only 0.19 FP ops per cycle at those sizes, so the
reduced top never meets the case of DR-17 in this test.

The FP results of the 168 variant F runs were not logged, so only the three
runs above were compared with ``+fplog=``. ``make gls-top GLS_VARIANT=F``
was not run again on this netlist, nor were ``make gls-routed`` and the
unit reset checks.

Recall edges
============

Three directed tests in ``dv/tests/fl_recall_edge_tests.sv`` push the recall
bound, the B hold and the C queue to the edges the specification allows, and
one check in the home model now runs in every top-level test.

The check concerns B. The home model logs every cycle in which a recall is
valid on B and not taken (from the fourth cycle out of reset), and for every
RACK_NOTHELD the cycles in which its recall was accepted and its
acknowledge taken on C. At the end of each test, every held cycle must have
at least one such acknowledge outstanding, because a full queue of not-held
acknowledges holds at least one. A recall lost at a reset counts as
outstanding until the reset, so a hold before a reset is never blamed on
it. The depth of the queue is not given at the ports, so a hold while the
queue is only partly full is not caught. The run prints the fewest and the
most acknowledges outstanding over its held cycles.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``recall_edge_acc_eight``
     - Each trial starts with nothing owned. Eight new lines each get a
       lane-wise accumulate add over both halves, which opens the line. Their
       grants are held until all eight acquires are in and then land one a
       cycle. The eight lines are recalled one a cycle from
       10 to 64 cycles after the grants are let go (every second cycle), in
       grant order (forms 0 and 3) or in reverse (forms 1 and 2). In forms 2
       and 3, two owned lines open accumulate mode with the recalls, so they
       wait for a slot, and direct FP adds to one line and integer adds to
       another issue beside the drains. In form 4 the adds wait on egress (the
       unit has spent its RSP credits), the home recalls each line as soon as
       it is granted, and credits come back one a cycle from 20 cycles before
       to 6 cycles after the grants are let go. For every recall the test
       takes the cycle its acknowledge is valid on C, and fails when more than
       RECALL_BOUND cycles pass plus one for each other acknowledge taken on C
       in between. It prints per trial the number of lines drained (answered
       RACK_DATA), where the first recalled line's acknowledge came among the
       eight, and the worst recall. It fails when no trial drains all eight
       lines, and the usual replay checks the data, commit sequence numbers
       and flags, followed by STICKY and DRAIN_FLAGS.
   * - ``recall_edge_b_hold``
     - Eight rounds. With C held, twelve owned lines are recalled at once, so
       B brings them in consecutive cycles. No recall can then be answered
       RACK_NOTHELD, so B must take every one, and the test fails on any
       held cycle. Then, with C held again, 24 lines never held and four
       owned lines are recalled at once in a shuffled order, which fills the
       queue of not-held acknowledges, and then 24 lines never held are
       recalled with C ready. The test fails when the queue never filled.
       The check on B above judges every hold.
   * - ``recall_edge_storm_c_held``
     - 24 rounds, each over 32 new lines, so that every slot is taken. C is
       then held and three to five more lines are asked for, so three
       releases wait in the C queue. Two to eight recalls arrive at once, of
       the lines those releases are leaving, the lines next in line for
       eviction, the lines used last and a line never held. C stays held for
       RECALL_BOUND + 40 to RECALL_BOUND + 80 cycles after the recalls and
       then opens, ready in every cycle in even rounds and in about 40% of
       cycles in odd ones. Every eighth round keeps C ready through the
       storm, so the recall bound applies there. The per-line order and the
       three limits of the Interface Specification (Recalls) are checked as
       in ``recall_storm_c_held``. The test also counts, by the place of
       each acknowledge after the stall, how many releases left ahead of it.
       A seed in which no acknowledge after the first was passed by three
       goes on for up to as many rounds again, and the test fails when none
       was by then.

The three tests were run on the RTL of commit 4ecde7c. We built both
top-level binaries with ``make JOBS=2`` and ran ``python3 dv/run_tests.py
--jobs 2 --only recall_edge_`` (nine runs), which passed.
``recall_edge_acc_eight`` took 63,494 cycles and about a minute. Its
longest recall was 68 cycles (62 less the acknowledges taken in between),
in form 1 with the recalls 40 cycles after the grants, and 37 of its 126
trials drained all eight lines. Openings of accumulate mode on the eight
lines complete about six cycles apart, so the number of lines drained
rises by about one for every six cycles of delay, and the worst recalls
come where seven or eight have opened. In form 4 no line was drained in any
of its 14 trials and no recall took more than 23 cycles. An add that
opens a line just granted never landed in the epoch of that grant when the
home recalled the line at once, even with credits back 20 cycles before the
grants, so the recall went ahead after its first-op wait and the add
acquired the line again. The case of the Recall bound table of the
Microarchitecture needs eight lines that are just granted and accumulating
when their stops are raised after that wait, so the ports did not reach it
(75 cycles with one snapshot frame ahead, or 77 with two, the latter
found by review and not built by any test). ``check_log.py`` found no mismatch in its 127,706 FP
checks. In ``recall_edge_b_hold`` B was never held while only owned lines were
recalled, and was held for 1,090 and 1,175 cycles (seeds 1 and 2) with
exactly four not-held acknowledges outstanding in every held cycle. In
``recall_edge_storm_c_held`` every acknowledge after the first stayed
within three releases, and six (seed 1) and four (seed 2) acknowledges
after the first were passed by exactly three. With the new check on B,
``recall_storm_c_held`` (seeds 1 to 3), ``recall_ack_priority``,
``rand_recall_storm`` (seeds 1 and 2) and ``recall_not_held`` passed in both
variants and ``acc_recall_eight`` in variant F. In ``recall_storm_c_held``
the held cycles had four to six not-held acknowledges outstanding. ``make
test`` was not run.

Worst recall waits
==================

The Recall bound section of the Architecture counts by hand the longest wait
from a recall to its acknowledge. Its worst accumulate cases come to 76 and
78 cycles against RECALL_BOUND = 80, and both take every recalled line to be
stopped only when its grant-first-op wait ends, ten cycles after its recall.
The tests in ``dv/tests/fl_recall_worst_tests.sv`` build those conditions at
the ports as far as the ports let us. For every test line, each trial takes
the first recall after its start, from the cycle it is taken on B to the
cycle its acknowledge is valid on C, and counts the acknowledges of other
lines taken on C in between. A trial fails when the time is above
RECALL_BOUND plus that count. A recall taken while C was held is only
counted, because the specification bounds none there, and the home model
still checks it with the held cycles taken off. Each trial prints its worst
recall with the acknowledges ahead, and each test prints its worst over all
trials, where it was seen, and the worst less the acknowledges ahead. Grants
take 20 cycles. The replay, STICKY and DRAIN_FLAGS checks end each test as
usual. The stimulus does not depend on the seed, so the seeds differ only
in operand values.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``recall_worst_acc_first_op``
     - Egress is filled first (the unit spends its 63 RSP credits and 16
       more responses wait), so no operation can issue. Eight new lines
       each get one lane-wise accumulate add over both halves, which is
       their first operation. Once all eight are granted, the home recalls
       them in consecutive cycles, so each recall waits out the
       grant-first-op rule, and RSP credits come back one a cycle from a
       chosen cycle. Forms 0 and 1 recall the lines in acquire order and in
       reverse, with credits from 0 to 16 cycles after the recalls are
       queued. In form 2, line 7 accumulates before egress is filled and a
       READ of it, recalled last, is sent 6 cycles before to 14 cycles after
       the recalls. In form 3, the grant of line 7 is let go in that range
       and the home recalls it at its grant, so its opening meets the other
       drains. Forms 2 and 3 return credits 9 to 11 cycles after the
       recalls. A new line counts as drained when its recall is answered
       RACK_DATA, which means that its add landed in the epoch. The test
       fails when no trial of form 0 drains two or more lines.
   * - ``recall_worst_acc_frame_ahead``
     - Eight lines accumulate with both halves touched (two lane-wise adds
       each) and are recalled in consecutive cycles. A two-pass add to line
       0 is sent from 1 cycle before to 1 cycle after the recalls are
       queued, so the first line recalled settles late, and a frame of
       another kind is asked for beside the recalls, its header from 8
       cycles before to 6 after: a snapshot for a READ of line 7, recalled
       last (form 0), snapshots for READs of lines 6 and 7 (form 1), or the
       victim drain and opening of a ninth line (form 2).
   * - ``recall_worst_first_op``
     - Egress is filled as above and eight new lines each get one fetch
       add, a direct FP64 add in variant F, whose result takes longest to
       reach WB, and an integer add in variant I. The grants land one a
       cycle, the home recalls each line at its grant, and RSP credits come
       back from 4 cycles before to 16 cycles after the grants are let go.
       In form 1 the 32 line slots are full and C is held when the grants
       are let go, so releases wait in the C queue, and C opens with the
       credits. The test fails when no first operation landed before its
       recall.

The three tests were run on the RTL of commit ea1bb76. We built both
top-level binaries with ``make JOBS=2`` and ran ``python3 dv/run_tests.py
--jobs 2 --only <test>`` for each (seeds 1 and 2, six runs), which passed
with no assertion firing. The two seeds gave the same time in every trial.

.. list-table::
   :header-rows: 1
   :widths: 30 10 14 14 32

   * - Test
     - Variant
     - Worst recall (cycles)
     - Acknowledges ahead
     - Trial
   * - ``recall_worst_acc_first_op``
     - F
     - 51
     - 1
     - Form 2, READ 4 cycles before the recalls, credits at 9
   * - ``recall_worst_acc_frame_ahead``
     - F
     - 65
     - 7
     - Form 0, READ 2 cycles before the recalls
   * - ``recall_worst_first_op``
     - F
     - 20
     - 6
     - Form 0, credits 4 cycles after the grants
   * - ``recall_worst_first_op``
     - I
     - 17
     - 0
     - Form 0, credits 7 cycles after the grants

None came near the 78 cycles of the count, and we found no recall over the
bound. The count needs all eight recalled lines to be accumulating when
their first-op waits end. In ``recall_worst_acc_first_op`` at most three of
the eight lines had their add issue before the wait ran out (credits back 0
to 8 cycles after the recalls), two at 9 and 10, one at 11 and 12 and none
later, and no trial drained all eight. The other lines were answered
RACK_CLEAN and their adds acquired the lines again. Once credits come back,
each held add waits for a free egress entry and its own issue, so the adds
land too far apart to fill waits that end in consecutive cycles, and the
chain of drains stays short (42 cycles at worst in forms 0 and 1). Without
the wait, an accumulating line is stopped a few cycles after its recall, so
the drains start about eight cycles earlier than in the count. Eight such
lines recalled in consecutive cycles give 60 cycles for the last one, and a
snapshot asked for 2 cycles before the recalls adds 5 more (65). That is
the shape of the count's first case without its first-op wait, which the
count would put at 68. A second snapshot added nothing, the two-pass add to
line 0 changed no time, and a ninth opening gave at most 60, probably
because its victim is then drained early and needs no drain at its recall.
All of these stay below the 69 cycles that ``recall_edge_acc_eight`` (not
run here) has reached. Over every recall of a run, the sweeps between
trials included, the home model's worst less the acknowledges ahead was 53
cycles in ``recall_worst_acc_first_op`` and 58 in
``recall_worst_acc_frame_ahead``. ``recall_worst_first_op`` comes within a
cycle of the count for a line without a drain (21 cycles with an FP op, 18
with an integer op). With
C held and releases queued (form 1) its worst was 16 cycles in variant F
and 13 in variant I, and the recalls taken while C was held, one per trial
from 3 cycles on, were left to the home model's check. ``make test`` was
not run.

Single rules at the ports
=========================

Eight tests in ``dv/tests/fl_port_tests.sv`` each take one rule of the
Interface Specification that the tests above reach only in passing, in one
variant or not at all. Each runs in both variants and ends with the usual
recall sweep and replay.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``port_reset_credits``
     - The fabric pulses all three output credits in every cycle the unit is
       in reset, without counting them, and then gives exactly 5 RSP, 3 DAT
       out and 2 SNP credits, one a cycle from the first cycle after reset.
       Seven store adds must then leave exactly 5 RSP flits, five fetches
       exactly 3 DAT out beats, and three monitor wakes exactly 2 SNP flits,
       each until more credits come. A unit that counts a pulse seen in reset
       sends too many, and one that drops the pulse of the first cycle sends
       too few. Rounds 1 to 3 reset the unit in mid-traffic while the fabric
       keeps it near 63 credits on each channel, so a counter kept over the
       reset shows as well. Other tests give credits by percentage and count
       pulses during the reset as given, so they cannot see either fault.
       ``fl_tb`` also checks the REQ and DAT credit pulses, B, D and PREADY in
       the first cycles after each reset.
   * - ``port_wide_lines``
     - Every other test uses line addresses below bit 23. Here 48 lines are
       eight low parts, each with six patterns of bits 23 to 41, so the lines
       differ only in their high bits. Four requesters send 1,500 random
       integer requests (and FP ones in variant F) over them, with evictions
       and home recalls. Then a recall of each high line must leave its low
       twin owned, each source of the error log (ingress, the execute
       pipeline and the home interface) must capture all 42 bits in
       ERR_LINE_LO and ERR_LINE_HI, and a monitor wake must carry a line
       with bits 41 and 33 set.
   * - ``port_mon_sets``
     - The testbench takes the monitor set of a line from ``fl_pkg``, and
       the set mates of the other monitor tests differ in the two low bytes
       only, so a fault in the upper terms of the set function would pass
       them. This test computes the set from the formula of the Interface
       Specification and first compares the package function with it on
       2,000 random lines. Five requesters arm five lines of one set that
       differ in bytes 2 to 4 and bits 41:40, and an add to the first must
       bring a broadcast wake to all 256 requesters. Then eight lines are
       armed, four of one set and four that differ from it in one upper term
       each. An add to each must give a monitor wake to its requester and no
       broadcast, where a set function that dropped any term would overflow
       the set.
   * - ``port_rsp_line_order``
     - Six requesters send 2,400 requests to eight lines (integer, READ,
       lane-wise, ordered and, in variant F, FP and accumulate adds), with
       poisoned grants and home recalls. DAT out credits come back in 4% of
       cycles and RSP credits in every cycle for the first half, and the
       other way round for the second. The responses of each line, sorted by
       epoch and commit index, must have left RSP in that order, because
       pipeline responses leave in WB order. The reference model checks RSP
       order only within ordered streams. The test requires 1,500 same-line
       pairs, 100 of them a response with data followed by one without.
   * - ``port_hold_window``
     - With every tracker pinned, a request waits under hold windows of 64,
       300, 1,100 and 33,000 cycles (CTRL bits 6, 8, 10 and 15), and a
       tracker is freed halfway through. The request must take it without
       RETRY. With windows of 0, 1 and 300 and no tracker freed, RETRY must
       come no sooner than the window and at most 24 cycles after it.
       ``hold_expire`` checks only the expiry, with windows of 64 and 16.
   * - ``port_requester_ids``
     - Other tests retry requesters 1 to 16 only. Here requesters 133, 5,
       255, 127, 69, 0, 128 and 200, whose ids share low bits, are retried in
       that order while every tracker is pinned, and the credit grants must
       follow it. Then for five pairs of ids that share their low bits
       ((5, 133), (200, 72), (255, 127), (0, 128) and (37, 69)) the first is
       retried and granted and holds its resend, and a second tracker is
       freed. An ordered request of the second must be taken without RETRY,
       and a new ordered request of the first must get RETRY within 32 cycles
       although a tracker is free (rules 5 and 7 of Retry and credit grants).
   * - ``port_sync_fields``
     - Barrier and monitor requests are sent with ``vec`` mostly 1, a mask of
       0, all ones, a non-uniform one or random bits, every ``size`` value
       including 7, and random ``fmt``, ``rm`` (5 to 7 included), ``fetch``
       and offset. Each is followed by a lane-wise add with two operand
       beats, and headers and beats lag at random. The barriers must behave
       as usual (INIT of three, arrival indices 0 to 2, a completed wake to
       the three, a stale arrival, a refused INIT), the monitors must wake,
       and the replay of the adds shows any operand beat that a barrier or
       monitor request took. Earlier tests vary only ``fetch``, ``size`` up
       to 6 and the offset of monitor requests, and ``fetch`` and the address
       of barrier requests.
   * - ``port_drain_fields``
     - Eight rounds of an FP32 accumulate add to one line followed by a
       DRAIN of that line. The first DRAIN has ``size`` 7, the second
       ``vec`` 1 and mask 0, and the rest the random fields and offset of
       ``port_sync_fields``. Every DRAIN must be answered ST_OK in variant F
       and ST_ERR_UNSUPPORTED in variant I, and the replay checks the
       drained line. The random mixes vary ``size`` only up to 6 and send
       random nonzero masks.

To give exact budgets and pulses in reset, the fabric model has two knobs
(``credit_noise_in_reset`` and ``out_credit_budget_on`` in ``fl_env``),
which no other test sets. Each RSP flit's cycle is kept in ``fl_req`` for
the order check.

The first seven tests were run on the RTL of commit 45bd7f2. We built both
top-level binaries with ``make JOBS=2`` and ran ``python3 dv/run_tests.py
--jobs 2 --only port_`` (18 runs and the two seeds of ``reset_port_rules``
in each variant). All passed except ``port_sync_fields``, which failed in
both variants. With seed 1 a BAR_INIT with ``vec`` 1, ``size`` 6 and mask 0,
and with seed 7 a BAR_ARRIVE with ``vec`` 0 and ``size`` 7, got a tracker
with an empty byte mask, and the ingress checker's ``a_alloc_touches_bytes``
stopped the run. Seeds 2 to 7 in variant F stopped in the same way, and the
monitor part of the test was never reached. This is DR-33 of the Design
Review.

After the fix of DR-33 we built both binaries again and ran ``--only
port_`` (24 runs, ``port_drain_fields`` included), which all passed.
``port_sync_fields`` and ``port_drain_fields`` also passed seeds 2 to 7 in
variant F, run by hand. The port, barrier, monitor, sync, ingress and error
rows and ``mix_random_all`` seeds 1 and 2 passed in both variants (43 runs
each), and ``unit.line_buffer`` passed its three seeds. The other rows,
``make test`` and the check of the FP logs were not run.

In the passing runs, ``port_reset_credits`` saw exactly 5 RSP flits, 3 DAT
out beats and 2 wakes after each of its four resets, and 12, 5 and 3 once
more credits came. In ``port_hold_window`` the freed tracker was taken 26,
144, 544 and 16,494 cycles before the window ran out, with no RETRY, and
RETRY came 4, 5 and 304 cycles after the header for windows of 0, 1 and 300.
``port_rsp_line_order`` checked 2,392 same-line pairs per run, 577 to 603 of
them a response with data followed by one without. ``port_wide_lines`` made
about 1,000 evictions over its 48 lines. By mistake the filter ``--only .I.``
was also run once, which ran all 168 top-level runs of variant I with the
changed fabric model: 168 passed, and ``port_sync_fields`` failed as known.
``make test``, ``check_log.py`` on the FP logs of these runs, and the
variant F runs of the other lists were not run.

Requests that meet
==================

Ten tests in ``dv/tests/fl_meet_tests.sv`` place requests where they meet
on one line, register or queue, at points the tests above reach only in
passing. Each runs in both variants and ends with the usual recall sweep and
replay, so the model checks every status, fetch and release as well as the
checks of the test itself.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``meet_err_log_same_cycle``
     - Three sources of the error log are swept across each other in pairs,
       one cycle at a time over about 30 cycles: a misaligned request
       (ingress), a fetch add to the poisoned chunk of an owned line (execute
       pipeline) and a grant error (home interface). Then 40 trials bring
       all three within a few cycles. After each trial ERR_COUNT must equal
       the number of errors, ERR_STATUS must show valid and, with two or
       more, overflow, ``irq_o`` must be set (IRQ_ENABLE is 1), and ERR_INFO
       and ERR_LINE must all belong to one error of the trial. Along each
       pair sweep the captured error must switch from one source to the
       other once.
   * - ``meet_grants_rsp_held``
     - The fabric gives no RSP or DAT out credit from reset. With every
       tracker pinned and a hold window of 8, six requesters send ten
       requests each, most of them ordered, of integer and (variant F) FP
       ops over eight lines. The pins are then let go, so trackers free and
       grants are made while no RETRY flit or grant can leave. Credits then
       come back in 4% of cycles (round 0) or in bursts (round 1), after a
       reset that leaves the unit with none. Each ordered stream must be
       answered in stream order, grants must equal RETRY flits for every
       requester, and at least four requesters must have been retried.
       Round 2 lets 12 RSP flits out and resets the unit with the other
       RETRY flits and grants waiting. CNT_RETRY must then read 0, and 24
       new requests must be taken without RETRY.
   * - ``meet_retry_counter_limit``
     - With every tracker pinned, one requester gets 255 requests retried,
       the most the Interface Specification allows it to have outstanding,
       and a second requester gets five. Trackers then free while both hold
       their resends back. The first ten grants must alternate between the
       two, starting with the first one retried, and the totals must be 255
       and 5. Every request must be retried once and answered ST_OK, the
       ordered ones in order. Afterwards ordered requests of both must be
       taken without RETRY, which fails if a count did not come back to 0.
       The test runs twice and ends by comparing CNT_RETRY with the RETRY
       flits seen.
   * - ``meet_cas128_lane_adds``
     - Two chains of 16-byte compare-and-swap, each from its own requester
       and each expecting the value the one before swapped in, run on two
       16-byte blocks of one line for 32 rounds at issue gaps 0 to 7.
       Lane-wise adds that carry zero in a chained block, lane-wise integer
       ops and (variant F) FP64 adds on the other bytes, 16-byte fetch adds
       of zero, READs and 16-byte CASes meant to fail meet them, and the line
       is recalled in mid-round four times. Every chained CAS must succeed,
       every other CAS must fail, and after each round the blocks must hold
       the last values swapped in.
   * - ``meet_grant_error_stream``
     - Eight rounds in which the home answers the acquire of line X with a
       grant error after 90 cycles. One requester's ordered stream holds a
       request to X (the acquiring one in even rounds, queued behind another
       requester's in odd ones), then BAR_ARRIVE, MON_ARM, two requests to
       another line, a READ of X and MON_DISARM. Other requesters chain a
       16-byte CAS, a lane-wise SET, a READ and, in variant F, an FP add, an
       accumulate add and a DRAIN on X. Every request to X must get
       ST_ERR_HOME and the rest of the stream ST_OK. The log must hold one
       ERRC_HOME_GRANT with ERR_COUNT 1, naming the acquiring request and
       X. A new request to X must then succeed, and an atomic on the armed
       line must wake the stream's requester.
   * - ``meet_fp_lane_edges``
     - Lane-wise fetch forms in every format whose elements cycle through
       cases with results written by hand, plus two elements outside the
       mask that hold a signaling NaN and bits that are no FP value. The add
       cases are x + (-x), (+0) + (-0) and (-0) + (-0) in every rounding
       mode, overflow of both signs in every mode, a tiny result, a
       subnormal line value and a signaling NaN. The minimum and maximum
       cases are signed zeros, infinities, a negative subnormal against +0,
       a signaling NaN on either side, a quiet NaN with a payload, and two
       NaNs. Each format runs with FTZ off, with its own bit alone and with
       every other bit, written over APB between batches. The line after
       the op, the fetched line and the flags (over the masked elements only)
       must match. Then FP16 adds on the even elements and BF16 adds on the
       odd elements of one line go back to back, with the FTZ bit of FP16,
       of BF16, of both and of neither. In variant I every FP request must
       be refused and leave the line as it was.
   * - ``meet_poison_chunks``
     - For each chunk 0 to 7, a line is granted with only that chunk
       poisoned. Scalars of every size at both ends of the chunk and in the
       chunks beside it, a 16-byte CAS over it, an 8-byte CAS beside it,
       READs of the line and of each half, and lane-wise ops inside the
       chunk, on one byte of it and clear of it go to the line. Four more
       requests carry a poisoned operand chunk where none of their bytes
       are: bytes 24 to 31 of a 4-byte add, bytes 8 to 15 of a 4-byte CAS,
       beat 1 of a lane-wise op masked in beat 0 only, and another chunk of
       a 1-byte swap. Statuses must follow the overlap of the target bytes
       with the poisoned chunk, a lane-wise fetch clear of it must return
       ST_OK with that chunk's poison bit, and ERR_COUNT must equal the
       number of poisoned requests.
   * - ``meet_bar_timeout_wakes_held``
     - A barrier of two participants with a timeout of 1,024 cycles gets its
       first arrival. The fabric then stops SNP credits, 48 barriers of one
       participant each take an arrival and 48 atomics hit watched lines, so
       the wake queue fills and the closing arrivals and lookups back up
       behind it. 150 cycles before wakes flow again, a stale arrival at the
       timed barrier, an arrival at a barrier of 1,024 participants and an
       INIT of a barrier without arrivals must each be answered within the
       bound of ``bar_close_waits_alone``. There are 48 barriers rather than
       more so that the held closes leave trackers free. Wakes flow again
       1,424 cycles after the first arrival, with the timeout overdue, and
       the last arrival is sent from 60 cycles before that to 36 after, in
       steps of 4. It must be accepted with a completed
       wake or answered ST_BAR_STALE with ``timed_out`` 1 and a timed-out
       wake, with one wake for the generation, and both outcomes must occur.
       The sync model's bound on the timeout is widened by the time wakes
       were held.
   * - ``meet_refusals_pinned``
     - Every tracker is pinned, and requester 2 is owed a credit and holds
       back the resend of its ordered request. Requesters 2 and 3 then send
       every FP form (five ops, four formats, scalar and lane-wise, ordered
       and not), FP requests with a bad rounding mode, a bad size or a
       poisoned beat, accumulate requests well formed and not, DRAIN,
       misaligned and lane-wise CAS requests, a forged credit, a poisoned
       operand and BAR_INIT with 0 and 1,025 participants. Each request that
       fails a format, credit or poison check must be answered while the
       trackers stay pinned, because rules 1 to 3 of Retry and credit grants
       come before rules 5 and 6, and the well-formed ones must get RETRY.
       The log must capture the first refusal in header order and count all
       of them. In variant I the FP forms are refusals, and the line must
       be unchanged.
   * - ``meet_rand_blackouts``
     - Eight requesters send 4,000 random requests, three in four of them to
       four hot lines: integer ops with 16-byte CAS among them, FP and
       accumulate adds (variant F), DRAIN, MON_ARM and MON_DISARM,
       misaligned requests and poisoned operands, a third of them ordered.
       The hold window is 1 to 32 cycles, 2% of grants are errors and 2%
       poisoned, and recalls, home-write notices and lagging beats come
       throughout. Meanwhile the fabric withholds the credits of RSP, DAT
       out and SNP in every combination for 200 to 1,500 cycles at a time,
       between spells of 100 to 600 cycles with credits in 50 to 100% of
       cycles. After a recall of every line, DRAIN_FLAGS and the STICKY
       flags of each requester must match the model. It runs three seeds.

The ten tests were run on the RTL of commit 261484c in both variants, two
seeds each and three for ``meet_rand_blackouts`` (``python3 dv/run_tests.py
--only meet_ --jobs 2``, 42 runs), and all passed. ``check_log.py`` found no
mismatch in the 77,719 FP checks of their logs. ``meet_rand_blackouts`` also
passed seeds 11 and 12 in both variants, and seed 21 with ``+requests=20000``
in both variants (about 100 blackouts and 14,000 to 18,000 RETRY flits
each), with no mismatch in the 224,622 FP checks of all these logs together.
No other list, ``make test`` or the regression was run. In ``meet_err_log_same_cycle`` the pipeline's error was
captured while its request completed at least 4 cycles before the
misaligned one, and the grant error while its D transfer came at most 1
cycle after the misaligned request completed and at most 4 cycles after the
poisoned request did. In ``meet_bar_timeout_wakes_held`` on commit
45283af the closing arrivals of the one-participant barriers backed up in
every trial, 43 of the 48 still unanswered when wakes flowed again (15 in
the first trial), while the requests that close nothing were answered 10 to
23 cycles after their headers. The last arrival was accepted in 18 of the
25 trials and stale in 7, at offsets on both sides of the release.
