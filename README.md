# Ashland-BDT

Ashland-BDT is a fixed-latency boosted-decision-tree classifier for a
collider level-1 trigger, written in SystemVerilog for ASAP7 at 440 MHz
(2273 ps). A new crossing arrives every 11 core cycles on 16 links. The block
checks and deskews the links, keeps the 8 highest-pT objects of each of four
types, forms 64 features, evaluates 264 trees of depth up to 6 on 24 engines,
and turns up to four class scores into a Padé logistic or softmax output and
eight trigger bits. One decision word per crossing leaves exactly `L` cycles
after the crossing's reference cycle `T0`, whatever the data, the errors or
the model. Nothing in the path can stall.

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

- Crossing sequencer locked to the marker, which a bad marker never moves.
- Per-lane CRC-16-CCITT, deskew of up to 8 cycles, frame checks, lane lock
  and error counters.
- Top 8 by pT of 44 slots per object type, with pT sums and counts.
- 64 programmable features, broadcast through two windows per engine.
- 24 tree engines of 11 trees, up to 4 classes.
- Active and shadow model banks with SECDED on every item and a swap at a
  programmed crossing ID.
- Padé logistic or softmax output of order 3 to 6.
- Eight trigger bits with thresholds, veto masks and fractional prescalers,
  from a staged menu.
- A default decision for every flagged crossing, in the same cycle.
- Rate counters, a spy buffer and a playback injector for self-test.
- A soft datapath reset that keeps the model and the registers.

## The two tops

Both tops wrap the same core, `ashl_bdt_core`, and have flat ports. Lint
and simulation add the list of bound checkers after the design's list.

| top | file list | checkers | what it is |
|---|---|---|---|
| `ashl_bdt_top` | `rtl/ashl_bdt_top.f` | `rtl/ashl_bdt_sva.f` | the standalone block, with `veto_i`, the decision unit, the trigger menu and the rate counters |
| `ashl_bdt_cascade_top` | `rtl/ashl_bdt_cascade_top.f` | `rtl/ashl_bdt_cascade_sva.f` | one chip of a pair that sums a 528-tree ensemble, with a 64-bit partial-score input and output, no `veto_i` and no decision unit |

The cascade chips send each other their exact class sums in cycles
`T0 + 37` to `T0 + 39`. Each chip adds its partner's sums at `T0 + 39 + W`,
where `W` is the programmed wait point, and sends a result word at `T0 + L`
with the decision word's layout and no trigger bits.

## Integration

The reset values and the exact rules behind this section are in the
Ashland-BDT interface specification.

| port | dir | width | use |
|---|---|---|---|
| `clk_i` | in | 1 | core clock, 440 MHz |
| `rst_ni` | in | 1 | hardware reset, synchronous, active low |
| `link_data_i` | in | 16 x 64 | link words, lane `n` in bits `64n+63:64n` |
| `link_valid_i`, `link_sof_i` | in | 16 each | word valid and frame start, one bit per lane |
| `marker_i`, `marker_xid_i` | in | 1, 12 | crossing marker strobe and its crossing ID |
| `veto_i` | in | 4 | external vetoes (standalone top only) |
| `dec_valid_o`, `dec_word_o` | out | 1, 32 | one decision word per crossing at `T0 + L` (the result word in the cascade top) |
| `mon_valid_o`, `mon_sop_o`, `mon_data_o` | out | 1, 1, 64 | three score monitoring beats per crossing from `T0 + L` |
| `s_axi_*` | | | AXI4-Lite slave, 16-bit address, 32-bit data, protection bits ignored |
| `irq_o` | out | 1 | level interrupt, active high |
| `casc_in_valid_i`, `casc_in_data_i` | in | 1, 64 | partner partial-score beats (cascade top only) |
| `casc_out_valid_o`, `casc_out_data_o` | out | 1, 64 | own partial-score beats at `T0 + 37` to `T0 + 39` (cascade top only) |

### Clock, reset and macros

There is one clock domain, every output comes from a flop, and resets are
synchronous. The block has no reset synchronizer, so `rst_ni` must come from
one in the `clk_i` domain. The testbenches hold it low for 10 cycles at the
start of a case, and under traffic for a single cycle, for every length from
2 to 10 cycles, or for 11 to 32 cycles. The one-cycle resets fall in every
phase of the 11-cycle slot, with the spy buffer frozen as well
(`hard_reset_one_cycle_phases`, `spy_frozen_reset_one_cycle` and their
`casc_` counterparts, and `trk_reset_hard_one_cycle`), and so do the
one-cycle datapath resets of `RELOCK` (`relock_every_phase`,
`casc_relock_phases`, `trk_relock_every_phase`). The resets of 2 to 10
cycles start and end in every phase (`hard_reset_short_lengths`,
`casc_reset_short_lengths` with `casc_reset_short_lengths_b_first`, and
`trk_reset_hard_short_lengths`), and meet the spy buffer and a swap as well
(`hard_reset_short_spy_swap`, `casc_spy_reset_short`). The track's shortest
soft resets, three cycles, start in every phase too
(`trk_reset_soft_shortest`). One-cycle hardware resets also fall in every
cycle of a model store read (`readback_hard_reset_one_cycle`,
`trk_reset_hard_model_read`).

The RTL instantiates two ASAP7 RAM macros, `fakeram7_128x64` and
`fakeram_256x64`, through `ashl_ram_sp`. Their simulation models in
`dv/macros` go after a top's file list, and `syn/config.mk` adds their LEF
and Liberty files to the flow. The cascade list includes the standalone one,
so a tool must be given the top's name.

