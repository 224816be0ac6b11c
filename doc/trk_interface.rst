Ashland-BDT track trigger interface specification
==================================================

The track trigger ``ashl_trk`` finds and fits charged-particle tracks in one
region of a six-layer barrel tracker, for every beam crossing. It takes the
same 16 links, crossing marker and AXI4-Lite port as the Ashland-BDT
classifier and can be used without it. Every crossing's hits (stubs) are
turned into coarse superstrips, matched against a bank of 1,408 stored
patterns, and each matched pattern (a road) is fitted with a linearized fit
whose constants are stored per detector set. The best, de-duplicated tracks
leave in pT order as one track frame per crossing on two output lanes, exactly
``L`` cycles after the crossing's reference cycle ``T0``.

Like the classifier, the block is a fixed-latency pipeline with no
backpressure. A crossing sequencer locked to the marker decides when a
crossing starts and when its frame leaves. Data-dependent work is bounded by
fixed capacities, and what does not fit is dropped, counted and flagged
``TRUNC``, never absorbed by moving the schedule.

Where this document says a rule is the classifier's, the rule is given in the
Ashland-BDT interface specification, in the section named, and holds for the
track trigger word for word with the track trigger's own register addresses
and numbers.

Clock, reset and ports
----------------------

There is one clock, ``clk_i`` (440 MHz), and every port is synchronous to it.
``rst_ni`` is a synchronous active-low reset. Every output is driven from a
register.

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
     - hardware reset, active low
   * - ``link_data_i``
     - in
     - 16 x 64
     -
     - link words, lane ``n`` in bits ``64n+63:64n``
   * - ``link_valid_i``
     - in
     - 16
     -
     - word valid per lane
   * - ``link_sof_i``
     - in
     - 16
     -
     - frame start per lane
   * - ``marker_i``
     - in
     - 1
     -
     - crossing marker strobe
   * - ``marker_xid_i``
     - in
     - 12
     -
     - crossing ID of the marker
   * - ``trk_data_o``
     - out
     - 2 x 64
     - not reset
     - track frame words, lane ``j`` in bits ``64j+63:64j``
   * - ``trk_valid_o``
     - out
     - 2
     - 0
     - word valid per output lane
   * - ``trk_sof_o``
     - out
     - 2
     - 0
     - frame start per output lane
   * - ``s_axi_*``
     -
     -
     -
     - AXI4-Lite slave, 16-bit address, 32-bit data, as in the classifier
   * - ``irq_o``
     - out
     - 1
     - 0
     - level interrupt, active high

The AXI4-Lite signals are those of the classifier's standalone top, with the
same names, widths and reset values. The block instantiates the ASAP7 RAM
macro ``fakeram7_64x256`` through the RAM wrapper for the fit constants.

Link frames, marker and lane checks
-----------------------------------

The links carry the classifier's 11-word frame on every lane, with the same
frame start, word valid, crossing ID in word 0, CRC-16-CCITT in word 10 and
lane number in the control field. The crossing marker, the sequencer, the
receive window, ``T0``, the lane checks, lane lock and lane enable are the
classifier's (Ashland-BDT interface specification, Link frames, Crossing
marker and sequencer, Receive window, T0 and latency, Lane checks, and Lane
lock and enable). ``T0 = M + R + 10`` for the crossing whose slot starts at
marker cycle ``M``, with ``R`` in ``RX_OFFSET``. A crossing is flagged
``LINK`` by any lane error, ``LOCK`` while any enabled lane is unlocked, and
``MARKER`` by a marker error of its slot.

Stubs
~~~~~

Bits 47:0 of every link word (the classifier's object slot) carry one stub.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - description
   * - 47
     - valid
     - the word holds a stub
   * - 46:44
     - layer
     - 0 to 5; 6 and 7 are not layers
   * - 43:28
     - phi
     - azimuth position in the region, unsigned 16 bits
   * - 27:16
     - z
     - z position, signed 12 bits
   * - 15:0
     - reserved
     - ignored

A word whose valid bit is clear holds no stub and is ignored, and so is every
word of a disabled lane and every word that no in-window frame filled. A
crossing therefore has up to 176 stubs. Stubs are taken in arrival order:
frame word 0 to 10, and within a word lane 0 to 15.

Superstrips
~~~~~~~~~~~

Each stub of layer ``l`` is given an 8-bit superstrip ID from the superstrip
parameters of layer ``l`` in the crossing's bank (``SS_PHI[l]`` and
``SS_Z[l]``, see `Banks and items`_)::

   dphi = phi - PHI_OFFSET          (unsigned, as a 17-bit signed difference)
   dz   = z - Z_OFFSET              (13-bit signed difference)
   phi_bin = dphi >> PHI_SHIFT      (shift 0 to 15)
   z_bin   = dz >> Z_SHIFT
   ss = {phi_bin[5:0], z_bin[1:0]}  (phi bin in bits 7:2, z bin in bits 1:0)

