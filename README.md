# Flufftail-AMO

Flufftail-AMO executes atomics at one home slice of a coherent mesh. It takes
unique ownership of each target line from the home, runs the atomic on its own
copy, answers with a per-line commit sequence number and gives the line back
when the home recalls it. It has one clock (the fabric clock, 400 MHz target
on ASAP7) and one active-low reset. Variant F (`rtl/fl_amo_f.f`) of the top
`fl_amo` has every unit. Variant I (`rtl/fl_amo_i.f`, `HAS_FP=0`) has the same
ports, leaves out the FP datapath and accumulate mode and answers their
requests with ST_ERR_UNSUPPORTED.

```
           fabric                                                  home
  REQ ──► ┌──────────┐ alloc ┌───────────┐acquire ┌──────────────┐ ──► A
  DAT ──► │ ingress  ├──────►│ trackers  ├───────►│ home         │ ◄── B
          │ checks,  │       │ 64 in line│◄───────┤ interface    │ ──► C
          │ retry    │       │ and stream│ grant  │ 32 slots,    │ ◄── D
          └────┬─────┘       │ chains    │        │ C queue      │ ──► E
               │             └────┬──────┘        └──┬────────┬──┘
               │ RETRY, errors    │ issue            │ lines  │ stops
          ┌────▼─────┐  WB   ┌────▼──────────────────▼─┐   ┌──▼─────────┐
  RSP ◄── │ egress   │◄──────┤ line buffer             │◄─►│ accumulate │
  DAT ◄── │ reserved │       │ IS RD EX/F1-F4 WB       │   │ manager (F)│
  SNP ◄── │ entries  │       │ 32 lines, int ALU,      │   └────────────┘
          └────▲─────┘       │ FP lanes (F)            │
               │ wakes       └────┬────────────────────┘
               │                  │ sync requests, commits
          ┌────┴──────────────────▼─────┐
          │ barriers (256), monitors    │     APB4 ──► registers ──► irq
          │ (1,024 in 256 sets of 4)    │
          └─────────────────────────────┘
```

## Features

- Retry with owed credits granted in first-come order, ordered streams kept
  in order across it, 64 trackers, 64 acquires in flight, and recalls
  answered within the specification's bound.
- A 32-line buffer whose integer atomics to one line issue every cycle: fetch
  and store forms of add, clear, exclusive-or, set, signed and unsigned min and
  max, swap and compare-and-swap up to 16 bytes, scalar or lane-wise.
- Variant F: FP add, minimum, maximum, minimumNumber and maximumNumber in
  FP64, FP32, FP16 and BF16 in five rounding modes with subnormals,
  flush-to-zero and exact flags, and accumulate mode on eight lines.
- 256 barriers with timeouts, 1,024 monitors in 256 four-way sets, and APB4
  registers with sticky flags per requester, an error log and counters.

## Documents

| document | content |
|---|---|
| Interface Specification (`doc/interface.rst`) | Ports, messages, ordering, home protocol, errors, FP and accumulate rules, barriers, monitors, reset, registers |
| Architecture (`doc/architecture.rst`) | Units, pipeline and hazards, RAMs, budgets, synthesis by unit, layout runs and their earlier attempts |
| Design Review (`doc/design_review.rst`) | Review findings with the test or run that covers each |
| Protocol models (`doc/protocol_models.rst`) | Murphi models of the home messages and of the execute pipeline |
| Test Plan (`doc/test_plan.rst`) | Testbench, tests, cover points, proofs, planted faults and what was run |
| `include/fl_amo_regs.h` | C register header |

## Building and testing

