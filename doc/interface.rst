Ashland-BDT interface specification
===================================

Ashland-BDT is a fixed-latency boosted-decision-tree trigger classifier. A new
crossing arrives every 11 core cycles on 16 links, and exactly ``L`` cycles
after the last word of its frames the block emits one decision word for it.
Nothing between the link inputs and the decision output can stall. A fixed
schedule, set by a crossing sequencer that is locked to the crossing marker,
decides when each crossing enters and when its decision leaves. Data errors
never move the schedule. They set error flags that travel with the crossing,
and a flagged crossing gets the programmed default decision.

This specification covers everything that can be seen at the ports and
through the registers, so a testbench and a reference model can be written
from it alone.

Clock, reset and ports
----------------------

The block has one clock, ``clk_i`` (440 MHz, 11 cycles per 40 MHz crossing),
and one clock domain. Every input is sampled on the rising edge of ``clk_i``
and every output changes only after it. Resets are synchronous.

Standalone top ``ashl_bdt_top``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - description
   * - ``clk_i``
     - in
     - 1
     -
     - core clock
   * - ``rst_ni``
     - in
     - 1
     -
     - hardware reset, active low, synchronous
   * - ``link_data_i``
     - in
     - 16 x 64
     -
     - lane ``n`` occupies bits ``64n+63 : 64n``
   * - ``link_valid_i``
     - in
     - 16
     -
     - word valid, one bit per lane
   * - ``link_sof_i``
     - in
     - 16
     -
     - frame start, one bit per lane, high with word 0
   * - ``marker_i``
     - in
     - 1
     -
     - crossing marker strobe
   * - ``marker_xid_i``
     - in
     - 12
     -
     - crossing ID carried by the marker
   * - ``veto_i``
     - in
     - 4
     -
     - external veto inputs
   * - ``dec_valid_o``
     - out
     - 1
     - 0
     - decision word valid, one cycle per crossing
   * - ``dec_word_o``
     - out
     - 32
     - not reset
     - decision word
   * - ``mon_valid_o``
     - out
     - 1
     - 0
     - score monitoring beat valid
   * - ``mon_sop_o``
     - out
     - 1
     - 0
     - first beat of a crossing's monitoring record
   * - ``mon_data_o``
     - out
     - 64
     - not reset
     - score monitoring beat
   * - ``s_axi_*``
     -
     -
     - 0
     - AXI4-Lite slave, 16-bit address, 32-bit data (see below)
   * - ``irq_o``
     - out
     - 1
     - 0
     - level interrupt, active high

The AXI4-Lite port has the usual five channels. The protection bits are
ignored.

.. list-table::
   :header-rows: 1

   * - channel
     - inputs
     - outputs
   * - write address
     - ``s_axi_awvalid``, ``s_axi_awaddr[15:0]``, ``s_axi_awprot[2:0]``
     - ``s_axi_awready``
   * - write data
     - ``s_axi_wvalid``, ``s_axi_wdata[31:0]``, ``s_axi_wstrb[3:0]``
     - ``s_axi_wready``
   * - write response
     - ``s_axi_bready``
     - ``s_axi_bvalid``, ``s_axi_bresp[1:0]``
   * - read address
     - ``s_axi_arvalid``, ``s_axi_araddr[15:0]``, ``s_axi_arprot[2:0]``
     - ``s_axi_arready``
   * - read data
     - ``s_axi_rready``
     - ``s_axi_rvalid``, ``s_axi_rdata[31:0]``, ``s_axi_rresp[1:0]``

The reset column gives an output's value while ``rst_ni`` is low, from the
second cycle of the reset on (see `Hardware reset`_), and it applies to every
output of the AXI4-Lite slave. An output that is not reset means something
only while its valid is high.

Cascade top ``ashl_bdt_cascade_top``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cascade top has every port of the standalone top except ``veto_i``, and
adds the partial-score ports below. It has no decision unit. Its
``dec_word_o`` carries the result word described under `Cascade variant`_.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - description
   * - ``casc_in_valid_i``
     - in
     - 1
     -
     - partner partial-score beat valid
   * - ``casc_in_data_i``
     - in
     - 64
     -
     - partner partial-score beat
   * - ``casc_out_valid_o``
     - out
     - 1
     - 0
     - own partial-score beat valid
   * - ``casc_out_data_o``
     - out
     - 64
     - not reset
     - own partial-score beat

Link frames
-----------

Each lane carries one frame of 11 words per crossing, word 0 first, one word
per cycle with ``link_valid_i`` high. ``link_sof_i`` is high with word 0 only.
The receiver ignores ``link_sof_i`` while ``link_valid_i`` is low, and it
ignores a word with ``link_valid_i`` high outside any frame. At full occupancy
the frames of consecutive crossings follow each other with no gap. Lanes
``4t`` to ``4t+3`` carry objects of type ``t`` (0 to 3). Word ``w`` of lane
``4t+k`` holds object slot ``s = 4w + k`` of type ``t``, so each type has 44
slots.

Word layout
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - description
   * - 63:48
     - control
     - see the next table
   * - 47
     - valid
     - slot holds an object
   * - 46:31
     - pt
     - transverse momentum, unsigned 16 bits
   * - 30:19
     - eta
     - pseudorapidity, signed 12 bits
   * - 18:7
     - phi
     - azimuth, signed 12 bits
   * - 6:0
     - quality
     - unsigned 7 bits

.. list-table::
   :header-rows: 1

   * - word
     - bits 63:60
     - bits 59:48
   * - 0
     - lane number
     - crossing ID
   * - 1 to 9
     - lane number
     - reserved, sent as zero
   * - 10
     - CRC bits 15:12
     - CRC bits 11:0

The receiver ignores the lane number and the reserved bits. A slot whose
valid bit is clear is empty, and its other object bits are ignored.

CRC
~~~

The CRC is CRC-16-CCITT with polynomial ``0x1021``, initial value ``0xFFFF``,
no reflection and no final XOR (the check value of the ASCII string
``123456789`` is ``0x29B1``). It covers the 11 words of the frame in order,
each word as 64 bits most significant bit first, with bits 63:48 of word 10
taken as zero. The result is sent in bits 63:48 of word 10.

Crossing marker and sequencer
-----------------------------

The crossing clock arrives as ``marker_i``, a one-cycle strobe every 11
cycles, with the crossing's 12-bit ID on ``marker_xid_i``, which is ignored
while ``marker_i`` is low. After either reset ends, the crossing sequencer is
unlocked and waits for the first marker. The cycle in which that marker is
seen is phase 0 of the slot of crossing ``marker_xid_i``, and the sequencer
is locked from then on. Each later slot starts 11 cycles after the previous
one and belongs to the next crossing ID (modulo 4096). A marker seen in the
first cycle after a reset ends locks the sequencer.

Once locked, the sequencer runs free and only checks later markers. In each
slot the marker must appear in phase 0 with the slot's crossing ID. The
following marker errors flag the crossing of the slot in which they are seen
with ``MARKER`` and increment ``MARKER_ERRORS``:

* no marker in phase 0 (missing),
* a marker in any phase other than 0 (mistimed),
* a marker in phase 0 with another crossing ID (wrong ID).

A slot with more than one of these counts once, in cycle ``M + 12`` of the
slot, together with the ``MARKER_ERROR`` interrupt event. Every slot still
starts exactly one crossing and releases exactly one decision. Only a reset or
the ``RELOCK`` command moves the sequencer's phase. ``RELOCK`` performs a soft
datapath reset (see `Resets`_), so no crossing is in flight when the phase
changes.

Receive window, T0 and latency
------------------------------

The receive offset ``R`` (register ``RX_OFFSET``, 8 to 63) places the frames
against the marker. For the crossing whose slot starts at marker cycle
``M``, word 0 of every enabled lane must be presented in the receive window,
cycles ``M + R - 8`` to ``M + R``. The lanes may arrive in any order within
the window, so up to 8 cycles of skew are absorbed.

The latency reference ``T0`` of a crossing is ``M + R + 10``, the latest cycle
in which the last word of an in-window frame can be presented. The decision
word of the crossing is presented on ``dec_word_o`` with ``dec_valid_o`` high
in cycle ``T0 + L`` exactly, where ``L`` is the ``LATENCY`` register. This
does not depend on the lanes' actual arrival, the data, errors, the model or
any register other than ``RX_OFFSET`` and ``LATENCY``.

``L`` ranges from ``L_MIN`` to 176. ``L_MIN`` is the block's intrinsic
latency, read from the ``LMIN`` register. It is 76 (see `Latency budget`_).
With ``L = L_MIN`` and a lane 8 cycles early, the decision still leaves within
84 cycles of that lane's last word. With ``L`` at most 80 every frame's last
word is within 88 cycles of its decision.

Lane checks
~~~~~~~~~~~

Every enabled lane (``LANE_ENABLE``) is checked in every slot after lock.
Each check below that fails counts once in the lane's counter of that kind
and flags the crossing with ``LINK``. The receiver judges a crossing's frames
once word 10 has been read out, and the lane counters count in cycle
``T0 + 3`` of the crossing.

.. list-table::
   :header-rows: 1

   * - error
     - counter
     - condition
   * - missing frame
     - ``TIMING``
     - no word with ``link_valid_i`` and ``link_sof_i`` high inside the window
   * - late frame
     - ``TIMING``
     - a frame start in cycle ``M + R + 1``, after the window of its crossing
   * - early frame
     - ``TIMING``
     - a frame start in cycle ``M + R + 2``, before the window of the next
       crossing, to which it is charged
   * - length
     - ``LENGTH``
     - ``link_valid_i`` low on any of words 1 to 10 of an in-window frame,
       or a frame start in place of one of those words
   * - CRC
     - ``CRC``
     - CRC mismatch on an in-window frame that received all 11 words
   * - crossing ID
     - ``XID``
     - word 0 of an in-window frame carries an ID other than the slot's

Word ``j`` of a frame that starts in cycle ``s`` is the word presented in
cycle ``s + j``, and it is received when ``link_valid_i`` is high in that
cycle. ``link_valid_i`` low on one of words 1 to 10 is a length error, and the
later words keep their places. A frame start in cycle ``s + j``, for ``j``
from 1 to 10, cuts the frame. Words ``j`` to 10 of the cut frame are not
received, an in-window frame that is cut has a length error and no CRC check,
and the frame start begins a new frame. Late and early frames are
checked for nothing but their timing, so cutting one is not an error. The last
in-window frame of a crossing cannot reach its word 10 before ``M + R + 2``,
so a late frame start cuts it, and so does an early frame start that follows
no late one.

The objects of in-window frames are used whatever their checks find. Each
in-window frame writes the words it receives into the crossing's 11 slots of
its lane, word ``j`` into slot ``j``. When a window holds more than one frame
start, every frame but the last is cut, and slot ``j`` holds word ``j`` of the
latest frame that received one. A slot that no in-window frame of the crossing
filled reads as empty. For example, with frame A starting in ``M + R - 6`` and
frame B in ``M + R - 3``, A receives words 0 to 2 only. If ``link_valid_i`` is
low for word 1 of B and high for all other words, the crossing uses A's word 1
and B's words 0 and 2 to 10, and the lane has a length error (A cut, and B's
word 1 missing) but no CRC check. The crossing ID is checked on word 0 of
every in-window frame, including those cut later, and the CRC only on a frame
that was not cut and received all 11 words.