The stub is in range when ``dphi >= 0``, ``phi_bin < 64``, ``dz >= 0`` and
``z_bin < 4``. For example, with ``PHI_OFFSET = 1000``, ``PHI_SHIFT = 8``,
``Z_OFFSET = -512`` and ``Z_SHIFT = 8``, a stub at ``phi = 5000`` and
``z = 100`` has ``dphi = 4000``, bin 15, ``dz = 612``, bin 2, and superstrip
``15 * 4 + 2 = 62``.

A stub is dropped, and never used again, when the first of these checks
that applies holds:

* its layer is 6 or 7 (counted in ``DROP_LAYER``),
* it is out of range (counted in ``DROP_RANGE``),
* its layer's list already holds 32 stubs of the crossing (counted in the
  crossing's list drops, which set ``TRUNC``, see `Truncation`_).

Stub lists and hit maps
~~~~~~~~~~~~~~~~~~~~~~~

Every kept stub of layer ``l`` is appended to the crossing's list of layer
``l``, in arrival order, so the stub number (0 to 31) of a kept stub is its
position in its layer's list. Each list entry holds the stub's superstrip, phi
and z. The hit map of layer ``l`` has 256 bits, and bit ``s`` is set when the
list of layer ``l`` holds a stub with superstrip ``s``. A dropped stub sets no
bit.

Pattern matching
~~~~~~~~~~~~~~~~

A pattern holds one superstrip ``ss[l]`` and one don't-care bit ``dc[l]`` per
layer, and a 3-bit constant set. Bank order is the pattern index ``p`` (0 to
1407). Patterns with ``p`` at or above the bank's ``PATTERN_COUNT`` never
match and are not read. For every other pattern, layer ``l`` is hit when the
hit map of layer ``l`` has bit ``ss[l]`` set, or when ``dc[l]`` is 1 and it
has bit ``ss[l] ^ 4`` set. The don't-care bit thus widens the superstrip to
the aligned pair of azimuth bins ``2k`` and ``2k + 1`` at the same z bin. The
hit-layer mask of the pattern has bit ``l`` set for each hit layer. The
pattern matches when at least ``MATCH_MIN`` layers are hit, where
``MATCH_MIN`` is 6 when the item's bits 2:0 hold 6 or 7, and 5 otherwise.

The road list of the crossing holds the first 16 matching patterns in bank
order, road 0 first. Each road carries its pattern index, the pattern's six
superstrips and don't-care bits, its constant set and its hit-layer mask.
More than 16 matches set ``TRUNC`` (cause ``ROADS``).

Pattern words are SECDED-protected (see `SECDED`_). A pattern read for a
crossing with a corrected error is used corrected, and the crossing gets the
``SBE`` mark. A pattern with an uncorrectable error does not match, and the
crossing is flagged ``ECC``.

Combinations and fit slots
~~~~~~~~~~~~~~~~~~~~~~~~~~

For road ``r`` and layer ``l``, the candidate stubs are the entries of the
list of layer ``l`` whose superstrip equals ``ss[l]``, or, when ``dc[l]`` is
1, equals ``ss[l] ^ 4``. The first two candidates in list order are taken,
and ``n[l]`` (0, 1 or 2) is the number taken. More than two candidates set
``TRUNC`` (cause ``STUBS``). ``n[l]`` is non-zero exactly when the road's
hit-layer mask has bit ``l`` set.

A road with no empty layer uses constant variant 0. A road whose layer ``l``
alone is empty uses variant ``l + 1``. A road with two or more empty layers
has no combination (this cannot follow from a match, because ``MATCH_MIN`` is
at least 5).

A combination takes one taken stub from every non-empty layer, so a road has
``N`` combinations, the product of ``n[l]`` over its non-empty layers. Since
``n[l]`` is 1 or 2, ``N`` is a power of two from 1 to 64, and the first count
past the limit of 4 is 8. They are numbered with the lowest layer changing fastest. With
``l0 < l1 < ...`` the layers where ``n[l]`` is 2, combination ``k`` takes the
second stub of layer ``lj`` when bit ``j`` of ``k`` is 1 and the first when
it is 0, and the first stub of every layer with ``n[l] = 1``. The first
``K = min(N, 4)`` combinations are kept, and ``N > 4`` sets ``TRUNC`` (cause
``COMBS``).

The kept combinations take fit slots 0 to 21 in road order and, within a
road, in combination order, so combination ``k`` of road ``r`` goes to slot
``K[0] + ... + K[r-1] + k``. A combination whose slot would be 22 or more is
dropped and sets ``TRUNC`` (cause ``FITS``).

For example, a road whose layers 0, 2 and 5 have two candidates and whose
other layers one has ``N = 8`` and keeps ``K = 4``: combination 0 takes the
first stub everywhere, 1 the second stub of layer 0, 2 the second of layer 2,
and 3 the second stubs of layers 0 and 2. Layer 5 always gives its first.

Track fit
~~~~~~~~~