### Marker and latency

`marker_i` is a one-cycle strobe every 11 cycles. The sequencer locks to
the first marker after a reset and then runs free. A bad marker flags its
crossing `MARKER`, and only a reset or `CTRL.RELOCK` moves the phase.

For a marker in cycle `M`, word 0 of every enabled lane must arrive in cycles
`M + R - 8` to `M + R`, where `R` is `RX_OFFSET` (8 to 63). So `R` must be at
least the word-0 delay of the latest lane and at most 8 more than that of the
earliest. For example, links whose word 0 arrives 3 to 9 cycles after the
marker work with `R` from 9 to 11. The crossing's reference cycle is
`T0 = M + R + 10`. `L` (`LATENCY`) runs from the intrinsic latency `L_MIN`
(76, or `78 + W` in the cascade top, read back in `LMIN`) to 176.

### Bring-up

A hardware reset leaves `CTRL.SOFT_RESET` at 1 and does not clear the model
banks. We bring the standalone top up with the steps below, and the
top-level testbench follows them in the same order.

1. Read `ID` (`0x4153_4244`), `VERSION` (`0x0000_0100`, release 1.0),
   `CONFIG` (`0x1040_8B18`, or `0x1040_9B18` in the cascade top) and `LMIN`.
2. Write `RX_OFFSET`, `LATENCY`, `LOCK_CFG`, `LANE_ENABLE`,
   `DEFAULT_DECISION` and `IRQ_ENABLE`. `RX_OFFSET` and `LATENCY` are taken
   only in soft reset.
3. Load the model into bank 1, which is the shadow bank after a hardware
   reset.
4. Write `0x8000_0000` (`NOW`) to `SWAP_CTRL`, which makes bank 1 active.
5. Write `TRIG_CTRL`, `TRIG_THRESH` and `TRIG_PRESCALE` of every trigger bit
   in use, then 1 to `MENU_COMMIT`. The commit stays pending until the first
   crossing takes it.
6. Write 0 to `CTRL`. The sequencer locks at the next marker, `STATUS` bit 0
   reads 1 and `SEQ_LOCKED` is raised.

The cascade top has no menu and no `DEFAULT_DECISION`, so it skips step 5
and that register. It writes `CASCADE_CFG` with the wait at 0, then
`LATENCY`, then `CASCADE_CFG` with the wait `W`, because a `LATENCY` below
`78 + W` is refused and so is a wait that would put `LMIN` above `LATENCY`.

The first decision leaves at `T0 + L` of the crossing whose marker locked the
sequencer. Every lane starts unlocked, so crossings get the default decision
with the `LOCK` flag until every enabled lane has sent `LOCK_CFG.GOOD` good
frames in a row. With the reset value of 4 and clean links, the fourth
crossing is the first one scored by the model (as in the `smoke` case), and
`LANE_LOCKED` then reads `0xFFFF`.

### Model loads and swaps

The C header `sw/ashl_bdt_regs.h` names every register, field and model
item address. Loads reach only the shadow bank. For each item, software
writes bits 45:32 to `MODEL_WDATA_HI` (used only by 46-bit node pairs) and
then bits 31:0 to `MODEL_DATA`. The block adds the SECDED code and
increments `MODEL_ADDR`, so consecutive items need one address write. A swap
is armed with a crossing ID 4 to 2047 crossings ahead, and that crossing and
every later one use the new bank. With `reg_write` standing for the system's
AXI4-Lite write:

```c
#include "ashl_bdt_regs.h"

extern void reg_write(uint32_t offset, uint32_t value);

void load_and_swap(uint32_t first, const uint64_t *items, unsigned count,
                   uint32_t xid)
{
  reg_write(ASHL_BDT_MODEL_ADDR, first);
  for (unsigned i = 0; i < count; i++) {
    reg_write(ASHL_BDT_MODEL_WDATA_HI,
              (uint32_t)(items[i] >> 32) & ASHL_BDT_MODEL_HI_DATA_MASK);
    reg_write(ASHL_BDT_MODEL_DATA, (uint32_t)items[i]);
  }
  reg_write(ASHL_BDT_SWAP_CTRL,
            ASHL_BDT_SWAP_CTRL_ARM | (xid & ASHL_BDT_SWAP_CTRL_XID_MASK));
}
```

After the swap the old bank drains for 13 slots (15 in the cascade top),
and then `SWAP_STATUS.DRAINING` clears and `SWAP_DONE` is raised. Software
must wait for either before the next load, because a `MODEL_DATA` write
while a swap is armed or draining is refused and sets
`ERR_STICKY.SHADOW_WRITE`. A write refused before the swap slot also
disarms the swap, so a partly loaded bank never goes live. Bit 9 of the
decision word gives the bank that scored the crossing. The exact cycles are
given in the Ashland-BDT interface specification, Bank swap.

`irq_o` is high while any bit of `IRQ_STATUS & IRQ_ENABLE` is set, and reset
leaves `IRQ_ENABLE` at 0. A status
bit stays set until software writes 1 to it. The error counters and the
flags of each decision word tell which crossing and lane an error hit.

## Track trigger

The track trigger `ashl_trk_top` is a second block in this repository, usable
without the classifier. It finds and fits charged-particle tracks in one region
of a six-layer barrel tracker for every crossing. It takes the same 16 links,
crossing marker and AXI4-Lite port as the classifier, reuses its link
receiver, and sends one track frame per crossing on two output lanes exactly
`L` cycles after `T0`. The Ashland-BDT track trigger interface specification
gives its ports, formats, arithmetic, registers and timing.