Frames that start before the receive window of the crossing that locked the
sequencer are ignored. A late frame is charged to the crossing whose window it
missed and an early frame to the crossing whose window it precedes. Neither is
used as data. One slot and lane counts at most once per kind, however many of
its frames fail a check. Nothing of a cut carries over to the next crossing. A
frame still in progress when a frame of the next window starts is cut and
charged to its own crossing, and the cut changes nothing else for the next
crossing. Counting and flags are computed only while the sequencer is locked.

Lane lock and enable
~~~~~~~~~~~~~~~~~~~~

A lane's frame in a slot is good when none of the checks above fails. Each
enabled lane starts unlocked after either reset. It becomes locked after
``LOCK_CFG.GOOD`` consecutive good frames, and a locked lane becomes unlocked
after ``LOCK_CFG.BAD`` consecutive frames that are not good. The lock state
is updated with each slot's frame before that crossing is judged, so a
crossing is flagged ``LOCK`` when any enabled lane is unlocked after its own
frame has been counted. A zero in either count acts as 1. A lane that loses
lock raises the ``LOCK_LOST`` interrupt source.

The receiver judges a crossing's frames and updates the lock states in cycle
``T0 + 2``, and ``LANE_LOCKED`` shows the update from cycle ``T0 + 3``. A
``LANE_LOCKED`` read accepted in ``T0 + 2`` or later therefore returns the
state after that crossing's frame, and one accepted earlier returns the state
after the frame before. ``GOOD`` and ``BAD`` are taken from ``LOCK_CFG`` in
cycle ``T0 + 1`` of each crossing, so a ``LOCK_CFG`` write accepted by
``T0 - 1`` applies to that crossing's frame, and one accepted in ``T0`` or
later applies from the next crossing on.

A lane whose ``LANE_ENABLE`` bit is clear is not checked, never flags a
crossing, and its 11 slots read as empty. ``LANE_ENABLE`` is taken by the
receiver in cycle ``M + 1`` of each slot, the cycle in which the bank tag of
the slot is taken as well. A disabled lane is unlocked with its counts
cleared, without raising ``LOCK_LOST``. This happens when the frames of the
first slot that takes the cleared bit are judged, not when the register is
written, so the lane's ``LANE_LOCKED`` bit reads 0 from ``T0 + 3`` of that
slot's crossing. For example, with ``R`` at 8 a lane disabled from a slot
with marker cycle ``M`` is held as locked in ``LANE_LOCKED`` up to cycle
``M + 20`` and as unlocked from ``M + 21``, so a read accepted in phase 3 of
the next slot (``M + 14``) still returns it as locked.

Crossing data path
------------------

Objects
~~~~~~~

For each type, the 8 objects of highest pT among its 44 slots are selected
and ranked 0 (highest) to 7. The sort key of an object in slot ``s`` is its
pT followed by ``43 - s``, so of two objects with equal pT the one in the
lower slot ranks higher. Empty slots rank below every object. Ranks beyond
the number of objects present are empty.

For each type ``t`` the receiver also forms:

* ``SUM[t]``, the sum of pT over the type's objects with pT greater than the
  sum threshold of type ``t`` (22 bits, unsigned),
* ``COUNT[t]``, the number of the type's objects with pT greater than the
  count threshold of type ``t`` (6 bits, unsigned).

Features
~~~~~~~~

There are 64 features, each a signed 16-bit value. Feature ``f`` is formed
from its definition (model items ``FEATDEF_A[f]`` and ``FEATDEF_B[f]``).

.. list-table::
   :header-rows: 1

   * - field
     - item bits
     - meaning
   * - source
     - A 1:0
     - 0 object field, 1 type pT sum, 2 type count, 3 zero
   * - type
     - A 3:2
     - object type
   * - rank
     - A 6:4
     - object rank, for source 0
   * - field
     - A 8:7
     - 0 pT, 1 eta, 2 phi, 3 quality, for source 0
   * - shift
     - A 13:9
     - right shift, 0 to 31
   * - scale
     - A 31:16
     - signed multiplier
   * - offset
     - B 15:0
     - signed offset
   * - default
     - B 31:16
     - signed value for an empty rank

The raw value ``r`` is the selected field (pT and quality zero-extended, eta
and phi sign-extended), ``SUM[type]``, ``COUNT[type]``, or 0 for source 3.
If the source is 0 and the selected rank is empty, the feature is the default
value and no arithmetic is done. Otherwise, in exact integer arithmetic:

.. code-block:: text

   p = r * scale
   q = (p + (shift > 0 ? 2**(shift - 1) : 0)) >> shift     (arithmetic shift, floor)
   v = q + offset
   feature = min(max(v, -32768), 32767)

Local feature files and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the 24 engines reads its features from a 64-entry local file loaded
through two windows, given by the model item ``WINDOWS`` of the engine
(``baseA``, ``lenA``, ``baseB``, ``lenB``). Entry ``i`` of the file holds:

* feature ``(baseA + i) mod 64`` for ``i < lenA``,
* feature ``(baseB + i - lenA) mod 64`` for ``lenA <= i < lenA + lenB``,
* zero for every other entry.

Each length field holds 0 to 127. The file has only entries 0 to 63, so
the part of a window past entry 63 is dropped. A ``lenA`` of 64 or more fills
the whole file from window A, and with ``lenA + lenB > 64`` window B fills
entries ``lenA`` to 63 only.

Trees
~~~~~

Each engine holds 11 tree slots, so the array holds 264 trees. Tree slot
``j`` of engine ``e`` has a root word (``ROOT``), and levels 1 to 5 and the
leaf level hold sibling pairs. A node has 23 bits.

.. list-table::
   :header-rows: 1

   * - node bits
     - field
   * - 22
     - leaf flag
   * - 21:16
     - local feature index
   * - 15:0
     - signed threshold, or the signed leaf value when the leaf flag is set

Traversal of slot ``j`` starts at the root with node index ``n = 0``. At a
node that is not a leaf, with local feature value ``x`` and threshold
``thr``, the direction is ``d = (x >= thr) ? 1 : 0`` (signed compare) and
the child at the next level is element ``d`` of pair ``P[j * 2**k + n]`` of
that level, where ``k`` is the parent's level, and ``n`` becomes
``2n + d``. The pair element 0 is the node in bits 22:0, element 1 the node
in bits 45:23. Levels are 0 (root) to 5. Below a level-5 node that is not a
leaf, the tree value is element ``d`` of leaf pair ``LEAF[j * 32 + n]``
(element 0 in bits 15:0, element 1 in bits 31:16). At a node with the leaf
flag set, at any level, the tree value is the node's signed 16-bit value and
the traversal reads nothing further. A depth-0 tree is a root leaf.

The tree value is added into the score of the class stored in the root word
(bits 24:23).

Scores
~~~~~~

For each class ``c`` of 0 to 3, the raw score is

.. code-block:: text

   score[c] = min(max(BASE[c] + sum of the values of all 264 trees of class c, -32768), 32767)

computed exactly and saturated once. Classes at or above the class count
(``XF_CTRL.classes``) report a raw score of 0 and an output of 0. A score's
LSB is ``2**-10``.

Output transform
~~~~~~~~~~~~~~~~

The transform turns raw scores into outputs (unsigned 16 bits, LSB
``2**-16``). All arithmetic below is exact integer arithmetic. ``sat_n``
clamps to the signed ``n``-bit range and ``>>`` is an arithmetic shift.

The polynomial evaluation is shared by both modes. Given an input
``a`` (non-negative), a range ``rng`` and a centre ``ctr`` (both from the
model) and a sign ``g`` (+1 or -1):

.. code-block:: text

   t = g * min(a, rng) - ctr
   s = sat_18(t * 16)
   horner(C, s):  p = C[6]
                  for k in 5 down to 0:  p = sat_20(((p * s + 2**16) >> 17) + C[k])
                  return p

``C`` is a set of seven signed 20-bit coefficients (``C[k]`` multiplies
``s**k``). Coefficients of degree above the order ``XF_CTRL.order`` (3 to 6,
where values below 3 act as 3 and values above 6 as 6) are taken as zero. The
ratio of two evaluations is

.. code-block:: text

   ratio(N, D):  if N < 0:          result 0,       flag XFORM
                 else if D <= 0:    result 0xFFFF,  flag XFORM
                 else:              result min(floor(N * 2**16 / D), 0xFFFF)

Logistic mode (``XF_CTRL.mode = 0``). Each class ``c`` below the class count
is transformed alone:

.. code-block:: text

   a = |score[c]|
   q = ratio(horner(LOG_NUM, s), horner(LOG_DEN, s))     with rng = LOG_RANGE, ctr = LOG_CENTRE, g = +1
   out[c] = (score[c] >= 0) ? q : 0xFFFF - q

Softmax mode (``XF_CTRL.mode = 1``). With ``m`` the largest score among the
classes below the class count:

.. code-block:: text

   a[c] = m - score[c]
   e[c] = ratio(horner(EXP_NUM, s), horner(EXP_DEN, s))  with rng = EXP_RANGE, ctr = EXP_CENTRE, g = -1
   S = sum of e[c] over the classes below the class count
   out[c] = (S == 0) ? 0xFFFF (flag XFORM) : min(floor(e[c] * 2**16 / S), 0xFFFF)

The stated range of the logistic is ``|x| < 8`` (score codes -8191 to 8191).
With the reference model's order-4 coefficients (centre 2560, range 8191) the
output is within ``2**-10`` of the float64 logistic over that range and
constant beyond it. The coefficients are model items, so the accuracy follows
from the model loaded.

Trigger decision
~~~~~~~~~~~~~~~~

Each of the 8 trigger bits ``b`` uses its menu registers ``TRIG_CTRL[b]``,
``TRIG_THRESH[b]`` and ``TRIG_PRESCALE[b]``. For an unflagged crossing:

.. code-block:: text

   value     = TRIG_CTRL.source ? score[class] (signed) : out[class] (unsigned)
   candidate = TRIG_CTRL.enable and value >= TRIG_THRESH (same signedness)
   passed    = candidate and (TRIG_CTRL.veto_mask & veto) == 0
   if passed:
       acc = acc + 256
       f = max(TRIG_PRESCALE, 256)
       fire = acc >= f
       if fire: acc = acc - f
   trig[b] = passed and fire
   accept  = OR of trig[7:0]

``veto`` is ``veto_i`` sampled in cycle ``T0 + L_MIN - 3`` of the crossing.
``acc`` is the bit's prescale accumulator, 17 bits, cleared by either reset
and when a menu commit takes effect. A flagged crossing leaves every
accumulator unchanged. A prescale factor of 256 (1.0) passes every
candidate, 512 every second one, and 384 two of every three.

The menu registers are staging registers. Writing 1 to ``MENU_COMMIT``
requests a commit. For a write accepted in cycle ``A`` (see `AXI4-Lite
behaviour`_) the commit is pending from cycle ``A + 3``, and it is taken by
the first crossing whose cycle ``T0 + 72`` is at or after ``A + 3``. So a
``MENU_COMMIT`` accepted by ``T0 + 69`` of a crossing applies to that
crossing, and one accepted in ``T0 + 70`` or later applies to the next
crossing. The commit takes effect in cycle ``T0 + 72`` of the taking
crossing, when the crossing enters the decision unit, and a pending commit
is taken only by a crossing that enters the decision unit while the datapath
is out of reset. The decision unit then copies the whole staged menu into its
active menu, and that crossing is the first to use the new menu. From cycle
``T0 + 73`` on the pending flag of ``MENU_STATUS`` reads 0 and the register
holds the ID of that crossing.

