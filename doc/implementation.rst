Implementation
==============

The block is taken to layout in pieces. The 24 tree engines are one
definition, so an engine is synthesized, placed and routed once and then
placed 24 times as a hard block. Everything else, the feature broadcast
included, is laid out flat at the top around the engine blocks.

Synthesis
---------

Every run uses the OpenROAD flow scripts with the ASAP7 platform, one flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). The clock is 2273 ps and every port has a maximum
delay of a fifth of the period and a minimum of zero on the far side.
Setup is read at the slow corner (WC) after synthesis, with ideal clocks and
no wire load, so the figures are not sign-off figures. The stitched tops
also read hold at the fast corner (BC).

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make synth-units``
     - synthesis and timing of every unit alone, each through a flat-port
       shell in ``syn/<unit>/`` where the unit has interface ports, and a
       timing model of each unit
   * - ``make synth``
     - the unit runs that ``TOP`` (default ``ashl_bdt_top``) needs, the glue
       of the top from the file list ``TOP_F`` (default ``rtl/<TOP>.f``), and
       timing of the top stitched from the glue and the unit models

A flat synthesis of the top would hold about two million cells, which does
not fit the memory we share, and one yosys process maps the big units one
after the other. ``make synth`` therefore works from one netlist per distinct
unit and stitches the top from them:

#. Every distinct unit is synthesized once, as ``make synth-units`` does it,
   two runs at a time (``SYNTH_JOBS`` sets another count) and only while more
   than 8 GB of memory is free. A
   netlist of ``make synth-units`` that is newer than its sources is used as
   it is. The 24 engines are one definition (``ashl_tree_engine``), so the
   engine is synthesized once.
#. Each unit run keeps the unit as a module of its own inside its flat-port
   shell, renamed from the slang name (``ashl_feat$ashl_feat_syn.u_feat``) to
   the source name (``ashl_feat``) by ``syn/unit_names.tcl``. OpenSTA times
   that module with every port given the port delays, and writes a timing
   model of its ports (``write_timing_model``) to
   ``build/syn_<shell>_<variant>/<unit>.lib``, and a second model at the
   fast corner to ``<unit>_bc.lib``.
#. The glue of the top (the top, the core, ``ashl_tree`` around the engines
   and, in the cascade top, ``ashl_casc_result``) is synthesized with every
   unit as a black box. Slang leaves the engine out because it has flat
   ports, and the other units are elaborated and then emptied by
   ``syn/unit_names.tcl``, because slang refuses a black box with interface
   ports. The black boxes then carry the same module and port names as the
   unit netlists (``feat.valid``, ``load.addr`` and so on).
#. OpenSTA links the glue netlist with the unit models and times the top,
   setup with the slow corner models and hold with the fast corner models.

Paths inside a unit are timed by the unit run, and paths between units and
through the top ports by the stitched top. The cascade top needs its own
netlists of the register block, the model store, the score accumulator and
the monitor, which take ``CASCADE = 1``. We build them with ``CASCADE=1
syn/unit_timing.sh`` (folder suffix ``casc``) and with the cascade shell of the
score accumulator.

Note that a unit is synthesized without the constants that the top ties to
its inputs (the partial-score inputs of the standalone build, for example),
so a unit netlist can be a little larger than a flat synthesis of the top
would make it.

From a clean clone, ``make synth`` took 42 minutes for ``ashl_bdt_top`` with
``SYNTH_JOBS=4`` and used 3.5 GB at most. That run came before the fast
corner models were added, which take up to 9 minutes more a unit (the
broadcast), so we expect about 50 minutes now. The cascade top then needs
its four cascade units and the stitch, a few minutes more.

Tree engine
-----------

An engine holds both model banks of 11 trees, the two copies of its local
feature file, six level stages and the class sums. The table lists what it
contains after the size work below.

.. list-table::
   :header-rows: 1

   * - piece
     - storage per bank
     - implemented as
   * - root words
     - 11 x 39 bits
     - flip-flops
   * - level 1 pairs
     - 11 x 53 bits
     - flip-flops
   * - level 2 pairs
     - 22 x 53 bits
     - one ``fakeram7_128x64``
   * - level 3 pairs
     - 44 x 53 bits
     - one ``fakeram7_128x64``
   * - level 4 pairs
     - 88 x 53 bits
     - one ``fakeram7_128x64``
   * - level 5 pairs
     - 176 x 53 bits
     - one ``fakeram_256x64``
   * - leaf pairs, two halves
     - 2 x 176 x 39 bits
     - two ``fakeram_256x64``
   * - window item
     - 39 bits
     - flip-flops
   * - local feature file
     - 2 copies x 64 x 16 bits, shared by both banks
     - flip-flops

Each bank has its own macros, so an engine holds 12 macros (six of each
shape) and the array 288. The pipeline reads only the active bank and the
load bus only the shadow bank, and every item goes through a SECDED decoder
where it is used.

The engine RTL is split into modules of its own: the feature file
(``ashl_tree_ffile``), one level stage (``ashl_tree_level``, six instances),
the node memories of one level in both banks (``ashl_tree_ram``), the load
decode and read-back (``ashl_tree_load``) and the window item
(``ashl_tree_window``). The breakdown below comes from the same synthesis
with every module kept (``SYNTH_HIERARCHICAL=1 syn/unit_timing.sh
ashl_tree_engine syn/tree/engine.f``).

.. list-table::
   :header-rows: 1

   * - piece
     - cells before
     - cells after
   * - root words, both banks (``ashl_ram_sp``)
     - 4,488
     - 4,488
   * - level 1 pairs, both banks
     - 6,054
     - 6,054
   * - level 2 pairs, both banks
     - 11,810
     - macros
   * - level 3 pairs, both banks
     - 23,158
     - macros
   * - feature file, two copies (``ashl_tree_ffile``)
     - 7,018
     - 7,019
   * - six level stages: feature read multiplexers, compare, token registers
     - 25,740
     - 25,474
   * - bank multiplexers and bank registers (``ashl_tree_ram``)
     - 2,001
     - 2,001
   * - nine SECDED decoders
     - 1,904
     - 1,919
   * - issue, corrected pair registers, leaf pick and class sums
     - 2,915
     - 2,867
   * - load decode and read-back (``ashl_tree_load``)
     - 546
     - 504
   * - window item (``ashl_tree_window``)
     - 444
     - 406
   * - macro wrappers
     - 16
     - 24
   * - total
     - 86,094
     - 50,756

Flip-flops went from 12,547 to 5,253 in this run. The flat synthesis of
``make synth-units`` gives 88,360 cells before, of which about 10,000 are
buffers that the mapping inserts for fan-out, and 53,412 after (53,530 once
the class-sum error flags were given a reset). The flat
count moves by a few thousand cells with the mapping alone. An earlier form
of the final RTL, with the feature file written through a variable copy
index, mapped to 49,343 cells, but it made elaboration of the whole block
with 24 engines run out of memory, so the file now has one register per
entry and copy.

Size work
~~~~~~~~~

Before the size work an engine held 12,507 flip-flops, of which 9,020 were
node storage of levels 0 to 3 in both banks and 2,048 the feature file. In
flip-flops, levels 2 and 3 of one bank took 870 and 1,706 um2 with their
enables and read multiplexers, against 344 um2 for a 128x64 macro. Three
changes were made, none of which moves a port or changes the engine's cycle
timing:

* Levels 2 and 3 moved from flip-flops into one 128x64 macro per bank. The
  RAM wrapper takes its flip-flop limit as a parameter, and the node
  memories use 1,024 bits, so the root (429 bits per bank) and level 1 (583
  bits) stay in flip-flops, where they take about one macro's area.
* Level 1 is read one cycle after the root instead of together with it.
  Its pair is then corrected in the cycle of the root compare and goes
  straight into the level 1 stage, which removes a 55-bit register.
* The window read-back registers the bank bit instead of the 39-bit word.
  This is safe because a window write never comes in the same cycle as a
  read.

The feature file copies, the six feature read multiplexers and the nine
SECDED decoders stay. Both copies are needed because the last tree of a
crossing reads the file at level 5 six cycles after the next crossing has
begun to load the other copy, and each level stage must read any of the 64
features of its own crossing in every cycle.

Layout plan
~~~~~~~~~~~

The engine is laid out once as a hard block and placed 24 times. Its ports
are the file load from the broadcast (1,024 lane bits, 192 entry controls and
4 beat bits), the 52 window bits back to the broadcast, the load bus and its
read-back, and the class sums, about 1,480 pins in all. The 12 macros go along
two edges of the block, with each level's pair of banks next to the level
stage that reads it. The feature file and the six level stages sit in the
middle, because every level stage reads all 2,048 file bits. The feature
read multiplexers are the largest logic in the block, so the file copies
should be placed as two columns between the stages rather than in one corner.