```
 16 links ─► ashl_rx ──► ashl_trk_stub ──► ashl_trk_match ──► ashl_trk_comb ──► ashl_trk_fit ──► ashl_trk_sel ──► ashl_trk_out ─► 2 output lanes
 marker ──►  sequencer,   superstrips,      1,408 patterns     2 stubs per       2 fitters,       best per road,   release at
             CRC, deskew  stub lists,       on 128 lanes       road and layer,   72 products,     duplicates,      T0 + L, CRC,
                          hit maps          x 11 beats, 16     4 combinations,   chi-square       pT order,        default frame
                          (4 copies)        roads              22 fit slots                       11 tracks

 AXI4-Lite ─► ashl_trk_regs ─► ashl_trk_model: two banks of patterns, constants and scalar items, SECDED, swap at a crossing ID
 irq ◄──────┘                   └─► load bus to the matcher's lanes and the fitters' constant memories
```

Its features:

- The classifier's receiver, sequencer, lane checks and lock, unchanged.
- Superstrip conversion per layer with drops of bad-layer and out-of-range
  stubs, and lists of 32 stubs per layer in four crossing copies.
- 1,408 patterns of six superstrips with don't-care bits, matched at
  `MATCH_MIN` 5 or 6, and a road list of the first 16 matches in bank order.
- Up to 4 combinations per road in 22 fit slots, and two linearized fitters
  whose parameters and residuals equal the float64 evaluation rounded once,
  with an exact chi-square.
- Best fit per road under a per-set cut, duplicate removal judged on all
  pairs, and the first 11 tracks in pT order.
- Two model banks of patterns, fit constants and scalar items with SECDED,
  loads to the shadow bank and a swap at a programmed crossing ID.
- Every capacity truncated, counted and flagged, an error mask that empties
  frames, a default frame, statistics over an interval and 11 interrupt
  sources.

| top | file list | checkers |
|---|---|---|
| `ashl_trk_top` | `rtl/ashl_trk_top.f` | `rtl/ashl_trk_sva.f` |

The top has the classifier's link, marker, AXI4-Lite, clock, reset and
interrupt ports and, in place of the decision and monitor outputs, `trk_data_o`
(2 x 64), `trk_valid_o` (2) and `trk_sof_o` (2). It instantiates the ASAP7
macro `fakeram7_64x256`, 28 of them for the fit constants, whose simulation
model is in `dv/macros`. Bring-up follows the classifier's steps with the
track registers of the specification: read `ID` (`0x4153_544B`), `VERSION`
(`0x0000_0001`, 0.1), `CONFIG` and `LMIN` (59), set `RX_OFFSET`, `LATENCY`,
`LOCK_CFG`, `LANE_ENABLE`, `ERROR_MASK` and `IRQ_ENABLE`, load the model into
bank 1 through `MODEL_ADDR`, `MODEL_WDATA_EXT`, `MODEL_WDATA_HI` and
`MODEL_DATA`, write `SWAP_CTRL.NOW`, then 0 to `CTRL`. The C header
`sw/ashl_trk_regs.h` names every register, field and item address.

## Building and testing