A menu register write and a ``MENU_COMMIT`` write are checked against the
pending flag in cycle ``A + 1``. A menu register write that finds a commit
pending there is refused (SLVERR). A ``MENU_COMMIT`` that finds one pending
is answered OKAY and has no further effect. For example, a menu register
write accepted in ``T0 + 70`` or ``T0 + 71`` of the crossing that takes a
commit is refused, and one accepted in ``T0 + 72`` or ``T0 + 73`` is written
into the staged menu after the copy. A ``MENU_COMMIT`` accepted in
``T0 + 70`` or ``T0 + 71`` has no effect, and one accepted in ``T0 + 72`` or
later makes a new commit pending, which the next crossing takes. A
``MENU_STATUS`` read samples the register at the end of ``A + 1`` (see
`AXI4-Lite behaviour`_), so it reads the commit as pending when accepted in
``T0 + 71`` and as taken, with the crossing's ID, when accepted in
``T0 + 72``.

A soft reset, or the one-cycle soft reset of ``RELOCK``, can meet the
crossing that would take a commit. If the reset's first cycle is at or before
``T0 + 72`` of that crossing, the crossing never enters the decision unit and
the commit stays pending. The first crossing after the reset ends then takes
it in its own ``T0 + 72``. If the first cycle is ``T0 + 73`` or later, the
crossing has already taken the commit. The active menu has been copied and
``MENU_STATUS`` holds the ID of that crossing, even though the reset discards
its decision, which is due after the reset's first cycle. For example, a
``SOFT_RESET`` write accepted in ``T0 + 70`` of the taking crossing begins the
reset in ``T0 + 72`` and leaves the commit pending, while one accepted in
``T0 + 71`` begins it in ``T0 + 73``, after the commit. A hardware reset
clears a pending commit, and the active menu is all zero after it, so no bit
can fire.

Default decision
~~~~~~~~~~~~~~~~

A crossing with any error flag gets the default decision. Its trigger bits
and accept are taken from ``DEFAULT_DECISION``, and the decision word carries
the crossing's own flags and ID. ``DEFAULT_DECISION`` is sampled as the
decision word is formed, in cycle ``T0 + L - 1``, so a write accepted by
``T0 + L - 3`` applies to that crossing and one accepted later applies from
the next crossing on. A crossing released without its decision (``MISSING``)
takes the default decision in the same cycle.

Decision word
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:20
     - crossing ID
   * - 19:12
     - error flags (see `Error flags`_)
   * - 11:10
     - reserved, zero
   * - 9
     - bank tag of the model that scored the crossing
   * - 8
     - accept
   * - 7:0
     - trigger bits

Score monitoring stream
~~~~~~~~~~~~~~~~~~~~~~~

Every crossing produces three beats on ``mon_data_o``, in cycles ``T0 + L``,
``T0 + L + 1`` and ``T0 + L + 2``, with ``mon_valid_o`` high and
``mon_sop_o`` high on the first.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 11:0
     - crossing ID
   * - 0
     - 12
     - bank tag
   * - 0
     - 23:16
     - error flags
   * - 0
     - 47:32
     - model generation of the bank that scored the crossing
   * - 1
     - 16c+15 : 16c
     - raw score of class ``c``
   * - 2
     - 16c+15 : 16c
     - output of class ``c``

Unused bits are zero. For a flagged crossing the scores and outputs are
zero. A flagged crossing carries its own bank tag and generation, except one
flagged ``MISSING``, for which they are zero as well.

Error flags
-----------

.. list-table::
   :header-rows: 1

   * - bit
     - flag
     - set when
     - also
   * - 0
     - ``LINK``
     - any lane check fails on an enabled lane
     - lane counters, ``LINK_ERROR`` interrupt
   * - 1
     - ``LOCK``
     - an enabled lane is unlocked
     - ``LANE_LOCKED``, ``LOCK_LOST`` interrupt
   * - 2
     - ``MARKER``
     - marker missing, mistimed or with a wrong ID in the slot
     - ``MARKER_ERRORS``, interrupt
   * - 3
     - ``MODEL``
     - an uncorrectable SECDED error in a model word the crossing used
     - ``DBE_COUNT``, interrupt
   * - 4
     - ``CASCADE``
     - cascade input missing, with another crossing ID or generation, or
       flagged by the partner
     - ``CASCADE_ERRORS``, interrupt
   * - 5
     - ``MISSING``
     - no decision for the crossing at its release slot
     - ``MISSING_COUNT``, interrupt
   * - 6
     - ``XFORM``
     - a transform division had an out-of-range operand
     - interrupt
   * - 7
     - reserved
     - never set
     - 

A single-bit SECDED error is corrected and never flags a crossing. It
increments ``SBE_COUNT``. Both SECDED counters count crossings. A crossing
that used at least one word with a corrected error counts once in
``SBE_COUNT``, and one that used at least one word with an uncorrectable error
counts once in ``DBE_COUNT``. Every banked model item is protected, and a word
counts only when the crossing used it. Every crossing uses the ``WINDOWS`` and
``ROOT`` words and the global items of its bank, except that of the transform
items it uses only ``XF_CTRL``, the shape item of its mode and the numerator
and denominator coefficients of its mode up to its order. A pair or leaf word
is used only when the traversal reads it. A crossing is counted in
``SBE_COUNT`` or ``DBE_COUNT``, and sets ``MODEL_SBE``, ``MODEL_DBE`` or
``XFORM``, in cycle ``T0 + L`` when its decision word is presented, flagged or
not. A crossing discarded by a reset is not counted.

Model store
-----------

Banks
~~~~~

Every model item exists in two banks, 0 and 1. The active bank scores
crossings, and the shadow bank takes loads. After a hardware reset bank 0 is
active. The contents of both banks are not reset, so software loads a bank
before it is used. The bank tag of a crossing is fixed when its slot starts,
and every unit uses the items of that bank for that crossing, so no crossing
ever mixes banks.

Model items and their addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Items are addressed by a 16-bit item address in ``MODEL_ADDR``. Narrow items
are 32 bits and node pairs are 46 bits. Unused bits of an item are written
as zero and read back as written.

.. list-table::
   :header-rows: 1

   * - item address
     - item
     - bits
     - contents
   * - ``0x0000 + 2f``
     - ``FEATDEF_A[f]``, f = 0 to 63
     - 32
     - see `Features`_
   * - ``0x0001 + 2f``
     - ``FEATDEF_B[f]``
     - 32
     - see `Features`_
   * - ``0x0080 + t``
     - ``OBJ_THRESH[t]``, t = 0 to 3
     - 32
     - 15:0 sum threshold, 31:16 count threshold (pT codes)
   * - ``0x0084 + c``
     - ``BASE[c]``, c = 0 to 3
     - 32
     - 15:0 signed base score
   * - ``0x0088``
     - ``XF_CTRL``
     - 32
     - 2:0 order, 4 mode (0 logistic, 1 softmax), 10:8 class count (1 to 4,
       where 0 acts as 1 and values above 4 as 4)
   * - ``0x0089``
     - ``LOG_SHAPE``
     - 32
     - 15:0 ``LOG_RANGE`` (unsigned), 31:16 ``LOG_CENTRE`` (signed)
   * - ``0x008A``
     - ``EXP_SHAPE``
     - 32
     - 15:0 ``EXP_RANGE`` (unsigned), 31:16 ``EXP_CENTRE`` (signed)
   * - ``0x008B``
     - ``GENERATION``
     - 32
     - 15:0 model generation number
   * - ``0x0090 + k``
     - ``LOG_NUM[k]``, k = 0 to 6
     - 32
     - 19:0 signed coefficient
   * - ``0x0098 + k``
     - ``LOG_DEN[k]``
     - 32
     - 19:0
   * - ``0x00A0 + k``
     - ``EXP_NUM[k]``
     - 32
     - 19:0
   * - ``0x00A8 + k``
     - ``EXP_DEN[k]``
     - 32
     - 19:0
   * - ``E + 0x000``
     - ``WINDOWS``
     - 32
     - 5:0 baseA, 14:8 lenA, 21:16 baseB, 30:24 lenB
   * - ``E + 0x010 + j``
     - ``ROOT[j]``, j = 0 to 10
     - 32
     - 22:0 root node, 24:23 class
   * - ``E + 0x020 + i``
     - level 1 pairs, i = 0 to 10
     - 46
     - pair ``i = j``
   * - ``E + 0x040 + i``
     - level 2 pairs, i = 0 to 21
     - 46
     - pair ``i = 2j + n``
   * - ``E + 0x080 + i``
     - level 3 pairs, i = 0 to 43
     - 46
     - pair ``i = 4j + n``
   * - ``E + 0x100 + i``
     - level 4 pairs, i = 0 to 87
     - 46
     - pair ``i = 8j + n``
   * - ``E + 0x200 + i``
     - level 5 pairs, i = 0 to 175
     - 46
     - pair ``i = 16j + n``
   * - ``E + 0x400 + i``
     - leaf pairs, i = 0 to 351
     - 32
     - pair ``i = 32j + n``

``E = 0x1000 + 0x800 e`` is the base of engine ``e`` (0 to 23). A write to
any other item address is refused (SLVERR) and changes nothing.

SECDED
~~~~~~

The model store adds a SECDED code to every item on write. For ``k`` data
bits (32 or 46) the codeword is ``{check[6:0], data[k-1:0]}``. Data bit
``i`` takes the ``i``-th Hamming position that is not a power of two
(3, 5, 6, 7, 9, 10, ...). Check bit ``j`` (0 to 5) is the XOR of the data
bits whose position has bit ``j`` set, and check bit 6 is the XOR of all
data bits and check bits 0 to 5. On use, a codeword with a non-zero syndrome
and odd overall parity is corrected when the syndrome names a data or check
position and is uncorrectable otherwise. A non-zero syndrome with even parity
is uncorrectable. A zero syndrome with odd parity is a corrected error in
check bit 6.

A corrected word is used with its error removed. A word with an
uncorrectable error is used as it is stored, both flipped bits included, and
the crossing that reads it is flagged ``MODEL`` (see `Error flags`_). This
holds for every model item, whether a tree node, a leaf, a class, a window, a
feature definition, a threshold, a base score or a transform item, so the
error can change a crossing's features, sums and ``XFORM`` flag as well. A
node whose leaf flag is cleared by the error is used as an inner node with
the feature index and threshold that its word then holds. The traversal goes
on to the pair below it (see `Trees`_), which is read and used like any other
word, and whose own errors count as usual. A node whose leaf flag is set by
the error is used as a leaf with the value that its word then holds. A pair
that software has never loaded holds unknown data, so the scores and the
``XFORM`` flag of a crossing, and whether it counts in ``SBE_COUNT``, are
defined only when the pair below every leaf that can lose its flag has been
loaded.

For example, a level-2 leaf of tree slot ``j`` with node index ``n`` whose
flag is cleared sends the traversal on to level-3 pair ``P[4j + n]``. When
software has loaded that pair with two leaves, the tree value is one of
them.

Loading
~~~~~~~

Loads reach only the shadow bank, through the indirect window
``MODEL_ADDR``, ``MODEL_WDATA_HI``, ``MODEL_DATA`` and ``MODEL_RDATA_HI``.

* A write to ``MODEL_DATA`` writes the item at ``MODEL_ADDR`` with
  ``{MODEL_WDATA_HI[13:0], MODEL_DATA}`` (the upper 14 bits only for 46-bit
  items), then increments ``MODEL_ADDR``. The write response is sent only
  after the item is in its memory.