Every slot is fitted with the constants of its road's set ``S`` and variant
``V``. Fitter 0 fits the even slots and fitter 1 the odd ones, each from its
own copy of the constants. The constants of one set and variant are 7 columns of 12 signed 16-bit
values: column ``c`` (0 to 5) holds the coefficient ``C[c][k]`` of layer
``c`` for row ``k`` (0 to 11), and column 6 holds the offset ``O[k]`` of each
row. Rows 0 to 5 form the transverse view and use the stubs' phi (as an
unsigned 16-bit integer), rows 6 to 11 the longitudinal view and use their z
(signed 12 bits). An empty layer gives a coordinate of 0. For each row::

   acc[k] = sum over c of C[c][k] * u[c] + O[k] * 4096
            (u = phi for k = 0 to 5, u = z for k = 6 to 11)

The sum is exact. Each result is rounded once, half up, and then saturated::

   round(k, W) = saturate_W( floor((acc[k] + 2048) / 4096) )

.. list-table::
   :header-rows: 1

   * - row
     - result
     - format
   * - 0
     - ``curv``, curvature q/pT
     - signed 16 bits, ``round(0, 16)``
   * - 1
     - ``phi0``, azimuth at the origin
     - signed 16 bits
   * - 2 to 5
     - transverse residuals ``res[0]`` to ``res[3]``
     - signed 12 bits, ``round(k, 12)``, -2048 to 2047
   * - 6
     - ``cot``, cot(theta)
     - signed 16 bits
   * - 7
     - ``z0``, z at the origin
     - signed 16 bits
   * - 8 to 11
     - longitudinal residuals ``res[4]`` to ``res[7]``
     - signed 12 bits

The chi-square is the exact sum of the squares of the eight rounded,
saturated residuals, saturated once to 14 bits (0 to 16383). So each
parameter and each residual equals the float64 value of ``acc[k] / 4096``
rounded half up and saturated, and the chi-square follows from those integers
alone. A variant that omits layer ``c`` has zero coefficients in column ``c``
and in rows 5 and 11, the last residual row of each view.

Every column read for a slot is SECDED-protected. A corrected error gives the
crossing the ``SBE`` mark. An uncorrectable error in any of the seven columns
makes the fit unusable (it is never selected) and flags the crossing ``ECC``.

Track selection
~~~~~~~~~~~~~~~

A fit of road ``r`` is a candidate when it is usable and its chi-square is at
or below ``CHI2_CUT[S]`` of its set. Each road with a candidate keeps the one
with the lowest chi-square, ties going to the lower combination number. That
is the road's track.

Duplicate removal then judges every pair of road tracks at once. Two tracks
share a stub in layer ``l`` when both took a stub in layer ``l`` and the two
stub numbers are equal. Track ``A`` is removed when some other road track
``B`` shares at least ``DUP_MIN`` stubs with it and has a lower chi-square,
or the same chi-square and a lower road number. ``B`` removes ``A`` whether or
not ``B`` itself is removed. ``DUP_MIN`` is the item's bits 2:0 when they hold
2 to 6, and removal is off for 0, 1 and 7.

The tracks left are ranked by the magnitude of ``curv`` (``|-32768|`` is
32768), the smallest first, ties going to the lower road number. The first 11
go to track slots 0 to 10 of the frame. More than 11 set ``TRUNC`` (cause
``TRACKS``).

Each track slot is 96 bits.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 95
     - valid
   * - 94:79
     - ``curv``
   * - 78:63
     - ``phi0``
   * - 62:47
     - ``cot``
   * - 46:31
     - ``z0``
   * - 30:17
     - chi-square
   * - 16:11
     - hit-layer mask of the road
   * - 10:0
     - pattern index of the road

An unused track slot is all zero.

Track frame
-----------

The frame of every crossing leaves on both output lanes at once, 11 words per
lane in cycles ``T0 + L`` to ``T0 + L + 10``, with ``trk_valid_o`` high on
both lanes in those cycles and ``trk_sof_o`` high with word 0. Frames of
consecutive crossings follow each other with no gap. Word ``w`` of lane ``j``
carries bits ``48j + 47`` to ``48j`` of track slot ``w`` in its bits 47:0, and
its control field in bits 63:48.

.. list-table::
   :header-rows: 1

   * - word
     - bits 63:60
     - bits 59:48
   * - 0
     - lane number ``j``
     - crossing ID
   * - 1
     - lane number
     - 59:52 flags, 51:48 track count (0 to 11)
   * - 2
     - lane number
     - model generation bits 11:0
   * - 3
     - lane number
     - 59 bank, 58:52 zero, 51:48 generation bits 15:12
   * - 4 to 9
     - lane number
     - zero
   * - 10
     - CRC bits 15:12
     - CRC bits 11:0

The CRC of each lane's frame is the link CRC (Ashland-BDT interface
specification, CRC) over that lane's 11 words with bits 63:48 of word 10
taken as zero. The generation is the ``GENERATION`` item of the crossing's
bank, and the bank is the crossing's bank tag.

