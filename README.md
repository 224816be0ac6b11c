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

It runs `make lint` and `make elab` side by side, then `make test`,
`make coverage`, `make formal` and `make mutants`, and prints the time of each
stage. `.ci/run` installs the Python packages and ccache and calls it. The
tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy
and SciPy, ccache, and, for the synthesis targets, the OpenROAD flow scripts
with the ASAP7 platform.

Every simulation build writes its C++ with Verilator and compiles it in a
sub-make through ccache, so all builds share the job limit of the calling make
(`JOBS`, the number of cores by default) and a single cache in `build/ccache`.
Run the test targets with `-j`, for example `make -j8 test`, or they build one
file at a time. The builds are instrumented for coverage, so `make test` also
leaves the coverage data that `make coverage` merges. A mutant copy builds
with the same flags and finds most of its C++ in the cache (36 of 37 files
for a receiver mutant), so `make mutants` must run after `make test` to be
fast.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops, with and without the checkers |
| `make elab` | Yosys elaboration of both tops; fails on a latch, a loop, or an undriven or multiply driven net |
| `make test` | model self-test, 11 unit testbenches and 55 top-level cases (42 on the standalone testbench, 13 on the cascade testbench), all on fixed seeds from random initial state with assertions on |
| `make coverage` | merged line, branch and covergroup coverage of the runs of `make test`; fails below 90% of lines or branches of `rtl/` or on an unhit covergroup bin that is not a known miss |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make formal` | SymbiYosys proofs of SECDED, the model store, the register block, the cascade alignment buffer, the spy buffer and the elastic buffer (see `dv/README.rst`) |
| `make mutant-equiv` | the eqy proofs of the mutants listed as equivalent (outside CI) |
| `make synth-units` | synthesis and slow-corner timing of every unit alone (outside CI) |
| `make synth` | full-size synthesis of a top with one engine definition, and its timing (outside CI) |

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
| mutants | every one killed, at most two waived | 40 rows: 37 killed, 2 proved equivalent (`make mutant-equiv`), 1 waived | `make mutants`, `make mutant-equiv` |
| CI time | about ten minutes for lint, elab and test | Not measured in full, because the machine was shared with a load of 30 to 40. On 8 cores, `make lint` and `make elab` side by side took 657 s (455 CPU-s), and `make test` was stopped after 45 min with the unit benches done and 68 of the 435 testbench C++ files compiled. The 39 mutant rows other than M32, using the cache of those unit builds, took 1716 s (1749 CPU-s). On 2 cores (`taskset -c 0,1`, `JOBS=2`), lint and elab took 2253 s (393 CPU-s). | `make ci` stages run one by one on a clean clone |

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
- The CI time has not been measured in full since the builds were reorganized.
  Both timing runs were stopped in `make test` while the two coverage-instrumented
  testbenches were still compiling, on a machine with a load of 30 to 40, and
  mutant M32 (a top-level case) was left out of the mutant timing. The
  instrumented standalone testbench is 94 MB of C++ in 170 files and the
  cascade testbench 191 MB in 265 files. The optimized part compiled at about
  13 CPU-s per MB, so the two need at least 37 CPU-min, which is the largest
  part of CI. If that is too slow, they can be compiled at `-O1` instead of
  Verilator's `-Os`, which needs a measurement of the case run times as well.
  The switch of the tree unit bench back to `-Os` was not timed.
- `make coverage` has not completed a run, for the same reason. The data of
  the 11 unit benches alone, from the same builds, gives 99.8% of lines (2205
  of 2209) and 97.8% of branches (671 of 686) of the RTL files that the unit
  benches hold. The files in `rtl/top`, the standalone score path and the
  monitor wrapper are only simulated by the top-level cases and are not in
  these figures.
- Verilator 5.052 never counts the `if` arm of an `if` whose body is a
  `return`, even when the arm runs, as a small example shows. All 15 unhit
  branches of the unit data are of this kind, in `is_valid_item` of
  `ashl_model` and `count_next` of `ashl_regs`. They stay in the branch figure.
- `make ci` calls `make formal`, which is not written yet, so CI fails at that
  stage until it is.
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
  simulation, not by a proof. The latency controller proof in `dv/formal`
  is not decided in a time that CI can spend, so `make formal` does not run
  it (see `dv/README.rst`). The elastic buffer proof is run and closes.
- The receiver's unit testbench checks against a reference written together
  with the unit. The top-level cases, whose model was written from the
  specification alone, check the receiver independently.
- Mutant M13 is waived: it only adds writes of a context entry that is read
  after its slot ends (reason in `dv/mutants/waived.tsv`).
