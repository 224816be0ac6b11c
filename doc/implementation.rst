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
Timing is read at the slow corner (WC) after synthesis, with ideal clocks and
no wire load, so the figures are not sign-off figures.

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make synth``
     - full-size synthesis of ``TOP`` (default ``ashl_bdt_top``) from the file
       list ``TOP_F`` (default ``rtl/<TOP>.f``), then timing of the whole top
   * - ``make synth-units``
     - synthesis and timing of every unit alone, each through a flat-port
       shell in ``syn/<unit>/`` where the unit has interface ports

A flat synthesis of the top would hold about two million cells, which does
not fit the memory we share. ``make synth`` therefore synthesizes
``ashl_tree_engine`` once, flat, and the rest of the top with the engine as a
black box and one level of hierarchy kept per unit, so that the cells can be
counted per unit. OpenSTA then times the engine alone and writes a timing
model of its ports (``write_timing_model``, which ignores the port delays of
the constraints), and times the top netlist with that model in place of the
24 engines. Paths inside an engine are covered by the first run and paths
through engine ports by the second. The cascade top is run the same way with
``make synth TOP=ashl_bdt_cascade_top``, and the target stops with a message
when the file list is missing.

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
buffers that the mapping inserts for fan-out, and 53,412 after. The flat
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

The broadcast alone maps to 353,546 cells (``make synth-units``), about
14,700 per engine, so the per-engine filters are the bulk of it.

Measured figures
----------------

All figures below are after synthesis at the slow corner with a 2273 ps
clock, measured by ``make synth-units``. The sorter and the transform were
not changed and keep the figures of their earlier runs.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - worst setup slack (ps)
   * - link receiver
     - 68,011
     - 10,879
     - +1065.8
   * - sorter
     - 136,974
     - not recorded
     - +1079.4
   * - feature former
     - 307,097
     - 35,671
     - +111.4
   * - feature broadcast, 24 engines
     - 353,546
     - 43,205
     - +1125.3
   * - one tree engine, before the size work
     - 88,360
     - 16,364
     - +1087.7
   * - one tree engine
     - 53,412
     - 12,677
     - +1285.2
   * - score accumulator
     - 12,799
     - 1,896
     - +1097.3
   * - transform
     - 164,181
     - not recorded
     - +483.0
   * - decision unit
     - 6,643
     - 946
     - +1206.4
   * - latency controller
     - 17,577
     - 2,499
     - +1253.8
   * - model store
     - 2,067
     - 289
     - +1066.8
   * - register block
     - 11,016
     - 1,497
     - +1288.8