Flags
~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - flag
     - set when
   * - 0
     - ``LINK``
     - a lane error on an enabled lane
   * - 1
     - ``LOCK``
     - an enabled lane is unlocked after the crossing's frame
   * - 2
     - ``MARKER``
     - a marker error in the crossing's slot
   * - 3
     - ``ECC``
     - an uncorrectable error in a pattern, a constant column or a scalar
       item read for the crossing
   * - 4
     - ``TRUNC``
     - any truncation of the crossing (see `Truncation`_)
   * - 5
     - ``DEFAULT``
     - the frame is a default frame
   * - 7:6
     - zero
     -

A crossing with a flag in ``ERROR_MASK`` (reset value ``0x0F``: ``LINK``,
``LOCK``, ``MARKER`` and ``ECC``) is sent with its flags, its generation and
bank, a track count of 0 and every track slot zero. ``TRUNC`` never empties a
frame unless software sets it in the mask. ``ERROR_MASK`` is sampled in cycle
``T0 + L - 2``, as the frame fields are fixed, so a write accepted by
``T0 + L - 4`` applies to that crossing and one accepted later applies from
the next crossing on.

Default frame
~~~~~~~~~~~~~

The output controller checks that the result it releases at ``T0 + L``
belongs to the crossing expected in that slot. When the result is missing or
carries another crossing ID, it sends a default frame for the expected
crossing: the expected crossing ID, flags with ``DEFAULT`` alone, and every
other field zero, the lane numbers and CRC aside. The fixed schedule delivers
a result for every crossing, so a default frame does not occur in normal
operation.

Truncation
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cause
     - limit
     - counter
   * - ``LIST`` (0)
     - 32 stubs in a layer's list
     - ``TRUNC_COUNT[0]``
   * - ``ROADS`` (1)
     - 16 roads
     - ``TRUNC_COUNT[1]``
   * - ``STUBS`` (2)
     - 2 stubs per road and layer
     - ``TRUNC_COUNT[2]``
   * - ``COMBS`` (3)
     - 4 combinations per road
     - ``TRUNC_COUNT[3]``
   * - ``FITS`` (4)
     - 22 fit slots
     - ``TRUNC_COUNT[4]``
   * - ``TRACKS`` (5)
     - 11 tracks
     - ``TRUNC_COUNT[5]``

Each counter counts the crossings in which its cause occurred, once per
crossing. Any cause sets the crossing's ``TRUNC`` flag.

Latency
-------

Word 0 of a crossing's frame is presented in cycle ``T0 + L`` exactly, where
``L`` is the ``LATENCY`` register. Nothing else moves it: not the data, the
errors, the truncations, the model or the bank swap. ``L`` ranges from
``L_MIN`` to 176, and ``L_MIN`` is 59 (register ``LMIN``). With ``L`` at most
80, every lane's last word is within 88 cycles of word 0 of its track frame.

The first frame after the sequencer locks is that of the crossing whose marker
locked it, and from then on every slot yields exactly one frame. Since every
lane starts unlocked, the first crossings after either reset are flagged
``LOCK`` and leave empty under the default mask. With ``LOCK_CFG.GOOD`` at
its reset value of 4 and clean links, the fourth crossing is the first one
whose tracks are sent.

.. list-table::
   :header-rows: 1

   * - unit
     - cycles
     - output at
   * - link receiver
     - 3
     - ``T0 + 3``
   * - stub former
     - 3
     - ``T0 + 6``
   * - pattern matcher
     - 18
     - ``T0 + 24``
   * - combination builder
     - 5
     - ``T0 + 29``
   * - track fitter
     - 21
     - ``T0 + 50``
   * - track selector
     - 6
     - ``T0 + 56``
   * - output controller
     - 3
     - ``T0 + 59``

The budget is informative except for ``L_MIN``.

Model store
-----------

Banks and items
~~~~~~~~~~~~~~~

Every model item exists in two banks. The bank rules are the classifier's
(Ashland-BDT interface specification, Banks): bank 0 is active after a
hardware reset, the contents are not reset, and the bank tag of a crossing is
fixed when its slot starts, so no crossing mixes banks.