The test command is `make test`, and `make` alone runs `make lint`, `make
test` and `make elab`. CI runs `.ci/run`, which installs make, g++, python3,
perl, ccache and python3-venv with apt-get where missing, makes a venv in
`build/fpref_venv` with softfloatpy 1.2.3.post1 from PyPI, and runs the
targets from `lint` to `mutants` below in order, timing each. Verilator,
slang, Yosys, SymbiYosys, EQY and Yices must be on PATH already (Debian 13
has no slang and older Verilator and Yosys), or `.ci/run` stops at once.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants, each waiver with its reason |
| `make fpref` | Checks the C FP reference against softfloatpy (a million random pairs per format, in five modes), exact rationals and `dv/tests/cases` |
| `make bins` | Builds every unit and top-level testbench and the FP datapath vectors |
| `make test` | Runs every test of both variants with assertions on from random initial state, checks every FP result (`dv/fpref/check_log.py`) and draws 512 BF16 accuracy reductions |
| `make elab` | Yosys with read_slang on both variants: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Merges the coverage of the `make test` runs (running `make test` first when there is none) and fails below 90% of a unit's lines or branches, or on a cover point below its minimum |
| `make formal` | SymbiYosys proofs of `formal/` at the `FL_FORMAL_SIZES`, with a cover run beside each bounded proof |
| `make mutants` | Plants each fault of `dv/mutants/table.tsv` in a copy and requires its test to fail or its eqy proof to pass |
| `make accuracy` | BF16 accuracy of accumulate mode over 10,000 reductions (outside CI) |
| `make regress` | Random top-level tests of both variants over ten seeds, or the lists of `dv/regress` through `REGRESS_LIST` (outside CI) |
| `make model` | The two Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis and timing of the whole block, variant F or `SYN_VARIANT=I` (outside CI) |
| `make pnr` | Every layout run of `syn/pnr.mk`, then `pnr-check`, `gls` and `gls-routed` (outside CI). `make pnr-NAME` makes one run |
| `make pnr-check` | Reads each layout run's sign-off report and fails on any violation |
| `make gls` | Gate-level reset checks of three units and both reduced tops, and top-level tests on the reduced tops. `make gls-routed` checks the routed units |

To call the targets by hand, make the same venv once, as below (`make clean`
removes it). `JOBS` sets how many compiles, tests and proofs run at once (all
cores by default), so keep it small on a shared machine. One test is built
and run like this:

```
python3 -m venv build/fpref_venv
build/fpref_venv/bin/pip install softfloatpy==1.2.3.post1
make JOBS=2 build/top_f/Vfl_tb      # top level of variant F, top_i for I
python3 dv/run_tests.py --only int_scalar.F --jobs 1
```

| tool | version | used by |
|---|---|---|
| Verilator | 5.052 | `lint`, every simulation build, `gls-top-test` |
| slang | 11.0.0 | `lint` |
| Yosys with read_slang, and its yosys-abc | 0.69 | `elab`, `formal`, `mutants`, `gls-top-test` |
| SymbiYosys with Yices, EQY | SBY 0.68, Yices 2.7.0, EQY 3bee46b | `formal`, `mutants` |
| Python 3 with venv, softfloatpy from PyPI | 3.11, 1.2.3.post1 | `fpref`, `test`, `regress` |
| gcc, make, perl, ccache | gcc 12.4, ccache 4.11 | C++ builds, the FP reference, the mutant draw |
| rumur (Debian package) | 2025.02.02 | `model` |
| Icarus Verilog | 13.0 | `gls` |
| OpenROAD and ORFS with ASAP7, in `$FLOW_HOME` | OpenROAD 26Q2 | `synth`, `pnr`, `gls` |

`dv/run_tests.py --only` takes part of a run label (`<test>.<variant>.s<seed>`
or `unit.<unit>.s<seed>`). It prints `PASS`, `FAIL` or `KNOWN` (listed in
`dv/tests/known_failures.txt`) per check, each `TARGET` line with its verdict
and `N passed, N failed`, and fails on any failure not listed.

## Measured results

Each figure is a `TARGET` line that the named test prints under `make test`,
in both variants where the feature exists, or the result of `make accuracy`.

