# Ashland-BDT

Ashland-BDT is a fixed-latency boosted-decision-tree trigger classifier for a
collider level-1 trigger, written in SystemVerilog for ASAP7 at 440 MHz. Every
11 core cycles a crossing arrives on 16 links. The block checks and deskews the
links, sorts the objects, forms 64 features, evaluates 264 depth-6 trees on 24
engines, sums up to four class scores, applies a Padé logistic or softmax and
eight trigger bits, and emits one decision word per crossing at a programmed
latency that is the same for every crossing.

The block ships as two tops over one core. `ashl_bdt_top` is the standalone
block with the full decision path. `ashl_bdt_cascade_top` has no decision unit
and adds a partial-score input and output, so that two chips sum a 528-tree
ensemble.

```
 16 links ─► ashl_mon ─► ashl_rx ──► ashl_sort ──► ashl_feat ──► ashl_bcast ──► ashl_tree ──► ashl_score ◄─► partner
 marker ──►  playback    sequencer,   top 8 of 44   64 features   dual-window    24 engines    exact sums,    (cascade)
             injector    CRC, deskew  per type      in 2 beats    filters        x 11 trees    saturation
                                                                                                   │
 decision ◄─ ashl_lat ◄── ashl_dec ◄── ashl_xform ◄──────────────────────────────────────────────┘
 monitor  ◄─ release at   8 trigger    Padé logistic
 beats       T0 + L       bits         or softmax
                 │
                 └─► ashl_mon: rate counters, spy buffer (features tapped from the broadcast)

 AXI4-Lite ─► ashl_regs ─► ashl_model: two banks, SECDED, swap at a crossing ID
 irq ◄──────┘    │         └─► load bus to every unit that holds a model item
                 └─► ashl_mon register pages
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
- Cascade top: exact partial sums out at `T0 + 37`, partner words aligned by
  crossing ID and added before the single saturation at a programmed wait
  point, with missing, late, flagged and other-generation partner words
  flagged.
- Monitor: per-bit rate counters before and after prescale over a programmed
  interval, a spy buffer that freezes the 16 newest crossings (features,
  scores, outputs, decision) a programmed number of crossings after a trigger
  bit, an error, a crossing ID or software, and a playback injector that stands
  in for the 16 links in self-test.

The ports, registers and timing are specified in
[doc/interface.rst](doc/interface.rst), the reviews of the plan are kept in
[doc/design_review.rst](doc/design_review.rst), synthesis and the layout
plan are described in [doc/implementation.rst](doc/implementation.rst), and
the functional cover points and the cases that hit them are listed in
[doc/test_plan.rst](doc/test_plan.rst).
Software uses the C header [sw/ashl_bdt_regs.h](sw/ashl_bdt_regs.h).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, with the file lists `ashl_bdt_top.f`, `ashl_bdt_cascade_top.f` and their bound checkers `ashl_bdt_sva.f`, `ashl_bdt_cascade_sva.f` |
| `dv/model/` | Python and NumPy reference model and case generator |
| `dv/tb/` | top-level testbenches of the standalone block and of a cascade pair |
| `dv/unit/` | unit testbenches |
| `dv/tests/cases/` | top-level test case definitions |
| `dv/mutants/` | deliberate test bugs and their runner |
| `dv/macros/` | simulation models of the RAM macros |
| `doc/` | specification, design review, implementation |
| `syn/` | flow configuration, constraints, synthesis and unit timing scripts |
| `sw/` | C register header |

## Building and testing

The test command is

```
make ci
```

It runs `make lint`, `make elab`, `make test` and `make mutants` in turn, and
`.ci/run` installs the Python packages and calls it. The tools are Verilator
5.052, slang, Yosys with `read_slang`, Python 3 with NumPy and SciPy, and, for
the synthesis targets, the OpenROAD flow scripts with the ASAP7 platform.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops, with and without the checkers |
| `make elab` | Yosys elaboration of both tops; fails on a latch, a loop, or an undriven or multiply driven net |
| `make test` | model self-test, 11 unit testbenches and 55 top-level cases (42 on the standalone testbench, 13 on the cascade testbench), all on fixed seeds from random initial state with assertions on |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make formal` | SymbiYosys proofs of SECDED, the model store, the register block, the cascade alignment buffer and the spy buffer (see `dv/README.rst`) |
| `make mutant-equiv` | the eqy proofs of the mutants listed as equivalent (outside CI) |
| `make synth-units` | synthesis and slow-corner timing of every unit alone (outside CI) |
| `make synth` | full-size synthesis of a top with one engine definition, and its timing (outside CI) |
| `make gate` | unit netlists from reset with X in Icarus, and the `smoke` case with netlists in the top-level testbench (outside CI, see Implementation, Gate-level checks) |

