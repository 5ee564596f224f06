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
| Interface Specification (`doc/interface.rst`), with the C register header `include/fl_amo_regs.h` | Ports, messages, ordering, home protocol, errors, FP and accumulate rules, barriers, monitors, reset, registers |
| Architecture (`doc/architecture.rst`) | Units, pipeline and hazards, RAMs, budgets, synthesis by unit, layout runs and their earlier attempts |
| Design Review (`doc/design_review.rst`) | Review findings with the test or run that covers each |
| Protocol models (`doc/protocol_models.rst`) | Murphi models of the home messages and of the execute pipeline |
| Test Plan (`doc/test_plan.rst`) | Testbench, tests, cover points, proofs, planted faults and what was run |

## Building and testing

The test command is `make test`, and `make` alone runs `make lint`, `make test`
and `make elab`. CI runs `.ci/run`, which installs make, g++, python3, perl,
ccache and python3-venv with apt-get where missing, makes a venv in
`build/fpref_venv` with softfloatpy 1.2.3.post1 from PyPI, and runs the targets
from `lint` to `mutants` below in order, timing each. Verilator 5.052, slang
11.0.0, Yosys 0.69 with read_slang and yosys-abc, SymbiYosys 0.68, Yices 2.7.0
and EQY 3bee46b must be on PATH already (Debian 13 has no slang and older
Verilator and Yosys), or `.ci/run` stops at once. The other tools are Python
3.11, gcc 12.4, ccache 4.11 and, outside CI, rumur 2025.02.02 (Debian package),
Icarus Verilog 13.0 and OpenROAD 26Q2 with ORFS and ASAP7 in `$FLOW_HOME`.
`JOBS` sets how many compiles, tests and proofs run at once (all cores by
default). The Test Plan's introduction shows how to run one test by hand.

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
| `make accuracy`, `regress`, `model`, `synth`, `pnr`, `gls` | Outside CI: BF16 accuracy of accumulate mode over 10,000 reductions, random top-level tests over ten seeds (or the lists of `dv/regress` through `REGRESS_LIST`), the two Murphi models with rumur, and the synthesis, layout and gate-level checks below |

## Measured results

Each figure is a `TARGET` line that the named test prints under `make test`, in
both variants where the feature exists, or the result of `make accuracy`.

| target | requirement | measured | test |
|---|---|---|---|
| buffer-hit integer fetch latency, request flit to response flit | at most 8 cycles | 7 cycles, 9 lane-wise to the last data beat (see Known issues) | `target_int_latency`, `dr08_ordered_hot` |
| buffer-hit FP fetch latency | at most 12 cycles | 10 cycles, 12 lane-wise to the last data beat | `fp_target_latency` |
| integer adds per cycle on one hot line | at least 0.9 | 0.997 in unordered and in ordered streams, and 1.000 from 2,000 to 8,000 cycles after one recall with homes of 20, 100, 140, 150 and 200 cycles | `target_hot_line`, `dr08_ordered_hot`, `hot_line_recall_rate` |
| 8-byte adds per cycle to distinct lines, 100-cycle home | at least 0.55 | 0.574, with no retries | `dr06_distinct_rate` |
| random atomics of every opcode and form to distinct lines, 100-cycle home | at least 0.55 | 0.573 (F), 0.582 (I) | `mix_distinct_rate` |
| accumulate-mode scalar FP32 adds per cycle on one hot line | at least 0.9 | 0.991, and 0.497 lane-wise 64-byte requests (7.96 FP32 adds per cycle) | `acc_target_hot_line` |
| median BF16 error of direct adds over accumulate mode, reductions of 64 to 4,096 terms | at least 4 | 82.5 over 10,000 (20.6 and 0.25 ulp), 89.0 over 512 | `make accuracy`, `make test` |

