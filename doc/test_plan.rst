=========
Test Plan
=========

Flufftail-AMO is verified mainly at the top level. The testbench in
``dv/tb`` drives every port of ``fl_amo`` from behavioural models. The fabric
model plays any number of requesters with ordered and unordered streams,
link credits, backpressure and resends. The home model keeps a snoop filter
and memory, grants with latencies from 20 to 200 cycles, recalls lines on
behalf of a core, sends home-write notices, and can inject grant errors and
poisoned grants. An APB master reaches the registers. Every test runs in
variant F and variant I from random initial state with assertions on. The
bound checkers of ``rtl/chk`` are in every top-level build and in the tracker
and line buffer testbenches.

Expected values come from the transaction-level model in ``dv/model``, which
was written from the Interface Specification. At the end of each test the
unit is drained, every owned line is recalled, and the model replays the
history of every line in commit order. The replay checks each status, fetch
data and poison, the commit sequence numbers and the data released on C.

Three units have testbenches of their own, because their corner cases are
hard to reach from the ports: the tracker, the line buffer and the integer
ALU. They share the rules of the top-level tests and run several seeds each.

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
       taken. No notice is held on B. Every recall is acknowledged within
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

Coverage of the specification
=============================

Unit tests are named ``unit.<unit>:<test>``. The last column names the bound
checkers of the units that take part in the rule, by file.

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
       ``r2_5_retry_no_lock``, ``rand_retry_storm``
     - ``fl_fabric_ingress_chk.sv``
   * - Egress order and output credits
     - ``rand_backpressure``, ``rand_dato_starved``, ``m6_retry_order``,
       every test with fetches
     - ``fl_egress_chk.sv``
   * - Home handshake and grant ack
     - ``m1_release_after_ack``, ``m2_ack_reuse``, every test through the
       home model
     - ``fl_home_if_chk.sv``
   * - Evictions and C order
     - ``evict_pressure``, ``dr12_recall_vs_evict``, ``m5_recall_sweep``,
       ``recall_not_held``, ``grant_during_hot_bank`` (grants keep landing
       while a hot line writes one bank every cycle)
     - ``fl_home_if_chk.sv``
   * - Recall and recall bound
     - ``recall_mid_chain``, ``r2_1_recall_after_grant``,
       ``m3_recall_each_grant``, ``p6_recall_at_issue``,
       ``p7_release_same_bank``, ``rand_recall_storm``,
       ``unit.line_buffer``: release_interleave
     - ``fl_home_if_chk.sv``, ``fl_line_buffer_chk.sv``
   * - Reset
     - ``dr13_reset_partners``, ``reset_first_access``, ``rand_reset``, ``mix_reset``,
       ``unit.tracker``: reset, ``unit.line_buffer``: reset_mid
     - All
   * - Registers and error log
     - ``apb_regs``, ``err_log``, ``csr_counters``
     - ``fl_csr_chk.sv``
   * - Variant I refusals and FEATURES
     - ``fp_unsupported``, ``apb_regs``
     -
   * - Random mixes
     - ``rand_traffic``, ``rand_home100``, ``unit.tracker``: random,
       ``unit.line_buffer``: random
     - All
   * - FP operations, rounding, flags, FTZ and NaNs
     - ``fp_corner``, ``fp_ftz``, ``fp_ops_sweep``, ``fp_sticky``,
       ``fp_malformed``, ``fp_poison``, ``unit.fp_datapath`` (vectors from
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
       reference), ``acc_example``, ``acc_end_events`` (every row of the
       table of events that end accumulate mode), ``acc_mode_changes``,
       ``acc_ftz``, ``acc_flags``, ``acc_poison``, ``acc_nine_lines``,
       ``acc_fetch_in_flight``, ``acc_open_beside_release``,
       ``acc_recall_sweep``, ``acc_recall_eight``, ``acc_cidx_wrap``,
       ``acc_dr16_drain_gaps``, ``acc_rand_mix``,
       ``unit.line_buffer``: open_beside_release
     - ``fl_acc_manager_chk.sv``
   * - Barriers
     - ``bar_stale_uninit``, ``bar_init_pending``, ``bar_many_participants``,
       ``bar_timeout_race``, ``bar_after_reset``, ``bar_generation_wrap``,
       ``sync_ordered_mix``, ``sync_rand``, ``sync_counters``,
       ``unit.barrier``
     - ``fl_barrier_chk.sv``
   * - Monitors and wakes
     - ``mon_wake_basic``, ``mon_overflow``, ``mon_overflow_queued_arm``,
       ``mon_full_queue``, ``mon_arm_grant_same_cycle``,
       ``mon_arm_queued_grant``, ``mon_arm_commit_same_cycle``,
       ``mon_snp_credit_return``, ``sync_rand``, ``unit.monitor``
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
   * - Sync reference model self-check
     - ``sync_model_selftest`` (scripted histories, bad ones must be
       flagged)
     -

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
     - ``dr06_distinct_rate``
   * - DR-7
     - ``dr07_ordered_retry``, ``m4_ordered_free_tracker``
   * - DR-8
     - ``dr08_ordered_hot``
   * - DR-9
     - ``mon_arm_queued_grant``
   * - DR-10
     - ``mon_full_queue``
   * - DR-11
     - ``bar_timeout_race``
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