## Measured results

| figure | target | measured | measured by |
|---|---|---|---|
| intrinsic latency `L_MIN`, standalone | at most 80 | 76 | `make test` (`skew_max`, decisions at exactly `T0 + 76`) |
| intrinsic latency `L_MIN`, cascade | at most 80 | `78 + W`: 78 at W = 0, 80 at W = 2 | `make test` (`casc_latency_w0`, `casc_latency_w2`) |
| decision time | `T0 + L` for every crossing | exact for every crossing of every case, at L from 76 to 176 (standalone) and from 78 to 150 (cascade) | `make test` |
| last word of any lane to decision | at most 88 | 84 at L = 76, 88 at L = 80 (standalone); 86 at L = 78, 88 at L = 80 (cascade) | `make test` (`skew_max`, `long_run`, `casc_latency_w0`, `casc_latency_w2`) |
| throughput | one decision per crossing | 1.000, 2990 of 2990 crossings in `long_run`; 1.000, 581 of 581 results in `casc_latency_long` | `make test` |
| order-4 logistic error over \|x\| < 8 | within 2^-10 | 1.53e-4 (0.156 of 2^-10), constant outside the range | `make test` (`unit-xform`, model self-test) |
| scores and trigger bits | bit-exact with the model | bit-exact in every passing case; 528-tree pair sums bit-exact | `make test` (`casc_pair_random`, `casc_pair_trained`) |
| `irq_o` | as the model predicts | exact in every cycle of every standalone case | `make test` |
| control outputs of a unit netlist after reset from X | 0 or 1 in every cycle | known in all 40 cycles for 9 of 10 unit netlists (feature former and broadcast not run); `sum_sbe_o` and `sum_dbe_o` of the tree engine stay X | `make gate` |
| `smoke` with unit netlists in the top | pass | pass with the decision unit netlist, and with the decision unit, latency controller, model store and register block netlists together | `make gate` |
| mutants | every one killed, at most two waived | 40 rows: 37 killed, 2 proved equivalent (`make mutant-equiv`), 1 waived | `make mutants`, `make mutant-equiv` |
| CI time | about ten minutes for lint, elab and test | 43.6 min for the whole `.ci/run` on a clean clone, on 8 cores shared with a synthesis run: `make lint` and `make elab` 6.3, unit tests and the two testbench builds 19.2, the 53 cases 2.7, the mutants 15.4 | `.ci/run` |

Worst setup slack of every unit alone after synthesis, at the slow corner
(WC) and 2273 ps, without wires and with every port given a fifth of the
period on the far side. These are not sign-off figures.

| unit | cells | worst setup slack (ps) | measured by |
|---|---|---|---|
| link receiver | 68,011 | +1065.8 | `make synth-units` |
| sorter | 136,974 | +1079.4 | `make synth-units` |
| feature former | 307,097 | +111.4 | `make synth-units` |
| broadcast to 24 engines | 353,546 | +1125.3 | `make synth-units` |
| one tree engine | 53,412 | +1285.2 | `make synth-units` |
| score accumulator, standalone | 12,799 | +1097.3 | `make synth-units` |
| score accumulator, cascade | 19,687 | +1051.0 | `make synth-units` |
| transform | 164,181 | +483.0 | `make synth-units` |
| decision unit | 6,643 | +1206.4 | `make synth-units` |
| latency controller | 17,577 | +1253.8 | `make synth-units` |
| model store | 2,067 | +1066.8 | `make synth-units` |
| register block | 11,016 | +1288.8 | `make synth-units` |

