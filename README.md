# Ashland-BDT

Ashland-BDT is a fixed-latency boosted-decision-tree trigger classifier for a
collider level-1 trigger, written in SystemVerilog for ASAP7 at 440 MHz. Every
11 core cycles a crossing arrives on 16 links. The block checks and deskews the
links, sorts the objects, forms 64 features, evaluates 264 depth-6 trees on 24
engines, sums up to four class scores, applies a Padé logistic or softmax and
eight trigger bits, and emits one decision word per crossing at a programmed
latency that is the same for every crossing.

This release is the standalone variant. The monitor and the cascade variant
are not built yet (see Known issues).

```
 16 links ─► ashl_rx ──► ashl_sort ──► ashl_feat ──► ashl_bcast ──► ashl_tree ──► ashl_score
 marker ──►  sequencer,   top 8 of 44   64 features   dual-window    24 engines    exact sums,
             CRC, deskew  per type      in 2 beats    filters        x 11 trees    saturation
                                                                                        │
 decision ◄─ ashl_lat ◄── ashl_dec ◄── ashl_xform ◄─────────────────────────────────────┘
 monitor  ◄─ release at   8 trigger    Padé logistic
 beats       T0 + L       bits         or softmax

 AXI4-Lite ─► ashl_regs ─► ashl_model: two banks, SECDED, swap at a crossing ID
 irq ◄──────┘              └─► load bus to every unit that holds a model item
```

## Features

- One clock domain and synchronous resets. A soft datapath reset keeps the
  model, the registers and the menus, so the links can relock without a
  reload.
- Crossing sequencer locked to the crossing marker. Missing, mistimed and
  wrong-ID markers flag their crossing and never move the schedule.
- Per-lane CRC-16-CCITT, elastic buffers that deskew up to 8 cycles, frame
  length, timing and crossing-ID checks, lane lock and per-lane error counters.
- Rank-based sorter: the top 8 by pT of 44 slots per object type, with ties
  broken by slot, and per-type pT sums and counts above programmed thresholds.
- 64 programmable features, each an object field, a sum or a count followed by
  a signed scale, a rounding shift, an offset and saturation.
- Feature broadcast with per-engine dual-window filters into two copies of a
  64-entry local feature file per engine.
- 24 tree engines of 11 trees each, one level per pipeline stage, early leaves
  and shallow trees, up to 4 classes.
- Active and shadow model banks. Every model item is SECDED-protected and
  checked where it is used. Loads go through an indirect window, and the swap
  happens at a programmed crossing ID.
- Padé rational approximation of the logistic, or of exp followed by
  normalization, of order 3 to 6, with a divider that retires two quotient bits
  per cycle.
- Eight trigger bits with thresholds, enables, veto masks and fractional
  prescalers, and a staged menu committed at a crossing boundary.
- Every decision leaves at exactly `T0 + L`, with a default decision on any
  error.

The ports, registers and timing are specified in
[doc/interface.rst](doc/interface.rst), and the review of the plan is kept in
[doc/design_review.rst](doc/design_review.rst). Software uses the C header
[sw/ashl_bdt_regs.h](sw/ashl_bdt_regs.h).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, with the file lists `ashl_bdt_top.f`, `ashl_bdt_cascade_top.f` and their bound checkers `ashl_bdt_sva.f`, `ashl_bdt_cascade_sva.f` |
| `dv/model/` | Python and NumPy reference model and case generator |
| `dv/tb/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/tests/cases/` | top-level test case definitions |
| `dv/mutants/` | deliberate test bugs and their runner |
| `dv/macros/` | simulation models of the RAM macros |
| `doc/` | specification and design review |
| `syn/` | flow configuration, constraints, unit timing script |
| `sw/` | C register header |

## Building and testing

The test command is

```
make ci
```