.. list-table::
   :header-rows: 1

   * - item address
     - item
     - bits
     - contents
   * - ``0x0000 + p``
     - ``PATTERN[p]``, p = 0 to 1407
     - 57
     - 47:0 superstrips (layer ``l`` in ``8l+7:8l``), 53:48 don't-care bits
       (layer ``l`` in ``48 + l``), 56:54 constant set
   * - ``0x0600``
     - ``PATTERN_COUNT``
     - 32
     - 10:0 number of patterns in use, 0 to 1408 (larger values act as 1408)
   * - ``0x0601``
     - ``MATCH_MIN``
     - 32
     - 2:0, see `Pattern matching`_
   * - ``0x0602``
     - ``DUP_MIN``
     - 32
     - 2:0, see `Track selection`_
   * - ``0x0603``
     - ``GENERATION``
     - 32
     - 15:0 model generation number
   * - ``0x0608 + s``
     - ``CHI2_CUT[s]``, s = 0 to 7
     - 32
     - 13:0 chi-square cut of set ``s``
   * - ``0x0610 + l``
     - ``SS_PHI[l]``, l = 0 to 5
     - 32
     - 15:0 ``PHI_OFFSET``, 19:16 ``PHI_SHIFT``
   * - ``0x0618 + l``
     - ``SS_Z[l]``
     - 32
     - 11:0 ``Z_OFFSET`` (signed), 15:12 ``Z_SHIFT``
   * - ``0x1000 + 512t + 64s + 8v + c``
     - ``CONST[t][s][v][c]``, t = 0 to 2, s = 0 to 7, v = 0 to 6, c = 0 to 6
     - 192
     - column ``c`` of set ``s`` and variant ``v``, row ``k`` in bits
       ``16k+15:16k``

``PATTERN_COUNT`` holds 11 bits, so it can name 1408. The constant target
``t`` selects the fitters: 0 writes both, 1 fitter 0 only and 2 fitter 1
only. A read with ``t`` 0 or 1 returns fitter 0's word and with ``t`` 2
fitter 1's. An access to any other item address is refused (SLVERR) and
changes nothing. Unused bits of an item are stored as zero, whatever is
written to them or set in the flip masks, and read back as zero.

The scalar items (``PATTERN_COUNT`` to ``SS_Z``) are read for every crossing
by the unit that uses them, whether or not the crossing's data needs them:
``SS_PHI`` and ``SS_Z`` by the stub former, ``PATTERN_COUNT`` and
``MATCH_MIN`` by the matcher, ``CHI2_CUT`` and ``DUP_MIN`` by the selector,
and ``GENERATION`` by the output controller.

SECDED
~~~~~~

Every item is stored with a SECDED code, built by the classifier's rule
(Ashland-BDT interface specification, SECDED) with as many Hamming bits as
the width needs: 6 Hamming bits and a parity bit (7 check bits) for 32- and
57-bit items, and 8 Hamming bits and a parity bit (9 check bits) for 192-bit
columns. Data bit ``i`` takes the ``i``-th Hamming position that is not a
power of two, and the top check bit is the parity of all data and Hamming
bits.

A corrected error in any item read for a crossing gives the crossing the
``SBE`` mark. An uncorrectable error flags the crossing ``ECC``. An
uncorrectable pattern does not match and an uncorrectable column makes its
fit unusable, as given above. A scalar item with an uncorrectable error is
used as stored.

Loading
~~~~~~~

Loads reach only the shadow bank through the indirect window, as in the
classifier (Ashland-BDT interface specification, Loading), with wider
staging registers.

* A write to ``MODEL_DATA`` writes the item at ``MODEL_ADDR`` with
  ``{MODEL_WDATA_EXT[3], ..., MODEL_WDATA_EXT[0], MODEL_WDATA_HI,
  MODEL_DATA}`` cut to the item's width, then increments ``MODEL_ADDR``. The
  write response is sent only after the item is in its memory.
* A read of ``MODEL_DATA`` returns data bits 31:0 of the stored codeword of
  the shadow bank's item, loads ``MODEL_RDATA_HI`` with bits 63:32,
  ``MODEL_RDATA_EXT[0]`` to ``[3]`` with bits 95:64 to 191:160 and
  ``MODEL_RCHECK`` with the check bits, all as stored and without
  correction, then increments ``MODEL_ADDR``.
* ``MODEL_INJECT_LO``, ``MODEL_INJECT_HI``, ``MODEL_INJECT_EXT[0]`` to
  ``[3]`` and ``MODEL_INJECT_CHECK`` are XORed into the codeword of the next
  item written, bits above the item's width ignored, and all clear after
  that write.

Bank swap
~~~~~~~~~

The swap is the classifier's (Ashland-BDT interface specification, Bank
swap): armed through ``SWAP_CTRL`` with a crossing ID 4 to 2047 slots ahead,
taken by the slot whose sequencer ID equals it, with the same refusals,
disarm on a refused ``MODEL_DATA`` write, ``ERR_STICKY`` bits, ``NOW`` in
soft reset and cancellation by a soft reset. The old bank is locked until its
last crossing has left the last unit that reads a banked item, which is the
output controller reading ``GENERATION`` at ``T0 + 57``. The drain is 11 slots
(121 cycles) instead of 13. Every drain bound of the classifier's tables is
therefore 22 cycles earlier: the drain runs from ``M + 2`` to ``M + 121`` of
the swap slot, a ``MODEL_DATA`` write accepted in ``M + 119`` or later is
performed, a ``STATUS`` or ``SWAP_STATUS`` read accepted in ``M + 119`` or
later shows the drain ended, and ``SWAP_DONE`` is raised in ``M + 122``.