* A read of ``MODEL_DATA`` reads the stored codeword of the item at
  ``MODEL_ADDR`` from the shadow bank, returns data bits 31:0, loads
  ``MODEL_RDATA_HI`` with data bits 45:32 in 13:0 and the check bits in
  22:16, then increments ``MODEL_ADDR``. The codeword is returned as stored,
  without correction. A read at an item address outside the table is refused
  (SLVERR) and does not increment ``MODEL_ADDR``.
* ``MODEL_INJECT_LO`` and ``MODEL_INJECT_HI`` (same layout as
  ``MODEL_RDATA_HI``) are XORed into the codeword of the next item written,
  and both clear after that write.

Bank swap
~~~~~~~~~

A write to ``SWAP_CTRL`` with ``ARM`` set arms a swap at crossing ID
``XID``. The first slot whose sequencer ID equals ``XID`` starts with the
other bank, which is active from then on. The marker and the frames play no
part in this, so a bad marker or a corrupt frame can neither move nor cancel a
swap. For a write accepted in cycle ``A``, the arm is refused (SLVERR) when:

* the sequencer is not locked in cycle ``A``,
* ``(XID - S) mod 4096`` is below 4 or above 2047, where ``S`` is the
  sequencer ID of the slot that holds cycle ``A + 1``,
* a swap is already armed or draining.

The model store judges the arm in ``A + 3``, against its own copy of the slot
ID. The copy holds the ID of the slot with marker cycle ``M`` from ``M + 2``
to ``M + 12``, so the slot judged is the one that holds ``A + 1``, and an arm
accepted in phase 10 of a slot is judged against the next slot. For the slot
``X`` with marker cycle ``M``:

.. list-table::
   :header-rows: 1

   * - accepted in
     - slot judged
     - ``XID = X + 4``
     - ``XID = X + 2047``
   * - ``M - 2`` (phase 9)
     - ``X - 1``
     - accepted, 5 ahead
     - refused, 2048 ahead
   * - ``M - 1`` (phase 10)
     - ``X``
     - accepted, 4 ahead
     - accepted, 2047 ahead
   * - ``M + 9`` (phase 9)
     - ``X``
     - accepted, 4 ahead
     - accepted, 2047 ahead
   * - ``M + 10`` (phase 10)
     - ``X + 1``
     - refused, 3 ahead
     - accepted, 2046 ahead

After the swap the old bank is locked while crossings tagged with it remain
in the pipeline. The drain ends 13 slots (143 cycles) after the swap slot
starts, and 15 slots (165 cycles) in the cascade top, whose pipeline is
longer by up to 19 cycles. Then ``SWAP_STATUS.DRAINING`` clears and the
``SWAP_DONE`` interrupt source is set.

A write to ``MODEL_DATA`` while a swap is armed or draining, whatever its item
address, is refused (SLVERR), writes nothing, does not increment the address,
disarms an armed swap, and sets ``ERR_STICKY.SHADOW_WRITE``. So a partly
loaded bank never becomes active. A read of ``MODEL_DATA`` judged in the swap
cycle or during the drain is refused as well (without the other effects),
because the pipeline reads the bank it would reach.

The model store judges a ``MODEL_DATA`` write or read and a ``SWAP_CTRL``
write in cycle ``A + 3`` (see `AXI4-Lite behaviour`_). The swap itself takes
place in cycle ``M + 1`` of the swap slot, where ``M`` is the slot's marker
cycle, and the old bank drains from ``M + 2`` to ``M + 143``
(cascade top ``M + 165``). Counted from acceptance, an access near the swap
or the end of the drain has the outcome below. The cascade top's bounds for
the end of the drain are 22 cycles later than the ones given.

.. list-table::
   :header-rows: 1

   * - access
     - accepted in
     - outcome
   * - ``MODEL_DATA`` write
     - ``M - 3`` or earlier
     - refused with ``SHADOW_WRITE``, and the swap is disarmed
   * - ``MODEL_DATA`` write
     - ``M - 2`` to ``M + 140``
     - refused with ``SHADOW_WRITE``, and the swap takes place
   * - ``MODEL_DATA`` write
     - ``M + 141`` or later
     - performed
   * - ``MODEL_DATA`` read
     - ``M - 2`` to ``M + 140``
     - refused
   * - ``SWAP_CTRL`` write with ``ARM``
     - ``M + 140`` or earlier
     - refused, because a swap is armed or draining
   * - ``SWAP_CTRL`` write with ``ARM``
     - ``M + 141`` or later
     - judged by the rules above

Reads of ``SWAP_CTRL``, ``SWAP_STATUS``, ``GEN_ACTIVE`` and of bits 2 to 4 of
``STATUS`` are sampled at the end of ``A + 3`` as well. A read of ``STATUS``
or ``SWAP_STATUS`` accepted in ``M - 1`` or later shows the swap (armed clear,
draining set, the new active bank and, in ``SWAP_STATUS``, the swap slot's
ID), and one accepted in ``M + 141`` or later (cascade top ``M + 163``) shows
the drain ended. ``GEN_ACTIVE`` shows the generation of the new active bank
for reads accepted in ``M + 2`` or later. ``SWAP_DONE`` is set in ``M + 144``,
as given under `Interrupts`_, so software that waits for it or for a cleared
``DRAINING`` bit always has its next load accepted.

``SWAP_CTRL.NOW`` swaps at once. It is accepted only while the datapath is in
soft reset and no swap is armed, and is refused (SLVERR) otherwise. It leaves
``SWAP_STATUS`` bits 27:16 unchanged and does not set ``SWAP_DONE``. A write
of ``SWAP_CTRL`` with both ``ARM`` and ``NOW`` set is refused, and one with
neither has no effect.

A soft reset disarms an armed swap (``ERR_STICKY.SWAP_CANCELLED`` is set) and
ends a drain at once, because the pipeline is emptied. A swap is cancelled
this way when the first cycle of the reset is ``M + 1`` of the swap slot or
earlier. A drain is ended this way when the reset begins by ``M + 143``
(cascade top ``M + 165``), and ``SWAP_DONE`` is then set in the cycle after
the first cycle of the reset.

A hardware reset also drops an armed swap and ends a drain, but it clears the
swap state and ``IRQ_STATUS`` with every other register, so neither
``SWAP_CANCELLED`` nor ``SWAP_DONE`` is left by it. This holds for a reset of
any length, a single low cycle included, and for a first cycle ``F`` anywhere
from the arm to the end of the drain, the swap cycle ``M + 1`` included. After
the reset ``SWAP_STATUS`` and ``SWAP_CTRL`` read 0 and bank 0 is active.
``SWAP_DONE`` is seen only when the drain ends before the reset, which takes
``F`` at ``M + 145`` or later (cascade top ``M + 167``). The bit is then set
in ``M + 144`` as usual, ``irq_o`` is high from ``M + 145`` to ``F`` when the
source is enabled, and the reset clears both. A reset that begins in
``M + 144`` (cascade top ``M + 166``) clears the bit in the cycle it would be
set, so ``irq_o`` does not rise.

Monitor
-------

The monitor watches the crossings that leave the block and can stand in for
the links. It never changes a decision, a monitoring beat or a partial
score, and none of its registers is a path-length register.

Rate counters
~~~~~~~~~~~~~

The rate counters measure trigger rates over an interval of ``N`` released
crossings (``RATE_INTERVAL``, 1 to 2**24 - 1, 0 stops counting). Each
crossing is counted in the cycle ``T0 + L`` in which its decision word is
presented. For an unflagged crossing, with ``candidate`` and ``trig`` as in
`Trigger decision`_:

* ``PRE[b]`` counts the crossings with ``candidate`` set for bit ``b``,
* ``POST[b]`` counts the crossings with ``trig[b]`` set,
* ``PRE_ACCEPT`` counts the crossings with any candidate,
* ``POST_ACCEPT`` counts the crossings with accept set.

A flagged crossing counts only in ``FLAGGED``. Every released crossing
counts towards the interval. When the ``N``-th crossing of an interval has
been counted, all the counts are copied to the snapshot registers, which
software reads, the live counts restart from zero with the next crossing,
``RATE_STATUS`` increments, and the ``RATE_DONE`` interrupt source is set, in
that crossing's cycle ``T0 + L``. A count can never exceed ``N``, so the
24-bit counts never saturate. The snapshot registers change only at the end
of an interval, and software that reads ``RATE_STATUS`` before and after the
snapshot registers knows whether they form one set.

A write to ``RATE_INTERVAL`` clears the live counts and starts a new interval
with the crossings released after the write takes effect (cycle ``A + 2`` for
a write accepted in cycle ``A``). A crossing released in cycle ``A + 1`` still
counts in the old interval, and if it ends that interval the snapshot is
taken as usual. A soft reset does the same. The snapshot
registers and ``RATE_STATUS`` are kept across a soft reset and cleared by a
hardware reset. A menu commit does not touch the counts. The rate counters
exist in the standalone top only.

Spy buffer
~~~~~~~~~~

The spy buffer records every released crossing while it is armed, and
freezes a programmed number of crossings after a trigger, so software can
read what the block saw around an interesting crossing. It holds the 16
newest records. A record holds the crossing's 64 features as broadcast to
the engines, its raw scores and outputs, its decision word and its model
generation, exactly as they leave on the monitoring stream and
``dec_word_o``, so a flagged crossing has zero scores and outputs. The
features of a crossing flagged ``MISSING`` are not specified.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - idle
     - nothing is recorded and every record is invalid (the state after a
       hardware reset)
   * - armed
     - every released crossing is recorded while the buffer waits for a
       trigger
   * - triggered
     - recording the crossings after the trigger crossing
   * - frozen
     - recording stopped, records readable

A write of ``SPY_CTRL`` with ``ARM`` set invalidates every record and arms
the buffer, from any state. Crossings released in cycle ``A + 2`` or later
(write accepted in cycle ``A``) are recorded. An armed buffer triggers on the
first recorded crossing for which any of these holds:

* its decision word's trigger bits AND ``SPY_TRIG.MASK`` are non-zero,
* ``SPY_TRIG.ERROR`` is set and the crossing has any error flag,
* ``SPY_TRIG.MATCH`` is set and its crossing ID equals ``SPY_TRIG.XID``,
* a ``SPY_CTRL.FORCE`` write has taken effect before its release cycle and
  since the buffer was armed (a ``FORCE`` accepted in cycle ``A`` counts for
  crossings released in ``A + 2`` or later).

The trigger crossing is recorded, then ``SPY_POST`` more crossings (0 to
15), and the buffer freezes in the release cycle of the last one, setting
the ``SPY_FROZEN`` interrupt source. ``FORCE`` has no effect unless the buffer
is armed. ``SPY_CTRL.STOP`` returns the buffer to idle from any state. A
write of ``SPY_CTRL`` with more than one of ``ARM``, ``FORCE`` and ``STOP``
set is refused, and one with none of them has no effect. Writes to
``SPY_TRIG`` and ``SPY_POST`` are refused while the buffer is armed or
triggered. A freeze in the cycle in which a write or a soft reset takes
effect happens first, so a soft reset then keeps the buffer frozen, and
``ARM`` or ``STOP`` then discards the capture. ``SPY_FROZEN`` stays set in
either case until software clears it. The crossing released in the cycle in
which an ``ARM`` takes effect is the first record of the new capture and can
trigger it, even when it also froze the capture that the ``ARM`` discards.