| target | requirement | measured | test |
|---|---|---|---|
| buffer-hit integer fetch latency, request flit to response flit | at most 8 cycles | 7 cycles, 9 lane-wise to the last data beat (see Known issues) | `target_int_latency`, `dr08_ordered_hot` |
| buffer-hit FP fetch latency | at most 12 cycles | 10 cycles, 12 lane-wise to the last data beat | `fp_target_latency` |
| integer adds per cycle on one hot line | at least 0.9 | 0.997 in unordered and in ordered streams | `target_hot_line`, `dr08_ordered_hot` |
| 8-byte adds per cycle to distinct lines, 100-cycle home | at least 0.55 | 0.574, with no retries | `dr06_distinct_rate` |
| random atomics of every opcode and form to distinct lines, 100-cycle home | at least 0.55 | 0.573 (F), 0.582 (I) | `mix_distinct_rate` |
| accumulate-mode scalar FP32 adds per cycle on one hot line | at least 0.9 | 0.991, and 0.497 lane-wise 64-byte requests (7.96 FP32 adds per cycle) | `acc_target_hot_line` |
| median BF16 error of direct adds over accumulate mode, reductions of 64 to 4,096 terms | at least 4 | 82.5 over 10,000 (20.6 and 0.25 ulp), 89.0 over 512 | `make accuracy`, `make test` |

In the last full run of `.ci/run` (commit 257d5ec, whose RTL is the
current RTL), `make test` passed 596 runs with the four listed known
failures and found no mismatch in 2,048,789 FP results, `make coverage`
counted 99.2% of the RTL's lines and 99.6% of its branches over both
variants, with every unit above 90% and every cover point at its minimum,
and `make mutants` caught 33 of the 34 planted faults with their tests and
proved M32 equivalent with eqy, waiving none. Two default arms that no value reaches are excluded
from coverage, with their reason, in `dv/coverage/exclusions.txt`. `make
formal` runs nine proofs, five unbounded and four bounded at the depths the
Test Plan gives, with a cover run beside each bounded proof and the beat
buffer proof, and in that run passed all 14.

## Synthesis

`make synth` times the whole block with ideal clocks before placement, setup
at the slow corner and hold at the fast one. It maps with ABC's area script,
because the speed script did not finish in 64 minutes. Both variants meet
2.5 ns with more than the 250 ps set aside for wires. The Architecture
document's Area and timing section gives the figures by unit and the worst
paths. Both runs have the current RTL and shared the machine with layout
runs.

| variant | RTL | cells | flops | macros | area | worst setup slack at 2.5 ns | run time | target |
|---|---|---|---|---|---|---|---|---|
| F | f9938c8 | 652,163 | 65,857 | 70 | 101,564 µm² | +417.7 ps | 41 min | `make synth SYN_VARIANT=F` |
| I | 257d5ec | 401,104 | 50,858 | 38 | 66,180 µm² | +414.4 ps | 50 min | `make synth SYN_VARIANT=I` |

## Layout

`make pnr` lays the block out in 22 runs of up to about 25,000 cells with the
stock OpenROAD flow, from one `syn/config.mk` and `syn/constraint.sdc`, at
2.5 ns with minimum and maximum delays on every port. Small units run whole,
and the tracker, home interface, monitor and parts of ingress at the reduced
sizes of `fl_pkg`. The line buffer, accumulate manager, FP datapath and
ingress place their largest parts, laid out first, as blocks. `make pnr-check`
fails a run on negative slack at either corner, any slew, capacitance, DRC or
antenna violation, an unrouted net, or a report it cannot read.

