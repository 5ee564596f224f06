# Flufftail-AMO

Flufftail-AMO executes atomics at one home slice of a coherent mesh. It takes
unique ownership of each target line from the home, runs the atomic on its own
copy in a 32-line buffer, answers the requester with a per-line commit sequence
number and gives the line back when the home recalls it or the buffer needs
room. It also holds 256 barriers and 1,024 address monitors, whose wakes
leave on the fabric's SNP channel. It is written in SystemVerilog for one
clock (the fabric clock, 400 MHz target on ASAP7) and one active-low reset.

There are two builds of the top `fl_amo` with the same ports, selected by
its parameter `HAS_FP`. Variant F (`HAS_FP=1`) has every unit. Variant I
(`HAS_FP=0`) is for CPU-only parts. It leaves out the FP datapath and
accumulate mode, answers FP, accumulate and DRAIN requests with
ST_ERR_UNSUPPORTED, and reads FTZ, DRAIN_FLAGS and STICKY as zero.

```
            fabric                                             home
  REQ ──► ┌──────────┐ alloc ┌─────────┐ acquire ┌───────────┐ A ──►
  DAT ──► │ ingress  ├──────►│ tracker ├────────►│ home      │ ◄── B
          │ checks,  │       │ 64      │ ◄───────┤ interface │ C ──►
          │ retry    │       │ chains  │  grant  │ 32 slots  │ ◄── D
          └────┬─────┘       └────┬────┘         └─────┬─────┘ E ──►
     RETRY,    │             issue│                    │ fill, release
     errors    │                  ▼                    ▼
          ┌────▼─────┐  WB  ┌──────────────────────────────┐
  RSP ◄── │ egress   │◄─────┤ line buffer: IS RD EX/F1-F4 WB│
  DATo◄── │ reserved │      │ 32 x 512 data RAM, int ALU,   │
  SNP ◄── │ entries  │      │ FP lanes (variant F)          │
          └────▲─────┘      └──────┬───────────────────────┘
               │ wakes             │ sync requests, commits
          ┌────┴─────────────────────▼─┐
          │ barriers (256), monitors    │   APB4 ──► registers ──► irq
          │ (1,024 in 256 x 4 sets)     │
          └────────────────────────────┘
```

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | Interface Specification: ports, messages, ordering, home protocol, errors, FP and accumulate rules, barriers, monitors, reset, registers |
| `doc/architecture.rst` | Microarchitecture: units, pipeline and hazards, RAMs, budgets |
| `doc/design_review.rst` | Design review table with the test or run that covers each finding |
| `doc/protocol_models.rst` | Murphi models of the home messages and of the execute pipeline |
| `doc/test_plan.rst` | Testbench, tests, cover points, proofs, planted faults and what was run |
| `include/fl_amo_regs.h` | C register header |

## Repository layout

| folder | content |
|---|---|
| `rtl/` | RTL, `fl_amo_f.f` (variant F) and `fl_amo_i.f` (variant I, built with `-GHAS_FP=0`). The two lists hold the same files |
| `rtl/prim/` | Reset synchronizer, FIFO, arbiter and the RAM wrappers |
| `rtl/chk/` | Bound checker modules with concurrent assertions, listed in `fl_chk.f`, and the cover modules of the FP datapath, accumulate manager and barrier unit, listed in `dv/coverage/cover.f` |
| `dv/unit/` | Unit testbenches of the tracker, line buffer, integer ALU, FP datapath, accumulate manager, barrier unit and monitor unit with its table |
| `dv/fpref/` | Checks of the C FP reference against softfloatpy and exact rationals |
| `dv/tb/`, `dv/model/`, `dv/tests/` | Top-level testbench, reference model and tests |
| `dv/mutants/` | Planted-fault table and its scripts |
| `dv/accuracy/` | BF16 accuracy check of accumulate mode against exact rationals |
| `dv/coverage/`, `dv/regress/`, `dv/gls/` | Coverage report and exclusions, the long random regression, gate-level reset checks |
| `formal/` | SymbiYosys proofs and their harnesses |
| `model/` | Murphi models |
| `syn/` | OpenROAD flow configuration for ASAP7, synthesis and layout runs |
| `.ci/run` | The CI script |

## Building and testing

The test command is `make test`, and `make` alone runs `make lint`, `make
test` and `make elab`. CI runs `.ci/run`, which installs softfloatpy into a
venv and then calls `make lint`, `make fpref`, `make bins`, `make test`,
`make elab`, `make coverage`, `make formal` and `make mutants` in that order.
Each step prints one `time:` line with its elapsed seconds and the CPU
seconds of its processes, and the run ends with its total.

| target | what it does |
|---|---|
| `make fpref` | Builds the C FP reference and checks it against softfloatpy (FP16, FP32, FP64 add, one million random pairs per format in five modes), exact rationals (BF16, narrowing, FTZ, min and max) and the written cases in `dv/tests/cases` |
| `make lint` | Verilator `-Wall` and slang on both variants. Waivers are in `rtl/lint_waivers.vlt` and in the source, each with its reason |
| `make bins` | Builds the unit testbenches, the FP datapath vectors and the top-level testbench of both variants without running them. CI calls it as `make -j$(nproc) bins`, so that every C++ compile shares one job server, and the later steps reuse the binaries |
| `make test` | Builds the unit testbenches and the top-level testbench for both variants, runs every test with assertions on from random initial state, and prints `N passed, N failed`. It then checks every FP result of the top-level replays with `dv/fpref/check_log.py`: FP16, FP32 and FP64 against softfloatpy, and BF16 and the narrowing of accumulate mode against exact rationals |
| `make elab` | Yosys with read_slang on both variants: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Merges the coverage files of the `make test` runs and fails below 90% of the lines or branches of a unit, or when a cover point of `doc/test_plan.rst` is below its minimum. The simulation builds always count coverage, so `make test` writes the files (`build/cov`). When that folder holds no file, `make coverage` runs `make test` first |
| `make formal` | SymbiYosys proofs of `formal/` at the small table sizes of `fl_pkg` (`FL_FORMAL_SIZES`) and a cover run beside each bounded proof, one result line per run with its engine and depth. A cover run fails when any of its covers is not reached. The test plan lists the properties and covers |
| `make mutants` | Runs the tests of `dv/mutants/table.tsv` on the binaries of `make bins`, where they must pass, then plants each fault of the table (deliberate test bugs) in a copy of the design and runs its test, which must fail. A survivor listed in `dv/mutants/proofs.txt` must pass its equivalence proof (`dv/mutants/prove.sh`, with eqy), and at most two survivors may be waived in `dv/mutants/waivers.txt`, each with its reason |
| `make accuracy` | Runs the BF16 accuracy test of accumulate mode over 10,000 reductions (`ACCURACY_REDUCTIONS`) and checks the median error ratio against exact rationals (outside CI; `make test` runs 512 reductions) |
| `make regress` | Runs the random top-level tests of both variants over ten seeds (300 runs, three at a time) and checks their FP results as `make test` does (outside CI). `REGRESS_FIRST_SEED` moves the seeds, and `REGRESS_LIST=dv/regress/long_tests.txt REGRESS_FP_CHECK=0` runs long integer backpressure, reset and recall storm tests instead. The `dv/regress/stress_*.txt` lists run the random tests with output credits withheld, many lane-wise requests, or accumulate lines drained by recalls |
| `make model` | Runs the two Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis and timing at the slow corner of variant F, or of variant I with `SYN_VARIANT=I`, with a table by unit and the ten worst paths (outside CI) |
| `make pnr` | Every layout run of `syn/pnr.mk` on ASAP7 in turn, then `make pnr-check`, `make gls` and `make gls-routed` (outside CI). `make pnr-NAME` makes one run |
| `make pnr-check` | Reads the sign-off report of each run and fails on any violation (`syn/check_pnr.py`) |
| `make gls` | Gate-level reset check in Icarus of the synthesized netlists of three units and of the reduced top of each variant, and a few top-level tests on each synthesized reduced top under Verilator (`make gls-top-test`, with `GLS_VARIANT=F` for variant F). `make gls-routed` checks the three units' routed netlists |

