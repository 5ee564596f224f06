# Flufftail-AMO

Flufftail-AMO executes atomics at one home slice of a coherent mesh. It takes
unique ownership of each target line from the home, runs the atomic on its own
copy in a 32-line buffer, answers the requester with a per-line commit sequence
number and gives the line back when the home recalls it or the buffer needs
room. It also holds 256 barriers and 1,024 address monitors, whose wakes
leave on the fabric's SNP channel. It is written in SystemVerilog for one clock (the fabric clock, 400 MHz
target on ASAP7) and one active-low reset.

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
| `include/fl_amo_regs.h` | C register header |

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, `fl_amo_f.f` (variant F) and `fl_amo_i.f` (variant I, built with `-GHAS_FP=0`) |
| `rtl/chk/` | Bound checker modules with concurrent assertions, listed in `fl_chk.f` |
| `dv/unit/` | Unit testbenches of the tracker, line buffer, integer ALU, FP datapath, accumulate manager, barrier unit and monitor table |
| `dv/fpref/` | Checks of the C FP reference against softfloatpy and exact rationals |
| `dv/tb/`, `dv/model/`, `dv/tests/` | Top-level testbench, reference model and tests |
| `dv/mutants/` | Planted-fault table and its scripts |
| `model/` | Murphi models |
| `syn/` | OpenROAD flow configuration for ASAP7 |

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which installs
softfloatpy into a venv and calls `make lint`, `make fpref`, `make test`,
`make elab` and `make mutants`.