| run | top (sizes) | RTL | cells | WNS setup WC | WNS hold BC | DRC | unrouted | result |
|---|---|---|---|---|---|---|---|---|
| `make pnr-barrier` | fl_barrier (full) | 4ecde7c | 9,531 | +1204.2 ps | +3.2 ps | 0 | 0 | pass |
| `make pnr-csr` | fl_csr (full) | 4ecde7c | 11,570 | +806.2 ps | +32.3 ps | 0 | 0 | pass |
| `make pnr-egress` | fl_egress (full) | 4ecde7c | 18,721 | +833.3 ps | +5.7 ps | 0 | 0 | pass |
| `make pnr-int_alu` | fl_int_alu (full, block) | 261484c | 19,435 | +21.7 ps | +52.8 ps | 0 | 0 | pass |
| `make pnr-fp_unit` | fl_fp_unit (full) | 4ecde7c | 5,647 | +438.4 ps | +36.9 ps | 0 | 0 | pass |
| `make pnr-fp_lane` | fl_fp_lane (full, block) | 261484c | 11,421 | +533.1 ps | +42.2 ps | 0 | 0 | pass |
| `make pnr-fp_datapath` | fl_fp_datapath (full, 8 lane blocks) | 3ac9f7c | 9,867 | +227.2 ps | +15.8 ps | 0 | 0 | pass, with one copy of the valid and control per lane |
| `make pnr-ingress_retry` | fl_ingress_retry (reduced) | 4ecde7c | 2,793 | +830.6 ps | +26.8 ps | 0 | 0 | pass |
| `make pnr-ingress_decode` | fl_ingress_decode (reduced) | 261484c | 6,174 | +572.0 ps | +20.6 ps | 0 | 0 | pass |
| `make pnr-ingress_beats` | fl_ingress_beat_buffer (full, block) | 261484c | 24,126 | +877.2 ps | +31.7 ps | 0 | 0 | pass |
| `make pnr-ingress_credit` | fl_ingress_credit_return (full) | 4ecde7c | 44 | +1381.5 ps | +34.7 ps | 0 | 0 | pass |
| `make pnr-ingress` | fl_fabric_ingress (reduced, 1 block) | 261484c | 18,583 | +349.2 ps | +35.6 ps | 0 | 0 | pass |
| `make pnr-tracker` | fl_tracker (reduced) | 4ecde7c | 13,798 | +187.3 ps | +21.5 ps | 0 | 0 | pass |
| `make pnr-home_if` | fl_home_if (reduced) | d10f878 | 18,643 | +27.3 ps | +18.5 ps | 0 | 0 | pass |
| `make pnr-lb_wb` | fl_lb_wb (full, block) | 4ecde7c | 23,015 | +393.6 ps | +32.1 ps | 0 | 0 | pass |
| `make pnr-lb_slot_state` | fl_lb_slot_state (full, block) | 4ecde7c | 11,749 | +1285.7 ps | +32.6 ps | 0 | 0 | pass |
| `make pnr-lb_response` | fl_lb_response (full, block) | 4ecde7c | 6,070 | +486.9 ps | +20.0 ps | 0 | 0 | pass |
| `make pnr-line_buffer` | fl_line_buffer (full, 4 blocks) | | | | | | | never finished. Its blocks `lb_wb`, `lb_slot_state` and `lb_response` were being made again when this was written |
| `make pnr-acc_slots` | fl_acc_slots (full, block) | 3ab6599 | 27,315 | +522.3 ps | +22.0 ps | 0 | 0 | pass, sixth run, with the registered pick requests |
| `make pnr-acc_datapath` | fl_acc_datapath (full, block) | 9110b8d | | | | | | not finished, in global routing when this was written |
| `make pnr-acc_manager` | fl_acc_manager (full, 2 blocks) | | | | | | | never finished with its current blocks |
| `make pnr-monitor` | fl_monitor (reduced) | 4ecde7c | 25,471 | +804.7 ps | +35.3 ps | 0 | 0 | pass |