### Tools

The versions below are those we run.

| tool | version | used by |
|---|---|---|
| Verilator | 5.052 | `lint`, every simulation build, `gls-top-test` |
| slang | 11.0.0 | `lint` |
| Yosys with read_slang, and its yosys-abc | 0.69 | `elab`, `formal`, the proofs of `mutants`, `gls-top-test` |
| SymbiYosys with Yices | SBY 0.68, Yices 2.7.0 | `formal`, the proofs of `mutants` (through eqy) |
| EQY | 3bee46b | the proofs of `mutants` |
| Python 3 with venv, softfloatpy from PyPI | 3.11, 1.2.3.post1 | `fpref`, `test`, `regress` |
| gcc, make, perl, ccache | gcc 12.4, ccache 4.11 | C++ builds, the FP reference, the mutant draw |
| rumur | 2025.02.02 | `model` |
| Icarus Verilog | 13.0 | `gls` |
| OpenROAD and ORFS with ASAP7, in `$FLOW_HOME` | OpenROAD 26Q2 | `synth`, `pnr`, `gls` |

`.ci/run` installs make, g++, python3, perl and ccache with apt-get when any
of them is missing, and python3-venv when Python has no `ensurepip`. It then
makes a fresh venv in `build/fpref_venv` and installs softfloatpy
1.2.3.post1 there from PyPI. Verilator, slang, Yosys with yosys-abc,
SymbiYosys, EQY and Yices must already be on PATH, and `.ci/run` stops at once
when one is missing. The Debian 13 packages are older (Verilator 5.032,
Yosys 0.52 without read_slang) and slang has none, so these are installed
from their own releases. The other tools of the table are not needed by
`.ci/run`.

To call the targets by hand, make the same venv once. The Makefile takes its
Python for the FP checks whenever it exists (`FPREF_PYTHON`). Note that
`make clean` removes it with the rest of `build/`.

```
python3 -m venv build/fpref_venv
build/fpref_venv/bin/pip install softfloatpy==1.2.3.post1
```

The simulation builds compile through ccache when it is installed, with the
cache in `build/ccache`. `make -j N bins` shares N jobs among all the C++
compiles, and without `-j` each build runs `JOBS` jobs. `JOBS` defaults to
the core count that `nproc` gives, and it also sets how many tests, FP
reference checks, proofs and planted copies run at once. On a shared machine
give it a small value (`make test JOBS=2`).

### Building one variant and running one test

Each binary has its own target, so one variant or one unit testbench can be
built alone. The FP datapath testbench also reads the vectors that
`gen_vectors.py` writes for each seed of its `seeds.txt` (1 and 5).

```
make JOBS=2 build/top_f/Vfl_tb                 # top level, variant F
make JOBS=2 build/top_i/Vfl_tb                 # top level, variant I
make JOBS=2 build/unit_int_alu/Vfl_int_alu_tb  # one unit testbench
make JOBS=2 build/unit_fp_datapath/Vfl_fp_datapath_tb \
  build/unit_fp_datapath/vectors_s1.txt build/unit_fp_datapath/vectors_s5.txt
```

`dv/run_tests.py` runs every listed run whose label contains the text of
`--only`. A top-level run is labelled `<test>.<variant>.s<seed>` after its
row in `dv/tests/*_tests.txt`, and a unit run `unit.<unit>.s<seed>` after
the unit's `seeds.txt`. A run can also be started by hand with the plusargs
that `run_tests.py` gives it. `+trace` prints the testbench's trace.

```
python3 dv/run_tests.py --only int_scalar.F --jobs 1
python3 dv/run_tests.py --only unit.int_alu --jobs 2
build/top_i/Vfl_tb +verilator+rand+reset+2 +verilator+seed+1 +test=int_scalar +seed=1
```

### Reading the results

`run_tests.py` prints one line per check of a run, `PASS`, `FAIL` or
`KNOWN` (a run listed in `dv/tests/known_failures.txt`), then every
`TARGET` line of the runs with its measured value, limit and verdict, and
last `known failures: N` and `N passed, N failed`. It exits with an error
when anything failed that is not listed. The output of each run is kept in
`build/logs/<label>.log`, its coverage in `build/cov/<label>.dat` and the
FP results of a top-level run in `build/fplog/<label>.txt`. `make test`
empties `build/fplog` first and checks it with `check_log.py` at the end.
After single runs the same check can be made by hand
(`build/fpref_venv/bin/python dv/fpref/check_log.py build/fplog`). Note that
it then also reads the logs that earlier runs left there, and that it fails
on a folder without logs.

`make lint`, `make elab`, `make fpref` and `make formal` end with one line
(`formal: clean`) and exit with an error on any failure. `make formal`
prints a line per run before it, for example
`formal: PASS tracker.proof (abc bmc3, bounded, depth 9, 46 s)`.