| target | what it does |
|---|---|
| `make fpref` | Builds the C FP reference and checks it against softfloatpy (FP16, FP32, FP64 add, one million random pairs per format in five modes), exact rationals (BF16, narrowing, FTZ, min and max) and the written cases in `dv/tests/cases` |
| `make lint` | Verilator `-Wall` and slang on both variants. Waivers are in `rtl/lint_waivers.vlt` and in the source, each with its reason |
| `make test` | Builds the unit testbenches and the top-level testbench for both variants, runs every test with assertions on from random initial state, and prints `N passed, N failed` |
| `make elab` | Yosys with read_slang on both variants: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | Plants each fault of `dv/mutants/table.tsv` (deliberate test bugs) in a copy of the design and runs its test, which must fail |
| `make model` | Runs the two Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis and timing at the slow corner (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, Python 3 with venv and
the PyPI package softfloatpy 1.2.3.post1 (for `make fpref`), and rumur for
`make model`.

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
- 256 barriers with generations, up to 1,024 participants, timeouts swept in
  the background and barrier wakes multicast on SNP.
- 1,024 address monitors in 256 sets of four in a RAM, with watched bits per
  owned line, wakes on commits and home-write notices, and broadcast wakes on
  set overflow or a full queue.
- Egress with reserved response entries, credit grants that only reach their
  own requester, and wakes on SNP.
- APB4 registers with FTZ, sticky flags, the error log, its interrupt and
  status counters.

## Measured results

All figures come from `make test` (top-level tests `target_int_latency`,
`target_hot_line`, `dr08_ordered_hot`, `dr06_distinct_rate` and
`fp_target_latency`), in both variants where the feature exists.

| target | requirement | measured |
|---|---|---|
| buffer-hit integer fetch latency, request flit to response flit | at most 8 cycles | 7 cycles |
| integer adds per cycle on one hot line, unordered stream | at least 0.9 | 0.997 |
| integer adds per cycle on one hot line, ordered stream | at least 0.9 | 0.997 |
| random atomics per cycle to distinct lines, 100-cycle home | at least 0.55 | 0.579 (no retries at that load) |
| buffer-hit FP fetch latency, scalar | at most 12 cycles | 10 cycles |
| buffer-hit FP fetch latency, lane-wise (last of two data beats) | at most 12 cycles | 12 cycles |
| accumulate-mode FP32 adds per cycle on one hot line | at least 0.9 | not measured, no accumulate mode yet |
| BF16 accumulate accuracy against direct atomics | 4 times lower median error | not measured, no accumulate mode yet |

Synthesis (`make synth`, ORFS on ASAP7 with the area script of ABC, before
placement, ideal clocks) gave about 304,000 cells, 34 register-file macros
and +49 ps of setup slack at the slow corner for the 2.5 ns clock. That run
came before the home interface's release read was registered and before the
FP lanes, barriers and monitors, and has not been repeated. Units synthesized
alone at the slow corner: the line buffer's EX stage has +1,111 ps
(`make synth SYN_DESIGN=fl_line_buffer`), the FP datapath 128,424 cells with
more than +1 ns in every stage (`make synth SYN_DESIGN=fl_fp_datapath`), and
the barrier unit 8,465 cells with +1,471 ps (`make synth SYN_DESIGN=fl_barrier`).
No placement or routing has been run.

## Known issues

| issue | reason |
|---|---|
| Requests with the accumulate bit and DRAIN are answered ST_ERR_UNSUPPORTED, and DRAIN_FLAGS and CNT_DRAIN read 0 | The accumulate manager exists with its unit testbench, but it is not wired into the pipeline yet |
| The accumulate rate and BF16 accuracy targets are not measured, and the accumulate top-level tests are written but not in the test lists | Accumulate mode is not wired into the top |
| The lane-wise FP fetch meets the 12-cycle target with no cycle to spare, and a lane-wise integer fetch takes 10 cycles to its last data beat against the 8-cycle integer budget | Two operand beats in and two data beats out. The requirement's latency figures are read here as the scalar case, which takes 7 (integer) and 10 (FP) cycles |
| Direct FP ops to one line issue at most one every four cycles even on disjoint bytes | Forwarding carries whole line images, so an FP op must see the previous FP result on its line |
| The barrier unit takes at most one request every four cycles | Its two single-port RAMs run in four-cycle frames shared with the timeout sweeper. Barrier throughput is not a stated target |
| Barrier timeouts run late while the fabric withholds SNP credits long enough to fill the wake queue | A generation is closed only when its wake has room, as the specification now says |
| Mutant rows M06 (line buffer) and M11 (ingress) left the table because their lines were removed, and the accumulate share is not drawn | The table holds 26 rows. Replacement rows for the two units, and the accumulate share once accumulate mode runs at the top, are still to be drawn |
| `make synth` does not meet the requirement's 20-minute guide (about 23 minutes) and the speed script of ABC did not finish the full design in 64 minutes | ABC run time on about 300,000 cells |
| Setup slack before placement was only +49 ps, on the path from the home interface's release choice to the data RAM read address. That request now leaves a register, but the full design has not been synthesized again, and a synthesis of the home interface alone shows -13 ps on the path from the tracker's waiting bits to the slot-lost output | Placement and wires are not yet included, and the tracker's pick (+77 ps alone) and the home interface's stop choice form one path through both units |
| `make pnr`, the gate-level reset check, coverage and formal proofs have not been run | They come after every unit runs at the top level |
| A recall waits at most 8 cycles for the first operation after a grant, so while the fabric withholds RSP credits that operation can lose the line and acquire it again | The cap keeps the recall bound independent of the fabric |
| The recall bound is now 80 cycles. The worst case it budgets, eight accumulate lines recalled back to back, cannot be run until accumulate mode is wired in | The drains of eight lines share one FP pipeline |
| A header waiting out the retry hold window blocks the ingress queue, including resends that hold a granted credit | The queue is in order |
| A credit grant can reach a requester before the RETRY that caused it | RETRY flits and grants leave ingress on separate paths, so requesters must accept either order |
| The message model lets the other agent work on one line only, and the pipeline model has two byte groups per line but no READ or error ops | Larger models ran past five minutes |
| An integer fetch waits about 51 cycles (54 at worst) beside FP streams that keep 0.59 FP ops per cycle issuing to other lines (`fp_dr17_int_beside_fp`) | The issue pick is oldest first, so the fetch waits behind older FP ops. No younger FP op overtakes it, which is what DR-17 requires, and the test bounds the wait from the stream rate |