Feature former
--------------

The feature former has 32 units. Each unit forms one feature of beat 0 and
one of beat 1 in consecutive cycles, through four stages: pick, partial
products, product, and the shift with offset and saturation. The definition
words (``FEATDEF_A`` and ``FEATDEF_B``, 128 per bank) are held in
flip-flops next to the units.

In the first version the bank tag of the sorted crossing selected the
definition words in the pick cycle, and their SECDED decode and the 32-to-1
object pick followed in the same cycle. That path, from the port
``sorted_ctx_i`` through the decode and the pick, had +111.4 ps of slack,
which would not survive placement.

The bank of a crossing is known well before its sorted objects arrive. The
receiver attaches the bank tag to every word it hands to the sorter, and the
sorter delivers a crossing exactly ``LAT_SORT`` (4) cycles after its last
word. The feature former therefore also reads the receiver bus
(``ashl_obj_if``, connected in ``ashl_bdt_core``) and shifts the valid bit
and bank tag of each last word through four registers. One cycle before each
pick, every unit selects and decodes the words of that pick into a
definition register: beat 0 three cycles after the last word, and
beat 1 in the cycle in which beat 0 is picked. The pick cycle then starts
from decoded fields.

Latency, port timing and the error flags are unchanged. The words are
decoded one cycle earlier than before, which gives the same result because
the words of a crossing's bank cannot change while the crossing is in
flight. Loads reach only the shadow bank, and after a swap the old bank is
locked until the drain ends. The bound checker asserts that every sorted
crossing arrives in the cycle and with the bank that the look-ahead
predicted.

.. list-table::
   :header-rows: 1

   * - figure
     - pick-cycle decode
     - decode one cycle ahead
   * - cells
     - 307,097
     - 311,604
   * - area (um2)
     - 35,671
     - 36,733
   * - worst setup slack (ps)
     - +111.4
     - +452.3
   * - worst path
     - port ``sorted_ctx_i``, bank decode and pick
     - ``scale_q`` to ``high_q`` in a unit

Both columns are from the flat-port shell timing that ``make
synth-units`` used before it timed the unit module alone. The look-ahead adds
4,507 cells, among them 2,048 flip-flops of definition registers (64 per
unit). The table of measured figures below gives the feature former with
the look-ahead, timed as a unit module with the current target.

The worst paths now sit in the arithmetic stages of the units. The table
gives the worst slack per stage in the same run.

.. list-table::
   :header-rows: 1

   * - stage
     - endpoint
     - worst setup slack (ps)
   * - high partial product (24 x 8, signed)
     - ``high_q``
     - +452.3
   * - low partial product (24 x 9)
     - ``low_q``
     - +466.1
   * - shift, offset and saturation
     - ``feature_o``
     - +481.8
   * - product sum
     - ``product_q``
     - +717.4
   * - definition select and decode
     - ``def_a_q``, ``def_b_q``
     - +1012.5
   * - pick, from port ``sorted_top_i``
     - ``raw_q``
     - +1250.5

The first three stages end within 30 ps of a fifth of the period and were
not split further. Yosys passes ABC the whole period as its delay target
(``-D 2273``), and the adders on these paths come out as ripple chains of
``MAJx2`` cells. We think ABC gives back delay for area up to its target, so
a split stage would likely land near the same figure.

Feature broadcast
-----------------

The broadcast registers the two beats of a crossing once and then, for each
engine, rotates each beat for the two windows and registers the rotated lanes
and the entry controls. Those per-engine registers (1,216 bits per engine,
29,184 in all) drive about 29,000 wires to the engines, and the rotators are
two 32-lane barrel shifters per engine.

For layout, the broadcast will be split in two pieces. The entry register and
the copy flag stay in one place near the feature former. The per-engine
filter (the window decode, the two rotators and the lane registers) is
placed next to its engine block, so that only the registered beat (512 bits)
and about 20 control bits cross the die, as a buffered tree with one branch
per engine. The 1,216 filter outputs of each engine then run only to the
engine next to them, and the 52 window bits come back the same short way.
Moving the filter inside the engine block would save the separate placement,
but it changes the engine ports, so it is left for a later revision.

The broadcast alone maps to 351,952 cells (``make synth-units``), about
14,700 per engine, so the per-engine filters are the bulk of it.

Transform
---------

Each class lane of the transform runs a numerator and a denominator Horner
chain of six steps (``ashl_xform_mac``), and every step takes two cycles, as
the latency budget of the specification fixes. A step takes the chain value
``p`` (20 bits) and the input ``s`` (18 bits) in its first cycle and the
coefficient in its second.

In the first version the first cycle held the whole 20 x 18 bit signed
product, and the second cycle rounded it, added the coefficient and
saturated. The multiply was the worst path of the unit at +426.3 ps, below
the fifth of the period that we keep for wires.

The step now splits ``s`` at bit 9. The first cycle registers two 20 x 9 bit
products, ``p`` times the unsigned low half of ``s`` (``part_low_q``) and
``p`` times its signed high half (``part_high_q``). The second cycle joins
them, with the high part shifted up by 9 bits, and then rounds, adds the
coefficient and saturates as before. The result is bit-exact with the single
multiply. The step still takes two cycles, so the stage numbers,
``LAT_XFORM`` and ``L_MIN`` are unchanged. The split costs 20 flip-flops per
step, 960 over the 48 steps of the four lanes.

The table gives the worst slack per stage after the split, from the
``make synth-units`` run of that change. Both halves of the step now clear
the margin by about 200 ps, and the worst path of the unit has moved to the
class scores coming in on the port. In the run on commit 0dca1a6 (see
Measured figures) that port path has +673.1 ps, and the worst register to
register path, from ``part_high_q`` into ``p_o``, has +688.5 ps.

.. list-table::
   :header-rows: 1

   * - stage
     - endpoint
     - worst setup slack (ps)
   * - magnitude, from port ``score.score``
     - ``offset_q``
     - +626.0
   * - join, round, add and saturate
     - ``p_o``
     - +653.2
   * - partial products (20 x 9)
     - ``part_low_q``, ``part_high_q``
     - +656.1

Measured figures
----------------

Every figure below is after synthesis at the slow corner with a 2273 ps clock
and no wires. The unit figures are measured by ``make synth-units`` on the
unit module alone, with every port given a fifth of the period on the far
side. Every row comes from one pass of ``make synth`` for both tops, which
synthesized each unit from an empty ``build/`` four runs at a time
(``SYNTH_JOBS=4``, two threads each) beside testbench builds, and the
synthesis time is the wall time of the two yosys steps in that pass. The pass
ran on commit 0dca1a6. The RTL that ships differs from it in four ways, each
shown to leave the logic as it was. Comments changed, and the Verilator
preprocessor output, which drops them, is the same. Abbreviated names became
whole words, and for every file list the preprocessor output with the names
mapped back is token for token the same. The flat AXI4-Lite ports of both tops
and of the register block shell reach the register bus through one shared
module, which Yosys equivalence proves equal to the old wiring for the
register block shell in both builds and for both tops with their core as a
black box. Two ports of the standalone score accumulator shell took the names
of the cascade shell's ports.

The model store changed after that pass as well. Its indirect window and its
bank swap moved into two shared modules (``ashl_model_window`` and
``ashl_swap_ctl``), which the track trigger's model store uses too. Yosys
equivalence (``equiv_make``, ``equiv_simple`` and ``equiv_induct``, with every
register of the new store paired with the old one) proves the old and new
store shells equal in both builds, on every output and every register, from
the first reset cycle on. ABC maps the regrouped logic a little differently,
so the store synthesized again has 2,048 cells, 287 um2 and +1039.4 ps
standalone, and 2,037 cells, 289 um2 and +1044.8 ps in the cascade build. The
model store rows below are of the store before the change, and its layout
(Layout, Results) is of the store after it.