## Features in this build

- Fabric ingress with link credits, request checks, the retry hold window,
  owed credits granted in first-come order of requesters and the
  per-requester count that keeps ordered streams in order across a retry.
- 64 trackers with same-line chains, ordered streams and an oldest-first pick.
- Home interface with up to 64 acquires in flight, grants written on
  acceptance with the grant ack in the same cycle, LRU eviction, recalls
  within the specification's bound and per-line order on C.
- 32-line atomic buffer with the IS, RD, EX, WB pipeline and forwarding by
  slot, so integer atomics to one line issue every cycle. FP ops run F1 to
  F4 in place of EX, and ops on one line reach WB in issue order.
- Integer atomics in fetch and store forms (add, clear, exclusive-or, set,
  signed and unsigned min and max, swap, compare-and-swap up to 16 bytes) on
  scalars and lane-wise under a byte mask, READ of 1 to 64 bytes, poison and
  grant errors, commit sequence numbers.
- FP atomics in variant F: add, minimum, maximum, minimumNumber and
  maximumNumber in FP64, FP32, FP16 and BF16, scalar and lane-wise, five
  rounding modes, subnormals, per-format flush-to-zero, canonical NaNs and
  exact flags, on eight FP64 lanes that split into FP32, FP16 and BF16
  elements. Fetch forms return the flags, store forms set the requester's
  sticky flags.
- Accumulate mode in variant F: eight accumulate lines holding FP16 and BF16
  as FP32 and FP32 as FP64 in four interleaved partials, combined in a fixed
  tree and rounded once on READ, DRAIN, recall, eviction or a change of mode.
  Every drain takes a commit sequence number, and combine flags go to the
  response or to DRAIN_FLAGS.
- 256 barriers with generations, up to 1,024 participants, timeouts swept in
  the background and barrier wakes multicast on SNP.
- 1,024 address monitors in 256 sets of four in a RAM, with watched bits per
  owned line, wakes on commits and home-write notices, and broadcast wakes on
  set overflow or a full queue.
- Egress with reserved response entries, credit grants that only reach their
  own requester, and wakes on SNP.
- APB4 registers with modes, per-format FTZ, sticky flags per requester,
  DRAIN_FLAGS, the error log with its interrupt, FEATURES and status
  counters. Reads return the state of their access cycle.

## Measured results

The figures come from `make test`, in both variants where the feature
exists. The test that measured each one is named in its row, and the BF16
accuracy figure comes from `make accuracy`.

| target | requirement | measured | test |
|---|---|---|---|
| buffer-hit integer fetch latency, request flit to response flit | at most 8 cycles | 7 cycles | `target_int_latency`, `dr08_ordered_hot` |
| integer adds per cycle on one hot line, unordered stream | at least 0.9 | 0.997 | `target_hot_line` |
| integer adds per cycle on one hot line, ordered stream | at least 0.9 | 0.997 | `dr08_ordered_hot` |
| 8-byte adds per cycle to distinct lines, 100-cycle home | at least 0.55 | 0.574 (no retries at that load) | `dr06_distinct_rate` |
| random atomics of every opcode and form per cycle to distinct lines, 100-cycle home | at least 0.55 | 0.573 (F), 0.582 (I) | `mix_distinct_rate` |
| buffer-hit integer fetch latency, lane-wise (last of two data beats) | at most 8 cycles, read here as the scalar case | 9 cycles (see Known issues) | `target_int_latency` |
| buffer-hit FP fetch latency, scalar | at most 12 cycles | 10 cycles | `fp_target_latency` |
| buffer-hit FP fetch latency, lane-wise (last of two data beats) | at most 12 cycles | 12 cycles | `fp_target_latency` |
| accumulate-mode scalar FP32 adds per cycle on one hot line | at least 0.9 | 0.991 | `acc_target_hot_line` |
| lane-wise 64-byte accumulate requests per cycle on one hot line | none | 0.497 (7.96 FP32 adds per cycle) | `acc_target_hot_line` |
| median BF16 error, direct adds over accumulate mode, 10,000 reductions of 64 to 4,096 terms | at least 4 | 82.5 (20.6 and 0.25 ulp) | `make accuracy` |
| the same on 512 reductions | at least 4 | 89.0 | `make test` |

`make coverage` counts 99.1% of the RTL's lines and 99.6% of its branches
over both variants, with every unit above 90% and every cover point of the
test plan at its minimum. `make formal` passes nine proofs, five of them
unbounded and four bounded at the depths the test plan gives, and a cover
run beside each bounded proof and the beat buffer proof that shows which of
its events the depth reaches.

Synthesis (`make synth SYN_VARIANT=F` and `SYN_VARIANT=I`, ORFS on ASAP7 with
the area script of ABC, slow corner, ideal clocks, before placement) of the
whole block gave these figures. The table by unit and the worst paths are in
the architecture document.

| variant | commit | cells | flops | macros | area | worst setup slack at 2.5 ns | run time |
|---|---|---|---|---|---|---|---|
| F | 6653b0e, with the earlier `fl_home_release.sv` | 651,068 | 64,879 | 70 | 101,168 µm² | +324.6 ps | 61 min |
| I | 6653b0e | 402,556 | 50,858 | 38 | 66,320 µm² | +477.9 ps | 26 min |

Both variants meet 2.5 ns before placement with more than the 250 ps set
aside for wires. The variant F run was made on a merge that was not kept in
the history. Its RTL is that of 6653b0e (the registered accumulate stop and
the reordering C queue) apart from `fl_home_release.sv`, whose later form
only regroups the sum of queued evictions, and Yosys proves the two forms
equal (`equiv_make`,
`equiv_simple` and `equiv_induct`, all 4,368 cells proven). The RTL of
6653b0e is that of 4ecde7c. The worst path of variant F now runs from the
manager's slot line flops into its slot holds (+324.6 ps), and the stop
port leads only to its own flop in the manager. The worst path of variant I
runs from the tracker valids into the acquire table (+477.9 ps). Both runs shared the machine with layout
runs and other builds. No placement or routing of the whole block has been
run.