It runs `make lint`, `make elab`, `make test` and `make mutants` in turn, and
`.ci/run` installs the Python packages and calls it. The tools are Verilator
5.052, slang, Yosys with `read_slang`, Python 3 with NumPy and SciPy, and, for
`make synth-units`, the OpenROAD flow scripts with the ASAP7 platform.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops, with and without the checkers |
| `make elab` | Yosys elaboration of both tops; fails on a latch, a loop, or an undriven or multiply driven net |
| `make test` | model self-test, ten unit testbenches and 23 top-level cases, all on fixed seeds from random initial state with assertions on |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make mutant-equiv` | the eqy proof of the mutant listed as equivalent (outside CI) |
| `make synth-units` | synthesis and slow-corner timing of the sorter, one tree engine and the transform (outside CI) |

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| intrinsic latency `L_MIN` | at most 80 | 76 | `make test` (`skew_max`, decisions at exactly `T0 + 76`) |
| decision time | `T0 + L` for every crossing | exact at L = 76, 80, 88 and 176 in all 23 cases | `make test` |
| last word of any lane to decision | at most 88 | 84 at L = 76, 88 at L = 80 | `make test` (`skew_max`, `long_run`) |
| throughput | one decision per crossing | 1.000, 2990 of 2990 crossings in `long_run` | `make test` |
| order-4 logistic error over \|x\| < 8 | within 2^-10 | 1.53e-4 (0.156 of 2^-10), constant outside the range | `make test` (`unit-xform`, model self-test) |
| scores and trigger bits | bit-exact with the model | bit-exact in every case | `make test` |
| sorter, worst setup slack (WC, 2273 ps, after synthesis) | 0 or more | +1079.4 ps, 136,974 cells | `make synth-units` |
| transform, worst setup slack | 0 or more | +483.0 ps, 164,181 cells | `make synth-units` |
| one tree engine, worst setup slack | 0 or more | +1087.7 ps, 88,360 cells | `make synth-units` |
| mutants | every one killed, at most two waived | 27 killed, 2 proved equivalent (`make mutant-equiv`), 1 waived | `make mutants` |
| CI time | about ten minutes for lint, elab and test | 9.5 min on 8 cores (`make lint` 1.0, `make elab` 2.1, `make test` 6.3, run one by one); the whole `.ci/run` with mutants took 16.6 min on a clean clone | `.ci/run` |

The timing figures come from synthesis without wires, with every port given a
fifth of the period on the far side. They are not sign-off figures.

## Known issues

- The monitor (rate counters, spy buffer, playback injector) is not built, and
  its registers are not in the map yet.
- The cascade top `ashl_bdt_cascade_top` is checked by the unit testbench of
  its score path and registers (`unit-casc`) and by its bound checkers only.
  No top-level case runs it yet.
- The coverage and formal targets are not written yet. They join CI once every
  unit, the monitor and the cascade port included, runs at the top level.
- `make pnr` and the full-size `make synth` have not been run. One tree engine
  is about 88,000 cells, mostly flip-flops in the feature file copies and the
  node levels 0 to 3, so the array alone is about two million cells, and the
  broadcast carries about 29,000 wires to the engines. Both are concerns for
  layout.
- Only the sorter, one tree engine and the transform are timed by a make
  target. The link receiver, feature former, score accumulator, decision unit,
  latency controller, model store and register block are not.
- The receiver's unit testbench checks against a reference written by the
  unit's designer. The top-level cases, whose model was written from the
  specification alone, cover the receiver independently.
- A host access in the first cycle after a soft reset ends is not tested,
  because the clearing write's own response comes first. The tests make one a
  few cycles later. The first cycle after a hardware reset is tested
  (`hard_reset_first_cycle`).
- A marker phase change after `RELOCK` is not tested, because the case format
  keeps the marker phase fixed.
- At the top level `irq_o` is checked only during reset. Interrupt sources are
  checked through `IRQ_STATUS` reads.
- The latency controller drops stale queued decisions at the head only. A
  queued decision with a newer wrong crossing ID would make the crossings
  behind it go out as missing. The pipeline cannot produce one.
- Mutant M13 is waived: it only adds writes of a context entry that is read
  after its slot ends (reason in `dv/mutants/waived.tsv`).