A hardware reset of any length drops an armed swap or ends the drain as in
the classifier, and leaves ``SWAP_STATUS`` at 0 and bank 0 active.
``SWAP_DONE`` is set before the reset only when the reset first goes low in
``M + 123`` or later, and the reset then clears it. A reset that first goes
low by ``M + 122`` leaves no ``SWAP_DONE``, and ``irq_o`` does not rise for
that drain.

Registers
---------

The register rules are the classifier's (Ashland-BDT interface specification,
Registers): 32-bit registers at aligned addresses, unlisted bits read as zero,
an unlisted address or a partial write strobe refused with SLVERR and
``ERR_STICKY.REFUSED``, WC counters that saturate at ``0xFFFF`` and clear on
any write, and "soft reset only" registers refused while running or out of
range. The AXI4-Lite handshake and its timing are those of the classifier
(Ashland-BDT interface specification, AXI4-Lite behaviour). Every register of
the register block, the statistics registers included, is judged, performed or
sampled in ``A + 1`` and answered in ``A + 2``, and the model window and swap
registers are judged in ``A + 3`` as in the classifier. The track trigger has
no monitor range, so an access to any unlisted address is answered in
``A + 2``. A write to ``STATUS`` or another read-only register of the register
block is answered in ``A + 2``, and a write to a read-only model window
register (``MODEL_RDATA_HI``, ``MODEL_RDATA_EXT``, ``MODEL_RCHECK``,
``SWAP_STATUS`` or ``GEN_ACTIVE``) in ``A + 5``. Registers shared with the
receiver keep the classifier's offsets and layouts.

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
     - ``0x4153_544B``
     - block identifier
   * - ``0x0004``
     - ``CONFIG``
     - RO
     - ``0xB216_1010``
     - see `Identification`_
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
     - 7:0 ``L``, 59 to 176
   * - ``0x0018``
     - ``LMIN``
     - RO
     - 59
     - 7:0 ``L_MIN``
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
     - ``ERROR_MASK``
     - RW
     - ``0x0F``
     - 7:0 flags that empty a frame
   * - ``0x0030``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - see `Interrupts`_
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
     - ``0x0000_0001``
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
     - data bits 63:32
   * - ``0x0048``
     - ``MODEL_DATA``
     - RW
     -
     - indirect data, see `Loading`_
   * - ``0x004C``
     - ``MODEL_RDATA_HI``
     - RO
     - 0
     - data bits 63:32 of the last read
   * - ``0x0050``
     - ``MODEL_INJECT_LO``
     - RW
     - 0
     - flip mask, data bits 31:0
   * - ``0x0054``
     - ``MODEL_INJECT_HI``
     - RW
     - 0
     - flip mask, data bits 63:32
   * - ``0x0058``
     - ``SWAP_CTRL``
     - RW
     - 0
     - 11:0 ``XID``, 30 ``ARM``, 31 ``NOW``, as in the classifier
   * - ``0x005C``
     - ``SWAP_STATUS``
     - RO
     - 0
     - 0 armed, 1 draining, 2 active bank, 27:16 ID of the last swap slot
   * - ``0x0060``
     - ``GEN_ACTIVE``
     - RO
     - not reset
     - 15:0 ``GENERATION`` of the active bank, corrected, or as stored
       when uncorrectable
   * - ``0x0064``
     - ``MODEL_RCHECK``
     - RO
     - 0
     - 8:0 check bits of the last read
   * - ``0x0068``
     - ``MODEL_INJECT_CHECK``
     - RW
     - 0
     - 8:0 flip mask, check bits
   * - ``0x0070``
     - ``SBE_COUNT``
     - WC
     - 0
     - 15:0 crossings with the ``SBE`` mark
   * - ``0x0074``
     - ``DBE_COUNT``
     - WC
     - 0
     - 15:0 crossings flagged ``ECC``
   * - ``0x0078``
     - ``DEFAULT_COUNT``
     - WC
     - 0
     - 15:0 default frames
   * - ``0x007C``
     - ``MARKER_ERRORS``
     - WC
     - 0
     - 15:0 slots with a marker error
   * - ``0x0080 + 4i``
     - ``MODEL_WDATA_EXT[i]``, i = 0 to 3
     - RW
     - 0
     - data bits ``32i + 95`` to ``32i + 64``
   * - ``0x0090 + 4i``
     - ``MODEL_RDATA_EXT[i]``
     - RO
     - 0
     - data bits ``32i + 95`` to ``32i + 64`` of the last read
   * - ``0x00A0 + 4i``
     - ``MODEL_INJECT_EXT[i]``
     - RW
     - 0
     - flip mask, data bits ``32i + 95`` to ``32i + 64``
   * - ``0x00C0 + 4c``
     - ``TRUNC_COUNT[c]``, c = 0 to 5
     - WC
     - 0
     - 15:0 crossings truncated by cause ``c``
   * - ``0x00D8``
     - ``DROP_LAYER``
     - WC
     - 0
     - 15:0 stubs dropped for layer 6 or 7
   * - ``0x00DC``
     - ``DROP_RANGE``
     - WC
     - 0
     - 15:0 stubs dropped out of range
   * - ``0x0100 + 16n + 4k``
     - ``LANE_ERR[n][k]``
     - WC
     - 0
     - as in the classifier
   * - ``0x0200``
     - ``STAT_INTERVAL``
     - RW
     - 0
     - 23:0 interval ``N`` in released crossings, 0 stops counting
   * - ``0x0204``
     - ``STAT_STATUS``
     - RO
     - 0
     - 15:0 number of intervals ended, wrapping
   * - ``0x0210 + 4i``
     - ``STAT[i]``, i = 0 to 6
     - RO
     - 0
     - 31:0 snapshot of statistic ``i``, see `Statistics`_