The synthesis, layout and gate-level figures of this README were made on the
RTL of 4ecde7c or earlier. Since then the RTL has had a clean-up that keeps
its logic: named widths in place of literal ones, one statement per line in
the FP lane, an explicit enable on the `late_q` stages of the accumulate
datapath and an elaboration check in `fl_ram_1r1w`. Yosys proves every
changed module equal to its form at 4ecde7c (`equiv_make`, `equiv_simple`
and `equiv_induct`, flattened for `fl_csr`, `fl_fp_lane`, `fl_fp_widen`,
`fl_ram_1r1w` and `fl_home_release`, and module by module with the
submodules as opaque cells for the rest). In `fl_acc_datapath` the `late_q`
flops are left out of the pairing and `equiv_simple -seq 6` proves all
3,566 cells, because `equiv_induct` cannot see through the opaque FP cell.

Three later changes alter logic and are not in the synthesis or gate-level
figures above. The accumulate manager loads its holds from the state before
the pick's action (DR-32 of the design review) and grants recall drains in
the order of the lines' recalls from an age matrix (DR-34), and ingress
decode clears the fields that DRAIN, barrier and monitor requests ignore
(DR-33). `make synth` has not been run on them, because the
variant F run takes about an hour and did not fit beside the layout runs. The synthesis step of the
`acc_slots` layout run alone gives the slot logic +540.3 ps before the
holds change, +566.1 ps after it and +635.6 ps with the age matrix (27,112
cells, up from 22,434), as the architecture document's Holds and Recall
bound sections say.

## Layout runs

The block is far too large to route whole on this machine, so `make pnr`
lays it out in 21 runs of up to about 25,000 cells with the stock OpenROAD
flow on ASAP7, from one `syn/config.mk` and one `syn/constraint.sdc`. Small
units run whole, and the tracker, home interface and monitor at the reduced
sizes of `fl_pkg` (`FL_REDUCED_SIZES`). The line buffer, the accumulate
manager, the FP datapath and ingress are too large even so. Their largest
parts are laid out first in runs of their own and then placed in the unit
as blocks. The architecture document lists the runs, their blocks and their
constraints. `make pnr-check` (`syn/check_pnr.py`) fails on negative setup or
hold slack at either corner, any slew or capacitance violation, unrouted
net, DRC or antenna violation, and on any report it cannot find or read.

| run | top (sizes) | cells | WNS setup WC | WNS hold BC | DRC | unrouted | result |
|---|---|---|---|---|---|---|---|
| `make pnr-barrier` | fl_barrier (full) | 9,531 | +1204.2 ps | +3.2 ps | 0 | 0 | pass |
| `make pnr-csr` | fl_csr (full) | 11,570 | +806.2 ps | +32.3 ps | 0 | 0 | pass |
| `make pnr-egress` | fl_egress (full) | 18,721 | +833.3 ps | +5.7 ps | 0 | 0 | pass, second run |
| `make pnr-int_alu` | fl_int_alu (full, block) | 19,435 | +21.7 ps | +52.8 ps | 0 | 0 | pass |
| `make pnr-fp_unit` | fl_fp_unit (full) | 5,647 | +438.4 ps | +36.9 ps | 0 | 0 | pass |
| `make pnr-fp_lane` | fl_fp_lane (full, block) | 11,191 | +482.1 ps | +42.4 ps | 0 | 0 | pass, made again on this machine with the same figures |
| `make pnr-fp_datapath` | fl_fp_datapath (full, 8 lane blocks) | 9,399 | +59.7 ps | +8.7 ps | 0 | 0 | fails on one max-slew violation (331.6 ps against 320 ps): the input buffer of `lb_fp_ctrl_i[11]` drives all eight lane blocks. First finished run |
| `make pnr-ingress_retry` | fl_ingress_retry (reduced) | 2,793 | +830.6 ps | +26.8 ps | 0 | 0 | pass |
| `make pnr-ingress_decode` | fl_ingress_decode (reduced) | 5,843 | +529.4 ps | +20.1 ps | 0 | 0 | pass |
| `make pnr-ingress_beats` | fl_ingress_beat_buffer (full, block) | 24,126 | +877.2 ps | +31.7 ps | 0 | 0 | pass, with the beats in two banks |
| `make pnr-ingress_credit` | fl_ingress_credit_return (full) | 44 | +1381.5 ps | +34.7 ps | 0 | 0 | pass |
| `make pnr-ingress` | fl_fabric_ingress (reduced, 1 block) |  |  |  |  |  | not finished. It passed floorplanning and the power grid with its block and was in placement when this was written |
| `make pnr-tracker` | fl_tracker (reduced) | 13,798 | +187.3 ps | +21.5 ps | 0 | 0 | pass |
| `make pnr-home_if` | fl_home_if (reduced) | 18,643 | +27.3 ps | +18.5 ps | 0 | 0 | pass, third run, with the reordering C queue. The worst path is the stop flop to `hif_acc_stop_o` against the 160 ps stop budget that the run's SDC still had |
| `make pnr-lb_wb` | fl_lb_wb (full, block) | 23,015 | +393.6 ps | +32.1 ps | 0 | 0 | pass, second run, at 15% utilization for its 7,901 ports |
| `make pnr-lb_slot_state` | fl_lb_slot_state (full, block) | 11,749 | +1285.7 ps | +32.6 ps | 0 | 0 | pass |
| `make pnr-lb_response` | fl_lb_response (full, block) | 6,070 | +486.9 ps | +20.0 ps | 0 | 0 | pass |
| `make pnr-line_buffer` | fl_line_buffer (full, 4 blocks) |  |  |  |  |  | not finished. It passed floorplanning and the power grid with its four blocks and was in placement when this was written |
| `make pnr-acc_slots` | fl_acc_slots (full, block) | 26,010 | -17.2 ps | +19.7 ps | 0 | 0 | fails setup on 34 endpoints, fourth run, with the registered stop: from the stop flops through the slot pick into the tracker holds. The third run, with the stop straight from the port, missed by 46.2 ps |
| `make pnr-acc_manager` | fl_acc_manager (full, 1 block) |  |  |  |  |  | not finished, in detailed routing when this was written. After global routing and its repair the estimates were -81.2 ps setup on 267 endpoints into the datapath's F1 hold flops and -251.0 ps hold at the write data pins of the partial-sum RAM macros |
| `make pnr-monitor` | fl_monitor (reduced) | 25,471 | +804.7 ps | +35.3 ps | 0 | 0 | pass |

Each figure comes from `make pnr-NAME` for its run and was read by `make
pnr-check`. 16 of the 21 runs pass it, and `make pnr` as a whole does not
pass yet (see known issues). The RTL of every unit that was laid out is
that of 4ecde7c, which Yosys proves equal to the current RTL (see Measured
results), apart from `fl_home_if`, whose run was made on commit d10f878
(see below). The runs were made in clones of main at several commits, which
differ in `syn/` only where this list says so:

- On the machine of the latest runs none of the earlier results were left,
  so `fp_lane` was made again (from commit 60a1271, same figures) as the
  block of `fp_datapath`. `fp_datapath` (commit 60a1271) was stopped in
  detailed routing once to free memory and then resumed from its global
  route. It finished with every net routed, no DRC violation and positive
  setup and hold slack at both corners, and fails `make pnr-check` only on
  `input1095`, the input buffer of `lb_fp_ctrl_i[11]`, a BUFx5 whose net
  reaches all eight lane blocks (331.6 ps slew against the 320 ps limit).
  `syn/config.mk` now gives this run a slew margin of 20%, so that its
  repairs aim below the limit. No run has been made with it yet.
  `ingress_beats` was stopped in detailed routing for memory, resumed, and
  paused again to give the CPU to the runs above. It does not count as an
  attempt.
- `acc_manager` (commit 312adde) was resumed from floorplanning with the
  fourth `acc_slots` run as its block. After global routing and its repair
  the estimates were -81.2 ps setup on 267 endpoints, into the F1 hold
  flops of the accumulate datapath (`f1_held_q`), and -251.0 ps hold at the
  write data pins of the partial-sum RAM macros, which repair could not
  fix. Both point to the clock reaching the RAM macros late against the
  flops around them. Its detailed route took 13.4 GB and was still running
  when this was written.
- The third `home_if` run has the reordering C queue (commit d10f878, whose
  `fl_home_release.sv` Yosys proves equal to the current one) and the SDC of
  that commit, which still gave the stop output 160 ps. The worst path is
  that output, with 27.3 ps to spare. The current SDC gives it 500 ps,
  which only loosens that path.
- The fourth `acc_slots` run (commit 312adde, the registered stop and the
  current SDC) had +103.3 ps of setup slack after clock tree synthesis but
  -17.2 ps after routing, on paths from the manager's stop flops through the
  slot pick into the tracker holds.

- `int_alu`, `lb_slot_state`, `lb_response` and `fp_lane` ran with the
  accumulate stop budget at 200 ps, before it became 160 ps. None of them
  has that port. Every run was made before the budget was removed, and of
  the units above only `home_if` and `acc_slots` have the port.
- `home_if` was first made before the stop had a budget of its own and,
  timed again against the 200 ps budget, missed it by 115.8 ps, because the
  port came through a decode of the heavily loaded slot state flops. Its
  second run has the stop flop and meets the 160 ps budget with 21.8 ps to
  spare. The path is 91 ps from clock to output, an inverter and the output
  buffer.
- `lb_wb` first stopped in pin placement: its 7,901 ports need a die
  perimeter of 759 µm with pins two tracks apart, and its core at 40%
  utilization gave 286 µm. At 15% with its pins one track apart it passes.
- The first `egress` run stopped in clock tree synthesis, when hold repair
  reached its buffer limit on 3,258 endpoints, most of them fed by inputs
  that the old port delays timed against an ideal clock edge.
- The first `tracker` run, at 40% utilization, stopped in macro placement
  because the rows of its operand RAM macros reached past the top of the
  core. At 25% the run passes. One run at 25% was stopped during routing
  and another was killed when the machine ran out of memory. Neither
  counts as an attempt.
- The first `acc_slots` run failed setup by 196 ps after placement on paths
  from `hif_acc_stop_i` and was stopped, and the budget of that port was
  changed. The second, with 200 ps on the home interface side, failed setup
  on the same paths by 30.9 ps. The third, with 160 ps, failed by 46.2 ps,
  again only on paths from `hif_acc_stop_i` into the slot holds.
- `ingress_beats` was made as a flat run before it became a block, and was
  stopped in detailed routing with 578 violations left in its second pass.
  Two later runs were killed for memory or stopped. The run with the beats
  in two banks passes.

`make gls` simulates synthesized netlists in Icarus with the platform's cell
models and our RAM macro models, every flop starting unknown, and requires
every valid, ready and credit output (at the top also `irq_o`,
`apb_pready_o` and `apb_pslverr_o`) to be known in each of the 2,000 cycles
after reset. For the tracker the checked outputs are its valids, the free
tracker count it returns to ingress and the slot waiting flags.

`make gls-top` and `make gls-top-test` take the reduced top of variant I,
or of variant F with `GLS_VARIANT=F`, and `make gls` runs both variants.
`make gls-top-test` runs top-level tests on the synthesized reduced top in
the top-level testbench under Verilator, which cannot read the cell models,
so Yosys first rebuilds the netlist from the cell functions of the Liberty
files. It runs `int_scalar` and `apb_regs` in variant I, and `int_scalar`,
`fp_ops_sweep` and `acc_recall_sweep` in variant F, unless `GLS_TEST` names
others (`GLS_TEST="rand_traffic:2 reg_busy"`, with plusargs after the seed as
in `rand_traffic:7002:+hdr_lag_pct=60`). `make gls-top-test-all` runs
every row of the variant, with its plusargs, in `dv/tests/top_tests.txt` and
`dv/tests/reg_tests.txt`, and in variant F also those of
`dv/tests/fp_tests.txt`. The testbench is built with `FL_REDUCED_SIZES`, and
the register tests take the width of STICKY_SEL from `fl_pkg` (4 bits for the
16 requesters of the reduced sizes, against 8 in the product). A netlist
synthesized in another checkout is taken as it is with `GLS_NETLIST=`, and
the flow is then not called. Through the flow it would be synthesized again
whenever the sources here are newer than its results.

The two reduced tops differ mostly in the FP datapath, which keeps its full
size in variant F. Their figures are below, with two Verilator jobs on the
shared machine.

| figure | variant I | variant F |
|---|---|---|
| cells after synthesis | 187,000 | 362,927, with 18 `fakeregfile_64x64` macros |
| flattened netlist | 346,000 gates, 28,800 flops | 706,000 gates, 49,894 flops |
| Icarus reset check (`make gls-top`) | not recorded | 7.0 minutes, 3.6 GB |
| Yosys rebuild of the netlist | not recorded | 3.5 minutes, 4.0 GB |
| Verilator build | 5 to 9 minutes, 3.8 GB | 17.8 minutes, 7.8 GB |
| one test on gates | up to 43 s (`rand_retry_storm`, seed 2) | 5 s (`int_scalar`) to 34 s (`acc_recall_eight`) |