Formal proofs are planned.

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

The figures below come from ``make coverage`` over every run of the test
list in both variants and every unit testbench (the accuracy run of ``make
test`` was not included). The binaries were built before the cover points
waited for reset, so a point can carry a false hit from the first clock edge
of a run, and hit counts of one or two are not proof. The target fails on
nine cover points below their minimum: underflow under eight pairs of format
and rounding mode (FP16 with RDN and RMM, FP32 with RTZ, RDN and RMM, FP64
with RTZ, RDN and RMM), and ``c_timeout_ahead_of_last_arrival``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines
     - Branches
   * - Accumulate manager
     - 345 of 351
     - 163 of 164
   * - Barrier
     - 98 of 98
     - 44 of 44
   * - Egress
     - 81 of 81
     - 64 of 64
   * - FP datapath
     - 186 of 186
     - 90 of 90
   * - Home interface
     - 126 of 126
     - 105 of 106
   * - Ingress
     - 128 of 131
     - 90 of 90
   * - Integer ALU
     - 100 of 100
     - 30 of 30
   * - Line buffer
     - 168 of 168
     - 100 of 100
   * - Monitor
     - 104 of 104
     - 60 of 60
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
     - 153 of 153
     - 66 of 66
   * - Total
     - 1,645 of 1,654 (99.5%)
     - 901 of 904 (99.7%)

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
     - The sweeper times out a generation while its last arrival is one
       stage behind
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

Limits of the current tests
===========================

The tests see only the ports, so some cases are reached without being
identified. A drain whose touched bytes a store overwrites before any
fetch, READ or release shows nowhere at the ports, so the model cannot check
it. Which error the log keeps when several units report in one cycle is not
tested, and neither are the saturation of ERR_COUNT and the wrap of the
counters. ``m5_recall_sweep`` cannot tell a queued eviction turned into
the recall ack from a recall that came before the eviction started, because
both give one RACK_DATA. ``p7_release_same_bank`` does not know which bank a
line sits in and relies on eight lines covering both. ``m2_ack_reuse``
depends on 63 pinned trackers leaving exactly one free.

What was run
============

The top-level binaries were built with
``make build/top_f/Vfl_tb build/top_i/Vfl_tb`` and the unit binaries with
their Makefile targets, and the whole list was run with
``python3 dv/run_tests.py``. Each run uses ``+verilator+rand+reset+2
+verilator+seed+1`` and the seed of its line in the test lists ``dv/tests/*_tests.txt``
or in the unit's ``seeds.txt``.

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
     - 281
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
     - 0.579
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
     - 0.575 (F), 0.584 (I)
   * - ``bf16_acc_error_ratio``, 10,000 reductions
     - 4
     - 82.5
