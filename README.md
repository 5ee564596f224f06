# Flufftail-AMO

Flufftail-AMO executes atomics at one home slice of a coherent mesh. It takes
unique ownership of each target line from the home, runs the atomic on its own
copy in a 32-line buffer, answers the requester with a per-line commit sequence
number and gives the line back when the home recalls it or the buffer needs
room. It is written in SystemVerilog for one clock (the fabric clock, 400 MHz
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
  RSP ◄── │ egress   │◄─────┤ line buffer: IS RD EX WB      │
  DATo◄── │ reserved │      │ 32 x 512 data RAM, int ALU    │
  SNP ◄── │ entries  │      └──────────────────────────────┘
          └──────────┘        APB4 ──► registers ──► irq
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
| `dv/unit/` | Unit testbenches of the tracker, the line buffer and the integer ALU |
| `dv/tb/`, `dv/model/`, `dv/tests/` | Top-level testbench, reference model and tests |
| `dv/mutants/` | Planted-fault table and its scripts |
| `model/` | Murphi models |
| `syn/` | OpenROAD flow configuration for ASAP7 |

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make test`, `make elab` and `make mutants`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants. Waivers are in `rtl/lint_waivers.vlt` and in the source, each with its reason |
| `make test` | Builds the unit testbenches and the top-level testbench for both variants, runs every test with assertions on from random initial state, and prints `N passed, N failed` |
| `make elab` | Yosys with read_slang on both variants: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | Plants each fault of `dv/mutants/table.tsv` (deliberate test bugs) in a copy of the design and runs its test, which must fail |
| `make model` | Runs the two Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis and timing at the slow corner (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, Python 3, and rumur for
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
  slot, so integer atomics to one line issue every cycle.
- Integer atomics in fetch and store forms (add, clear, exclusive-or, set,
  signed and unsigned min and max, swap, compare-and-swap up to 16 bytes) on
  scalars and lane-wise under a byte mask, READ of 1 to 64 bytes, poison and
  grant errors, commit sequence numbers.
- Egress with reserved response entries and credit grants that only reach
  their own requester.
- APB4 registers with the error log, its interrupt and status counters.

## Measured results

All figures come from `make test` (top-level tests `target_int_latency`,
`target_hot_line`, `dr08_ordered_hot` and `dr06_distinct_rate`), in both
variants.

| target | requirement | measured |
|---|---|---|
| buffer-hit integer fetch latency, request flit to response flit | at most 8 cycles | 7 cycles |
| integer adds per cycle on one hot line, unordered stream | at least 0.9 | 0.997 |
| integer adds per cycle on one hot line, ordered stream | at least 0.9 | 0.997 |
| random atomics per cycle to distinct lines, 100-cycle home | at least 0.55 | 0.579 (no retries at that load) |
| buffer-hit FP fetch latency | at most 12 cycles | not measured, no FP datapath yet |
| accumulate-mode FP32 adds per cycle on one hot line | at least 0.9 | not measured, no accumulate mode yet |
| BF16 accumulate accuracy against direct atomics | 4 times lower median error | not measured, no accumulate mode yet |

Synthesis (`make synth`, ORFS on ASAP7 with the area script of ABC, before
placement, ideal clocks) gave about 304,000 cells, 34 register-file macros
and +49 ps of setup slack at the slow corner for the 2.5 ns clock. That run
came before the home interface's release read was registered and has not
been repeated. The one-cycle
EX stage (forwarding mux and integer ALU) has +1,111 ps in a synthesis of the
line buffer alone (`make synth SYN_DESIGN=fl_line_buffer`). No placement or
routing has been run.

## Known issues

| issue | reason |
|---|---|
| FP opcodes are answered ST_ERR_UNSUPPORTED in variant F | The FP datapath is not built yet |
| Requests with the accumulate bit and DRAIN are answered ST_ERR_UNSUPPORTED | Accumulate mode is not built yet |
| BAR_INIT and BAR_ARRIVE are answered ST_ERR_UNSUPPORTED, and SNP never carries a flit | The barrier unit is not built yet |
| MON_ARM and MON_DISARM are answered ST_ERR_UNSUPPORTED, and home-write notices are only counted | The monitor unit is not built yet |
| STICKY and DRAIN_FLAGS read 0 | Nothing produces FP flags yet |
| The FP latency, accumulate rate and BF16 accuracy targets are not measured | Their features are not built |
| `make synth` does not meet the requirement's 20-minute guide (about 23 minutes) and the speed script of ABC did not finish the full design in 64 minutes | ABC run time on about 300,000 cells |
| Setup slack before placement was only +49 ps, on the path from the home interface's release choice to the data RAM read address. That request now leaves a register, but the full design has not been synthesized again, and a synthesis of the home interface alone shows -13 ps on the path from the tracker's waiting bits to the slot-lost output | Placement and wires are not yet included, and the tracker's pick (+77 ps alone) and the home interface's stop choice form one path through both units |
| `make pnr`, the gate-level reset check, coverage and formal proofs have not been run | They come after every unit runs at the top level |
| A recall waits at most 8 cycles for the first operation after a grant, so while the fabric withholds RSP credits that operation can lose the line and acquire it again | The cap keeps the recall bound independent of the fabric |
| With accumulate mode, a recall just after a grant would need about 35 cycles against the specification's bound of 32 | The 8-cycle first-op wait and the accumulate drain together exceed the budget, so one of them must shrink when accumulate mode is built |
| A header waiting out the retry hold window blocks the ingress queue, including resends that hold a granted credit | The queue is in order |
| A credit grant can reach a requester before the RETRY that caused it | RETRY flits and grants leave ingress on separate paths, so requesters must accept either order |
| Pipeline-model counterexamples P3 to P5 and the second-review cases on FP ordering and monitor set clears have no test yet | They need the FP datapath or the monitor unit |
| The planted-fault table holds 20 of its 30 rows | The FP datapath, accumulate manager, barrier and monitor shares are drawn when their tests first pass |
| The message model lets the other agent work on one line only, and the pipeline model has no byte masks, READ or error ops | Larger models ran past five minutes |