| netlist | check | result |
|---|---|---|
| reduced top of variant I, synthesized (`make gls-top`) | 13 control outputs | known after reset |
| reduced top of variant I, synthesized (`make gls-top-test`) | `int_scalar` and `apb_regs`, seed 1 | pass (`int_scalar` replays 300 responses against the model) |
| reduced top of variant I, synthesized (`make gls-top-test-all`, when 74 rows of variant I were listed; 88 are listed now) | 74 runs of 58 tests | 68 pass, 6 fail as on RTL at the same sizes |
| reduced top of variant F, synthesized (`make gls-top GLS_VARIANT=F`) | 13 control outputs | known after reset |
| reduced top of variant F, synthesized (`make gls-top-test GLS_VARIANT=F`) | `int_scalar`, `fp_ops_sweep` and `acc_recall_sweep`, seed 1 | pass, with the summary lines and FP results of RTL |
| reduced top of variant F, synthesized (`make gls-top-test GLS_VARIANT=F GLS_TEST="acc_recall_eight fp_corner"`) | `acc_recall_eight` and `fp_corner`, seed 1 | pass, with the summary lines and FP results of RTL |
| `fl_barrier`, synthesized (`make gls-barrier`) | 4 control outputs | known after reset |
| `fl_egress`, synthesized (`make gls-egress`) | 8 control outputs | known after reset |
| `fl_tracker`, synthesized (`make gls-tracker`) | 14 control outputs | known after reset |
| `fl_barrier`, routed (`make gls-routed-barrier`) | 4 control outputs | known after reset |
| `fl_egress`, routed (`make gls-routed-egress`) | 8 control outputs | known after reset |
| `fl_tracker`, routed (`make gls-routed-tracker GLS_NETLIST=...`) | 14 control outputs | known after reset |

We compared the 74 gate-level runs with the RTL of variant I built by hand
at the reduced sizes (`-DFL_REDUCED_SIZES -GHAS_FP=0`). Every run printed
the same summary lines on both (88,720 responses in all, with the same
commit, retry, recall and cycle counts), and the same six runs failed with
the same messages. Those tests assume the full sizes, as the table shows, so
they say nothing against the netlist. The gate-level runs took 5.4 minutes of
simulation in all, `rand_retry_storm` (seed 2) the longest at 43 seconds.

| test (seeds) | failure at the reduced sizes |
|---|---|
| `dr06_distinct_rate` (1), `r2_5_retry_no_lock` (1) | 8 trackers carry 0.069 ops per cycle, against the 0.55 and 0.25 set for 64 |
| `reg_reset_values` (1) | The sync model expects barrier requests to wait out the 256-cycle clear of the full table, and the 16-entry table answered one 103 cycles after reset |
| `reg_err_codes` (1), `reg_counters` (1, 2) | The tests pack barrier arguments with the 8-bit barrier field of the full size. The reduced field has 4 bits, so the participant count moves and a BAR_INIT of 1,025 participants is answered OK |

The variant F netlist was synthesized from commit 60a1271 in another
checkout and taken with `GLS_NETLIST=`. We compared its five runs with the
RTL of the same commit built by hand at the reduced sizes
(`-DFL_REDUCED_SIZES`, `HAS_FP` left at 1), with the plusargs that
`gls-top-test` gives and `+fplog=` added on both. Every run printed the same
summary lines on both (3,812 responses in all, with the same commit, retry,
acquire, recall, eviction and cycle counts), and the FP logs of the two
matched line for line (29,048 lines, every FP and accumulate result with its
flags). `acc_recall_sweep` reached 46 recalls, 20 of which split a run, with
the worst recall at 21 cycles, and `acc_recall_eight` saw its worst recall at
23 cycles against the bound of 80. The FP logs of these runs were not checked
against softfloatpy, and `make gls-top-test-all` has not been run on variant
F (156 runs).

The same checks were then made again on the current RTL. The reduced top of
variant F was synthesized from commit e80c68b (359,898 cells), whose RTL
holds the registered accumulate stop and the reordering C queue. `make
gls-top GLS_VARIANT=F` passed (13 control outputs known for 2,000 cycles),
and `make gls-top-test GLS_VARIANT=F` passed `int_scalar`, `fp_ops_sweep`,
`acc_recall_sweep`, `acc_recall_eight` and `fp_corner` on gates. Each of the
five printed the same summary and result lines as the RTL of e80c68b built
at the reduced sizes.

On commit 8964b5b, which holds all three changes, `make gls-barrier
gls-egress gls-tracker` passed again (4, 8 and 14 control outputs known for
2,000 cycles after reset), in 1.4 minutes with a peak of 0.35 GB. These units
do not contain the changed logic. `make gls-top` then synthesized the
reduced top of variant I from 8964b5b (180,131 cells) and passed (13 control
outputs known for 2,000 cycles) in 5.7 minutes with a peak of 1.8 GB.
`make gls-top-test` of variant I and both checks of variant F were not run
on that commit.

The routed tracker was checked on the `6_final.v` of the second `tracker`
run, taken from that run's own work folder with `GLS_NETLIST=` while it was
still writing its reports, so its sign-off had not been read by `make
pnr-check`.

## Known issues