The register block changed after that pass too. Its AXI4-Lite front end, the
WC counters, the W1C status bits with the interrupt enable and line, the lane
error counters, ``CTRL`` and the model store port moved into shared modules
(``ashl_axil_slave``, ``ashl_reg_counter``, ``ashl_reg_w1c``,
``ashl_reg_irq``, ``ashl_reg_lane_err``, ``ashl_reg_ctrl`` and
``ashl_reg_model_port``), which the track trigger's register block uses too.
The front end has one wait state for a forwarded access where the block had
one for the model store and one for the monitor pages, and a flag names the
target. Yosys equivalence (``equiv_make``, ``equiv_simple`` and
``equiv_induct``, with every register of the old block paired with its new
place, and the two old wait states with the new one and its flag) proves the
old and new register block shells equal in both builds, on every output and
every register. Synthesized again, the block has 11,524 cells, 1,556 um2
and +1371.9 ps standalone, and 9,868 cells, 1,399 um2 and +1449.2 ps in the
cascade build. The old RTL synthesized in the same way gives 11,253 cells,
1,531 um2 and +1333.0 ps, and 9,871 cells, 1,399 um2 and +1370.7 ps. The
register block rows below are of the block before the change, and its
layout (Layout, Results) is of the block after it.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - worst setup slack (ps)
     - synthesis (min)
   * - link receiver
     - 68,478
     - 10,940
     - +1072.8
     - 4.3
   * - sorter
     - 138,700
     - 18,110
     - +1158.8
     - 15.9
   * - feature former
     - 311,977
     - 36,763
     - +471.7
     - 23.1
   * - feature broadcast, 24 engines
     - 351,952
     - 43,271
     - +1124.4
     - 29.0
   * - one tree engine
     - 53,530
     - 12,822
     - +1274.9
     - 3.0
   * - score accumulator, standalone
     - 12,965
     - 1,916
     - +1130.0
     - 1.7
   * - score accumulator, cascade
     - 19,436
     - 2,861
     - +957.4
     - 1.6
   * - transform
     - 171,645
     - 22,466
     - +673.1
     - 20.3
   * - decision unit
     - 6,452
     - 917
     - +1130.2
     - 0.6
   * - latency controller
     - 18,441
     - 2,626
     - +1253.3
     - 0.7
   * - model store, standalone
     - 2,080
     - 292
     - +1047.3
     - 0.3
   * - model store, cascade
     - 2,011
     - 285
     - +1064.6
     - 0.2
   * - register block, standalone
     - 11,161
     - 1,518
     - +1334.7
     - 0.9
   * - register block, cascade
     - 9,871
     - 1,399
     - +1370.7
     - 1.0
   * - monitor, standalone
     - 34,006
     - 13,546
     - +793.5
     - 2.1
   * - monitor, cascade
     - 27,648
     - 12,645
     - +991.5
     - 2.0

The engine area includes its 12 macros and the monitor area its 24 macros
(spy buffer and playback images, all ``fakeram7_128x64``).

Short paths
~~~~~~~~~~~

A unit with less than a fifth of the period (455 ps) of slack should be
pipelined before layout, because wires will take most of that margin. The
table lists the paths that were below it. The two feature former rows are from
the run before the look-ahead definition decode, which removed the first path,
and the second run of the feature former is above the margin. The transform
row is from the run before the Horner multiply was split (see Transform above
for its figure now).

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - start
     - end
     - logic
   * - feature former
     - +225.8
     - port ``sorted.ctx[9]`` (the bank bit of the crossing context)
     - ``g_unit[7].u_unit.raw_q[10]``
     - the bank bit picks the definition words of all 32 units (a fan-out
       tree of eight buffer levels), then the SECDED decoder of definition A,
       a second fan-out tree, the object pick ``top_i[obj_type][rank]`` and
       the field and source multiplexers
   * - feature former
     - +438.2
     - ``g_unit[21].u_unit.scale_q[9]``
     - ``g_unit[21].u_unit.high_q[30]``
     - the 24 x 8 bit signed multiply of ``raw_q`` by the upper half of the
       scale, register to register
   * - transform
     - +426.3
     - ``g_lane[2].u_lane.s_q[9][5]``
     - ``g_lane[2].u_lane.g_step[5].u_num.product_q[37]``
     - the 20 x 18 bit signed multiply of one Horner step
       (``ashl_xform_mac``), register to register

The first feature former path starts at the sorter's output register, so the
sorter's clock-to-output delay comes on top of it in the block. The monitor
is well clear. Its worst path runs from ``dp_rst_ni`` through the
end-of-interval compare of the rate counters to ``csr.rate_done``
(+793.5 ps), and its worst register to register path, inside the playback
injector, has +1244.5 ps, so neither the select fan-out nor the per-lane CRC
of the injector needs a stage. The cascade build has +991.5 ps from
``releases.word[27]`` to ``csr.spy_frozen``.

Whole top
~~~~~~~~~

The table gives the cells of both tops, stitched by ``make synth`` and
``make synth TOP=ashl_bdt_cascade_top`` from the unit netlists of the table
above. The glue (top, core, engine sums and load decode of ``ashl_tree``,
and the result words of the cascade build) maps to 5,571 cells in each top.

.. list-table::
   :header-rows: 1

   * - piece
     - instances
     - cells, standalone
     - cells, cascade
   * - tree engines
     - 24
     - 1,284,720
     - 1,284,720
   * - feature broadcast
     - 1
     - 351,952
     - 351,952
   * - feature former
     - 1
     - 311,977
     - 311,977
   * - transform
     - 1
     - 171,645
     - 171,645
   * - sorter
     - 1
     - 138,700
     - 138,700
   * - link receiver
     - 1
     - 68,478
     - 68,478
   * - monitor
     - 1
     - 34,006
     - 27,648
   * - score accumulator
     - 1
     - 12,965
     - 19,436
   * - latency controller
     - 1
     - 18,441
     - 18,441
   * - register block
     - 1
     - 11,161
     - 9,871
   * - decision unit
     - 1
     - 6,452
     - none
   * - model store
     - 1
     - 2,080
     - 2,011
   * - glue
     - 1
     - 5,571
     - 5,571
   * - total
     -
     - 2,418,148
     - 2,410,450

Setup is read at the slow corner (WC) and hold at the fast corner (BC), each
with the unit models of that corner. Both are before layout, with ideal
clocks, no wires and no hold buffers.

.. list-table::
   :header-rows: 1

   * - check
     - standalone
     - cascade
   * - worst setup slack, WC
     - +755.7 ps, ``rst_ni`` through the datapath reset gate to the monitor
     - +1033.8 ps, the class scores from the score accumulator into the
       transform
   * - worst setup slack between units, WC
     - +1033.8 ps, the same path as the cascade top's
     - +1033.8 ps
   * - worst hold slack between units, BC
     - -1.5 ps at 512 endpoints, the feature former's output register
       into the monitor
     - the same
   * - worst hold slack, BC, the input ports included
     - -7.9 ps at 524 endpoints (hold TNS -799.6 ps), ``marker_xid_i``
       into the receiver
     - the same

No setup path fails in either top. Every path between units has more than
1,000 ps, because every unit registers its outputs and the stitch has no
logic between units other than the reset gate and the engine sums of
``ashl_tree``. Paths from the top ports take a fifth of the period at the
port, and the worst of them runs from ``rst_ni`` through the datapath reset
gate, which drives every unit and will be buffered in layout.

The hold figure is negative in both tops. The 512 endpoints between units
are the monitor inputs that carry the features of a crossing from the
feature former's output register straight into the data pins of the spy
buffer RAMs, whose library gives a hold time of 50 ps at every corner,
against 48.5 ps of clock-to-output delay at BC. The other 12 are input
ports, the 12 bits of ``marker_xid_i`` with their minimum delay of zero,
into the receiver. Nothing repairs hold before layout. The monitor is laid
out with the same constraint file, so its feature inputs reach the same RAM
pins, and it meets +15.8 ps at BC after its hold repair (see Results below).
The stitched top has not been laid out, so the hold of the paths between
units is not signed off (see Not run yet).

Layout
------

The whole block does not fit one layout run on the machine we share, so
``make pnr`` takes it through the stock OpenROAD flow piece by piece. A unit
under about 40,000 cells goes whole, the tree engine goes whole as the hard
block it will be at the top, and each larger unit goes as one slice of its
repeated part. Every piece is a flat-port top (``syn/<unit>/`` for a whole
unit, ``syn/pnr/`` for a slice), and every piece uses the same
``syn/config.mk`` and ``syn/constraints.sdc``. The target runs the pieces in
turn, roughly by size with the tree engine last, and prints one row of
figures per piece.

.. code-block:: sh

   make pnr                                        # every piece, outside CI
   syn/pnr.sh ashl_dec_syn syn/dec/dec.f           # one piece
   syn/pnr_report.sh ashl_dec_syn                  # its figures again

The per-piece settings are kept to two. ``CORE_UTILIZATION`` (default 40)
sets the die from the cell area and can be lowered for a piece whose pins do
not fit round a small die, through a third field in ``PNR_PIECES`` in the
Makefile. ``NUM_CORES`` (default 2) sets the threads of each step.

Constraints and corners
~~~~~~~~~~~~~~~~~~~~~~~

The clock is 2273 ps on ``clk_i``. Every other input, the resets
included, has a maximum delay of 454.6 ps and a minimum of 0 ps, and every
output has the same pair. The flow loads both corners (``CORNERS = WC BC``)
so that the repairs after placement, clock tree synthesis and routing see
setup and hold at both.