Record 15 is the newest recorded crossing, and record ``15 - k`` the one
recorded ``k`` crossings before it. A record that was not written since the
buffer was armed reads with its valid bit clear. ``SPY_ADDR`` selects a
record and a word, and each read of ``SPY_DATA`` returns that word and
increments the word, from word 37 to word 0 of the next record (record 15
wraps to 0). A read of ``SPY_DATA`` is refused unless the buffer is frozen,
and a refused read does not increment the address. A write of ``SPY_ADDR``
with a word above 37 is refused, and ``ARM`` leaves ``SPY_ADDR`` unchanged.
Every word of an invalid record reads as zero, and ``SPY_STATUS`` bits 11:0
read as zero while no record is valid.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - contents
   * - 0 to 31
     - 15:0, 31:16
     - features ``2w`` and ``2w + 1``
   * - 32
     - 15:0, 31:16
     - raw scores of classes 0 and 1
   * - 33
     - 15:0, 31:16
     - raw scores of classes 2 and 3
   * - 34
     - 15:0, 31:16
     - outputs of classes 0 and 1
   * - 35
     - 15:0, 31:16
     - outputs of classes 2 and 3
   * - 36
     - 31:0
     - decision word (result word in the cascade top)
   * - 37
     - 15:0, 31
     - model generation, record valid

A soft reset returns an armed or triggered buffer to idle and keeps a frozen
buffer frozen and readable. It acts on the spy buffer when it begins (the
write that sets ``SOFT_RESET``, or ``RELOCK``), so a buffer armed while the
soft reset is held stays armed and records the first crossings after it. A
hardware reset returns the buffer to idle.

Playback injector
~~~~~~~~~~~~~~~~~

For self-test the playback injector replaces all 16 link inputs at the
receiver, frame starts and valids included, with frames from its own image
memory, so the whole path runs as it does from the links. The marker still
comes from ``marker_i``. The image holds 8 frames of 11 words per lane,
loaded over AXI while playback is off.

Playback is armed with a start crossing ID ``X`` and plays crossings ``X``,
``X + 1`` and so on. The ``k``-th played crossing (``k`` from 0) uses image
frame ``k mod F`` (``PB_CFG.FRAMES``, 1 to 8, where 0 acts as 1 and values
above 8 as 8). On every lane its words are presented in cycles ``M + R - K``
to ``M + R - K + 10``, where ``M`` is the marker cycle of its slot and ``K``
is ``PB_CFG.SKEW`` (0 to 8, where values above 8 act as 8), with valid high
and the frame start on word 0. Unless ``PB_CFG.KEEP`` is set, the injector
writes the slot's crossing ID into bits 59:48 of word 0 and a freshly computed
CRC into bits 63:48 of word 10, so the stored values of those fields do not
matter. With ``KEEP`` set every word is sent as stored, which lets a test
inject errors. Playback ends after ``PB_CFG.COUNT`` crossings, or runs until
stopped when ``COUNT`` is 0. The ``PB_DONE`` interrupt source is set in the
last cycle of the last played crossing.

From the first cycle of the first played crossing to the last cycle of the
last one, the receiver sees only the injector, and outside that span only
the external links. The receiver treats the switch like any other input, so
an external frame cut at the start of playback ends with a length error, and
an external frame whose start falls inside the span is not seen at all (its
crossing has a missing frame on that lane unless another frame start arrives
in its window). With ``SKEW`` equal to the largest external lane skew the
played crossings and the return to the links are clean, and only the
crossing before the first played one can be cut, on lanes with less skew.
When every lane has that skew nothing is cut.

A write of ``PB_CTRL`` with ``START`` set arms playback at crossing ID
``XID``, and one with ``STOP`` set ends a running playback before crossing
``XID``, so ``XID - 1`` is the last played. The injector judges a ``PB_CTRL``
write accepted in cycle ``A`` in ``A + 1`` and acts on it at the end of that
cycle. The ``XID`` of either must be ahead under the same rule as a swap arm
(see `Bank swap`_). The write is refused unless the sequencer is locked in
cycle ``A`` and ``(XID - S) mod 4096`` is 4 to 2047, where ``S`` is the
sequencer ID of the slot that holds ``A + 1``. Playback is armed from the
cycle the ``START`` write takes effect until the first cycle of the first
played crossing, running from then until the last cycle of the last played
crossing, and off from the next cycle on. ``START`` is refused while playback
is armed or running and while the sequencer is unlocked. An armed playback can
be cancelled only by a reset. ``STOP`` is refused unless playback is running,
and also after an earlier ``STOP`` of the same run was accepted. A ``STOP``
whose crossing comes after the end set by ``COUNT`` is accepted and changes
nothing. A write with both set is refused, and one with neither has no effect.
A write to ``PB_CFG``, ``PB_ADDR``, ``PB_DATA_LO`` or ``PB_DATA_HI`` is
refused while playback is armed or running.

A ``PB_CTRL`` read and a playback register write accepted in cycle ``A``
see the injector's state in cycle ``A + 1``. With ``B`` the first cycle of
the first played crossing (``M + R - K`` of its slot) and ``E`` the last cycle
of the last one (``M + R - K + 10`` of its slot), an access of a run that has
been armed sees:

.. list-table::
   :header-rows: 1

   * - accepted in
     - ``PB_CTRL`` read
     - ``PB_CFG``, ``PB_ADDR``, ``PB_DATA_LO``, ``PB_DATA_HI`` write
   * - ``B - 2`` or earlier
     - armed 1, running 0
     - refused
   * - ``B - 1`` to ``E - 1``
     - armed 0, running 1
     - refused
   * - ``E`` or later
     - armed 0, running 0
     - performed, unless refused for another reason

So a ``PB_CTRL`` read accepted in ``B - 1`` already reads running, and a
``PB_CFG`` write accepted in ``E`` is performed, although ``E`` is still a
played cycle.

Either reset disarms and ends playback without setting ``PB_DONE``, and
``PB_CTRL`` reads 0 after it. ``PB_DONE`` is set in ``E`` only when neither
reset is active in ``E``. A hardware or soft reset, or the soft reset of
``RELOCK``, whose first cycle is ``E`` or earlier leaves it clear, and one
whose first cycle is ``E + 1`` or later comes after the event, so a soft reset
leaves ``PB_DONE`` set and a hardware reset clears it with the rest of
``IRQ_STATUS``. This is an exception to the rule that interrupt events due in
the first cycle of a soft reset still happen. For example, a ``SOFT_RESET``
write accepted in ``E - 2`` begins the reset in ``E`` and ``PB_DONE`` stays
clear, while one accepted in ``E - 1`` lets it be set.

A write to ``PB_DATA_HI`` stores the 64-bit word ``{PB_DATA_HI, PB_DATA_LO}``
in the image of lane ``PB_ADDR.LANE`` at word ``PB_ADDR.WORD`` (frame ``f``,
word ``w`` is at ``11f + w``, 0 to 87), then increments ``PB_ADDR.WORD``,
wrapping from 87 to 0. A ``PB_DATA_HI`` write while ``PB_ADDR.WORD`` is
above 87 is refused, and ``PB_ADDR`` itself takes any value. The image is
write-only, and it is not cleared by either reset.

Registers
---------

All registers are 32 bits at 4-byte aligned addresses. Unlisted bits read as
zero and are ignored on write. An access to an unlisted address is refused
(SLVERR, read data 0) and answered in ``A + 2``, or in ``A + 4`` when the
address is aligned and lies in the monitor range ``0x0300`` to ``0x05FF``. In
the cascade top, which has no rate registers, such an address from ``0x0300``
to ``0x03FF`` is answered in ``A + 3``. A write with ``s_axi_wstrb``
other than ``0xF`` is refused. A refused access changes nothing unless stated,
and sets ``ERR_STICKY.REFUSED`` and the ``REFUSED`` interrupt source. A
refused read returns zero.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - description
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x4153_4244``
     - block identifier
   * - ``0x0004``
     - ``CONFIG``
     - RO
     - see `Identification`_
     - 7:0 ``ENGINES``, 11:8 ``TREES``, 12 ``CASCADE``, 15:13 ``CLASSES``,
       23:16 ``FEATURES``, 31:24 ``LANES``
   * - ``0x0008``
     - ``CTRL``
     - RW
     - ``0x1``
     - 0 ``SOFT_RESET``, 1 ``RELOCK`` (write 1, reads 0)
   * - ``0x000C``
     - ``STATUS``
     - RO
     - ``0x2``
     - 0 sequencer locked, 1 in soft reset, 2 swap armed, 3 draining, 4
       active bank
   * - ``0x0010``
     - ``RX_OFFSET``
     - RW, soft reset only
     - 8
     - 5:0 receive offset ``R``, 8 to 63
   * - ``0x0014``
     - ``LATENCY``
     - RW, soft reset only
     - 80
     - 7:0 ``L``, ``L_MIN`` to 176
   * - ``0x0018``
     - ``LMIN``
     - RO
     - 76 (cascade 78)
     - 7:0 ``L_MIN`` (cascade top: ``78 + CASCADE_CFG.WAIT``)
   * - ``0x001C``
     - ``LANE_ENABLE``
     - RW
     - ``0xFFFF``
     - 15:0 lane enable
   * - ``0x0020``
     - ``LOCK_CFG``
     - RW
     - ``0x0204``
     - 7:0 ``GOOD``, 15:8 ``BAD``
   * - ``0x0024``
     - ``LANE_LOCKED``
     - RO
     - 0
     - 15:0 lane locked
   * - ``0x0028``
     - ``DEFAULT_DECISION``
     - RW
     - 0
     - 7:0 trigger bits, 8 accept
   * - ``0x002C``
     - ``CASCADE_CFG``
     - RW, soft reset only
     - 0
     - 0 ``IGNORE``, 7:4 ``WAIT``, see `Cascade variant`_
   * - ``0x0030``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt sources, see below
   * - ``0x0034``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one bit per source
   * - ``0x0038``
     - ``ERR_STICKY``
     - W1C
     - 0
     - 0 ``REFUSED``, 1 ``SHADOW_WRITE``, 2 ``SWAP_CANCELLED``
   * - ``0x003C``
     - ``VERSION``
     - RO
     - ``0x0000_0100``
     - 7:0 ``MINOR``, 15:8 ``MAJOR``
   * - ``0x0040``
     - ``MODEL_ADDR``
     - RW
     - 0
     - 15:0 item address
   * - ``0x0044``
     - ``MODEL_WDATA_HI``
     - RW
     - 0
     - 13:0 data bits 45:32
   * - ``0x0048``
     - ``MODEL_DATA``
     - RW
     - 
     - indirect data, see `Loading`_
   * - ``0x004C``
     - ``MODEL_RDATA_HI``
     - RO
     - 0
     - 13:0 data bits 45:32, 22:16 check bits
   * - ``0x0050``
     - ``MODEL_INJECT_LO``
     - RW
     - 0
     - flip mask for data bits 31:0
   * - ``0x0054``
     - ``MODEL_INJECT_HI``
     - RW
     - 0
     - 13:0 data bits 45:32, 22:16 check bits
   * - ``0x0058``
     - ``SWAP_CTRL``
     - RW
     - 0
     - 11:0 ``XID``, 30 ``ARM``, 31 ``NOW``. A read returns the ``XID`` of
       the last accepted arm in 11:0 and zero in 31:12. That ``XID`` is kept
       after the swap, a disarm or a cancel, and is 0 after a hardware reset.
   * - ``0x005C``
     - ``SWAP_STATUS``
     - RO
     - 0
     - 0 armed, 1 draining, 2 active bank, 27:16 ID of the last swap slot
   * - ``0x0060``
     - ``GEN_ACTIVE``
     - RO
     - not reset
     - 15:0 ``GENERATION`` item of the active bank, with a single-bit error
       corrected
   * - ``0x0070``
     - ``SBE_COUNT``
     - WC
     - 0
     - 15:0 crossings with a corrected model error
   * - ``0x0074``
     - ``DBE_COUNT``
     - WC
     - 0
     - 15:0 crossings with an uncorrectable model error
   * - ``0x0078``
     - ``MISSING_COUNT``
     - WC
     - 0
     - 15:0 crossings released without a decision
   * - ``0x007C``
     - ``MARKER_ERRORS``
     - WC
     - 0
     - 15:0 slots with a marker error
   * - ``0x0080``
     - ``CASCADE_ERRORS``
     - WC
     - 0
     - 15:0 cascade input errors (cascade top)
   * - ``0x0100 + 16n + 4k``
     - ``LANE_ERR[n][k]``
     - WC
     - 0
     - lane ``n``, kind ``k``: 0 ``CRC``, 1 ``LENGTH``, 2 ``TIMING``, 3
       ``XID``
   * - ``0x0200 + 16b``
     - ``TRIG_CTRL[b]``
     - RW, staged
     - 0
     - 0 enable, 2:1 class, 3 source (0 output, 1 raw score), 11:8 veto mask
   * - ``0x0204 + 16b``
     - ``TRIG_THRESH[b]``
     - RW, staged
     - 0
     - 15:0 threshold
   * - ``0x0208 + 16b``
     - ``TRIG_PRESCALE[b]``
     - RW, staged
     - 0
     - 15:0 factor, 8 fraction bits
   * - ``0x0280``
     - ``MENU_COMMIT``
     - WO
     - 
     - write 1 to commit the staged menu
   * - ``0x0284``
     - ``MENU_STATUS``
     - RO
     - 0
     - 0 commit pending, 27:16 first crossing of the active menu
   * - ``0x0300 + 8b``
     - ``RATE_PRE[b]``
     - RO
     - 0
     - 23:0 candidates of bit ``b`` (0 to 7) in the last interval
   * - ``0x0304 + 8b``
     - ``RATE_POST[b]``
     - RO
     - 0
     - 23:0 fired crossings of bit ``b`` in the last interval
   * - ``0x0340``
     - ``RATE_PRE_ACCEPT``
     - RO
     - 0
     - 23:0 crossings with any candidate in the last interval
   * - ``0x0344``
     - ``RATE_POST_ACCEPT``
     - RO
     - 0
     - 23:0 accepted crossings in the last interval
   * - ``0x0348``
     - ``RATE_FLAGGED``
     - RO
     - 0
     - 23:0 flagged crossings in the last interval
   * - ``0x0350``
     - ``RATE_INTERVAL``
     - RW
     - 0
     - 23:0 crossings per interval, 0 stops counting
   * - ``0x0354``
     - ``RATE_STATUS``
     - RO
     - 0
     - 15:0 number of completed intervals (wraps)
   * - ``0x0400``
     - ``SPY_CTRL``
     - RW
     - 0
     - written 0 ``ARM``, 1 ``FORCE``, 2 ``STOP``, and read 1:0 state (0 idle,
       1 armed, 2 triggered, 3 frozen)
   * - ``0x0404``
     - ``SPY_TRIG``
     - RW
     - 0
     - 7:0 ``MASK``, 8 ``ERROR``, 9 ``MATCH``, 27:16 ``XID``
   * - ``0x0408``
     - ``SPY_POST``
     - RW
     - 0
     - 3:0 crossings recorded after the trigger crossing
   * - ``0x040C``
     - ``SPY_STATUS``
     - RO
     - 0
     - 11:0 crossing ID of record 15, 20:16 valid records (0 to 16)
   * - ``0x0410``
     - ``SPY_ADDR``
     - RW
     - 0
     - 5:0 word (0 to 37), 11:8 record (0 to 15)
   * - ``0x0414``
     - ``SPY_DATA``
     - RO
     - 
     - spy record word, see `Spy buffer`_
   * - ``0x0500``
     - ``PB_CTRL``
     - RW
     - 0
     - written 11:0 ``XID``, 30 ``START``, 31 ``STOP``, and read 0 armed,
       1 running
   * - ``0x0504``
     - ``PB_CFG``
     - RW
     - 0
     - 3:0 ``FRAMES``, 7:4 ``SKEW``, 8 ``KEEP``, 31:16 ``COUNT``
   * - ``0x0508``
     - ``PB_ADDR``
     - RW
     - 0
     - 6:0 ``WORD``, 15:12 ``LANE``
   * - ``0x050C``
     - ``PB_DATA_LO``
     - RW
     - 0
     - image word bits 31:0
   * - ``0x0510``
     - ``PB_DATA_HI``
     - WO
     - 
     - image word bits 63:32, see `Playback injector`_