``DROP_LAYER`` and ``DROP_RANGE`` add the crossing's number of such stubs and
saturate. The other WC counters add one.

Identification
~~~~~~~~~~~~~~

``ID`` reads ``0x4153_544B``. ``VERSION`` reads ``0x0000_0001`` (0.1).
``CONFIG`` reads ``0xB216_1010``: bits 7:0 lanes (16), 15:8 roads (16), 23:16
fit slots (22), 27:24 fitters (2) and 31:28 tracks per frame (11).

Statistics
~~~~~~~~~~

The statistics count over an interval of ``N`` released crossings. Each
crossing counts in the cycle ``T0 + L`` in which word 0 of its frame is
presented, default frames included.

.. list-table::
   :header-rows: 1

   * - ``i``
     - statistic
     - adds per crossing
   * - 0
     - ``STUBS``
     - valid stubs on enabled lanes, dropped ones included
   * - 1
     - ``DROPPED``
     - stubs dropped for their layer, their range or a full list
   * - 2
     - ``ROADS``
     - roads in the road list (0 to 16)
   * - 3
     - ``FITS``
     - occupied fit slots (0 to 22)
   * - 4
     - ``TRACKS``
     - track count of the frame (0 to 11)
   * - 5
     - ``TRUNC``
     - 1 when the frame has ``TRUNC``
   * - 6
     - ``DEFAULT``
     - 1 for a default frame

A default frame adds only to ``DEFAULT``. A frame emptied by ``ERROR_MASK``
adds its crossing's stubs, drops, roads and fits, and a track count of 0. The interval, snapshot and restart
rules are those of the classifier's rate counters (Ashland-BDT interface
specification, Rate counters) with ``STAT_INTERVAL``, ``STAT_STATUS`` and
``STAT_DONE`` in place of ``RATE_INTERVAL``, ``RATE_STATUS`` and
``RATE_DONE``. The 32-bit counts cannot overflow within an interval.

Interrupts
~~~~~~~~~~