The input delays count from the clock arrival at one of the piece's own flops
(``-reference_pin``), because a unit's inputs come from flops on the same
clock tree. We started with the inputs at the ideal clock edge. The decision
unit then failed hold at 676 endpoints by up to 114 ps, close to the insertion
delay of its clock tree, and the hold repair stopped at its buffer limit after
1,451 buffers. Counting from a flop's clock also removes the insertion delay
from the setup budget of every input path, so the change makes setup harder,
not easier. There are no other timing exceptions.

Sign-off figures
~~~~~~~~~~~~~~~~

The flow's finish report gives one worst hold slack over both corners, so
``syn/pnr_report.sh`` times the routed database (``6_final.odb`` with the
extracted ``6_final.spef``) again in OpenROAD. It reads the libraries that
the flow read for each corner and the committed constraints, and reports
setup and hold at each corner. A signal net counts as routed when it has a
wire in the final database, and the SPEF must hold a ``D_NET`` section for
every signal net, because OpenROAD reads a truncated SPEF without a warning.
The DRC figure is the violation count after the last detailed-route iteration
in ``5_2_route.log``. It is taken only when the router's completion message
follows it, and ``5_route_drc.rpt`` must list the same number of violations. Area and
utilization come from ``report_design_area`` and power from ``report_power``
at WC.

The script stops with an error, and writes no summary, when a file is
missing, when the timing step fails or runs longer than ``SIGNOFF_TIMEOUT``
seconds (default 3600), or when a figure is not a finite number in the form
the script expects. A slack must have at most six digits before the point,
which rules out the INF that OpenSTA gives an unconstrained path.

A piece meets sign-off when every net is routed, the router reports no
violation, and none of the four worst slacks (setup and hold, each at WC and
at BC) is negative. A slack printed as -0.0 ps counts as negative, since it
was below zero before rounding.

Pieces
~~~~~~

.. list-table::
   :header-rows: 1

   * - piece (top)
     - contents
     - left out
   * - ``ashl_model_syn``
     - model store, whole
     -
   * - ``ashl_dec_syn``
     - decision unit, whole
     -
   * - ``ashl_rx_slice``
     - crossing sequencer, lane 0 with its CRC checker and elastic buffer
     - lanes 1 to 15 and their buffers, the beat registers, flag gathering
       and the lane event outputs of ``ashl_rx``
   * - ``ashl_regs_syn``
     - register block, whole
     -
   * - ``ashl_score_syn``
     - score accumulator, standalone build, whole
     -
   * - ``ashl_bcast_slice``
     - broadcast entry register and copy flag, and the filter of one engine
       (window decode, two rotators, lane and entry-control registers)
     - the filters of the other 23 engines and the fan-out of the
       registered beat to them
   * - ``ashl_lat_syn``
     - latency controller, whole
     -
   * - ``ashl_score_casc_syn``
     - score accumulator, cascade build, with the cascade score path
       (``ashl_score_casc``: partial word out, partner alignment and sum)
     -
   * - ``ashl_xform_slice``
     - one class lane (numerator and denominator Horner chains) and its
       ratio divider
     - the other three lanes and ratio dividers, the four normalizing
       dividers, the banked items, the magnitude and clamp stages and the
       side buffer
   * - ``ashl_sort_type``
     - one object type of the sorter, whole (rank network, merge, sum and
       count)
     - the other three types, the threshold items and the output registers
       of ``ashl_sort``
   * - ``ashl_feat_slice``
     - two feature units and their eight definition items per bank
     - the other 30 units and their items, the crossing hold registers, the
       bank look-ahead and the stage control, whose enables and definition
       selects come in on ports
   * - ``ashl_mon_syn``
     - monitor, standalone build, whole (8 spy and 16 playback macros)
     -
   * - ``ashl_tree_engine``
     - one tree engine, whole, with its 12 macros
     -

A slice leaves out copies of what it contains, so its worst paths are the
unit's worst paths, except those that run between copies or across the
unit's full width (for example the receiver's flags gathered over 16 lanes, or
the broadcast's fan-out to 24 engines). Those are top-level paths.

Results
~~~~~~~

The table holds the latest run of each piece that reached the end of the
flow, with the figures of ``syn/pnr_report.sh``. Slack is in ps, and the cell
count is the synthesized count before buffering.

.. list-table::
   :header-rows: 1

   * - piece
     - cells
     - macros
     - utilization
     - WC setup
     - BC hold
     - BC setup
     - WC hold
     - DRC
     - routed nets
     - measured by
   * - ``ashl_model_syn``
     - 2,046
     - 0
     - 45%
     - +896.9
     - +21.6
     - +1140.0
     - +46.6
     - 0
     - 2,636 of 2,636
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_dec_syn``
     - 6,503
     - 0
     - 45%
     - +718.3
     - +17.2
     - +1287.7
     - +45.6
     - 0
     - 7,831 of 7,831
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_rx_slice``
     - 4,864
     - 0
     - 43%
     - +838.5
     - +17.7
     - +1352.5
     - +41.6
     - 0
     - 5,003 of 5,003
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_regs_syn``
     - 11,305
     - 0
     - 43%
     - +1112.6
     - +20.0
     - +1466.7
     - +43.6
     - 0
     - 11,964 of 11,964
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_score_syn``
     - 12,669
     - 0
     - 45%
     - +824.2
     - +20.7
     - +1338.5
     - +43.1
     - 0
     - 16,821 of 16,821
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_lat_syn``
     - 18,282
     - 0
     - 41%
     - +481.7
     - +20.0
     - +1441.8
     - +55.0
     - 0
     - 17,624 of 17,624
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_score_casc_syn``
     - 19,813
     - 0
     - 44%
     - +684.1
     - +20.3
     - +1270.0
     - +48.0
     - 0
     - 23,849 of 23,849
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_tree_engine``
     - 53,530
     - 12
     - 41%
     - +424.6
     - +17.6
     - +1291.4
     - +54.7
     - 0
     - 54,506 of 54,506
     - ``make pnr`` at commit 8c70e31
   * - ``ashl_bcast_slice``
     - 14,828
     - 0
     - 46%
     - +625.9
     - +17.7
     - +1251.5
     - +39.3
     - 0
     - 17,814 of 17,814
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_feat_slice``
     - 20,447
     - 0
     - 42%
     - +611.3
     - +21.1
     - +1251.0
     - +49.5
     - 0
     - 22,854 of 22,854
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_xform_slice``
     - 35,107
     - 0
     - 41%
     - +251.5
     - +23.8
     - +1094.7
     - +53.4
     - 0
     - 34,600 of 34,600
     - ``make pnr`` at commit 4cf1eb4
   * - ``ashl_sort_type``
     - 32,373
     - 0
     - 40%
     - +303.8
     - +25.2
     - +1040.3
     - +64.0
     - 0
     - 30,931 of 30,931
     - ``make pnr`` at commit 6f12f12
   * - ``ashl_mon_syn``
     - 33,859
     - 24
     - 42%
     - +159.4
     - +15.8
     - +701.2
     - +45.6
     - 0
     - 42,621 of 42,621
     - ``make pnr`` at commit 6f12f12

The rows measured at commit 4cf1eb4 were laid out again once the sign-off rule
took all four slacks. Their synthesized RTL is that of the release, because
the later commits change only bound checkers, tests and documents, so these
rows are also the first layout of the model store and register block after
their move into shared modules. Each was the only layout on the machine with
eight threads (``NUM_CORES=8``), with at most testbench builds and short cases
beside it at low priority, and each took 4 to 16 minutes from synthesis to the
final report. In every one of them the least hold slack is at BC and the least
setup slack at WC, and WC hold and BC setup keep at least +39.3 ps and +1094.7
ps. Their earlier runs, of older RTL, kept WC setup and BC hold only. The
cascade score accumulator ends at +684.1 ps of WC setup against +757.4 ps in
its earlier run, and the other pieces laid out again are within 35 ps of their
earlier WC setup and BC hold. The paragraphs after the next two describe the
earlier runs.

The sorter type and the monitor were laid out again at commit 6f12f12, whose
synthesized RTL is also that of the release, one after the other and each the
only layout on the machine with eight threads, while testbench builds and
short cases ran beside them at low priority. The sorter type took 58 minutes
(43 of them in detailed routing, 13.7 GB at most) and the monitor 50 minutes
(30 in detailed routing, 18.6 GB at most). Detailed routing went through the
same violation counts as in their earlier runs, and WC setup and BC hold came
out the same. BC setup and WC hold are +1040.3 ps and +64.0 ps for the sorter
type and +701.2 ps and +45.6 ps for the monitor. The report script of these
two runs already had the checks on its inputs described in Sign-off figures,
and run again on the ten pieces of commit 4cf1eb4 it gives the same figures.