Each figure comes from `make pnr-NAME` and was read by `make pnr-check`. The
RTL column names the commit whose RTL of the unit the run used. The runs on
261484c, 3ac9f7c and 3ab6599 have the current RTL of their unit (only a new
constant in `fl_pkg` differs), and for the runs on 4ecde7c and d10f878 Yosys
proves the unit equal to the current RTL. The accumulate datapath is a block
run of its own, so that its RAM clocks are balanced inside a small run, and
only `line_buffer` still puts its RAM macros in the flop clock tree. The
Architecture document's Layout section gives the blocks, the equivalence
proofs and the earlier attempts.

## Gate-level checks

`make gls` starts synthesized netlists from unknown state in Icarus and
requires every valid, ready and credit output (at the top also `irq_o`,
`apb_pready_o` and `apb_pslverr_o`) to be known for 2,000 cycles after reset.
`make gls-top-test` runs top-level tests at the reduced sizes on the reduced
top under Verilator, once Yosys has rebuilt it from the Liberty cell functions.

| netlist | target | RTL | result |
|---|---|---|---|
| fl_barrier, fl_egress and fl_tracker, synthesized | `make gls-barrier gls-egress gls-tracker` | 261484c, the current RTL of these units | 4, 8 and 14 control outputs known |
| fl_barrier, fl_egress and fl_tracker, routed | `make gls-routed-barrier gls-routed-egress`, and `gls-routed-tracker` with `GLS_NETLIST=` | their layout runs | 4, 8 and 14 control outputs known. The tracker netlist was taken from its run's work folder before `make pnr-check` read the run |
| reduced top of variant I, 180,131 cells | `make gls-top` | 261484c | 13 control outputs known |
| reduced top of variant I | `make gls-top-test` | 261484c | `int_scalar` and `apb_regs` pass. `make gls-top-test-all` last ran on 1161010 or earlier, without the rows' plusargs: of 74 rows, 68 passed and 6 failed as on RTL at the same sizes |
| reduced top of variant F, 360,251 cells | `make gls-top GLS_VARIANT=F` | f9938c8 | 13 control outputs known |
| reduced top of variant F, 360,251 cells | `make gls-top-test GLS_VARIANT=F` | f9938c8 | `int_scalar`, `fp_ops_sweep` and `acc_recall_sweep` pass against the reference model (300, 1,208 and 804 responses replayed). Their summary lines were not compared with RTL at the same sizes this time |
| reduced top of variant F, 359,898 cells | `make gls-top-test GLS_VARIANT=F GLS_TEST="acc_recall_eight fp_corner"` | e80c68b | `acc_recall_eight` and `fp_corner` pass with the summary and result lines of RTL at the same sizes |

## Known issues