In the last run of `.ci/run` on all eight cores (commit 8858acb, on a clean
clone with an empty HOME, beside a layout run for its first 17 minutes),
every step passed in 28.1 minutes. `make test` passed 638 runs with no known
failure and `check_log.py` matched 2,980,091 FP results, `make coverage`
counted 99.3% of the RTL's lines and 99.2% of its branches over both
variants, every unit above 90% and no cover point below its minimum, with
two unreachable default arms excluded in `dv/coverage/exclusions.txt`. `make
mutants` caught 33 of the 34 planted faults with their tests and proved M32
equivalent with eqy, waiving none. `make formal` passed all 14 runs. That
run took `make bins` 5.3 minutes, `make test` 4.1 and `make mutants` 18.2,
against the Test Plan's aim of 30 for the whole. On two cores (`taskset -c
0,1`, commit bb137b2, a clean clone with an empty HOME and no other build
on the machine) every step passed in 60.2 minutes with the same counts,
`make bins` taking 15.4 minutes, `make test` 15.5 and `make mutants` 28.0.
Commit bb137b2 differs from 8858acb only in documents and in the port
budget tables, which CI does not read, and later commits change documents
only.

## Synthesis

`make synth` times the whole block with ideal clocks before placement (setup at
the slow corner, hold at the fast one, ABC's area script), and in variant F
writes the full-size port budgets of the layout runs. `syn/config.mk` keeps the
boundaries of the units and of the layout run tops inside them. Both
variants meet 2.5 ns on the current RTL. Variant F was synthesized at
commit 7f02204 and variant I from the RTL of 3f5bc95, which differs only in
`fl_acc_slots.sv`, which variant I does not contain. The Architecture document's Area
and timing section gives the figures by unit and the worst paths.

| variant | cells | flops | macros | area | worst setup slack at 2.5 ns | worst hold slack | run time | target |
|---|---|---|---|---|---|---|---|---|
| F | 674,145 | 66,833 | 70 | 104,034 µm² | +161.2 ps | -1.9 ps | 25 min | `make synth SYN_VARIANT=F` |
| I | 406,767 | 51,082 | 38 | 67,076 µm² | +483.5 ps | -1.9 ps | 15 min | `make synth SYN_VARIANT=I` |

`make synth SYN_SIZES=reduced` synthesizes variant F at the reduced sizes with
the same boundaries for the port budgets of the runs at reduced sizes (9
minutes on a machine shared with other runs).

## Layout

`make pnr` lays the block out with the stock OpenROAD flow in 22 runs of up to
about 25,000 cells, from one `syn/config.mk` and `syn/constraint.sdc`, at
2.5 ns with minimum and maximum delays on every port, and then runs `pnr-check`,
`gls` and `gls-routed`. The line buffer, accumulate manager, FP datapath and
ingress place their largest parts, laid out first, as blocks. Every figure
below was read by `make pnr-check`, which fails a run on negative slack at
either corner, any slew, capacitance, DRC or antenna violation, an unrouted
net, or an unreadable report.

A unit port takes its maximum delays bit by bit from `syn/port_budgets_full.txt`
or, for the runs at reduced sizes, `syn/port_budgets_reduced.txt`. `make synth`
writes them from the whole-block netlist of the same sizes. In that timing
every net from one run to another gets a BUFx2 in front of the receiving run
and 100 ps for the wires and buffers of the top level, late cell delays are
derated by 1.10, and each bit gets the middle of the window between its
arrival and its required time, so the budgets along any path add up to no
more than the cycle. Unit inputs are driven by a BUFx2 and unit outputs drive
4 fF. The minimum delays are 30 ps on inputs and -20 ps on outputs, and the
fabric and home ports of the top keep 500 ps maximum. Two families of paths
have negative slack in that timing at full size, so no budgets can meet them
(-164.2 ps from the accumulate slot block's `acc_trk_slot_mode_o`, and
-159.9 ps from the barrier's `bar_trk_ready_o`, through the tracker's issue
pick and the line buffer into the slot state, and -145.9 ps from the
accumulate datapath's `wb_valid_o` through the WB stage, the line buffer and
the home interface into the slot state). `make synth-budget-check` times the
synthesized module of each run top against its rows with the same derate: 9
of the 15 full-size tops pass and all 6 reduced tops. The Architecture
document's Port budgets section gives the rule and these figures.

No layout run was made from the current RTL and tables. The last column
of the table below gives the commit of each run's RTL and tables. The
`tracker` and `acc_slots` runs were made at commit 3f5bc95. Since then
`fl_acc_slots.sv` works out the same refusal bit outside the per-slot loop,
because `make elab` found a logic loop in the earlier form. Yosys
`equiv_simple` and `equiv_induct` proved the two modules equivalent, but the
synthesized netlist of the `acc_slots` run has 24,973 cells now against
24,603 then. The tables were made again from the synthesis of the current
RTL, and the rows of these two runs moved by up to 116 ps (`acc_slots`) and
26 ps (`tracker`). The other runs were made at commit b6676e1. The RTL of
their units has not changed since, but their rows have moved by up to 121
ps (none for the FP runs, `ingress_beats` and `ingress_decode`). The
`tracker` and `acc_slots` rows were read by `make pnr-check` with `PNR_RUNS`
set to these two runs, and the others come from the reports of their runs
on the machine that made them.

| run | top (sizes) | cells | WNS setup WC | WNS hold BC | DRC | unrouted | result | RTL and tables |
|---|---|---|---|---|---|---|---|---|
| `make pnr-tracker` | fl_tracker (reduced) | 13,578 | +17.0 ps | +16.5 ps | 0 | 0 | pass | 3f5bc95 |
| `make pnr-home_if` | fl_home_if (reduced) | 17,834 | -22.9 ps | +16.0 ps | 0 | 0 | fails on `home_hif_b_i` to `hif_mon_notice_line_o` (6 endpoints) | b6676e1 |
| `make pnr-egress` | fl_egress (full) | 18,134 | +54.1 ps | +9.4 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-acc_slots` | fl_acc_slots (full, block) | 30,207 | -108.1 ps | +20.0 ps | 0 | 0 | fails on 388 endpoints, worst from its flop `read_slot_rd_o` to `acc_trk_slot_snap_o`, which reaches the tracker's issue pick like the first family above (at b6676e1 it failed with -106.4 ps) | 3f5bc95 |
| `make pnr-barrier` | fl_barrier (full) | 9,548 | -45.7 ps | +2.9 ps | 0 | 0 | fails on its flop into `bar_trk_room_o`, which reaches the tracker's issue pick like the first family above | b6676e1 |
| `make pnr-int_alu` | fl_int_alu (full, block) | 24,501 | -225.6 ps | +58.0 ps | 0 | 0 | fails on 513 paths from `alu_line_i` to `alu_result_o` through the 128-bit add, which `make synth-budget-check` met with +35.9 ps under the 1.10 derate before placement with the table of that commit | b6676e1 |
| `make pnr-monitor` | fl_monitor (reduced) | 25,446 | +21.4 ps | +25.7 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-ingress_beats` | fl_ingress_beat_buffer (full, block) | 24,269 | +45.5 ps | +27.1 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-lb_wb` | fl_lb_wb (full, block) | 22,822 | -234.1 ps | +28.9 ps | 0 | 0 | fails on 151 paths from `slot_epoch_i` and its neighbours straight to `lb_egr_rsp_o`, which `make synth-budget-check` met with +21.4 ps under the derate | b6676e1 |
| `make pnr-csr` | fl_csr (full) | 11,594 | +0.7 ps | +30.0 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-lb_slot_state` | fl_lb_slot_state (full, block) | 12,082 | -34.7 ps | +22.7 ps | 0 | 0 | fails on 544 endpoints, from `issue_valid_i` and `fill_slot_i`, the ends of the two families above | b6676e1 |
| `make pnr-fp_lane` | fl_fp_lane (full, block) | 11,430 | +75.7 ps | +50.0 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-lb_response` | fl_lb_response (full, block) | 7,484 | -149.4 ps | +16.0 ps | 0 | 0 | fails on 491 paths from `ex_line_i` straight to `ex_rsp_data_o`, which `make synth-budget-check` met with +31.4 ps under the derate | b6676e1 |
| `make pnr-fp_unit` | fl_fp_unit (full) | 5,682 | +22.8 ps | +45.7 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-ingress_retry` | fl_ingress_retry (reduced) | 2,815 | +29.3 ps | +33.4 ps | 0 | 0 | pass | b6676e1 |
| `make pnr-ingress_decode` | fl_ingress_decode (reduced) | 7,505 | -122.3 ps | +16.0 ps | 0 | 0 | fails on 532 paths, all from inputs straight to outputs (the unit has no flops), worst `req_i` to `unsupported_o`, which `make synth-budget-check` met with +31.4 ps under the derate | b6676e1 |
| `make pnr-ingress_credit` | fl_ingress_credit_return (full) | 43 | +1386.5 ps | +26.1 ps | 0 | 0 | pass, with 500 ps on every port because synthesis flattens it into ingress | b6676e1 |
| `make pnr-fp_datapath` | fl_fp_datapath (full, 8 lane blocks) | 9,320 | -42.7 ps | +28.2 ps | 0 | 0 | fails on 3 paths from `lb_fp_a_i` into the inputs of lane 4, where the lane's own budget leaves the parent's wires too little | b6676e1 |
| `make pnr-ingress` | fl_fabric_ingress (reduced, 1 block) | 18,475 | +218.5 ps | +22.4 ps | 0 | 0 | pass | b6676e1 |

The runs below were made at commit b6676e1 and did not finish.
`acc_datapath` was stopped in global routing, because its detailed route
needs 17 to 20 GB and other runs shared the machine. The repair after global
routing estimated -277.7 ps at `wb_line_write_o`. `acc_manager` needs that
block and was not started. `line_buffer` was still removing overflow in
global routing after 17 extra iterations when these figures were
written, as in its earlier run (see the Architecture document's Runs that do
not pass).

With one budget per port bus (commit 667ebd1 of the old table) nine of ten
runs failed, every one on a path from an input straight to an output (see
the Architecture document's Earlier runs). Runs made before any budgets gave
every unit port 500 ps, which the RTL does not bear out, so their figures no
longer stand.

`make gls-routed-barrier`, `gls-routed-egress` and `gls-routed-tracker` pass on
the routed netlists of these runs, with 5, 8 and 14 control outputs known.

## Gate-level checks

`make gls` starts synthesized netlists from unknown state in Icarus and
requires every valid, ready and credit output (at the top also `irq_o`,
`apb_pready_o` and `apb_pslverr_o`) to be known for 2,000 cycles after reset.
`make gls-top-test` runs top-level tests under Verilator on the reduced top,
rebuilt by Yosys from the Liberty cell functions, and `make gls-top-test-all`
runs every top-level and register row of the variant there. The variant F
rows of the reduced top were run at commit 7f02204, whose RTL is the
current one. The other rows were run at commit 3f5bc95, except the
`gls-top-test-all` row of variant I, which was run at commit 7eee47a. The
RTL has changed since 3f5bc95 only in `fl_acc_slots.sv`, which those
netlists do not contain.

| netlist | target | result |
|---|---|---|
| fl_barrier, fl_egress and fl_tracker, synthesized (9,233, 15,655 and 10,021 cells) | `make gls-barrier gls-egress gls-tracker` | 5, 8 and 14 control outputs known |
| reduced top of variant I, 179,395 cells, 28,815 flops, 18 macros | `make gls-top` | 13 control outputs known |
| reduced top of variant I | `make gls-top-test`, `make gls-top-test-all` | `int_scalar` and `apb_regs` pass. At 7eee47a, of the 102 rows 80 passed and 22 failed, each printing the same lines as RTL at the same sizes, and all 22 pass on RTL at full size (see Known issues) |
| reduced top of variant F, 362,807 cells, 50,341 flops, 18 macros | `make gls-top GLS_VARIANT=F` | 13 control outputs known |
| reduced top of variant F | `make gls-top-test GLS_VARIANT=F` | `int_scalar`, `fp_ops_sweep` and `acc_recall_sweep` pass. Their lines and FP logs were not compared with RTL at the same sizes (at 7eee47a they matched byte for byte) |

`gls-top-test-all` of variant F was not run on the current RTL. The five
`hot_line_recall_rate` rows need requesters 40 to 55, which the reduced sizes
do not have. In the last run of all variant F rows, on older RTL, their
submit loop ran without end and was stopped by a memory limit, and the
test now fails at once with a message instead.

## Known issues

| issue | reason |
|---|---|
| Lane-wise requests miss or just meet the scalar targets: an integer fetch takes 9 cycles to its last data beat against 8, an FP fetch takes its full 12, and accumulate adds reach at most 0.5 requests per cycle on one line. Direct FP ops to one line issue at most one every four cycles, even on disjoint bytes | Lane-wise requests carry two operand beats and their fetches return two data beats, and the latency targets are read as the scalar case. Forwarding carries whole line images, so an FP op must see the previous FP result on its line |
| Integer fetches to a hot accumulate line more often than every 20 cycles take its rate below 0.9. Accumulate adds mixed into distinct-line traffic take that rate below 0.55 (0.523 at 5% of requests), and with more than eight lines accumulating an opening can wait hundreds of cycles | An integer fetch there costs two issue cycles, because its WB slot needs an idle cycle. A mixed add opens and later drains a slot and acquires its line twice, and victims drain one at a time. The default mix leaves such adds out, because accumulate mode has its own target |
| The barrier unit takes at most one request every four cycles. While the fabric withholds SNP credits long enough to fill the wake queue, timeouts run late, and a request that would close a generation goes back to its tracker each time it issues without room (4,764 of 12,373 issues in the barrier unit testbench's backpressure test). Held closes keep their trackers, so once they hold all 64 (192 closes sent while SNP credits were withheld, in a copy of `bar_close_waits_alone` run once) every new request gets RETRY until wakes flow | Its two single-port RAMs run in four-cycle frames shared with the timeout sweeper, and a generation closes only when its wake has room. A sent-back close becomes ready again whenever the barrier unit reports room, and several can then race for one place. No barrier throughput is specified, and the Interface Specification states the RETRY case |
| A recall waits up to 8 cycles for the first operation after a grant, so while RSP credits are withheld that operation can lose the line and acquire it again. In a recall storm with C held, each acknowledge after the first can be passed by up to three releases of other lines once C opens, within the specification's limits | The cap keeps the recall bound independent of the fabric. Writebacks and evictions may hold three of the four C queue places, and more places need more 512-bit storage |
| A header waiting out the retry hold window blocks the ingress queue and resends with a granted credit included, and a credit grant can reach a requester before the RETRY that caused it. A newcomer also waits there while any credit is owed, so if every free tracker is reserved for granted credits whose resends queue behind it, it waits out its whole window before its RETRY lets them in, one window per such newcomer. No test has shown this case. An unordered MON_ARM sent while an earlier MON_DISARM of its line is in flight can be applied first and then removed, with no wake | The ingress queue is in order, and RETRY flits and grants leave it on separate paths, so requesters must accept either order. The specification leaves unordered monitor requests unordered, and only `mon_arm_passes_disarm` checks that case, because the sync model expects no wake there |
| The count behind RECALL_BOUND covers cases found by hand, not a proof. Its worst is 78 cycles against 80. It assumes that all eight recalled lines are accumulating when their first-op waits end and that each stop comes up when its wait ends, although the home interface picks among ready stops round robin. No test reaches those cases at the ports | `unit.acc_manager` builds the one-snapshot case (76 cycles) at the manager's ports. At the top, at most three of eight lines held in the first-op wait got their first add in before the wait ended (`recall_worst_acc_first_op`), eight drains with a snapshot ahead reach 65 cycles (`recall_worst_acc_frame_ahead`), and `recall_edge_acc_eight` has reached 69 |
| Some rules have no check at the ports: ERR_COUNT saturation, the wrap of the event counters and the epoch, which error the log keeps when several units report in one cycle, no new credit grant while three grants wait for RSP, the `sync_info` field of RETRY flits, and B held only while the not-held acknowledge queue is full (checked in part). A home interface stop flop loaded from the current drain state instead of the next is caught only by `a_stop_is_drain` and its unbounded proof (`home_stop`) | The wraps need 2^32 events or 2^24 grants, and the rest cannot be seen at the ports. Such a stop delays a drain by a cycle, within RECALL_BOUND, and the specification fixes no exact recall time |
| Four proofs are bounded (tracker order at depth 9, home ownership 12, recall bound 32, egress 12) and miss some cases, such as a second acquire after a release, a response's full 3-cycle wait or a barrier request issued again after it was sent back (first reached at step 9; a run to depth 11 by hand found no counterexample). The recall acknowledge rule and four accumulate manager properties are checked in simulation only | abc pdr ran 10 to 15 minutes on the bounded proofs without an answer, k-induction of the tracker proof fails on the stream links and the issue history, and each further step costs two to three times the one before. The accumulate manager has no formal harness |
| The Murphi models are cut down. The message model cannot show that a recall acknowledge always finds a place in the shared C queue. The pipeline model has no READ or error ops, accumulates on one line only, never lets another line's request take the accumulate pick and does not reach the pick's drop of a drain for an add in RD. Its counterexamples P11 to P13 have no top-level test, and P12 and P13 each need two rules switched off | Larger models ran past five minutes (`make model` took 39 s and 31 s at a load near 15, 288 s and 237 s before at a load near 28). P11 to P13 need the manager's internal cycles, and P11 is driven in `unit.acc_manager` |
| The planted-fault table has 34 rows against 30 (17 in control logic), M37 to M39 are caught only by bound checker assertions, and M32 is proved equivalent only at the reduced sizes from an all-zero start | Rows can only be added, and the first draws gave 13 datapath rows, so four more were drawn. At full size eqy partitioned M32 for 16.5 minutes and proved 318 of 840 partitions in 14 more before it was stopped |
| `make pnr` does not pass, so release 1.0 is not named. With the port budgets per bit, 10 of the 19 runs made pass and 9 fail: `lb_wb` (-234.1 ps), `int_alu` (-225.6 ps), `lb_response` (-149.4 ps), `ingress_decode` (-122.3 ps), `acc_slots` (-108.1 ps, and -106.4 ps at b6676e1), `barrier` (-45.7 ps), `fp_datapath` (-42.7 ps), `lb_slot_state` (-34.7 ps) and `home_if` (-22.9 ps). With the first table, one budget per bus, the best figures were +41.0 ps for `lb_slot_state` and -15.9 ps for `home_if`, and every other run made with it did worse than now, but that table charged each path from an input straight to an output the budgets of two other paths. `acc_datapath` was stopped in global routing (an estimate of -277.7 ps), `acc_manager` was not started, and `line_buffer` was still removing overflow in global routing, as in its earlier run. The top level (reset synchronizer, ties and buffers) has no run | Two families of paths cannot meet any budgets with 100 ps per crossing and a 1.10 derate: the accumulate slot block's `acc_trk_slot_mode_o` and the barrier's `bar_trk_ready_o` through the tracker's issue pick and the line buffer into the slot state (-164.2 ps and -159.9 ps in the budget timing), and the accumulate datapath's `wb_valid_o` through the WB stage and the line buffer's bank write check into the home interface's grant choice and on into the slot state (-145.9 ps). `acc_slots`, `barrier`, `lb_slot_state` and `acc_datapath` fail on these paths or on flops that feed the same issue pick. Each chain needs a registered boundary in the RTL: the first in the issue path, whose cycles the 8- and 12-cycle fetch latencies leave no room to add to, and the second a bank write check worked out a cycle ahead. Neither was tried. The units without flops (`int_alu`, `lb_response`, `ingress_decode`) and the WB stage lose more to placement and wires on paths from an input straight to an output than the 10% that the derate keeps for them, `home_if` misses on a path from the home's B port straight through to the monitor, and `fp_datapath` on the parent's wires from `lb_fp_a_i` into one lane |
| The hold check of `make synth` fails at the fast corner on flop-to-macro paths from ingress into the tracker's operand RAM | The clocks are still ideal there, so it is left to clock tree and hold repair. Every finished layout run with RAM macros ends with positive hold slack |
| `make gls-routed-barrier` and `gls-routed-egress` were not run on this machine. Of the 168 variant F rows on the reduced top only three were run on the current RTL, and their FP results were not compared with RTL | Their routed netlists come from layout runs of another machine. At 7eee47a the same three rows matched RTL byte for byte, and the other rows were compared by their summary and result lines on older RTL |
| 22 of the 102 variant I rows fail on the reduced top, on gates and RTL alike, and pass on RTL at full size. Eleven are the rows that the Test Plan lists. Of the others, `hot_line_recall_rate` (five rows) needs requesters 40 to 55, `recall_worst_first_op` (two rows) ends at its watchdog with a line never recalled, `cas_sizes:1` gets ST_CAS_FAIL where its expected statuses assume no RETRY, and `recall_storm_c_held:1` to `:3` leave 625 to 938 requests open after 200,000 cycles (with three rounds instead of the default every request ends, at about 46 cycles a request and 396 RETRY for 480 requests). The variant F rows were last run on older RTL, when 20 of 168 failed the same way. With 4 line slots every probe of `fp_dr17_int_beside_fp` waits for a grant of its line, so that test checks DR-17 at full size only | The tests assume the full sizes (64 trackers, 32 line slots, eight accumulate slots, 256 requesters, the 8-bit barrier field). With 8 trackers unordered requests are retried far more often. Whether the retry hold window of 64 cycles sets the pace of `recall_storm_c_held` there was not looked into. The product is built at full size only |