The tree engine was laid out again at commit 8c70e31, whose synthesized RTL
is that of the release, as the only layout on the machine with eight threads,
while three testbench builds at two jobs and a few short cases ran beside it
in its first 45 minutes. It took 96 minutes, 67 of them in detailed routing
at 23.6 GB at most (steps below). Synthesis, placement, clock tree synthesis and global
routing gave the same cell count, hold buffers and wire length as the fourth
run, detailed routing went through the same violation counts, and WC setup
and BC hold came out the same. BC setup is +1291.4 ps and WC hold +54.7 ps.

The model store meets sign-off. In its first run the die was 28.9 um square
at the default utilization, and its 521 pins filled almost half of the pin
slots. That run took 44 minutes on a machine with a load average of about 30 on 8 cores
and ended at +750.7 ps WC setup and +49.6 ps BC hold with 2,067 cells, 449
hold buffers from the stricter ideal-edge input constraints of that time, and
3,125 nets. The second run is of the RTL in which a ``MODEL_DATA``
read judged in the swap cycle is refused and a swap arm takes the sequencer
lock through two more flops (``locked_delay_q``). It was the only layout on
the machine and took 7 minutes, with four detailed-route iterations (579, 26,
19 and 0 violations), 2 hold buffers, a 3.0 GB peak and 0.31 mW at WC. Its
worst setup path runs from the ``bank_seq_locked_i`` input into that delay
register, and it ended at +924.8 ps WC setup and +20.1 ps BC hold with
2,030 cells.

The decision unit meets sign-off as well. Its second run stopped in detailed
routing when the process that started it ended, and was resumed from the
global route database, and ended at +707.7 ps WC setup and +3.3 ps BC hold
with 6,352 cells. That run predated the fix of its shell, which now brings out
the candidate bits. The third run, of the fixed shell and the only layout on
the machine, took 12 minutes with 411 hold buffers and 1.1 mW at WC, and ended
at +718.3 ps WC setup and +17.2 ps BC hold. The worst setup path runs from the
score input into the first stage register of the decision unit.

The receiver slice and both score accumulator builds ran side by side, three
or four at a time with the first runs of the register block and latency
controller, on a machine that also carried a CI run held to two cores and
several testbench builds (load average 15 to 35 on 8 cores), which is why
each took two to four hours, most of it in detailed routing. The first
receiver slice run routed cleanly but ended at -1.3 ps of BC hold (-1.9 ps at
WC), because the hold repair before routing aimed at zero and the routed
parasitics took a little more. The configuration now repairs hold to 20 ps
above zero (``HOLD_SLACK_MARGIN``), and the second run ended at +17.3 ps.

The register block and latency controller were laid out a second time after
the fixes of their flat-port shells (see Measured figures), and the register
block now has the identification registers. Each was the only layout on the
machine with eight threads (``NUM_CORES=8``), while gate-level checks and
timing runs of the stitched tops ran beside them. The register block took 23
minutes with a 5.9 GB peak, and its worst setup path runs from the
``menu_pending_i`` input into the per-lane error counters. The latency
controller took 34 minutes with an 8.0 GB peak, and keeps +481.7 ps of WC
setup slack after routing, on a path into the entries of the decision FIFO,
against +1253.3 ps after synthesis. In their first runs, before the shell
fixes, they had +984.4 ps and +425.4 ps.

Both score accumulator builds were laid out a second time on the RTL with the
item banks' single load request word and the standalone shell's port names
aligned with the cascade shell. Each was the only layout on the machine with
eight threads, while testbench builds and mutant runs at low priority went
beside them. The standalone build took 23 minutes with a 6.5 GB peak, and its
worst setup path runs from the ``esum_ctx_i`` input into the first stage
register. The cascade build took 35 minutes with an 8.7 GB peak, and detailed
routing reached zero violations in its fifth pass (3,968, 484, 224, 4 and 0).
Its worst setup path runs from the ``casc_ignore_i`` input into the cascade
total register. The receiver slice was laid out again in the same way, after
comment edits and a lint waiver in its shell, in 13 minutes with a 4.3 GB
peak, and came out with the same figures as its second run.

Since these runs the RTL has changed in comments, names and one piece of wiring.
Abbreviated internal names were replaced by whole words, and for every file
list the Verilator preprocessor output of the new RTL, with the names mapped
back, is token for token that of the RTL that was laid out. The flat AXI4-Lite
ports of both tops and of the register block shell now reach the register bus
through one shared module, and Yosys equivalence (equiv_make, equiv_simple,
equiv_induct) proves the new register block shell equal to the old one in both
builds.

The transform slice, the feature former slice, the broadcast slice, the
sorter type and the monitor ran one after another, each the only layout on the machine with
eight threads (``NUM_CORES=8``), while unit testbenches, small builds and
single top-level cases ran beside them at low priority. The three slices took
42 to 49 minutes each from synthesis to the final report, about half of it in
detailed routing, which reached zero violations in five to seven iterations.
The sorter type took 87 minutes, with about four times the slices' violations
after the first detailed-route pass and testbench builds beside it that kept the load
average near 20, and the monitor 80 minutes. The router was the largest step
of each run, at 11.3 GB for the transform slice, 8.3 GB for the feature former
slice, 7.9 GB for the broadcast slice, 13.7 GB for the sorter type and 18.4 GB
for the monitor.

.. list-table::
   :header-rows: 1

   * - piece
     - core area (um2)
     - power at WC (mW)
     - detailed-route violations by iteration
     - whole run
   * - ``ashl_xform_slice``
     - 10,890
     - 38.1
     - 5,078, 303, 76, 2, 2, 0
     - 47 min
   * - ``ashl_feat_slice``
     - 5,930
     - 4.7
     - 5,339, 588, 335, 10, 0
     - 42 min
   * - ``ashl_bcast_slice``
     - 4,785
     - 4.5
     - 5,986, 974, 750, 37, 4, 4, 0
     - 49 min
   * - ``ashl_sort_type``
     - 4,138
     - 26.4
     - 20,335, 5,714, 5,029, 220, 8, 0
     - 87 min
   * - ``ashl_mon_syn``
     - 14,661
     - 37.7
     - 10,821, 1,368, 1,059, 73, 7, 7, 0
     - 80 min

The worst WC setup paths in the flow's finish report (``6_finish.rpt``)
match the figures above. In the transform slice (+251.5 ps) the path runs
from the multiplier operand input ``s_i`` into a partial-product register of
the first denominator Horner step, so it starts at a port with a fifth of the
period already taken by the input delay. In the feature former slice
(+611.3 ps) it runs from the shift register of a feature unit into its
output register, and in the broadcast slice (+625.9 ps) from the window
input into a lane register of the engine's file write. The broadcast slice
ends at 46% utilization at the default setting because clock tree synthesis
added 1,709 hold buffers, against 208 in the feature former slice and 39 in
the transform slice. In the sorter type (+303.8 ps) the worst path runs from the
register ``u_final.ahead_q`` into the output port ``top_o``, so it
ends at a port with a fifth of the period taken by the output delay, and
clock tree synthesis added 391 hold buffers. The monitor holds its spy
buffer and playback images in 24 ``fakeram7_128x64`` macros. Its worst setup
path (+159.4 ps) runs from the ``rst_ni`` input through the playback select
to the ``link_data_o`` output, a port-to-port path that takes two fifths of
the period in input and output delay and ends at the receiver's input
register in the core. Clock tree synthesis added 3,707 hold buffers.

Runs that did not reach the end of the flow:

.. list-table::
   :header-rows: 1

   * - piece
     - cells
     - where it stands
   * - ``ashl_tree_engine``
     - 53,530
     - The first run stopped in clock tree synthesis when the hold repair ran
       out of buffers. The second stopped in the antenna repair at the end of
       global routing, twice, once when the process that started it ended
       and once so that a CI run had the machine. The third, the only layout
       on the machine, passed clock tree synthesis and global routing and was
       stopped in the second detailed-route pass (steps below). The fourth
       reached the end of the flow and met WC setup and BC hold.
   * - ``ashl_xform_slice``
     - 35,107
     - The first run was killed by the kernel in detailed routing (out of
       memory, 7.3 GB peak) while a CI run and four other layouts shared the
       machine. It had reached 20% of the first pass with no violations. The
       second reached the end of the flow and met WC setup and BC hold.
   * - ``ashl_feat_slice``
     - 20,447
     - The first run was stopped in detailed routing (first optimization
       pass, 2,810 violations at 70%) when the layout runs were stopped. The
       second reached the end of the flow and met WC setup and BC hold.
   * - ``ashl_mon_syn``
     - 33,252
     - The first run was stopped in its first minutes to leave memory for the
       CI run. The second, from the current RTL (33,859 cells after
       synthesis), reached the end of the flow and met WC setup and BC hold.
   * - ``ashl_sort_type``
     - 32,373
     - The first run was stopped in its first minutes when the layout runs
       were stopped. The second, the only layout on the machine, passed clock
       tree synthesis and global routing (7 minutes) and was stopped 14
       minutes into the first detailed-route pass (60%, 9,013 violations) so
       that a CI run could have the machine. Its global placement took 6.8
       minutes against 2.4 for the transform slice. The third reached the end
       of the flow and met WC setup and BC hold.