``irq_o``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` behave as in the classifier
(Ashland-BDT interface specification, Interrupts).

.. list-table::
   :header-rows: 1

   * - bit
     - source
     - event cycle ``E``
   * - 0
     - ``LINK_ERROR``, a frame flagged ``LINK``
     - ``T0 + L``
   * - 1
     - ``LOCK_LOST``, a locked lane became unlocked
     - ``T0 + 3``
   * - 2
     - ``MARKER_ERROR``
     - ``M + 12``
   * - 3
     - ``ECC_SBE``, a crossing with the ``SBE`` mark
     - ``T0 + L``
   * - 4
     - ``ECC_DBE``, a crossing flagged ``ECC``
     - ``T0 + L``
   * - 5
     - ``SWAP_DONE``
     - ``M + 122`` of the swap slot, or as in the classifier when a reset
       ends the drain
   * - 6
     - ``DEFAULT``, a default frame
     - ``T0 + L``
   * - 7
     - ``TRUNC``, a frame flagged ``TRUNC``
     - ``T0 + L``
   * - 8
     - ``REFUSED``
     - as in the classifier
   * - 10
     - ``SEQ_LOCKED``
     - ``M + 1`` of the locking marker
   * - 11
     - ``STAT_DONE``, a statistics interval ended
     - ``T0 + L``

Bit 9 is unused and reads zero. The counters that count at ``T0 + L``
(``SBE_COUNT``, ``DBE_COUNT``, ``DEFAULT_COUNT``, ``TRUNC_COUNT``,
``DROP_LAYER``, ``DROP_RANGE``) count in the same cycle as the events.

Resets
------

The hardware reset and the soft datapath reset are the classifier's
(Ashland-BDT interface specification, Resets). The datapath is the sequencer,
the receiver with its lane lock states, and every stage from the stub former
to the output controller, with its buffer. While either reset holds it, no
crossing starts, the link and marker inputs are ignored and no frame is sent.
During a hardware reset ``trk_valid_o``, ``trk_sof_o`` and ``irq_o`` are low
and the AXI4-Lite ready signals are low, except in its first cycle, in which
every output still shows its value from before the reset, as in the
classifier. The ready signals stay low in the first cycle after ``rst_ni``
rises, so a transaction presented then is accepted in the next. A soft reset keeps the registers,
counters, interrupt state, model banks, bank state and load path, and
restarts the live statistics counts. As in the classifier, the outputs in the
first cycle of a reset still show the word due then, and later words are
discarded, so a frame can be cut after its first words. A crossing whose word
0 is due in that first cycle or earlier has its counts and events.

A ``MODEL_DATA`` write can meet a hardware reset. The scalar items are
written straight from the load bus, two cycles before the patterns and the
constant columns. For a write accepted in cycle ``A`` the item is kept when
``rst_ni`` first goes low in the cycle below or later, and keeps its old
codeword when it first goes low earlier, so it is never written in part. A
column with target 0 is written to both fitters in the same cycle, so after
the reset either both fitters hold the new column or both hold the old one.

.. list-table::
   :header-rows: 1

   * - items
     - kept from
   * - ``PATTERN_COUNT``, ``MATCH_MIN``, ``DUP_MIN``, ``GENERATION``,
       ``CHI2_CUT``, ``SS_PHI``, ``SS_Z``
     - ``A + 4``
   * - ``PATTERN``
     - ``A + 6``
   * - ``CONST``, every target
     - ``A + 6``

The write response rises in ``A + 10``, so a reset that first goes low by
``A + 9`` leaves the write without a response, even when its item was kept.

A read through the model store meets a hardware reset as in the classifier
(Ashland-BDT interface specification, Hardware reset).
A ``MODEL_DATA`` read accepted in cycle ``A`` is answered in ``A + 12`` and
every other access that the model store answers in ``A + 5``, so a reset that
first goes low by ``A + 11`` or ``A + 4`` respectively drops the access
without a response, even for a single low cycle, and no response for it
appears after ``rst_ni`` rises. ``MODEL_ADDR``, ``MODEL_RDATA_HI``,
``MODEL_RDATA_EXT`` and ``MODEL_RCHECK`` then read their reset values.

Concurrent requests
-------------------

Requests that meet on one register, counter or bank have the outcomes below.
Cycles are counted from the cycle ``A`` in which the access is accepted, and
the register block judges, performs or samples its registers in ``A + 1``
(see `Registers`_). Where a row gives a rule as the classifier's, the cycles of
the track trigger's own tables apply.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - W1C of an ``IRQ_STATUS`` bit performed in the cycle of a new event of
       the same source
     - the bit stays set, and ``irq_o`` stays high when the bit is enabled
   * - read of a WC counter sampled in the cycle of an increment
     - the read returns the old value and the increment is kept
   * - clearing write of a WC counter performed in the cycle of an increment
     - the counter holds the increment, 1 for the counters that add one and
       the crossing's number of stubs for ``DROP_LAYER`` and ``DROP_RANGE``
   * - read of ``STAT[i]`` or ``STAT_STATUS`` sampled in the cycle ``T0 + L``
       that ends a statistics interval
     - the read returns the old snapshot or the old ``STAT_STATUS``, and a
       read sampled one cycle later the new one
   * - ``STAT_INTERVAL`` write performed in the cycle ``T0 + L`` of a frame
     - the frame counts in the old interval, and if it ends that interval the
       snapshot is taken as usual, see `Statistics`_
   * - ``SWAP_CTRL`` arm and the slot of the armed ID
     - the classifier's rule, an arm that is accepted is at least 4 slots
       ahead of the slot that holds its cycle ``A + 1``, see `Bank swap`_
   * - ``MODEL_DATA`` write and the start of the swap slot
     - refused either way, and the swap is disarmed by a write accepted by
       ``M - 3`` of the swap slot and goes ahead otherwise, as in the
       classifier
   * - ``MODEL_DATA`` write and the end of the drain
     - refused when accepted by ``M + 118`` of the swap slot, performed when
       accepted in ``M + 119`` or later, see `Bank swap`_
   * - ``RX_OFFSET`` or ``LATENCY`` write and the ``CTRL`` writes that set
       and clear ``SOFT_RESET``
     - judged against ``SOFT_RESET`` as it holds in ``A + 1``. The slave
       serves one transaction at a time, so a path-length write accepted
       after the response of the setting write is judged in soft reset, and
       one accepted after the response of the clearing write is refused
   * - soft reset and an armed swap
     - the swap is disarmed and ``SWAP_CANCELLED`` set, as in the classifier
   * - soft reset and a ``MODEL_DATA`` write in flight
     - cannot meet, because the write has completed before its response
   * - hardware reset and a ``MODEL_DATA`` write in flight
     - see `Resets`_
   * - hardware reset and a ``MODEL_DATA`` read in flight
     - no response when the reset first goes low by ``A + 11``, and none after
       ``rst_ni`` rises, see `Resets`_
   * - soft reset, ``RELOCK`` or hardware reset and a due interrupt event or
       count
     - an event due by the first cycle of the reset happens and a later one is
       dropped, with the classifier's exceptions, see `Resets`_