The engine areas include its macros (8 before, 12 after). With 24 engines
the array holds about 1.28 million cells and 288 macros after the size work,
against 2.12 million cells and 192 macros before. The worst engine path runs
from the file strobe at the engine port through the issue logic to the root
read registers.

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
RTL file in any file list. The target looks for the netlists under ``build/``
and takes another folder with ``NETLISTS=<folder>``. A missing netlist fails
the target, and so does a netlist without the unit module, as the shells of
an older ``make synth-units`` give.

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
     - ``dec_valid_o``, ``mon_valid_o``, ``mon_sop_o``, ``rel.valid``, ``csr.link_flagged``, ``csr.model_sbe``, ``csr.model_dbe``, ``csr.missing``, ``csr.xform_flagged``, ``csr.cascade_error``
     - 10 of 10
     - pass
   * - register block (``ashl_regs``)
     - ``rst_ni``
     - ``axi.awready``, ``axi.wready``, ``axi.bvalid``, ``axi.arready``, ``axi.rvalid``, ``csr.cfg``, ``csr.menu_commit``, ``csr.soft_reset``, ``mreq.req``, ``mreq.we``, ``rreq.req``, ``rreq.we``, ``dp_rst_no``, ``irq_o``
     - 14 of 14
     - pass
   * - model store (``ashl_model``)
     - ``rst_ni``, ``csr.soft_reset``
     - ``mreq.ack``, ``mreq.err``, ``mreq.swap_armed``, ``mreq.swap_draining``, ``mreq.swap_done``, ``mreq.shadow_write_refused``, ``mreq.swap_cancelled``, ``bank.tag``, ``bank.active``, ``load.wr_valid``, ``load.rd_valid``
     - 11 of 11
     - pass
   * - score accumulator (``ashl_score``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``score.valid``, ``casc_out_valid_o``
     - 1 of 2
     - pass
   * - monitor (``ashl_mon``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``req.ack``, ``req.err``, ``csr.rate_done``, ``csr.spy_frozen``, ``csr.pb_done``, ``link_valid_o``, ``link_sof_o``
     - 2 of 7
     - pass
   * - tree engine (``ashl_tree_engine``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``sum_valid_o``, ``sum_sbe_o``, ``sum_dbe_o``
     - 3 of 3
     - fail, ``sum_sbe_o`` and ``sum_dbe_o`` are X in every cycle from 0 to 39
   * - link receiver (``ashl_rx``)
     - ``dp_rst_ni``
     - ``csr.lane_crc``, ``csr.lane_length``, ``csr.lane_timing``, ``csr.lane_xid``, ``csr.marker_error``, ``csr.lock_lost``, ``csr.seq_locked_evt``, ``csr.seq_locked``, ``csr.lane_locked``, ``bank.seq_locked``, ``bank.slot_start``, ``seq.t0``, ``seq.locked``, ``seq.slot_start``, ``obj.valid``, ``obj.sof``, ``obj.eof``
     - 17 of 17
     - pass
   * - transform (``ashl_xform``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``xout.valid``
     - 1 of 1
     - pass
   * - sorter (``ashl_sort``)
     - ``rst_ni``, ``dp_rst_ni``
     - ``sorted.valid``
     - 1 of 1
     - pass

Data outputs are not checked. Two of them stay X after reset in the netlists,
and the RTL has no reset on them either. ``rel.candidate`` of the latency controller is a data
register without reset that is only read while ``rel.valid`` is asserted.
``load.gen_active`` of the score accumulator is read from the model items,
which the specification leaves unreset. The trigger bits of the decision unit
(``dec.trig``, ``dec.accept``, ``dec.candidate``) were known in every cycle of
a first run that counted them as control outputs.

The tree engine fails. ``sum_sbe_o`` and ``sum_dbe_o`` are flip-flops without
reset that load only together with ``sum_valid_o``, so they stay X until the
engine sums its first crossing. The RTL has the same registers, and
``ashl_tree`` reads both flags only under ``sum_valid``, so the X does not
reach the top outputs. They are error flags, so the check stays as it is and
the failure is listed as a known issue.

The feature former and the feature broadcast are not in the check. They have
over 300,000 cells each, and we did not simulate them in Icarus for lack of
time. The cascade variants of the score accumulator, model store, register
block and monitor are not checked either.

Smoke case with netlists in the top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stitched top is too large to simulate, so we build the top-level
testbench with a group of unit netlists in place of their RTL and run the
``smoke`` case on it (``dv/gate/tb_build.sh``). The checkers that bind into a
replaced unit are left out, since the signals they probe no longer exist. The
testbench starts every register at a random value, as ``make test`` does, not
at X. A build took 24 to 26 minutes on the shared machine, which is why the groups
are few. ``SMOKE="<group> ..."`` picks other groups, with the
units of a group joined by ``+`` (``SMOKE="dec+lat"``).

.. list-table::
   :header-rows: 1

   * - netlists in the top
     - ``smoke``
   * - decision unit
     - pass, 50 decisions of 50 at exactly ``T0 + 80``
   * - decision unit, latency controller, model store, register block
     - pass, 50 decisions of 50 at exactly ``T0 + 80``

Not run yet
-----------

Nothing has been placed or routed. There are no clock trees, no wire
parasitics and no hold check at the fast corner, and no power figure.

The timing of the whole top by ``make synth`` has not completed. The engine
part ran (88,360 cells for the engine before the size work, the same count as
``make synth-units``), but the synthesis of the rest of the top was stopped
after 85 minutes, still mapping the broadcast, on a machine shared with other
builds. A second run on the current RTL synthesized the engine in 5 minutes
and had mapped the broadcast and started on the feature former after 72
minutes, when it was stopped as well. The mapping of each kept unit runs one after the other in one yosys
process, and the broadcast, the feature former, the sorter and the transform
each take tens of minutes. Synthesizing those units in parallel runs needs
them as tops of their own, which yosys cannot elaborate while they have
interface ports, so flat-port shells or the hierarchical netlists of
``make synth-units`` would have to be stitched in.

The cascade top has not been run through ``make synth``. Its file list
(``rtl/ashl_bdt_cascade_top.f``) exists, and the cascade score path alone is
timed by ``make synth-units``.