Each unit was run on its own with the command that the target runs. The
sorter and transform figures come from an earlier run on the same RTL.

## Known issues

- `make synth` (the full-size top with one engine definition) has not
  finished. A first run was stopped after 85 minutes while Yosys was still
  mapping the broadcast, and the timing step of `syn/synth_top.sh` has never
  run. A second run synthesized the engine in 5 minutes and had mapped the
  broadcast and was mapping the feature former after 72 minutes, when it was
  stopped. The best figures are the per-unit ones above, and the cascade top
  has not been run through the target.
- `make pnr` has not been run. `doc/implementation.rst` gives the plan: one
  engine laid out once as a hard block (about 53,000 cells and 12 macros), the
  rest of the top flat around the 24 engines. The broadcast alone is about
  350,000 cells and drives about 29,000 wires.
- The feature former has only +111.4 ps of setup slack without wires (port
  `sorted_ctx_i` to a definition register). It is likely to fail after
  placement and has not been pipelined.
- The monitor (rate counters, spy buffer, playback injector) is not timed by a
  make target and has not been synthesized. The injector's per-lane CRC and
  its select register, which fans out to about 1,000 multiplexers, are the
  likely critical paths.
- CI takes about 44 minutes on a shared machine, well over the aim of ten
  minutes for lint, elab and test. The testbench builds and the mutants take
  most of it.
- The coverage and formal targets are not written yet. They are due now that
  every unit runs at the top level.
- A host access in the first cycle after a soft reset ends cannot be made,
  because the clearing write's own response has to be taken first. The cases
  make the first access that the protocol allows (`soft_reset_first_cycle`),
  and the link inputs and marker are driven in the first cycle itself.
- The cascade testbench checks `irq_o` only through `IRQ_STATUS` reads, not in
  every cycle. In the standalone cases `irq_o` rises at lock and stays high
  except in `irq_sources` and `xform_flag`, which enable one source at a time,
  and `MISSING` and `CASCADE_ERROR` are never isolated on `irq_o`.
- The specification does not give the cycle in which a lane error counter or
  `MARKER_ERRORS` increments. The model counts lane errors at the slot start
  and marker errors at `M + 12`, and the generator keeps register reads and
  resets away from those windows.
- The model keeps whole frames for the scores of flagged crossings, so it would
  count `SBE_COUNT` wrongly for a crossing with both a length fault and an
  injected single-bit error. No case combines the two.
- No case injects an uncorrectable error into a cascade partner's `XF_CTRL`,
  and no case places a spy freeze in the cycle of a soft reset, `ARM` or
  `STOP`. Both outcomes are specified and modelled.
- The model cannot combine a marker phase move with playback.
- A queued decision with another crossing ID behind the head of the latency
  controller's queue is ruled out by the bound assertion `a_dec_not_ahead` in
  simulation, not by a proof. The latency controller and elastic buffer
  proofs in `dv/formal` are not decided in a time that CI can spend, so
  `make formal` does not run them (see `dv/README.rst`).
- The receiver's unit testbench checks against a reference written together
  with the unit. The top-level cases, whose model was written from the
  specification alone, check the receiver independently.
- The tree engine netlist leaves reset with `sum_sbe_o` and `sum_dbe_o` at X
  (`make gate`). They are flip-flops without reset that load with `sum_valid_o`,
  in the RTL as well, and `ashl_tree` reads them only under `sum_valid`, so no X
  reaches the top. The feature former and broadcast netlists have not been
  through the gate-level checks, and only the decision unit, latency controller,
  model store and register block have run the `smoke` case as netlists.
- Mutant M13 is waived: it only adds writes of a context entry that is read
  after its slot ends (reason in `dv/mutants/waived.tsv`).