The monitor registers (``0x0300`` to ``0x05FF``) are described under
`Monitor`_. An unlisted address in that range is refused like any other. An
empty reset entry marks a register that holds no value of its own.

Counters marked WC are 16-bit saturating counters. A read returns the value,
and a write of any value clears the counter. A read that meets an increment
in the same cycle returns the value before the increment, and the increment
is kept. A clearing write that meets an increment leaves the counter at 1.
An increment in cycle ``E`` is therefore returned by a read accepted in cycle
``E`` or later, and a read accepted in ``E - 1`` returns the old value.

Registers marked "soft reset only" can be written only while
``CTRL.SOFT_RESET`` is 1. A write at other times is refused. So is a write
whose field, taken from its listed bits alone, is outside the range in the
table, so a write of 72 to ``RX_OFFSET`` is accepted and sets ``R`` to 8.
They always read back.

Identification
~~~~~~~~~~~~~~

``ID``, ``CONFIG`` and ``VERSION`` are constants of the build and sit at the
same addresses in both tops. Software finds the block by reading ``ID``,
which holds ``0x4153_4244`` in either top. It then reads ``VERSION`` to learn
the release (1.0 here) and ``CONFIG`` to learn which top it has and how large
it is. A later minor version only adds registers or fields, so software
written for release 1.0 checks that the major version is 1 and can accept any
minor version.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - standalone
     - cascade
   * - ``CONFIG``
     - 7:0
     - ``ENGINES``, tree engines
     - 24
     - 24
   * - ``CONFIG``
     - 11:8
     - ``TREES``, trees per engine
     - 11
     - 11
   * - ``CONFIG``
     - 12
     - ``CASCADE``, variant
     - 0
     - 1
   * - ``CONFIG``
     - 15:13
     - ``CLASSES``, largest class count
     - 4
     - 4
   * - ``CONFIG``
     - 23:16
     - ``FEATURES``, features per crossing
     - 64
     - 64
   * - ``CONFIG``
     - 31:24
     - ``LANES``, link lanes
     - 16
     - 16
   * - ``VERSION``
     - 7:0
     - ``MINOR``
     - 0
     - 0
   * - ``VERSION``
     - 15:8
     - ``MAJOR``
     - 1
     - 1

``CONFIG`` therefore reads ``0x1040_8B18`` in the standalone top and
``0x1040_9B18`` in the cascade top. The number of trees in the build is
``ENGINES`` times ``TREES`` (264). ``CLASSES`` is the most that a model can
use, and the class count of a loaded model is set in ``XF_CTRL.classes``.

Interrupts
~~~~~~~~~~

``irq_o`` is high in every cycle in which ``IRQ_STATUS & IRQ_ENABLE``, as
held in that cycle, is non-zero. An event in cycle ``E`` sets its status bit
at the end of ``E``, so the bit reads as set and drives ``irq_o`` from cycle
``E + 1``. Writing 1 to a status bit clears it, but an event in the same
cycle wins and the bit stays set. A soft reset can drop or move an event, as
given under `Soft datapath reset`_. A write of ``IRQ_STATUS`` or
``IRQ_ENABLE`` accepted in cycle ``A`` changes ``irq_o`` from cycle
``A + 2``.

.. list-table::
   :header-rows: 1

   * - bit
     - source
     - event
   * - 0
     - ``LINK_ERROR``
     - a crossing flagged ``LINK``
   * - 1
     - ``LOCK_LOST``
     - a locked lane became unlocked
   * - 2
     - ``MARKER_ERROR``
     - a marker error
   * - 3
     - ``MODEL_SBE``
     - a corrected model error
   * - 4
     - ``MODEL_DBE``
     - an uncorrectable model error
   * - 5
     - ``SWAP_DONE``
     - a drain ended
   * - 6
     - ``MISSING``
     - a crossing released without its decision
   * - 7
     - ``CASCADE_ERROR``
     - a cascade input error
   * - 8
     - ``REFUSED``
     - an AXI access was refused
   * - 9
     - ``XFORM``
     - a crossing flagged ``XFORM``
   * - 10
     - ``SEQ_LOCKED``
     - the sequencer locked
   * - 11
     - ``RATE_DONE``
     - a rate interval ended
   * - 12
     - ``SPY_FROZEN``
     - the spy buffer froze
   * - 13
     - ``PB_DONE``
     - playback ended

The event cycle ``E`` of each source is given below. ``M`` is the marker
cycle of the slot concerned, ``T0`` and ``L`` are those of the crossing
concerned, and ``A`` is the cycle in which a write was accepted.

.. list-table::
   :header-rows: 1

   * - source
     - event cycle ``E``
   * - ``LINK_ERROR``, ``MODEL_SBE``, ``MODEL_DBE``, ``MISSING``,
       ``CASCADE_ERROR``, ``XFORM``, ``RATE_DONE``, ``SPY_FROZEN``
     - ``T0 + L`` of the crossing
   * - ``LOCK_LOST``
     - ``T0 + 3`` of the crossing whose frame unlocked the lane
   * - ``MARKER_ERROR``
     - ``M + 12`` of the slot with the marker error
   * - ``SEQ_LOCKED``
     - ``M + 1`` of the locking marker
   * - ``SWAP_DONE``
     - ``M + 144`` of the swap slot (cascade top ``M + 166``), or ``A + 3``
       when a write of ``CTRL`` that sets ``SOFT_RESET`` or ``RELOCK`` ends
       the drain
   * - ``REFUSED``
     - the cycle before the refused access's response is presented
       (``s_axi_bvalid`` or ``s_axi_rvalid`` rises)
   * - ``PB_DONE``
     - the last cycle of the last played crossing, ``M + R - K + 10``,
       when neither reset is active in it

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