The first engine run (committed configuration, started at 19:00) stopped in
clock tree synthesis. With the inputs at the ideal clock edge, 3,179
endpoints failed hold, and the repair gave up at its buffer limit (RSZ-0060)
after 11,023 buffers. The first run of the decision unit stopped the same
way (676 endpoints, 1,451 buffers). The second engine run continued from
the placed database of the first, with the committed constraints put in
before clock tree synthesis. Before clock tree synthesis the clock is ideal
and the reference pin sits at the clock edge, so both versions of the
constraints give the same placement. After clock tree synthesis the engine
had 110 hold endpoints, repaired with 241 buffers, and a worst setup slack
of +549.9 ps at WC (``4_cts_final.rpt`` of the ``make pnr`` flow). 
The third engine run was the only layout on the machine, with six threads
(``NUM_CORES=6``), while unit synthesis, testbench builds and for a while a
CI run shared the other cores. It used the committed configuration and
constraints unchanged. The table gives its steps, beside those of the fourth
run, which had the machine to itself as a layout with eight threads
(``NUM_CORES=8``) and unit testbenches, small builds and equivalence proofs
beside it, and of the fifth run at commit 8c70e31.

.. list-table::
   :header-rows: 1

   * - step
     - third run
     - fourth run
     - fifth run
     - result
   * - synthesis
     - 3 min
     - 3 min
     - 2 min
     - 53,530 cells, 13,010 um2 of instances with the 12 macros
   * - floorplan and macro placement
     - 12 min
     - 11 min
     - 3 min
     - die 182.3 um square at 40% utilization
   * - placement
     - 36 min
     - 26 min
     - 9 min
     -
   * - clock tree synthesis
     - 5 min
     - 4 min
     - 2 min
     - 565 hold endpoints repaired with 755 buffers, +534.6 ps WC setup
   * - global routing
     - 18 min
     - 19 min
     - 6 min
     - no overflow, 20% of the routing resources used (M2 and M3 at 35%),
       597 mm of wire, +507.5 ps WC setup, one hold buffer
   * - detailed routing, first pass
     - 40 min
     - 47 min
     - 67 min for all passes
     - 21,508 violations, 20.2 GB (third run) and 20.7 GB (fourth run)
   * - detailed routing, later passes
     - stopped after 4 min
     - 89 min
     -
     - 4,481, 3,582, 132, 10, 1 and 0 violations after passes 2 to 7, 23.6 GB
       peak in the second pass (fourth run) and 23.6 GB in all (fifth run)
   * - fill and final report
     -
     - 7 min
     - 5 min
     - +424.6 ps WC setup, +17.6 ps BC hold, 25.6 mW at WC, and in the fifth
       run +1291.4 ps BC setup and +54.7 ps WC hold

The fourth run took 3 hours 27 minutes. Detailed routing is the step that
takes the memory. Its peak of 23.6 GB (the resident size that
``/usr/bin/time`` gave for the router) left about 1 GB free on the 24 GB
machine, so only unit testbenches can run beside it, and larger
jobs beside it were stopped by a watch script (not part of the
repository) whenever free memory fell below 1.2 GB. The
router's first 10 minutes ran on about two of the eight cores, because the
kernel's automatic session groups gave every interactive session an equal
share regardless of ``nice``. Once those groups were switched off
(``/proc/sys/kernel/sched_autogroup_enabled``), it ran on five to six.

Engine as a hard block
~~~~~~~~~~~~~~~~~~~~~~

The engine die is 182.3 um square (33,250 um2) at the default 40%
utilization, and the routed engine holds 13,242 um2 of instances (41%). The
12 macros, 6,380 um2 in all, are placed along the left and right edges. On
the left, in two columns, stand three of the four leaf halves at the bottom
and the level 2 and 3 pairs at the top. On the right stand the level 5 pair
at the bottom and the level 4 pair at the top, with the fourth leaf half
beside it. The flow's pin placer put the 1,480 pins on all four sides, after the
cells they drive (490 on the left, 434 on the bottom, 289 on the top and 267
on the right), in both the third and the fourth run. Counted by nearest die
edge in the fifth run, they are 490, 436, 287 and 267. Most of them are
the feature file write ports from the broadcast (``file_lane_a_i`` and
``file_lane_b_i``, 512 bits each, and 64 write, select and zero controls
each), which are spread over every side. The load bus, window read-back
and clock are mostly at the top, and the class sums on the right.

That placement is the flow's free choice, and a block that is placed 24
times needs its pins fixed instead. At the top we would place the engines
in four rows of six, mirrored in pairs, so that two columns of engines face
each other across a vertical channel, three channels in all. The broadcast
is laid out flat in those channels. Its entry register sits at the top of
the array and sends each beat down the three channels in the upper metals,
and the filter of every engine (window decode, two rotators, lane and entry
controls) sits in the channel beside its engine. The feature file pins of
the engine then go on the one edge that faces the channel, in the order of
the file's entries, and the load bus, the sums and the clock go on the
opposite edge, toward the model store and the score accumulator. The
broadcast netlist holds 43,271 um2 of cells for 24 filters, about 1,800 um2
per engine, so at the engine's utilization each channel needs about 25 um
per engine on either side. Two engines with their channel then take about
415 um, and the array about 1.3 mm by 0.75 mm. Pinning the engine's sides
needs a pin constraint in the engine run, which the one flow configuration
does not give a piece today, and the top floorplan itself has not been
tried.

Gate-level checks
-----------------

``make gate`` (outside CI) simulates the unit netlists of
``make synth-units``. The flow keeps each unit as a module of its own inside
its flat-port shell, with every interface signal turned into a plain port
(``csr.cfg``, ``dec.valid``). ``dv/gate/prep.sh`` renames that module to
``<unit>_netlist`` and writes it twice, once with the ASAP7 cells as instances
for Icarus and once flattened into plain logic from the cell functions of the
liberty files for Verilator. A wrapper in ``dv/gate`` takes the unit's name
and interface ports back and instantiates the netlist, so it can replace the
RTL file in any file list. The standalone and cascade netlists of a unit
share one wrapper and the netlist module name ``<unit>_netlist``.
``dv/gate/tb_build.sh`` defines ``ASHL_<UNIT>_NETLIST_CASCADE`` for each
netlist, and the wrapper stops elaboration when it does not match the
``CASCADE`` parameter of the top, so a standalone netlist can never stand in
for a cascade one. The gate builds make that stop an error, because
``-Wno-fatal`` had turned it into a warning. The target looks for the netlists under ``build/`` and takes another
folder with ``NETLISTS=<folder>``. ``UNITS`` picks the units of the reset
check (a cascade build is named ``<unit>_casc``). A missing netlist fails
the target, and so does a netlist without the unit module, as the shells of
an older ``make synth-units`` give. A unit of a ``smoke`` group that the
reset check of the same run has not prepared is prepared before the build,
so a group never runs a netlist left over from an earlier run.

Reset from X
~~~~~~~~~~~~

Each netlist runs in Icarus with the ASAP7 cell models, where every register
starts at X. All inputs are held at 0, the resets are asserted for five cycles
together with the soft reset where the unit has one, and after the release
every control output is sampled once in each of the next 40 cycles. Any X or
Z on a control output fails the unit. The log also gives how many control
outputs are still unknown before the first clock edge, which shows that the
netlist really started from X (outputs that follow an input directly are
known at once).