| issue | reason |
|---|---|
| A lane-wise integer fetch takes 9 cycles to its last data beat against the integer target of 8, a lane-wise FP fetch meets its 12 cycles with none to spare, and lane-wise accumulate adds run at most 0.5 requests per cycle on one line | Lane-wise requests carry two operand beats, and lane-wise fetches return two data beats. The latency targets are read as the scalar case |
| Direct FP ops to one line issue at most one every four cycles, even on disjoint bytes. Integer fetches to a hot accumulate line cost two issue cycles each, so the accumulate rate drops below 0.9 when they come more often than every 20 cycles (0.908 with one every 22.8 cycles in `acc_target_hot_line`) | Forwarding carries whole line images, so an FP op must see the previous FP result on its line. An integer op writes back three cycles after issue and an FP op six, so an idle cycle must free the integer op's WB slot |
| Accumulate adds mixed into the distinct-line traffic lower its rate to 0.555 at 2% and 0.523 at 5% of requests, against 0.55 (`mix_distinct_rate +acc_pct=2` and `5`, run by hand). With more than eight lines accumulating, an opening can wait hundreds of cycles (586 in one run of `acc_rand_mix`, which does not print the wait) | Each such add opens and later drains an accumulate slot, and its line is acquired twice. The default mix leaves them out, because accumulate mode has its own target. Victims drain one at a time, about 27 cycles each |
| The barrier unit takes at most one request every four cycles, and its timeouts run late while the fabric withholds SNP credits long enough to fill the wake queue | Its two single-port RAMs run in four-cycle frames shared with the timeout sweeper, and a generation is closed only when its wake has room. No barrier throughput is specified |
| A recall waits up to 8 cycles for the first operation after a grant, so while RSP credits are withheld that operation can lose the line and acquire it again | The cap keeps the recall bound independent of the fabric |
| A header waiting out the retry hold window blocks the ingress queue, resends with a granted credit included, and a credit grant can reach a requester before the RETRY that caused it | The queue is in order, and RETRY flits and grants leave ingress on separate paths, so requesters must accept either order |
| An unordered MON_ARM sent while an earlier MON_DISARM of the same line is in flight can be applied first and then removed, with no wake | The specification leaves unordered monitor requests unordered. The sync model checks no wake for such an ARM, so only `mon_arm_passes_disarm` checks the case |
| In a recall storm with C held, each recall acknowledge after the first can be passed by up to three releases of other lines once C opens, within the specification's limits (`recall_edge_storm_c_held`). The rule that B is held only while the not-held acknowledge queue is full is checked in part, as at least one RACK_NOTHELD outstanding in each cycle a recall waits on B | Writebacks and evictions may hold three of the four C queue places, and more places need more 512-bit storage. The specification gives no depth for the not-held queue, so a hold while it is partly full cannot be seen at the ports |
| The Recall bound count covers cases found by hand, not a proof. Its worst is 78 cycles against RECALL_BOUND = 80 since the accumulate pick grants a cycle after its requests, and it assumes that each stop comes up when its first-op wait ends, though the home interface picks among ready stops round robin. No test builds its cases at the ports | `unit.acc_manager` builds the one-snapshot case (76 cycles). `recall_edge_acc_eight` sees 69 at worst, because no opening add landed in the epoch of a line recalled right after its grant, so the cases may not be reachable at the ports |
| `acc_edge_eight_releases` and `acc_edge_eight_held` (seeds 1 and 2) stop on the bound checker assertion `a_home_recall_clear`, in a sweep of about 25 recalls in consecutive cycles with C ready that follows a round with C held. They are listed known failures. `acc_edge_eight_held` passes on the RTL before the accumulate pick registered its requests | The assertion allows 24 cycles with nothing for acknowledges queued ahead, and the Interface Specification's bound (RECALL_BOUND plus one cycle per acknowledge ahead), checked by `a_recall_bound` and the home model, had not run out when it fired. Whether the assertion's limit or the design is at fault has not been settled |
| While the wake queue is full, BAR_ARRIVE requests wait for room (up to about 1,400 cycles in `meet_bar_timeout_wakes_held`) instead of being answered at once | The Interface Specification says only that timeouts wait for room in the wake queue. The test accepts either behaviour until the specification settles it |
| A home interface stop flop loaded from the current drain state instead of the next is caught by no port test, only by `a_stop_is_drain` and its unbounded proof (`home_stop`). A stop flop without reset was not tried against the proof | Such a stop delays a drain by a cycle, within RECALL_BOUND, and the specification fixes no exact recall time |
| Some rules of the Interface Specification have no test: ERR_COUNT saturation, the wrap of the event counters and the epoch, which error the log keeps when several units report in one cycle, and no new credit grant while three grants wait for RSP | The wraps need 2^32 events or 2^24 grants, and the other two cannot be seen at the ports |
| Four proofs are bounded (tracker order at depth 9, home ownership 12, recall bound 32, egress 12). At those depths the home ownership proof reaches neither a second acquire after a release nor two messages in the C queue, and the egress proof reaches neither a response's full 3-cycle wait nor fetch data's full EGR_ENTRIES + 3. The recall acknowledge rule and four accumulate manager properties (`a_stop_seen_next_cycle`, `a_recall_seen_next_cycle`, `a_release_unseen_clean`, `a_stale_stop_clean`) are checked in simulation only | abc pdr ran 10 to 15 minutes on the bounded proofs without an answer, k-induction of the tracker proof fails on the stream links and the issue history, and each further step costs two to three times the one before. The accumulate manager has no formal harness. Simulation assertions check the C queue order |
| The pipeline model still grants the accumulate pick's action in the cycle of its request, one cycle earlier than the RTL, and `make model` was not run on the current RTL. The Murphi models are cut down and still come close to the five-minute limit under heavy load (288 s and 237 s at a load near 28). The message model cannot show that a recall acknowledge always finds a place in the shared C queue, and the pipeline model has no READ or error ops, accumulates on one line only and has no top-level test for its counterexamples P11 and P12 | Larger models ran past five minutes. P11 and P12 need the manager's internal cycles, and P11 is driven in `unit.acc_manager` |
| The pipeline model keeps every partial row at 0 at rest, so it cannot catch an add that reads the wrong partial row or another partial's value | Six such faults planted in the RTL were each caught by the accumulate tests and `unit.acc_manager`, one by only 14 of 39 runs. The partial-row tests were run against two of the six only |
| The planted-fault table has 34 rows against 30 (17 in control logic), M37 to M39 are caught only by bound checker assertions, and M32 is proved equivalent only at the reduced sizes from an all-zero start, with its nets named by hand in `dv/mutants/proofs.txt` | Rows can only be added, and the first draws gave 13 datapath rows, so four more were drawn. At full size eqy partitioned M32 for 16.5 minutes and proved 318 of 840 partitions in 14 more before it was stopped |
| `make pnr` does not pass. `line_buffer` and `acc_manager` have never finished a run, so the line buffer's own logic and the accumulate manager's own wiring between its two blocks have no routed layout that passes, and `acc_datapath`, the manager's new block, has not finished either. The top level, whose own logic is the reset synchronizer, ties and buffers, has no run. The `acc_manager` parent has no flops of its own, so its port delays are timed from the blocks' clock pins, which may cost hold slack at its inputs | A detailed route of 10,000 to 26,000 cells takes 6 to 9 GB and 40 to 90 minutes here with other runs beside it, and a parent waits for its blocks. Every earlier run of these parents was on a machine whose results were not kept. A top-level parent needs every unit laid out first |
| The hold check of `make synth` fails at the fast corner on flop-to-macro paths from ingress into the tracker's operand RAM | Left to clock tree and hold repair, because the clocks are still ideal there. Every finished layout run with RAM macros ends with positive hold slack |
| The variant I reduced top was checked on 261484c, before the per-lane FP control, whose only trace in variant I is unused input bits of the line buffer (Yosys proves the logic equal). On the current RTL the variant F reduced top ran three top-level tests, not the five of its earlier check, and `make gls-routed` was not run on this machine | The variant F reduced top takes about an hour to synthesize and build under Verilator, and ran beside the layout runs |
| Six runs fail on the reduced top of variant I, on gates and RTL alike: `dr06_distinct_rate`, `r2_5_retry_no_lock`, `reg_reset_values`, `reg_err_codes` and `reg_counters` (seeds 1 and 2). `make gls-top-test-all` ran there only before it passed the rows' plusargs, and has not run on variant F | The six assume the full sizes: 64 trackers for their rates, the 256-cycle barrier clear and the 8-bit barrier field. The product is built at full size only. The Verilator build of the variant F netlist takes 7.8 GB |
| `.ci/run` has not been timed on a quiet machine. Its last run (commit 257d5ec) took 42.2 minutes on eight cores against the aim of 30, and the last two-core run (commit a306485) took 100.9 minutes against the Test Plan's aim of 90 | Both runs shared the machine with layout runs and synthesis, with memory full and swapping. The eight-core run spent 15.6 minutes in `make bins`, 10.9 in `make test` and 10.9 in `make mutants` |