The slave handles one transaction at a time. While idle it holds
``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` high, so an address
and data presented together are accepted in the cycle they are presented. The
write address and write data may arrive in either order or together, and a
write counts as accepted in the cycle ``A`` in which the later of the two is
accepted. A new transaction is accepted only after the previous response has
been accepted. When a read and a write are both pending in the same cycle, the
write is served first. A read accepted in the same cycle as a write, or as the
write's address or data alone, waits for that write and is then handled as if
it had been accepted in the cycle in which the master takes the write
response. Responses are OKAY or SLVERR, never DECERR. The ``READY`` signals
may stay low for any number of cycles, and the slave holds its response until
the master takes it.

Each access is judged in one cycle, counted from ``A``, which decides whether
it is refused. A write is performed at the end of that cycle, whatever the
master does on the response channel, so the register holds the new value from
the next cycle and an event in the same cycle meets the write. A read samples
its register at the end of that cycle. The register block holds most registers
and uses ``A + 1``. The model store holds the model window and swap registers
and receives an access two cycles after the register block, so it uses
``A + 3``, and it answers through the register block. The monitor's registers
use ``A + 1`` like the register block's own, and the cycle of their answer is
left to the design.
The table gives the cycles by register, and the last column names the section
that gives the special cases.

.. list-table::
   :header-rows: 1

   * - registers
     - judged, performed or sampled in
     - ``s_axi_bvalid`` or ``s_axi_rvalid`` rises
     - see
   * - ``ID``, ``CONFIG``, ``VERSION``, ``LMIN``, ``RX_OFFSET``,
       ``LATENCY``, ``CASCADE_CFG``, ``ERR_STICKY``
     - ``A + 1``
     - ``A + 2``
     - `Registers`_
   * - ``SBE_COUNT``, ``DBE_COUNT``, ``MISSING_COUNT``, ``MARKER_ERRORS``,
       ``CASCADE_ERRORS``, ``LANE_ERR``
     - ``A + 1``
     - ``A + 2``
     - `Registers`_, for a read or clear that meets an increment
   * - ``CTRL``
     - ``A + 1``, and a soft reset or ``RELOCK`` begins in ``A + 2``
     - ``A + 2``
     - `Soft datapath reset`_
   * - ``LANE_ENABLE``, ``LOCK_CFG``, ``LANE_LOCKED``
     - ``A + 1``
     - ``A + 2``
     - `Lane lock and enable`_, for the cycles in which the receiver uses them
   * - ``DEFAULT_DECISION``
     - ``A + 1``
     - ``A + 2``
     - `Default decision`_
   * - ``TRIG_CTRL``, ``TRIG_THRESH``, ``TRIG_PRESCALE``, ``MENU_COMMIT``,
       ``MENU_STATUS``
     - ``A + 1``, against the pending flag of ``A + 1``, and a commit is
       pending from ``A + 3``
     - ``A + 2``
     - `Trigger decision`_
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - ``A + 1``, and ``irq_o`` follows from ``A + 2``
     - ``A + 2``
     - `Interrupts`_
   * - ``RATE_PRE``, ``RATE_POST``, ``RATE_PRE_ACCEPT``,
       ``RATE_POST_ACCEPT``, ``RATE_FLAGGED``, ``RATE_INTERVAL``,
       ``RATE_STATUS``
     - ``A + 1``
     - ``A + 2`` or later, left to the design
     - `Rate counters`_
   * - ``SPY_CTRL``, ``SPY_TRIG``, ``SPY_POST``, ``SPY_STATUS``,
       ``SPY_ADDR``, ``SPY_DATA``
     - ``A + 1``
     - ``A + 2`` or later, left to the design
     - `Spy buffer`_
   * - ``PB_CTRL``, ``PB_CFG``, ``PB_ADDR``, ``PB_DATA_LO``, ``PB_DATA_HI``
     - ``A + 1``
     - ``A + 2`` or later, left to the design
     - `Playback injector`_
   * - ``MODEL_ADDR``, ``MODEL_WDATA_HI``, ``MODEL_RDATA_HI``,
       ``MODEL_INJECT_LO``, ``MODEL_INJECT_HI``, ``SWAP_CTRL``,
       ``SWAP_STATUS``, ``GEN_ACTIVE``
     - ``A + 3``
     - ``A + 5``
     - `Bank swap`_
   * - ``STATUS``
     - bits 2 to 4 in ``A + 3``, bits 0 and 1 in ``A + 4``
     - ``A + 5``
     - `Bank swap`_
   * - ``MODEL_DATA`` write
     - judged in ``A + 3``, address incremented and inject masks cleared at
       the end of ``A + 3``, item in its memory by the end of ``A + 6``
     - ``A + 10``
     - `Loading`_, `Hardware reset`_
   * - ``MODEL_DATA`` read
     - judged in ``A + 3`` on the bank that is the shadow bank then,
       ``MODEL_RDATA_HI`` loaded and address incremented at the end of
       ``A + 10``
     - ``A + 12``
     - `Loading`_
   * - refused ``MODEL_DATA`` or ``SWAP_CTRL`` access
     - ``A + 3``, and for a ``MODEL_DATA`` write while a swap is armed or
       draining, the disarm of an armed swap at the end of ``A + 3`` and
       ``ERR_STICKY.SHADOW_WRITE`` at the end of ``A + 4``
     - ``A + 5``
     - `Bank swap`_

A write with a strobe other than ``0xF`` is refused by the register block in
``A + 1`` whatever its address, and answered in ``A + 2``. A write to a
read-only register is ignored and answered OKAY. The register block answers
such a write in ``A + 2``, a write to ``STATUS`` included, and the model store
answers one to ``MODEL_RDATA_HI``, ``SWAP_STATUS`` or ``GEN_ACTIVE`` in
``A + 5`` like any other access to them. A read of ``MENU_COMMIT`` or
``PB_DATA_HI`` returns 0. A read that waits for a write counts its cycles from
its new ``A``. For example, when both are presented to the idle slave in cycle
``A`` and ``s_axi_bready`` is high, the write response is taken in ``A + 2``
and a read of a register of the register block samples at the end of
``A + 3``, so it sees the write.

``STATUS`` bit 0 is set from ``M + 1`` of the marker that locks the
sequencer, the cycle in which ``SEQ_LOCKED`` is raised, so a ``STATUS`` read
accepted in ``M - 3`` or later reads it and one accepted in ``M - 4`` does
not. The lock condition of a swap arm or a ``PB_CTRL`` write (locked in cycle
``A``) counts the marker cycle ``M`` itself as locked.

Resets
------

Hardware reset
~~~~~~~~~~~~~~

``rst_ni`` low resets everything except the model banks. ``rst_ni`` may be
low for a single cycle. While it is low,
``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, no
response is driven, ``dec_valid_o``, ``mon_valid_o``, ``mon_sop_o``,
``casc_out_valid_o`` and ``irq_o`` are low, and the link, marker and cascade
inputs are ignored. Every output is driven from a register, so the first
cycle in which ``rst_ni`` is low is an exception. In that cycle the outputs
still show what was due, and a decision word, monitoring beat or
partial-score beat due then leaves. Everything due later is discarded, so a
monitoring record or a partial-score word can be cut after its first beats,
and the partner drops a cut word. Registers take their reset values, so
``CTRL.SOFT_RESET`` is 1 after a hardware reset and the datapath stays in
soft reset until software clears it. The ``READY`` signals stay low in the
first cycle after ``rst_ni`` rises, so a transaction presented in that cycle
is accepted in the next and completes normally.

A ``MODEL_DATA`` write can meet the reset. The global items are written a
cycle earlier than the items of the tree engines, so for a write accepted in
cycle ``A`` the item is kept when ``rst_ni`` first goes low in the cycle
below or later, and dropped when it first goes low earlier. The item is
either written in full or keeps its old codeword.

.. list-table::
   :header-rows: 1

   * - items
     - kept from
   * - ``FEATDEF_A``, ``FEATDEF_B``, ``OBJ_THRESH``, ``BASE``, ``XF_CTRL``,
       ``LOG_SHAPE``, ``EXP_SHAPE``, ``GENERATION``, ``LOG_NUM``, ``LOG_DEN``,
       ``EXP_NUM``, ``EXP_DEN``
     - ``A + 5``
   * - ``WINDOWS``, ``ROOT``, pairs of levels 1 to 5, leaf pairs
     - ``A + 6``

The write response rises in ``A + 10``, so a reset that first goes low by
``A + 9`` leaves the write without a response, even when its item was kept.

A read through the model store is dropped by a reset that first goes low
before its response rises. The response of a ``MODEL_DATA`` read accepted in
cycle ``A`` rises in ``A + 12``, so a reset that first goes low in any cycle
from ``A + 1`` to ``A + 11`` leaves the read without a response. Any other
access that the model store answers, a ``STATUS`` read and a write to a
read-only model register included, is answered in ``A + 5`` and dropped by a
reset that first goes low by ``A + 4``. A single low cycle is enough. Nothing
of the dropped access is left when ``rst_ni`` rises, so no response for it
appears later, and ``MODEL_ADDR`` and ``MODEL_RDATA_HI`` read their reset
values even when the read had loaded them at the end of ``A + 10``. A
response presented in the first cycle of the reset, like every output then,
is gone in the next cycle whether or not the master took it.

Soft datapath reset
~~~~~~~~~~~~~~~~~~~

``CTRL.SOFT_RESET`` at 1 holds the datapath in reset. The datapath is the
sequencer, the link receiver and its lane lock states, and every pipeline
stage from the sorter to the output, including the prescale accumulators and
the decision queue. While it is 1 no crossing starts, the link, marker and
cascade inputs are ignored, and no decision, monitoring beat or partial score
is emitted. The register block, all registers and counters, the interrupt
state, the model banks, the bank state, the load path and the staged and
active menus are kept. A ``MODEL_DATA`` write never meets a soft reset,
because its item is in its memory before its response and the ``CTRL`` write
is accepted only after that response. For a setting write accepted in cycle
``A`` the soft reset begins in cycle ``A + 2``. As for the hardware reset, the
outputs in that first cycle still show what was due then, so a decision word,
monitoring beat or partial-score beat due in ``A + 2`` leaves, with the counts
and interrupt sources of its crossing. Crossings whose outputs are due in ``A
+ 3`` or later are discarded and produce no decision, monitoring beat or
partial score, so a monitoring record or a partial-score word can be cut after
its first beats. The monitor's live rate counts restart, an armed or triggered
spy buffer returns to idle while a frozen one stays frozen, playback ends, and
the cascade input buffer is emptied.

After ``SOFT_RESET`` is cleared the sequencer waits for a marker. For a
clearing write accepted in cycle ``A``, a marker in cycle ``A + 2`` or later
locks it, and frames are checked from that crossing's receive window on. Since
every lane starts unlocked, the first crossings after a soft reset are flagged
``LOCK`` until the lanes have locked. ``RELOCK`` holds the datapath in soft
reset for one cycle and then releases it, and has no effect while
``SOFT_RESET`` is 1. For a ``RELOCK`` accepted in cycle ``A`` that cycle is
``A + 2``, and a marker in cycle ``A + 3`` or later locks the sequencer. The
value of ``SOFT_RESET`` before the write decides, so a write of 2 in soft
reset acts as a clearing write alone, and a marker in ``A + 2`` locks, while a
write of 3 in normal operation starts a soft reset.

Interrupt events and counts meet the reset as below, where ``F`` is the
first cycle of the reset (``A + 2`` for a ``CTRL`` write accepted in ``A``
that starts a soft reset or a ``RELOCK``) and ``E`` the event cycle given
under `Interrupts`_. An event before ``F`` happens as usual. Like the
outputs, most events due in ``F`` still happen, with their counts, and those
due later belong to crossings or slots that the reset discards and never
happen.

.. list-table::
   :header-rows: 1

   * - source
     - counts
     - ``E = F``
     - ``E > F``
   * - ``LINK_ERROR``, ``MODEL_SBE``, ``MODEL_DBE``, ``MISSING``,
       ``CASCADE_ERROR``, ``XFORM`` (``T0 + L``)
     - ``SBE_COUNT``, ``DBE_COUNT``, ``MISSING_COUNT``, ``CASCADE_ERRORS``
     - raised and counted
     - dropped
   * - ``LOCK_LOST`` (``T0 + 3``)
     - lane counters, also at ``T0 + 3``
     - raised and counted
     - dropped
   * - ``MARKER_ERROR`` (``M + 12``)
     - ``MARKER_ERRORS``
     - raised and counted
     - dropped
   * - ``SEQ_LOCKED`` (``M + 1``)
     -
     - raised
     - never due, because a marker in ``F`` is ignored
   * - ``RATE_DONE`` (``T0 + L``)
     - rate counts
     - the crossing released in ``F`` is the first of the new interval (see
       `Rate counters`_), so the event is raised only when ``N`` is 1
     - dropped
   * - ``SPY_FROZEN`` (``T0 + L``)
     -
     - raised, and the buffer stays frozen
     - dropped
   * - ``SWAP_DONE`` (``M + 144``, cascade top ``M + 166``)
     -
     - raised
     - moved to ``F + 1``, because the reset ends the drain
   * - ``REFUSED``
     -
     - raised
     - raised, the register block is not reset
   * - ``PB_DONE`` (``M + R - K + 10``)
     -
     - dropped
     - dropped

``PB_DONE`` is the exception. The receiver sees only the external links from
``F`` on, so a playback whose last cycle is ``F`` or later ends without it.
Lane counts and ``LINK_ERROR`` of one crossing fall in different cycles, so a
crossing with ``T0 + 3`` at or before ``F`` and ``T0 + L`` after it has its
lane counts but no ``LINK_ERROR``.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - W1C of an interrupt status bit and a new event in the same cycle
     - the bit stays set
   * - read of a counter and its increment
     - the read returns the old value, the increment is kept
   * - clearing write of a counter and its increment
     - the counter becomes 1
   * - ``SWAP_CTRL`` arm and the slot of the armed ID
     - the arm refuses IDs fewer than 4 slots after the slot that holds its
       cycle ``A + 1``, so an accepted arm is always ahead of its slot, see
       `Bank swap`_
   * - model write during an armed swap or a drain
     - refused, see `Bank swap`_
   * - path-length register write while running
     - refused
   * - menu register write while a commit is pending in its cycle ``A + 1``
     - refused
   * - ``MENU_COMMIT`` while a commit is pending in its cycle ``A + 1``
     - answered OKAY, no further effect
   * - menu register write, ``MENU_COMMIT`` or ``MENU_STATUS`` read and the
       crossing that takes a commit
     - the access sees the pending flag of its cycle ``A + 1``, which reads 0
       from ``T0 + 73`` of that crossing, see `Trigger decision`_
   * - soft reset, ``RELOCK`` or hardware reset and the crossing that takes a
       commit
     - a soft reset or ``RELOCK`` whose first cycle is at or before that
       crossing's ``T0 + 72`` leaves the commit pending for the first crossing
       after the reset, a later one comes after the commit, and a hardware
       reset clears the commit, see `Trigger decision`_
   * - AXI read and write presented together
     - the write is served first, and the read counts as accepted in the
       cycle in which the write response is taken, see `AXI4-Lite
       behaviour`_
   * - model write and the start of the swap slot
     - refused either way, and the swap is disarmed by a write accepted by
       ``M - 3`` of the swap slot and goes ahead otherwise, see `Bank swap`_
   * - soft reset and an armed swap
     - the swap is disarmed, ``SWAP_CANCELLED`` set
   * - soft reset and a model write in flight
     - cannot meet, the write has completed before its response
   * - hardware reset and a model write in flight
     - the item is written in full or not at all, from ``A + 5`` or ``A + 6``
       by item, see `Hardware reset`_
   * - hardware reset and a model read in flight
     - the read gets no response when the reset first goes low by ``A + 11``
       (``A + 4`` for the other model store registers), and none appears after
       ``rst_ni`` rises, see `Hardware reset`_
   * - soft reset or ``RELOCK`` and a due interrupt event
     - an event due by the reset's first cycle happens and a later one is
       dropped, with the exceptions given under `Soft datapath reset`_

Latency budget
--------------

The budget below is the design's, counted from ``T0``. It is informative
except for ``L_MIN``, which is normative and readable in ``LMIN``, and for the
decision unit's input at ``T0 + 72``, where a pending menu commit takes effect
(see `Trigger decision`_).

.. list-table::
   :header-rows: 1

   * - unit
     - cycles
     - output at
   * - link receiver
     - 3
     - T0 + 3
   * - unpacker and sorter
     - 4
     - T0 + 7
   * - feature former
     - 5
     - T0 + 12
   * - feature broadcast
     - 3
     - T0 + 15
   * - tree engine array
     - 20
     - T0 + 35
   * - score accumulator
     - 3
     - T0 + 38
   * - output transform
     - 34
     - T0 + 72
   * - decision unit
     - 2
     - T0 + 74
   * - latency controller
     - 2
     - T0 + 76

Cascade variant
---------------

Two cascade chips split a 528-tree ensemble between them. Both receive the
same links and the same marker, and each evaluates its own 264 trees. Every
crossing's exact class sums leave each chip on its partial-score output, and
one chip of the pair adds its partner's sums to its own before the single
saturation, so its scores and outputs are those of the whole ensemble. The
other chip sets ``CASCADE_CFG.IGNORE`` and reports its own half. A chip's
sums include its own ``BASE``, so a pair's model puts the base scores into one
chip and zeros into the other.

The cascade top has no decision unit. Its result word on ``dec_word_o`` has
the decision word's layout with the trigger bits and accept always zero, and
it leaves at ``T0 + L`` like the decision word, with the same score
monitoring beats. A flagged crossing gets a result word with its flags and
zero trigger bits, and zero scores and outputs on the monitoring stream.

Partial-score output
~~~~~~~~~~~~~~~~~~~~

For every crossing that starts while the sequencer is locked, the chip sends
its exact class sums (leaf values plus its own ``BASE``, 26 bits signed per
class, unsaturated) on ``casc_out_data_o`` in three beats, in cycles
``T0 + 37``, ``T0 + 38`` and ``T0 + 39``, with ``casc_out_valid_o`` high.
This does not depend on ``L`` or ``CASCADE_CFG``. No beat is sent during
either reset, and crossings discarded by a reset send nothing, except that a
reset beginning after beat 0 of a word cuts the word, which the partner then
drops as incomplete.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0, 1, 2
     - 63:62
     - beat number
   * - 0
     - 11:0
     - crossing ID
   * - 0
     - 19:12
     - error flags
   * - 0
     - 35:20
     - model generation of the bank that scored the crossing
   * - 1
     - 25:0, 51:26
     - sums of classes 0 and 1
   * - 2
     - 25:0, 51:26
     - sums of classes 2 and 3

Unused bits are zero. All four class sums are sent whatever the class count,
because the summing chip applies its own ``XF_CTRL``. The flags of beat 0
are those the crossing has gathered when its sums are formed, which are
``LINK``, ``LOCK``, ``MARKER``, and ``MODEL`` for uncorrectable errors in the
words used by the sorter, the feature former, the engines and the base
scores. An error in ``GENERATION`` is not among them, because it shows as a
generation mismatch at the partner. ``CASCADE``, ``MISSING`` and ``XFORM``
are always zero there.

Partial-score input
~~~~~~~~~~~~~~~~~~~

The partner's beats arrive on ``casc_in_valid_i`` and ``casc_in_data_i``.
A partner word is three beats with valid high in consecutive cycles and beat
numbers 0, 1 and 2. A beat 0 always starts a new word, and any other beat
that does not continue a word in progress is dropped along with the word in
progress. A word is complete in the cycle its beat 2 is presented.

The wait point ``W`` (``CASCADE_CFG.WAIT``, 0 to 15) sets the deadline of
each crossing. The partner's word for the crossing whose latency reference
is ``T0`` must be complete by cycle ``T0 + 39 + W``. A partner whose own
partial-score output reaches this chip through ``d`` register stages needs
``W >= d``, and a partner whose ``T0`` is ``D`` cycles later than this
chip's (a marker seen later with the same ``R``) needs ``W >= d + D``. A word
that becomes complete in cycle ``c`` is kept when its crossing ID is one of
the four crossings whose deadlines are the first at or after ``c``, and
dropped otherwise. A kept word replaces any earlier word for
the same crossing. A word is used only by its own crossing and is discarded at
that crossing's deadline.

Only crossings that start while the sequencer is locked have deadlines. Beats
are ignored while either reset is active and while the sequencer is unlocked,
and they are taken from the cycle ``M`` of the locking marker on. A word
therefore counts only when its beat 0 is presented in ``M`` or later. A word
whose beat 0 comes in ``M - 1`` or earlier is dropped, even when its beats 1
and 2 arrive after the lock, because they continue no word in progress. The
same holds after ``SOFT_RESET`` is cleared and after ``RELOCK``, with ``M``
the marker that locks the sequencer again, and a word with a beat presented
during a reset is dropped. From ``M`` on, every later crossing has its
deadline in the sequencer's schedule, so the four crossings can include
crossings that have not started yet. For example, a word whose beat 0 is
presented in ``M`` is complete in ``M + 2`` and is kept when it carries the ID
of the locking marker's crossing or one of the three after it.

At its deadline a crossing takes its kept word, if any. Unless
``CASCADE_CFG.IGNORE`` is set, the crossing is flagged ``CASCADE`` when:

* no word was kept for it (missing, late, or sent with another crossing ID),
* the word's model generation differs from the ``GENERATION`` item of the
  crossing's own bank,
* the word carries any of ``LINK``, ``LOCK``, ``MARKER`` and ``MODEL``.

The word's other flag bits are ignored. Its ``LINK``, ``LOCK``, ``MARKER`` and
``MODEL`` flags are ORed into the crossing's own and act like them in cycle
``T0 + L``. For example, a partner's ``LINK`` sets ``LINK_ERROR``, and a
partner's ``MODEL`` counts in ``DBE_COUNT`` and sets ``MODEL_DBE``. They move
no lane counter, ``MARKER_ERRORS`` or ``LANE_LOCKED``, and do not set
``MARKER_ERROR`` or ``LOCK_LOST``. When no flag results, the scores are

.. code-block:: text

   score[c] = min(max(own_sum[c] + partner_sum[c], -32768), 32767)

computed exactly, and the transform follows as in the standalone block. The
transform also runs for a flagged crossing, on the saturated sum with the
partner's word when one was taken (whatever its checks found) and on the
chip's own sums when none was, and it can add ``XFORM`` to the flags. With
``CASCADE_CFG.IGNORE`` set the partner input is not used at all, nothing is
flagged ``CASCADE``, and the scores are those of the chip alone.

``CASCADE_ERRORS`` counts the crossings flagged ``CASCADE``, and the
``CASCADE_ERROR`` interrupt source is set, in cycle ``T0 + L`` of the
crossing, when its result word is presented.

Cascade latency
~~~~~~~~~~~~~~~

The wait shifts everything after the score accumulator, so the cascade's
intrinsic latency is ``L_MIN = 78 + W``, which ``LMIN`` reports. With
``W`` at most 2 it stays within 80, the limit under which every frame's last
word is within 88 cycles of its result word. ``LATENCY`` and ``CASCADE_CFG``
are path-length registers. Both can be written only in soft reset, a
``LATENCY`` below ``78 + W`` is refused, and so is a ``CASCADE_CFG`` whose
wait would make ``LMIN`` exceed ``LATENCY``.

.. list-table::
   :header-rows: 1

   * - unit
     - output at (cascade)
   * - score accumulator, after the partner add and saturation
     - T0 + 42 + W
   * - output transform
     - T0 + 76 + W
   * - latency controller
     - T0 + 78 + W

Registers of the cascade top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CONFIG.CASCADE`` reads 1. The trigger menu (``TRIG_CTRL``,
``TRIG_THRESH``, ``TRIG_PRESCALE``, ``MENU_COMMIT``, ``MENU_STATUS``),
``DEFAULT_DECISION`` and the rate counters do not exist in the cascade top,
and an access to them is refused. In the standalone top ``CASCADE_CFG`` can
be written in soft reset and reads back, but has no effect (``LATENCY`` is
checked against 76 alone), and ``CASCADE_ERRORS`` stays zero.