| issue | reason |
|---|---|
| The lane-wise FP fetch meets the 12-cycle target with no cycle to spare, and a lane-wise integer fetch takes 9 cycles to its last data beat (`target_int_latency`, which prints it without a limit) against the 8-cycle integer budget | Two operand beats in and two data beats out. The requirement's latency figures are read here as the scalar case, which takes 7 (integer) and 10 (FP) cycles |
| Direct FP ops to one line issue at most one every four cycles even on disjoint bytes | Forwarding carries whole line images, so an FP op must see the previous FP result on its line |
| The barrier unit takes at most one request every four cycles | Its two single-port RAMs run in four-cycle frames shared with the timeout sweeper. Barrier throughput is not a stated target |
| Barrier timeouts run late while the fabric withholds SNP credits long enough to fill the wake queue | A generation is closed only when its wake has room, as the specification now says |
| `make synth` takes 61 minutes for variant F and 26 minutes for variant I on the shared machine, against the 20-minute guide, and the speed script of ABC did not finish the full design in 64 minutes | ABC run time on the tracker pick (97,000 cells in F), which took about half of each run, and the FP datapath |
| The hold check before placement shows -2 ps at the fast corner on flop-to-macro paths from ingress into the tracker's operand RAM | Left to the clock tree and hold repair of placement. Every finished layout run with RAM macros, `tracker` among them (+21.5 ps at BC), ends with positive hold slack |
| Accumulate adds mixed into the distinct-line mix lower its rate: 0.555 at 2% of requests (`mix_distinct_rate +acc_pct=2`) and 0.523 at 5% (`mix_distinct_rate +acc_pct=5`), against 0.55, both run by hand on the current RTL | Each accumulate add to a new line opens and later drains an accumulate slot, and lines are acquired twice. The default mix leaves accumulate adds out, because the requirement gives accumulate mode its own hot-line target |
| Integer fetches to a hot accumulate line cost two issue cycles each, so the accumulate rate is 1 - 2/P with a fetch every P cycles (0.908 with a fetch every 22.8 cycles in `acc_target_hot_line`), and below 0.9 when fetches come more often than every 20 cycles | An integer op writes back three cycles after issue and an FP op six, so an idle cycle must free the integer op's WB slot |
| Lane-wise accumulate adds run at most 0.5 requests per cycle on one line (0.497 measured) | Each lane-wise request carries two operand beats |
| With more than eight lines accumulating, an opening can wait hundreds of cycles (586 cycles in one run of `acc_rand_mix`, which does not print the wait, so `make test` does not measure it again) | Victims drain one at a time, about 27 cycles each, and openings queue behind them |
| Mutant M32 (reset value of a queue bypass flop) is proved equivalent by eqy at the reduced table sizes only, from an all-zero start state | At full size eqy took 16.5 minutes to partition the retry bookkeeping and proved 318 of 840 partitions in 14 more before it was stopped. The nets around each proved fault are named by hand in `dv/mutants/proofs.txt`, so a rename makes the proof fail |
| The mutant table has 34 rows against the requirements' 30, 17 in control logic and 17 in the datapath | The first draws gave 17 control and 13 datapath rows (the home interface had no datapath line when it was drawn, and M35 replaced a control row from the datapath pool), and rows can only be added, so four datapath rows (M37 to M40) were drawn. M37 to M39 are killed by bound checker assertions only. The test plan's mutant section has the history |
| `.ci/run` has not been timed on an 8-core machine of its own against the aim of 30 minutes, and its last 2-core run took 100.9 minutes, past the 90 minutes the test plan aims at | That run, on a clean clone of a306485 under `taskset -c 0,1` with layout runs on the other six cores and memory full, passed every step: bins 1,351 s, test 1,123 s and mutants 3,202 s for 34 rows (the test plan's What was run). The previous landing's CI run on 8 cores passed in 1,016 s |
| `make model` run times vary about twofold with machine load and come close to the five-minute limit under heavy load: at a load near 28 the message model took 288 s and the pipeline model 237 s, while at a load near 24 they took 72 s and 73 s | The message model has 771,625 states and the pipeline model 335,114 since it registers the accumulate holds before the pick's action (both cut down with the same bounds, rules and invariants, `doc/protocol_models.rst`). The current models were not timed on a quiet machine |
| In the pipeline model every partial row of the accumulate line holds 0 at rest, because values are kept modulo 2 and relative to the latest, so an add that reads the wrong partial row or another partial's landed value is not caught by the model | Found by reasoning. Six such faults planted by hand in copies of the accumulate RTL (wrong partial row on a read, a forwarded value from the wrong add, a forwarding tag without the half, a dropped landed bypass, a combine without P3, a half-1-only line combined from half 0) were each caught by the existing accumulate tests and `unit.acc_manager`, the last by only 14 of 39 runs (the test plan's Planted accumulate faults). The newer tests `acc_rows_pow2`, `acc_rows_slots` and `acc_rows_interleave` failed in all five of their runs on each of the two faults the older tests see least (the first and the last), and were not run against the other four. Larger model value ranges ran past five minutes |
| The tracker order, home ownership, recall bound and egress proofs are bounded (depths 9, 12, 32 and 12), and the recall acknowledge rule is checked in simulation only | abc pdr ran 10 to 15 minutes on the tracker and home interface proofs and 10 minutes on egress without an answer. k-induction of the tracker proof, with invariants on its chains, WB frees and slots, still fails on the stream links and the issue history |
| The home ownership proof does not reach a second acquire of a line after its release, which comes at step 13 at the earliest | Depth 14 took 282 s of CPU time against 52 s at depth 12 |
| The egress proof runs at 4 entries and depth 12, which does not reach a response waiting its full 3 cycles or fetch data waiting its full EGR_ENTRIES + 3 cycles | Each further step costs two to three times the one before (75 s for step 14) |
| `make pnr` does not pass. Of its 21 runs, 16 pass (`barrier`, `csr`, `egress`, `int_alu`, `fp_unit`, `fp_lane`, `ingress_retry`, `ingress_decode`, `ingress_beats`, `ingress_credit`, `tracker`, `home_if`, `lb_wb`, `lb_slot_state`, `lb_response`, `monitor`). `acc_slots` fails setup by 17.2 ps (see the next row). `fp_datapath` finished once and fails only on one input net over the slew limit. `acc_manager` was in detailed routing when this was written, with negative setup and hold estimates after global routing, and `line_buffer` and `ingress` have not been run on the machine that holds their blocks' results. So the line buffer's own logic, the accumulate manager's datapath and partial RAMs and ingress's own logic have no routed layout that passes | A detailed route of 10,000 to 26,000 cells takes 6 to 9 GB and 40 to 90 minutes on the shared machine, and the `acc_manager` parent took 13.4 GB, so at most two or three run at once, and the blocks of a parent must be routed first. Only `fp_datapath` among the parents has had one finished attempt |
| The accumulate stop path misses 2.5 ns after layout by 17.2 ps: the fourth `acc_slots` run fails setup on 34 endpoints from the manager's own stop flops (`hif_acc_stop_q`) through the slot pick into the tracker holds, and `acc_manager` has never been laid out. The third run, with the stop taken straight from the port, missed by 46.2 ps | Registering the stop removed the budget split between the two units, but the registered stop still crosses the pick and the holds in one cycle, about 2.3 ns of logic. The whole-block synthesis gives +324.6 ps before placement. Taking the holds from registered decisions, or the pick from a stop decoded a cycle ahead, would remove the path and has not been tried. The third `home_if` run, with the C queue, passes (+27.3 ps setup, +18.5 ps hold) |
| The top level has no layout run. Its own logic is 14 cells in the variant I synthesis: the two reset synchronizer flops and two inverters, a tie-high and a tie-low cell, and eight buffers that drive constant or repeated bits of `fab_rsp_flit_o` | The reduced top of variant I is 187,000 cells. A parent run that places every unit as a block needs every unit run first |
| Six runs of top-level and register tests fail on the reduced top of variant I, on gates and on RTL alike (`make gls-top-test-all`) | They assume the full sizes: 64 trackers for their rate targets, a 256-cycle barrier clear and an 8-bit barrier field in the argument. The product is built at full size only |
| A stop flop of the home interface loaded from the current drain state instead of the next one is caught at the ports by no test, only by the assertion `a_stop_is_drain` and its unbounded proof (`home_stop`) | Such a stop reaches the manager a cycle late, which only delays a drain by a cycle, inside RECALL_BOUND, and the specification fixes no exact recall time. Planted by hand before the manager registered the stop, faults of this kind passed `acc_recall_sweep`, `acc_recall_eight`, `dr22_first_add_recall` and `acc_rand_mix`, and a copy loading the current state fails the proof. A stop flop left without reset was not tried against the proof. The manager's own stop flop is checked by the directed stop cases of `unit.acc_manager`, which fail when the manager acts on a stop a cycle early or late |
| A recall waits at most 8 cycles for the first operation after a grant, so while the fabric withholds RSP credits that operation can lose the line and acquire it again | The cap keeps the recall bound independent of the fabric |
| A header waiting out the retry hold window blocks the ingress queue, including resends that hold a granted credit | The queue is in order |
| A credit grant can reach a requester before the RETRY that caused it | RETRY flits and grants leave ingress on separate paths, so requesters must accept either order |
| The message model lets the other agent work on one line only and keeps one C queue per line, so it cannot show that a recall acknowledge always finds a place in the shared C queue. The pipeline model has two byte groups per line but no READ or error ops, and in accumulate mode only line 0 accumulates, with no two-pass adds, frame spacing or frames of other lines | Larger models ran past five minutes (1,204,172 states and 417 s for the pipeline model with every op on both lines) |
| The pipeline model's counterexamples P11 (an opening request not counted in the release hold) and P12 (a victim drain decided while an add to its line is in RD) have no top-level directed test. P11 is driven in `unit.acc_manager` | Both need the manager's internal cycles, which the ports do not show. Both rules are in the design and the models check them |
| The worst recall found for an accumulate line is 77 cycles with the opening passes in the bank of the release read, against RECALL_BOUND = 80: two snapshot frames and a third frame ahead of eight drains. It was found by a read-only review of the drain age order and is not yet built by a test. `unit.acc_manager` builds the one-snapshot case (75 cycles), and a random probe at the manager's ports reached 76. No top-level test builds it or the other cases of the Recall bound table. `recall_edge_acc_eight` tries the eight-line case in five forms and sees 69 cycles at worst (62 less the acknowledges that left C ahead), because an opening add never landed in the epoch of a line recalled right after its grant, so the cases may not be reachable at the ports | The count is of cases found by hand and by review, not a proof |
| The Recall bound count assumes that every stop comes up when its recall's first-op wait ends. The home interface picks among ready stops round robin, so when several recalls are ready in one cycle a stop can come later, which the count leaves out. Found by reasoning, not tested | The manager drains in recall order only among lines already stopped and settled, so a line recalled first whose stop comes late can drain after lines stopped before it (third in the recall order case of `unit.acc_manager`), but a late stop of the line recalled last adds to its own count |
| In a recall storm with C held, only the first recall acknowledge is sure to find a place in the C queue, so each later acknowledge can be passed by up to three releases of other lines once C opens (the Interface Specification, Recalls). `recall_edge_storm_c_held` sees it happen, 6 and 4 times in seeds 1 and 2, always within the specification's limits | Writebacks and evictions may hold three of the four places. Keeping more places for acknowledges needs more 512-bit storage or holding evictions back |
| The home ownership proof never has two messages in the C queue at depth 12, so its two C order properties are proved only where there is nothing to reorder. The reordering is checked by the assertions in simulation (`recall_ack_priority`, `recall_storm_c_held`) | A cover run first reaches two queued messages at step 12, and each further step costs two to three times the one before |
| The rule that B is held only while the queue of not-held acknowledges is full is checked only in part: every test checks that in each cycle a recall waits on B at least one recall answered RACK_NOTHELD is outstanding (`recall_edge_b_hold` saw exactly 4 outstanding in every held cycle) | The specification gives no depth for that queue, so a hold while it is only partly full cannot be seen at the ports |
| Some rules of the Interface Specification have no test: the saturation of ERR_COUNT and the wrap of the event counters, which error the log keeps when several units report in one cycle, no new credit grant while three grants wait for RSP, and the epoch skipping 0 when it wraps | The counters and the epoch need 2^32 events or 2^24 grants, out of reach in simulation, and the other two cannot be seen at the ports. The test plan's Limits of the current tests lists them |
| Two lines are left out of the coverage figures (`dv/coverage/exclusions.txt`): the default arms of the access kind case in `fl_barrier.sv` and of the operation kind case in `fl_monitor_table.sv` | Every value of the case has its own arm, so the default arms are defensive and cannot be reached |
| Four accumulate manager properties are checked in simulation only, with no formal proof: `a_stop_seen_next_cycle`, `a_recall_seen_next_cycle`, `a_release_unseen_clean` and `a_stale_stop_clean` | The accumulate manager has no formal harness. The home interface's `a_stop_is_drain` is proved unbounded (`make formal`, run `home_stop`) |
| The whole-block synthesis and the gate-level checks of the reduced tops predate the holds change, the drain age matrix and the cleared ingress fields | `make synth` (both variants), `make gls-top-test` (both variants) and `make gls-top GLS_VARIANT=F` have not been run on 8964b5b. The three unit netlists and the reduced top of variant I passed their reset checks there |
| `make gls-top-test-all` has not been run on the reduced top of variant F | The Verilator build of its flattened netlist takes 7.8 GB, and only the five tests of the gate-level table were run on it |
| An unordered MON_ARM sent while an earlier MON_DISARM of the same requester and line is still in flight can be applied first and then removed by it, so the requester gets no wake and no sign of it | The Interface Specification leaves the order of unordered monitor requests free (Where requests meet), and a requester that needs it sends both in its ordered stream. The sync model checks no wake for such an ARM, so only `mon_arm_passes_disarm` checks that case, and the ordered one |