.. list-table::
   :header-rows: 1

   * - unit
     - resets asserted
     - control outputs
     - unknown before reset
     - after reset
   * - decision unit (``ashl_dec``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``csr.menu_pending``, ``dec.valid``
     - 2 of 2
     - pass
   * - latency controller (``ashl_lat``)
     - ``dp_rst_ni``
     - ``dec_valid_o``, ``mon_valid_o``, ``mon_sop_o``, ``releases.valid``,
       ``csr.link_flagged``, ``csr.model_sbe``, ``csr.model_dbe``,
       ``csr.missing``, ``csr.xform_flagged``, ``csr.cascade_error``
     - 10 of 10
     - pass
   * - register block (``ashl_regs``)
     - ``rst_ni``
     - ``axi.awready``, ``axi.wready``, ``axi.bvalid``, ``axi.arready``,
       ``axi.rvalid``, ``csr.cfg``, ``csr.menu_commit``, ``csr.soft_reset``,
       ``model_request.req``, ``model_request.we``, ``reg_request.req``,
       ``reg_request.we``, ``dp_rst_no``, ``irq_o``
     - 14 of 14
     - pass
   * - model store (``ashl_model``)
     - ``rst_ni``, ``csr.soft_reset``
     - ``model_request.ack``, ``model_request.err``,
       ``model_request.swap_armed``, ``model_request.swap_draining``,
       ``model_request.swap_done``, ``model_request.shadow_write_refused``,
       ``model_request.swap_cancelled``, ``bank.tag``, ``bank.active``,
       ``load.wr_valid``, ``load.rd_valid``
     - 11 of 11
     - pass
   * - score accumulator (``ashl_score``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``score.valid``, ``casc_out_valid_o``
     - 1 of 2
     - pass
   * - monitor (``ashl_mon``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``req.ack``, ``req.err``, ``csr.rate_done``, ``csr.spy_frozen``,
       ``csr.pb_done``, ``link_valid_o``, ``link_sof_o``
     - 2 of 7
     - pass
   * - tree engine (``ashl_tree_engine``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``sum_valid_o``, ``sum_sbe_o``, ``sum_dbe_o``
     - 3 of 3
     - pass
   * - link receiver (``ashl_rx``)
     - ``dp_rst_ni``
     - ``events.lane_crc``, ``events.lane_length``, ``events.lane_timing``,
       ``events.lane_xid``, ``events.marker_error``, ``events.lock_lost``,
       ``events.seq_locked_event``, ``events.seq_locked``,
       ``events.lane_locked``, ``bank.seq_locked``, ``bank.slot_start``,
       ``seq.t0``, ``seq.locked``, ``seq.slot_start``, ``beats.valid``,
       ``beats.sof``, ``beats.eof``
     - 17 of 17
     - pass
   * - transform (``ashl_xform``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``xform_out.valid``
     - 1 of 1
     - pass
   * - sorter (``ashl_sort``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``sorted.valid``
     - 1 of 1
     - pass
   * - feature former (``ashl_feat``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``feat.valid``
     - 1 of 1
     - pass
   * - feature broadcast (``ashl_bcast``)
     - ``dp_rst_ni``
     - ``feature_file.valid``, ``feature_file.beat``, ``feature_file.copy``,
       ``feature_file.wr``
     - 4 of 4
     - pass
   * - score accumulator, cascade (``score_casc``)
     - as the standalone build
     - as the standalone build
     - 2 of 2
     - pass
   * - model store, cascade (``model_casc``)
     - as the standalone build
     - as the standalone build
     - 11 of 11
     - pass
   * - register block, cascade (``regs_casc``)
     - as the standalone build
     - as the standalone build
     - 14 of 14
     - pass
   * - monitor, cascade (``mon_casc``)
     - as the standalone build
     - as the standalone build
     - 2 of 7
     - pass

Data outputs are not checked. Two of them stay X after reset in the netlists,
and the RTL has no reset on them either. ``releases.candidate`` of the latency
controller is a data register without reset that is only read while
``releases.valid`` is asserted. ``load.gen_active`` of the score accumulator is
read from the model items, which the specification leaves unreset. The trigger
bits of the decision unit (``dec.trig``, ``dec.accept``, ``dec.candidate``)
were known in every cycle of a first run that counted them as control outputs.

Every row is from the netlists of the ``make synth`` pass in Measured
figures, on commit 0dca1a6. ``make gate`` ran in three parts on a copy of
that commit with ``NETLISTS=build``: the eleven standalone
units with the tree bench and the first two ``smoke`` groups (43 minutes),
the broadcast with its ``smoke`` group, and the four cascade builds with
``casc_saturation`` (8 minutes, 1.5 GB at most). The parts differ only in
``UNITS``, ``SMOKE``, ``CASC_SMOKE`` and ``TREE_ENGINES``, and together they
are the default run. The tree engine once failed here, because
``sum_sbe_o`` and ``sum_dbe_o`` were flip-flops without reset that stayed X
until the engine summed its first crossing. Both flags are reset in the RTL
now.

The feature former check, whose ``dv/gate/prep.sh`` writes and flattens
311,977 cells, took 8 minutes in this run and 37 on a loaded machine in an
earlier one. Of its unit outputs, only
``feat.valid`` has a reset in the RTL. ``feat.beat`` and the features are
data that the broadcast reads only under ``feat.valid``, so they are not
control outputs here.

The broadcast part took 21 minutes, from the preparation of its 351,952
cells through the reset check and the testbench build to ``smoke``. Its control outputs are the entry controls that the engines
write their files with. The lanes, ``feature_file.sel_b``,
``feature_file.zero`` and ``feature_file.ctx`` are data without reset in the
RTL, so they are not checked.

The cascade builds took under two minutes each. In the cascade score accumulator both control outputs
start at X, while the standalone build ties ``casc_out_valid_o`` to 0, which
is why its row shows 1 of 2.

Tree unit testbench with the engine netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tree unit testbench of ``make test`` also runs with the engine netlist in
place of the RTL engine (``dv/gate/unit_tree.sh``). The broadcast, the engine
array (``ashl_tree``) and the bench stay in RTL, and every expected sum, flag
and read-back word comes from the bench's own reference model, as in ``make
test``. The bench is built in Verilator from the flattened netlist, written
without its internal net names (``PURGE=1`` of ``dv/gate/prep.sh``), and every
register starts at a random value with seed 1. The engine checker is left
out, because it binds to signals of the RTL engine. ``make gate`` prepares
the netlist again for this step, so a failed preparation can never leave an
older netlist in the bench. ``TREE_ENGINES=`` with no value leaves the step
out.

The array is built with six engines instead of 24 (``TREE_ENGINES=6``, which
sets the bench's ``ENGINES`` parameter), because the Verilator build grows with
every engine instance. Six engines fill one of the array's read-back groups.
By default Verilator inlines every engine netlist into the bench, so
``dv/gate/gate.vlt`` keeps the netlist as one module. Even so, with the net
names kept, six engines took the build past 5 GB, and so did 24 with and
without inlining, and those builds were stopped there. Dropping the names
brought six engines down to 3.3 GB.

Every engine holds the same netlist, so six engines take the netlist through
every check of the bench. All of them ran, in the order of the bench:

- both banks loaded, and read-back of every item kind of every engine, with
  zero returned for addresses that no engine holds and in every cycle
  without a read,
- 60 crossings on randomly chosen banks,
- eight phases of shadow-bank loads under traffic on the other bank, with
  single-bit errors (three phases), double-bit errors on a walked path,
  errors in words below a root leaf that must not count, a window error, leaf
  errors on a walk that always reaches the leaves, and no errors,
- 60 more crossings, then a soft reset under traffic with a load written
  during it, its read-back, and 40 crossings after it.

With fewer engines than 24 the bench also checks that the sums of the absent
engines are zero and that a read of an absent engine's address returns zero.
Not run in this step are the array of 24 engine netlists, the assertions of
the engine checker, and the cell-instance netlist in Icarus. Registers
start at random values here, not at X, so X propagation through the engine
is covered only by the reset check above.

The figures below are from ``make gate UNITS= SMOKE=`` on the shared machine
with the netlist of ``syn/unit_timing.sh ashl_tree_engine syn/tree/engine.f``
(53,530 cells, +1274.9 ps). The rows with the names kept are from the first
form of the step, which kept them, with ``TREE_ENGINES`` set to the engines
of the row. The 24-engine builds were ``dv/gate/unit_tree.sh`` run by hand.
The build column is Verilator's own wall time with the C++ at ``-O0`` on two
jobs, and the largest process was Verilator itself. The simulation column is
CPU time. The whole step with six engines took 10.1 minutes. It passed again
with the netlist of commit 0dca1a6, 858 checks passed and 0 failed.

.. list-table::
   :header-rows: 1

   * - net names
     - engines
     - build
     - largest process
     - simulation
     - result
   * - dropped
     - 6
     - 8.0 min
     - 3.3 GB
     - 62 s
     - pass, 858 checks passed, 0 failed
   * - kept
     - 2
     - 5.0 min
     - 1.7 GB
     - 3.2 s
     - pass, 666 checks passed, 0 failed
   * - kept
     - 6
     - stopped
     - over 5 GB
     - not run
     - not built
   * - kept
     - 24
     - stopped
     - over 5 GB
     - not run
     - not built

To see that the step catches a wrong netlist, we turned one gate of a copy of
the flattened netlist, the OR in front of the register of bit 3 of the class 0
sum, into an AND, and ran the bench with two engines on the copy by hand. It
failed 232 of its 666 checks. Every wrong sum differed from the reference in
that bit alone, cleared where the reference had it set (``...0cb4`` for
``...0cbc``).

Smoke case with netlists in the top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stitched top is too large to simulate, so we build the top-level testbench
with a group of unit netlists in place of their RTL and run the ``smoke`` case
on it (``dv/gate/tb_build.sh``). A checker that probes signals inside a
replaced unit is left out, since those signals no longer exist. The score
accumulator, sorter and broadcast checkers see only their unit's ports and
stay bound to the wrapper. Before each build, ``dv/gate/checkers.py`` prints
every checker instance that the gate build lacks, with the netlist that
replaced it, and a checker that looks inside a unit without being listed as
left out fails the build. The testbench
starts every register at a random value, as ``make test`` does, not at X. A
build took 24 to 26 minutes on the shared machine with the C++ at ``-Os``, and
close to an hour when the machine ran at a load of about 30, which is why the
groups are few. The score accumulator build (four output groups, ``-Os``) took
55 minutes that way and its ``smoke`` run 40 seconds. The C++ is now compiled
at ``-O0`` to shorten the build. By default ``make gate`` builds three groups:
the decision unit, the decision unit with the latency controller, model store
and register block, and the broadcast. ``SMOKE="<group> ..."`` picks other
groups, with the units of a group joined by ``+`` (``SMOKE="dec+lat"``), and
``SMOKE=`` builds none.

.. list-table::
   :header-rows: 1

   * - netlists in the top
     - ``smoke``
   * - decision unit
     - pass, 50 decisions of 50 at exactly ``T0 + 80``
   * - decision unit, latency controller, model store, register block
     - pass, 50 decisions of 50 at exactly ``T0 + 80``
   * - score accumulator (an earlier netlist)
     - pass, 50 decisions of 50 at exactly ``T0 + 80``
   * - tree engine
     - not built, Verilator ran out of memory
   * - feature broadcast
     - pass, 50 decisions of 50 at exactly ``T0 + 80``

The build with the tree engine netlist, whose 24 instances are each
flattened into plain logic, grew to 9.2 GB in Verilator before the C++ was
written and was stopped by the kernel when the shared machine ran out of
memory. It needs a machine with more memory to spare, or a netlist that
keeps the cells as instances. Until then the engine netlist runs in the tree
unit testbench, with six engines (see above).

The broadcast netlist flattens to 3.6 million lines. Its first build stopped
in the Verilator parser, because yosys writes each lane port (12,288 bits) as
one concatenation on a single line, and Verilator refuses a line of more
than 40,000 preprocessor tokens. ``dv/gate/prep.sh`` now breaks those lines.
A later build was stopped at 6.5 GB to protect a layout run. With the machine
to itself but for a testbench build, the build took about 13 minutes at a
peak of 8.0 GB in Verilator, and ``smoke`` ran in 37 seconds.

The receiver, sorter, transform, monitor and feature former netlists have
not been built into the top. Their reset checks above are their only
gate-level runs.

Cascade case with netlists in the pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate`` also builds the cascade testbench (``TB=casc`` in
``dv/gate/tb_build.sh``) with the cascade score accumulator netlist in both
chips of the pair, and runs ``casc_saturation`` on it. That is the shortest
pair case (100 slots). Its class sums saturate only once the partner's
partial scores are added, so the partial-score port and the partner sum of
the netlist are both compared with the model.
``CASC_SMOKE`` picks other groups for this testbench (``score_casc`` by
default) and ``CASC_CASE`` another case.

The build took 11.5 and 9.0 minutes in two runs on the shared machine, at
loads of about 14 and 10, with the C++ at ``-O0`` and two jobs. Verilator
spent about 3.3 minutes before the C++ compile and was the largest process of
the build, at a peak of 1.5 GB. ``casc_saturation`` ran in 79 and 96 seconds.
We also ran ``casc_pair_random`` (180 slots) by hand on the same build,
which took about 7.5 minutes.

.. list-table::
   :header-rows: 1

   * - netlists in both chips
     - case
     - result
   * - score accumulator, cascade
     - ``casc_saturation``
     - pass, 90 results of 90 on each chip at exactly ``T0 + 80``, 282 of 282
       partial-score beats matched on each chip
   * - score accumulator, cascade
     - ``casc_pair_random``
     - pass, 170 results of 170 on each chip at exactly ``T0 + 80``, 522 of
       522 partial-score beats matched on each chip

The model store, register block and monitor cascade netlists have not been
built into the cascade testbench.

Not run yet
-----------

Layout exists for the thirteen pieces (see Results above), each signed off
under the rule of Sign-off figures, not for the whole block. The floorplan of the 24 engine
copies with the broadcast in three channels is planned (see Engine as a hard
block) but has not been tried, so the paths between units, with their wires
and their hold repair, are timed only in the stitched tops after synthesis.

The stitched tops are timed with a model of each unit's ports, so a path is
never followed through a unit. Paths inside units come from the unit runs
alone, and a unit is never timed with the constants that the top ties to it.
The hold figure of the stitched tops is read before any hold repair, and it
is negative at the monitor's spy buffer RAM inputs and at the marker ID
inputs (see Whole top). The layout of the monitor repairs the first kind in
the piece, but the top has no layout that would repair them between units.

Track trigger
-------------

The track trigger is synthesized unit by unit with the same flow
configuration, constraints and script as the classifier's units
(``make synth-trk-units``), and timed at the slow corner at 2273 ps with
ideal clocks and no wires. No stitched top, layout or gate-level run exists
for it yet.

Two units are too large for one run to be quick, so they are timed in parts.
The matcher is 16 lane groups of 8 lanes behind a registered fan-out of the
hit maps, and one lane group (with its pattern words, its copy of the hit
maps and the lookup) and the road list network are run alone. The fitter is
two identical fitters, and one of them is run alone with its 14 constant
macros. The whole fitter was also run once. The fitter's runs used the
classifier's script and configuration with the ``fakeram7_64x256`` LEF and
Liberty files added, which the repository's ``syn/config.mk`` and
``syn/unit_timing.sh`` now hold.

.. list-table::
   :header-rows: 1

   * - piece
     - cells
     - flip-flops
     - WC setup slack (ps)
   * - stub former
     - 291,039
     - 31,381
     - +851.1 (input to the range check), +1200.3 between registers
   * - matcher lane group (8 lanes)
     - 125,340
     - 15,777
     - +1489.9, the lookup stage +1494.9
   * - matcher road list network
     - 78,862
     - 3,760
     - +645.9 (input port), the compress network +1156.1
   * - combination builder
     - 367,458
     - 13,437
     - +1136.9
   * - one fitter, with 14 macros
     - 135,941
     - 7,004
     - +690.1 (the product stage)
   * - both fitters, with 28 macros
     - 298,105
     - 19,299
     - +670.7
   * - track selector
     - 64,307
     - 6,168
     - +1133.8
   * - output controller
     - 81,478
     - 15,485
     - +1185.1
   * - model store
     - 21,824
     - 3,573
     - +1041.4
   * - register block
     - 13,717
     - 2,009
     - +1145.2

A lane group holds 15,777 flip-flops: 11,264 pattern bits (8 lanes of two
banks of 11 words of 64 bits), 2,304 of its copy of the hit maps and 2,209
of pipeline and load registers. The pattern bank is 16 groups of 11,264,
which is 180,224 flip-flops for both banks. From the lane group and the road
network, the whole matcher is estimated at about 268,000 flip-flops and 2.1
million cells. That figure is an estimate, because the matcher's top (the
frozen maps, the four fan-out copies and the load registers) was not run.

The lane group and the road list network were synthesized before their
shared compress network moved into one module, ``ashl_trk_match_compress``.
The lane group after the move was proved equal to the one synthesized by a
Yosys equivalence check (``equiv_simple`` and ``equiv_induct``), and the
compress module equal to the road list's old network by a miter in ABC. The
equivalence check of the whole road list was stopped before it finished, and
neither part has been synthesized again since the move.

Most of the stub former's cells are the one-hot write select into the lists.
A compress-and-rotate placement would probably save 40,000 to 50,000 cells
and has not been tried. The combination builder's size comes from its 3,072
superstrip compares and the 132 selects that read phi and z out of the lists.
Its list read port is a combinational 4:1 select of the stub former's copies,
so the path from the stub former's list registers into the builder's first
stage crosses two units, and each unit run times only its own side of it.

The output controller's buffer is 12 entries of flip-flops, 11 being needed
at ``L = 176``, and no array in it exceeds 4,096 bits, so the flow keeps it in
flip-flops and no one-port macro sees a write and a read in one cycle.

The shared modules in ``rtl/common`` that the track trigger reuses (the
receiver's configuration and payload ports, the generic SECDED, the swap
control and load window of the model stores and the AXI4-Lite front end,
counters and interrupt state of the register blocks) were factored out of
the classifier's units. Each classifier unit was proved equal to its former
RTL with Yosys equivalence (``equiv_make``, ``equiv_simple`` and
``equiv_induct``): both tops with the receiver, the model store and the
register block in both builds. The classifier's synthesis figures above come
from the RTL before that change, and the layout rows from the RTL after it.