The checks use Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`,
SymbiYosys with Yices 2.7, Python 3.11 with NumPy and SciPy, GNU make, g++
and ccache. The targets outside CI also need the OpenROAD flow scripts with
the ASAP7 platform (`FLOW_HOME`), eqy and Icarus Verilog 13. The Python
packages are installed with pip:

```
python3 -m pip install 'numpy>=1.24' 'scipy>=1.10'
```

CI calls `.ci/run`, which makes the same install, installs ccache with
apt-get when it is missing (this needs the package registries and root),
fails on any other missing tool, and then runs `make ci`. That target runs
`make lint` and `make elab` side by side, then `make test`, `make coverage`,
`make formal` and `make mutants`, and prints the time of each stage.

A first run on a fresh clone can be as short as this:

```
make lint
make model-selftest
make tb-build
dv/tb/run_case.sh smoke
```

A case writes its files and `sim.log` to `build/cases/NAME`, and
`run_case.sh` exits with its result. The full suite needs `-j`, because every
simulation build compiles its C++ in a sub-make that shares the job limit of
the calling make:

```
make -j8 test
make coverage
make -j8 mutants
```

Reference model and top-level test cases, Running the tests, gives the run
times of a fresh clone, the result files and the job settings.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three tops, with and without the checkers, and on every synthesis shell and layout slice |
| `make elab` | Yosys elaboration of the three tops, failing on a latch, a loop, or an undriven or multiply driven net |
| `make test` | model self-test, 11 unit testbenches, 164 top-level cases (113 on the standalone testbench, 51 on the cascade testbench) and `make soak-ci`, on fixed seeds from random initial state with assertions on |
| `make unit-NAME`, `make unit-tests` | one unit testbench (NAME is one of `secded rx sort feat tree xform lat regs casc mon play`), or all eleven |
| `make model-selftest` | the reference model's own checks |
| `make tb-build`, `make tb-casc-build` | the standalone and cascade testbenches |
| `make top-tests`, `make top-case-NAME` | every top-level case, or one standalone case |
| `make soak-ci` | six fixed soak seeds on both testbenches, run by `make test` |
| `make coverage` | merged coverage of `make test`, failing below 90% of the lines or branches of `rtl/` or on an unhit covergroup bin that is not a listed miss |
| `make formal` | the SymbiYosys proofs of `dv/formal`, failing unless every proof passes |
| `make formal-lat` | the latency controller's three proof tasks alone |
| `make mutants` | every deliberate test bug of `dv/mutants/mutants.tsv`, applied to a copy and run against its test |
| `make trk-tests` | the track trigger's model self-test, its three unit testbenches (`make trk-unit-match`, `trk-unit-comb`, `trk-unit-fit`) and its 101 top-level cases, three of them short soak seeds (`make trk-case-NAME` runs one), all run by `make test` |
| `make trk-tb-build` | the track trigger's top-level testbench |
| `make trk-mutant-cases` | the track testbench and the case `trk_final_writes`, the test of the track mutant rows outside the unit benches, run by `make mutants`, which builds it at `-O0` without coverage |

The targets below are outside CI. Their times and memory were seen on an
8-core machine with 24 GB, usually shared with other runs.

| target | what it does | needs | time and memory |
|---|---|---|---|
| `make soak` | random cases from `SEEDS` seeds (200) from `SEED0` (1), one in four on the cascade testbench | both testbenches (built if missing) | 7 min 1 s for 200 seeds at `JOBS=8` alone on commit 75a39b7, 8 min 35 s at `JOBS=6` beside a two-core run on commit 8052e45 |
| `make trk-soak` | random track cases from the seeds of `TRK_SEEDS` (1 to 20), failing on any failing seed | the track testbench (built if missing) | see Measured results |
| `make synth-trk-units` | synthesis and timing of the track trigger's units and unit parts alone | `FLOW_HOME` | 2 to 16 minutes of yosys a unit, the combination builder the longest |
| `make synth-units` | synthesis, timing and a timing model of every unit alone | `FLOW_HOME` | about 107 minutes of yosys in all in the unit runs of the `make synth` pass on commit 0dca1a6, 0.2 to 29 minutes a unit (the broadcast, 3.4 GB), and a few minutes of timing a unit |
| `make synth` | timing of a top (`TOP=ashl_bdt_top` by default, or `TOP=ashl_bdt_cascade_top`) stitched from the unit netlists | `FLOW_HOME`, and the unit runs of `make synth-units`, which it makes first where they are missing or stale | about 50 minutes for `ashl_bdt_top` from a clean clone with `SYNTH_JOBS=4`, estimated from a 42-minute run at 3.5 GB before the fast corner models were added, and a few minutes more for the cascade top |
| `make pnr` | placement and routing of every layout piece in turn, with its sign-off figures | `FLOW_HOME`, and nothing else large beside it | 4 to 16 minutes a piece at commit 4cf1eb4, the sorter type 58 minutes at 13.7 GB and the monitor 50 minutes at 18.6 GB at commit 6f12f12, and the tree engine 96 minutes at 23.6 GB at commit 8c70e31, each alone with eight threads |
| `make gate` | the gate-level checks of the unit netlists (Implementation, Gate-level checks) | Icarus Verilog, `FLOW_HOME` and the netlists of `make synth-units` | 72 minutes in three parts beside a layout run on commit 0dca1a6, with testbench builds of up to 13 minutes and 8.0 GB |
| `make mutant-equiv` | the eqy proofs of the mutants listed as equivalent | eqy | up to 30 minutes a row, where `dv/mutants/equiv.sh` stops a proof |
| `dv/mutants/top.sh ID...` | the first top-level case that kills each given mutant, for the `top` column of `dv/mutants/mutants.tsv` | its own unmutated builds of both testbenches | about 8 (standalone) and 17 minutes (cascade) for those builds at `JOBS=2` with an empty compiler cache, then 1 to 3.5 minutes a row |

## Measured results

| figure | target | measured | measured by | result |
|---|---|---|---|---|
| intrinsic latency `L_MIN`, standalone | at most 80 | 76 | `make test` (`skew_max`, decisions at exactly `T0 + 76`) | met |
| intrinsic latency `L_MIN`, cascade | at most 80 | `78 + W`: 78 at W = 0, 80 at W = 2 | `make test` (`casc_latency_w0`, `casc_latency_w2`) | met for W of 2 or less, above 80 for a larger W |
| decision time | `T0 + L` for every crossing | exact for every crossing of every case in the six-core CI run on commit 7db5cd0, at L from 76 to 176 (standalone) and from 78 to 176 (cascade) | `make test` | met |
| last word of any lane to decision | at most 88 | 84 at L = 76 and 88 at L = 80 (standalone), 86 at L = 78 and 88 at L = 80 (cascade) | `make test` (`skew_max`, `long_run`, `casc_latency_w0`, `casc_latency_w2`) | met |
| throughput | one decision per crossing | 1.000 (2990 of 2990 crossings) in `long_run` and 1.000 (581 of 581 results) in `casc_latency_long` | `make test` | met |
| order-4 logistic error over \|x\| < 8 | within 2^-10 | 1.53e-4 (0.156 of 2^-10), constant outside the range | `make test` (`unit-xform`, model self-test) | met |
| scores and trigger bits | bit-exact with the model | bit-exact in every passing case, the 528-tree pair sums included | `make test` (`casc_pair_random`, `casc_pair_trained`) | met |
| `irq_o` | as the model predicts | exact in every cycle of every standalone case and of both chips of every cascade case | `make test` | met |
| RTL line and branch coverage | at least 90% each | 99.4% of lines (2281 of 2294), 98.1% of branches (710 of 724), merged over the 11 unit benches and 164 top-level cases on commit 7db5cd0 | `make coverage` | met |
| functional cover points | every bin hit or listed | 378 of 383 bins hit on commit 7db5cd0, the 5 `MISSING` bins listed as misses with their reason | `make coverage` | met |
| formal proofs | every proof decided | 12 proofs pass in 21 s on commit 7db5cd0, ten of them full and two the latency controller's 24-step bounded check and cover task. The latency controller is proved at slots of 3 cycles, `L` up to 12 and 4-bit crossing IDs | `make formal` | met, the latency controller at reduced size only |
| random soak | every seed passes | all 200 seeds (150 standalone, 50 cascade), 35,063 crossings, 12 redraws, all passed, in 4 min 18 s at `JOBS=6` on six cores beside a two-core run, on commit 7db5cd0, whose RTL and testbench are those that ship. The longest seed took 31 s (seed 91, cascade) | `make soak` | met |
| soak CI seeds | under 2 minutes | 6 seeds, 1,080 crossings, 1 redraw, all passed, in 21 s from the first generation to the last result at `JOBS=2`, in the two-core CI run on commit 2bb347c. Seeds 3, 36 and 39 draw extra frame starts | `make soak-ci` (in `make test`) | met |
| control outputs of a unit netlist after reset from X | 0 or 1 in every cycle | known in all 40 cycles for all 16 unit netlists of commit 0dca1a6, the cascade builds among them | `make gate` | met |
| `smoke` with unit netlists in the top | pass | pass on the netlists of commit 0dca1a6, 50 of 50 decisions at exactly `T0 + 80`, with the decision unit netlist, with the decision unit, latency controller, model store and register block netlists together, and with the broadcast netlist. The other unit netlists were not built into the top | `make gate` | met for the default groups |
| tree unit testbench with the engine netlist | every check passes | pass with six engine netlists of commit 0dca1a6 in the array, 858 checks passed and 0 failed. Builds with all 24 engine netlists passed 5 GB in Verilator and were stopped | `make gate` | met with 6 of 24 engines |
| cascade case with the cascade score accumulator netlist in both chips | pass | `casc_saturation` passes with the netlist of commit 0dca1a6, 90 of 90 results per chip at exactly `T0 + 80` and 282 of 282 partial-score beats | `make gate` | met |
| mutants | every one killed, at most two waived | 82 rows: the classifier's 52 (27 control, 25 data, two of them planted for the latency controller proof) and the track trigger's 30 (15 control, 15 data). 77 are killed, 3 proved equivalent (`make mutant-equiv`) and 2 waived, in the six-core clean-clone run of commit 7db5cd0 | `make mutants` | met |
| mutants, top-level column | measured outside CI | the 47 drawn rows that are not proved equivalent, measured again on commit 73f63a5 after the two refused-read cases joined the case order. 44 are killed by a top-level case. No case catches the waived M13 and M48, or M29, and the 3 drawn rows left out of the run are proved equivalent. Eleven rows now fail first in a case that joined the order after they were last measured. The proof rows M56 and M57 are not run at the top level, and the two retimed-access cases, the six one-cycle reset cases and ten later reset cases joined the order after this run | `dv/mutants/top.sh` | met for the 50 drawn rows |
| CI time | about half an hour for the whole `.ci/run` on 8 cores, well inside 120 minutes on 2 | A clean-clone run with an empty HOME at commit 2bb347c, held to cores 0 and 1, took 56 min (`make lint` and `make elab` 3.3, `make test` 34.3, `make coverage` 0.04, `make formal` 0.4, `make mutants` 18.1). Beside it, on cores 2 to 7, commit 7db5cd0, which adds only the classifier hosts' response check, passed in 21 min (lint and elab 2.4, test 12.1, coverage 0.04, formal 0.4, mutants 6.5). No run on all eight cores was made with the track trigger's tests and mutant rows in CI | `.ci/run` (`make ci`) | met |

The track trigger's figures below come from the track cases and unit
testbenches of `make test` on this repository's RTL.

| figure | target | measured | measured by | result |
|---|---|---|---|---|
| track `L_MIN` | at most 80 | 59, word 0 of every frame at exactly `T0 + 59` | `make trk-tests` (`trk_latency_59`) | met |
| track frame time | `T0 + L` for every crossing | exact in every frame of the 101 cases in the six-core CI run on commit 7db5cd0, at `L` 59 to 70, 72, 74 to 76, 78, 80, 90 and 176 | `make trk-tests` | met, one `L` from every residue modulo 11 |
| any lane's last word to word 0 of the track frame | at most 88 | 67 at `L = 59` with 8 cycles of skew (`trk_skew_lmin`, `trk_latency_59`), 88 at `L = 80` | `make trk-tests` | met |
| track throughput | one frame per crossing at 100% occupancy | every crossing of the 320-crossing `trk_occupancy` case has its frame | `make trk-tests` | met |
| track frames | bit-exact with the model | bit-exact in all 101 cases in the six-core CI run on commit 7db5cd0, and every fit of every case also equals the float64 evaluation | `make trk-tests` | met |
| fitter, matcher and combination builder alone | bit-exact with the model | 874, 1,509 and 600 checks, none failed, in the six-core CI run on commit 7db5cd0 | `make trk-unit-fit`, `trk-unit-match`, `trk-unit-comb` | met |
| track unit timing at WC, 2273 ps | no negative setup slack | least +645.9 ps (the road list network, at its input port), per unit in Implementation, Track trigger | `make synth-trk-units` | met for every unit part run |
| track soak | every seed passes | seeds 1 to 100 passed on commit 7db5cd0, every frame bit-exact at `T0 + L`, in 5 min 36 s at `JOBS=6` on six cores beside a two-core run | `make trk-soak` | met |
| track `irq_o` | as the model predicts | exact in every cycle of every track case up to its final register operations | `make trk-tests` | met |
| track trigger's share of `.ci/run` | about 6 minutes on 8 cores | 11.3 min on six cores (2 to 7) from a fresh clone with an empty compiler cache at commit 1576872, beside a two-core run: lint 0.2, its tests 5.8 and its 30 mutant rows 5.3 | the track targets of `make lint`, `make test` and `make mutants` | not met |

### Synthesis

Setup is read at the slow corner (WC) and hold at the fast corner (BC) at
2273 ps, with ideal clocks and no wires, so these are not sign-off figures.
Every unit alone has positive WC setup slack after `make synth-units` on
commit 0dca1a6, the least being +471.7 ps (the feature former), and
Implementation, Synthesis, gives the figures of each unit. The stitched tops
below come from one pass on commit 0dca1a6. The RTL that ships differs from
it in comments, whole-word names, the wiring of the register bus in the tops
and the register block shell, two port names of the standalone score
accumulator shell, and the logic of the receiver, the model store and the
register block that moved into shared modules for the track trigger. Each
change is shown to leave the logic as it was (Implementation, Synthesis, and
Implementation, Track trigger).

| stitched top | cells | WC setup, worst / between units (ps) | BC hold, worst / between units (ps) | measured by |
|---|---|---|---|---|
| `ashl_bdt_top` | 2,418,148 | +755.7 / +1033.8 | -7.9 / -1.5 (miss, before hold repair) | `make synth` |
| `ashl_bdt_cascade_top` | 2,410,450 | +1033.8 / +1033.8 | -7.9 / -1.5 (miss, before hold repair) | `make synth TOP=ashl_bdt_cascade_top` |

### Layout

`make pnr` lays the block out piece by piece, because the whole block does
not fit one layout run on a 24 GB machine. Small units go whole, the tree
engine goes whole as the hard block it will be at the top, and each larger
unit goes as one slice of its repeated part (Implementation, Layout,
Pieces). A piece meets sign-off with every net routed, no router violation,
and no negative setup or hold slack at WC or at BC, at 2273 ps.

The first ten pieces below were laid out at commit 4cf1eb4, the sorter type
and the monitor at commit 6f12f12, and the tree engine at commit 8c70e31.
The synthesized RTL of all three commits is that of the release, and all
thirteen pieces meet sign-off. The report script gained stricter checks of
its inputs during these runs. It read the last three pieces, and gives the
ten earlier pieces the same figures when run on them again. Implementation,
Layout, Results, gives the net counts and the steps of each run.

| piece | cells | WC setup (ps) | BC hold (ps) | BC setup (ps) | WC hold (ps) | measured by |
|---|---|---|---|---|---|---|
| model store, whole | 2,046 | +896.9 | +21.6 | +1140.0 | +46.6 | `make pnr` at 4cf1eb4 |
| decision unit, whole | 6,503 | +718.3 | +17.2 | +1287.7 | +45.6 | `make pnr` at 4cf1eb4 |
| receiver slice (sequencer and one lane) | 4,864 | +838.5 | +17.7 | +1352.5 | +41.6 | `make pnr` at 4cf1eb4 |
| register block, whole | 11,305 | +1112.6 | +20.0 | +1466.7 | +43.6 | `make pnr` at 4cf1eb4 |
| score accumulator, standalone, whole | 12,669 | +824.2 | +20.7 | +1338.5 | +43.1 | `make pnr` at 4cf1eb4 |
| latency controller, whole | 18,282 | +481.7 | +20.0 | +1441.8 | +55.0 | `make pnr` at 4cf1eb4 |
| score accumulator, cascade, with the cascade score path | 19,813 | +684.1 | +20.3 | +1270.0 | +48.0 | `make pnr` at 4cf1eb4 |
| broadcast slice (entry register and the filter of one engine) | 14,828 | +625.9 | +17.7 | +1251.5 | +39.3 | `make pnr` at 4cf1eb4 |
| feature former slice (two feature units with their items) | 20,447 | +611.3 | +21.1 | +1251.0 | +49.5 | `make pnr` at 4cf1eb4 |
| transform slice (one class lane with its divider) | 35,107 | +251.5 | +23.8 | +1094.7 | +53.4 | `make pnr` at 4cf1eb4 |
| sorter type (the sorter of one object type) | 32,373 | +303.8 | +25.2 | +1040.3 | +64.0 | `make pnr` at 6f12f12 |
| monitor, whole, with its 24 RAM macros | 33,859 | +159.4 | +15.8 | +701.2 | +45.6 | `make pnr` at 6f12f12 |
| tree engine, whole, with its 12 macros (the hard block placed 24 times) | 53,530 | +424.6 | +17.6 | +1291.4 | +54.7 | `make pnr` at 8c70e31 |

## Known issues

No known issue corrupts data or stops the block, and each entry says why.

- Layout covers the thirteen pieces above, not the whole block, and the
  floorplan of the 24 engine copies has not been tried (Implementation, Not
  run yet). The engine run peaked at 23.6 GB, so only a unit testbench fits
  beside it on a 24 GB machine. This is unfinished physical design and does
  not change the RTL's behaviour.
- Before any hold repair, the stitched tops of `make synth` miss hold at BC
  by -1.5 ps at 512 endpoints between units (the feature former into the spy
  buffer RAMs) and by -7.9 ps at the 12 bits of `marker_xid_i`
  (Implementation, Whole top). Setup has no failing path. Hold between units
  is repaired and signed off only once the top is laid out, so this is an
  open sign-off step, not a fault in the RTL.
- `make gate` ran in three parts, with the engine netlist six at a time in
  the tree unit testbench, and the receiver, sorter, feature former,
  transform and monitor netlists have had the reset check only
  (Implementation, Gate-level checks). This is a gap in gate-level
  verification, not a known fault in a netlist.
- The model does not know the cycle of an untimed access, so the case
  generator refuses one whose possible cycles span a change of outcome. The
  `meet_` and `casc_meet_` cases place each meeting of host requests,
  resets, link frames and partner words in every cycle of the window in
  which its outcome changes. The soak gives a refused access a slot and phase
  instead, drawn from the last cycle of its window and the ten after it, and
  `meet_untimed_rate_read` and `casc_meet_untimed_counts` do the same in
  fixed cases, so a bound early in a long window is met from after only. The
  soak still draws a case again when the drawn model is too small for its
  SECDED error or a locked sequencer would see a marker phase move (12
  redraws over seeds 1 to 200, generation only), and would do so for a
  refused access whose `REFUSED` event may meet another interrupt event,
  because the specification leaves the response cycle to the design. This
  limits the random test and not the design.
- The soak places extra frame starts only in its lane-fault runs, about one
  seed in three. Extra starts that meet playback, a reset or a marker phase
  move are placed by fixed cases only (`meet_frame_recut`, `pb_reset_cut`).
  This limits the random test and not the design.
- A `REFUSED` event cannot be placed in the first cycle `F` of a soft reset
  or `RELOCK`. An earlier access is answered before the `CTRL` write is
  accepted, and a read presented with the write samples no earlier than the
  end of `F + 1` (Reference model and top-level test cases, Model). The
  `meet_soft_reset_refused` cases place it in `F + 1` to `F + 3`. No port can
  reach cycle `F`.
- A host write in the first cycle after a soft reset ends cannot be made,
  because the clearing write's own response has to be taken first. A read
  presented with the clearing write counts as accepted in that cycle
  (`meet_soft_reset_refused`). No port can reach the untested case.
- A crossing uses a model word with an uncorrectable error as stored
  (Ashland-BDT interface specification, SECDED), so the bad data can show in
  its spy features, its `XFORM` flag and, in the cascade top, its partial
  sums. The crossing is flagged `MODEL` (and gets the default decision in the
  standalone top), so its data is never presented as good. A cleared leaf flag sends the traversal
  on to the pair below, and when software has never loaded that pair,
  whether the flagged crossing also counts in `SBE_COUNT` is undefined. The
  generator loads that pair whenever a flip clears a flag.
- `MISSING` cannot be raised from the ports, so no case isolates it on
  `irq_o` and its cover points are listed misses. The latency controller
  proof shows, at its reduced size, that it is never raised while a decision
  for every `T0` reaches the controller, which the fixed schedule gives. No
  port can reach it, and a crossing released as `MISSING` would still leave
  at `T0 + L` with the default decision.
- The latency controller is proved at a reduced size, with the slot length,
  the largest `L` and the ID width as parameters whose defaults are the
  product's, and at full size it is checked by bound assertions in
  simulation only. That a crossing's bank tag stays with it is proved only
  where the model store attaches it, and the tag of every decision word is
  compared with the model in simulation. This is a gap in verification, not
  in the design.
- The receiver's unit testbench checks against a reference written together
  with the unit. The top-level cases, whose model was written from the
  specification alone, check the receiver independently, so only one unit
  testbench is weaker.
- Verilator 5.052 never counts the `if` arm of an `if` whose body is a
  `return`, even when the arm runs. The unhit branches in `is_valid_item` of
  `ashl_model` and the counter update of the register block are of this kind. Only the
  coverage figure is affected.
- Mutants M13 and M48 are waived with their reasons in
  `dv/mutants/waived.tsv`, and an eqy proof of M48 was stopped by the
  30-minute limit of `dv/mutants/equiv.sh`. Each reason shows that the
  planted fault changes nothing that a reader of the signal sees, and
  neither fault is in the RTL that ships.
- The `top` column of `dv/mutants/mutants.tsv` is measured outside CI by
  `dv/mutants/top.sh`. No top-level case catches the waived M13 and M48, nor
  M29, which its unit testbench kills. M29 sets bits 45:32 of the load word
  of every 32-bit model item. With the fault, `model_narrow_readback` still
  reads zeros in `MODEL_RDATA_HI` 13:0 for 41 such items and all 104
  standalone cases of that run pass, so no port shows those bits. M33, M37, M42 and M44 are caught by
  bound checkers rather than by a port comparison, and the proof rows M56 and
  M57 have no top-level figure. This column measures the tests, and the
  faults it lists are planted in copies, not in the RTL that ships.
- The track trigger's mutant rows run in `make mutants`. The rows of the
  matcher, the combination builder and the fitter run their unit benches,
  and the 17 rows outside them run `make trk-mutant-cases`, which builds the
  track testbench at `-O0` without coverage and runs the one case
  `trk_final_writes`. M86 left the table because slang, the front end of
  `make lint` and `make elab`, refuses its out-of-bounds residual index,
  while Verilator builds it and wraps the index into a permutation of the
  residuals that leaves the chi-square unchanged. M88 was drawn for the
  fitter in its place. A case row rebuilds the track testbench, which takes
  30 to 40 s at two jobs, and M73 and M74 take about 130 s because their
  file lands in one very large generated function.
- The track trigger has no coverage figure, formal proof, layout or
  gate-level run yet, and its matcher and fitter were synthesized in parts
  (Implementation, Track trigger). The synthesis figures of the lane group
  and the road list come from the RTL before their compress network moved
  into the shared module `ashl_trk_match_compress`. The lane group is proved
  equal to the RTL before the move by a Yosys equivalence check, and the
  compress module equal to the old road-list network by a miter in ABC, but
  the equivalence check of the whole road list was stopped unfinished. These
  are gaps in verification and implementation figures.
- A default frame cannot be caused from the ports, because every stage has a
  fixed latency and the sequencer gives every crossing its ID. The
  `trk_default_*` cases reach it by a testbench `force` on the output
  controller's buffer write (`dv/trk/tb/tb_trk_inject_force.svh`), and
  they place only results that are missing or carry an ID behind their own.
  A result forced to an ID ahead of its own is held and later released under
  that ID, as an item below says. The specification does not say whether a
  crossing sent as a default frame keeps its other counts (`SBE_COUNT`,
  `TRUNC_COUNT`, the drop counters), so those cases inject only into
  crossings that have none.
- Track cases with a reset take no lane or marker faults, and the track
  soak never draws directed crossings together with a swap, a reset or an
  ECC error. These limit the tests, not the design.
- The track model takes a timed write to `ERROR_MASK` in a case but forms
  every frame and the statistics with the case's fixed mask, so no case
  changes the mask under traffic and the cycle in which a crossing samples
  it (Track trigger interface specification, Flags) is not run by a
  committed case. This limits the tests, not the design.
- The soaks draw hardware resets of 16 to 32 cycles (classifier) and 11 to
  32 cycles (track) only, so shorter resets are placed by the fixed cases
  alone. No cascade case places a hardware reset inside a model store read.
  The classifier generator refuses a timed release 7 or fewer cycles after a
  timed soft reset, so the shortest classifier soft resets are not placed
  by timed writes, and the track generator refuses a hardware reset that meets a register
  block access or a refused model store access in flight. No classifier case
  places a hardware reset in the response cycle of an access, so the hosts'
  check for a response with no access open never uses its first-cycle
  exception there (`trk_reset_hard_model_read` does so for the track
  trigger). These limit the tests, not the design.
- `syn/pnr_report.sh` counts a net as routed when it has any wire, so a net
  routed only in part would not show in its unrouted count, and it takes the
  BC libraries that the flow read without checking that they are the fast
  corner's. These are gaps in the sign-off script, not known faults in a
  layout.
- A road's combination count is a power of two, so the track case for one
  past the limit of 4 combinations has 8.
- The track output controller matches a buffered result to its slot by
  crossing ID. A result with a newer ID that no pending slot expects would
  hold up the results behind it. The sequencer gives every crossing its ID,
  so this cannot happen from the ports.
- The classifier's model store and register block were re-synthesized after
  their logic moved into shared modules, and their cell counts and slack
  moved by a few percent (Implementation), although both are proved equal to
  the RTL before the move. The stitched-top figures above come from the RTL
  before that change.
- The track trigger's share of `.ci/run` is 11.3 minutes on six cores
  from an empty compiler cache at commit 1576872, above the 6 minutes or so
  that the project sets for it, after two attempts to cut it (one short
  killing case for the mutant rows, and mutant builds at `-O0` without
  coverage that find unchanged objects in the compiler cache). About 4
  minutes of it is the build of the track testbench, with coverage
  instrumentation that the track figures do not use, and most of the rest is
  one testbench build per mutant row. The whole run stays well inside the CI
  limit, at 56 minutes on two cores at commit 2bb347c (Measured results).

## Documents and source tree

| document | where | contents |
|---|---|---|
| Ashland-BDT interface specification | [doc/interface.rst](doc/interface.rst) | ports, frames, timing, registers, resets, the cascade variant |
| Implementation | [doc/implementation.rst](doc/implementation.rst) | synthesis, the layout plan and its pieces, constraints, gate-level checks |
| Design review | [doc/design_review.rst](doc/design_review.rst) | the cases worked through the plan, the specification and the RTL, their fixes and the tests that exercise them |
| Ashland-BDT functional coverage plan | [doc/test_plan.rst](doc/test_plan.rst) | the covergroups of the top-level testbenches and the cases that hit them |
| Ashland-BDT track trigger interface specification | [doc/trk_interface.rst](doc/trk_interface.rst) | the track trigger's ports, formats, fit arithmetic, registers and timing |
| Track trigger reference model | [dv/trk/model/README.rst](dv/trk/model/README.rst) | the track model, its physics, the case keys and formats |
| Reference model and top-level test cases | [dv/README.rst](dv/README.rst) | the reference model, the case files, running the tests, the formal proofs, coverage, the soak and the mutants |

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, the file lists of both tops and of their checkers, the list of the shared files in `rtl/common` (`rtl/ashl_common.f`, which the synthesis lists include too), and the bound checkers in `rtl/sva/` |
| `dv/` | the reference model and case generator, the testbenches, the cases and `tests/known_issues.txt`, proofs, coverage scripts, mutants, gate-level checks, RAM models and lint waivers |
| `syn/` | flow configuration, constraints, and the synthesis, timing and layout scripts |
| `sw/` | C register headers of both blocks |
| `.ci/` | the CI entry point |
