Design review
=============

Before any RTL was written, the plan was checked by working concrete cases
through it, with only the requirements and the plan at hand. A later reading
of the plan gave a second set of cases. Every case below broke the plan as it
stood, and the design carries the fix.

The tests column names top-level cases as in ``dv/tests/cases``, unit
testbenches by their make target (``unit-tree``) and formal proofs by the
names that ``make formal`` reports (``model_standalone``). ``make test`` runs the cases and unit testbenches, ``make formal``
the proofs, and ``make synth-units`` the unit timing runs.

.. list-table::
   :header-rows: 1
   :widths: 36 8 32 24

   * - failing case
     - severity
     - fix
     - tests
   * - ``L`` was counted from ``T0`` in one place and from the elastic buffer
       read point in another. At ``L = L_MIN`` the release slot opened before
       the decision reached the queue, so every crossing got the default
       decision.
     - high
     - One reference. ``T0``, the read point and the release are all fixed
       from the same sequencer slot, and the decision leaves at ``T0 + L``.
     - every top-level case, which checks each decision at ``T0 + L``, among
       them ``skew_max`` (L = 76), ``trained`` (88) and ``random_trees``
       (176)
   * - The local feature file had 32 entries. A tree testing features 0, 21,
       42 and 63 fits no pair of windows, so random trees and ordinary models
       could not be loaded.
     - high
     - 64-entry local file, 6-bit node feature index, window lengths adding
       up to 64.
     - ``random_trees``, ``wide_windows_all_engines``, ``unit-tree``
   * - The Horner chains span 12 cycles against an 11-cycle crossing. With one
       coefficient set for the whole unit, the crossings on both sides of a
       swap sat in the chains together and one of them mixed banks.
     - high
     - Every stage selects banked items by the bank tag of the crossing in
       that stage.
     - ``swap`` (logistic order 4 to softmax order 6), ``softmax``,
       ``unit-xform`` (two banks back to back)
   * - The cascade partial score left only with the decision at ``L``, so the
       pair's latency reached 121 cycles.
     - high
     - The partial score leaves from the score accumulator at ``T0 + 37``,
       independent of ``L``.
     - ``unit-casc`` (beats at ``T0 + 37`` to ``T0 + 39`` for every wait
       point), ``casc_partner_timing``, ``casc_latency_w0`` and
       ``casc_latency_w2`` (every own beat checked in its cycle)
   * - With 8 cycles of skew the earliest lane's frame ended 8 cycles before
       ``T0``, so at ``L_MIN = 83`` its decision came 91 cycles after its last
       word.
     - medium
     - ``L_MIN`` at most 80, budget recut to 76 (rank sorter, 32 feature
       units in two beats, carry-save score tree).
     - ``skew_max`` (the testbench reports the latency from every lane's
       last word)
   * - A lost marker left its crossing with no start and no release, so its
       frames produced no decision. An early marker made two crossings
       overlap.
     - high
     - Free-running sequencer locked to the marker. A bad marker flags its
       slot's crossing and every slot still yields one decision.
     - ``markers``, ``unit-rx``
   * - The cascade input was checked only for presence and crossing ID. A
       partner on another model, or with a flagged crossing, gave a wrong sum
       without a flag.
     - high
     - The partial score carries the partner's flags and model generation.
     - ``unit-casc`` (flagged partner words and other generations),
       ``casc_partner_words``, ``casc_swap`` (swap on one chip only),
       ``casc_pair_random``
   * - A swap armed in the middle of a 500-word load fired with the bank half
       loaded. A soft reset could also drop a load write in flight.
     - high
     - A refused shadow write disarms the swap and sets a sticky error. A
       model write is acknowledged only after it lands. The soft reset leaves
       the load path alone.
     - ``arm_mid_load``, ``soft_reset_swap``, ``model_standalone`` and
       ``model_cascade`` proofs (a refused write disarms, no load into the
       drained bank)
   * - Writing the cascade wait point under traffic moved the path, so a
       crossing reached the adder twice or not at all.
     - medium
     - Path-length registers are written only in soft reset and checked
       against ``L_MIN``.
     - ``soft_reset``, ``casc_path_regs``, ``unit-regs``, ``unit-casc``
       (``LATENCY`` and ``CASCADE_CFG`` against ``78 + W``)
   * - Two compare-exchange levels on a full object exceed the 2.273 ns
       period, and one level per stage makes the sorter too slow for the
       budget.
     - medium
     - A rank sorter, with all pairwise compares in one stage and placement
       by win count in the next.
     - ``unit-sort``, ``make synth-units`` (sorter timed alone)
   * - A divider with a carry-propagate remainder retires one bit per cycle,
       so the two divides of the softmax path take 50 cycles instead of 34.
     - medium
     - Divider retires two bits per cycle with a redundant remainder, Horner
       operands of at least 18 bits, class lanes in parallel.
     - ``unit-xform``, ``make synth-units`` (transform timed alone)
   * - A crossing with a CRC error that raised a score advanced a prescaler
       before the latency controller replaced its decision, so later good
       decisions changed and could not be predicted.
     - high
     - A crossing with any error flag leaves every prescaler unchanged.
     - ``prescale_errors``, ``unit-lat`` (latency controller and decision
       unit)
   * - Software changing the menu with separate register writes let crossings
       in between see a new mask with an old threshold.
     - high
     - The menu is written to staging registers and a commit copies it whole
       at one crossing boundary.
     - ``vetoes_menu``, ``unit-lat``
   * - The cycle in which a pending menu commit clears was set only by the
       informative latency budget, so the outcome of a ``MENU_STATUS`` read,
       a menu write or a second commit near the taking crossing could not be
       predicted from the specification.
     - low
     - The commit is pending from ``A + 3`` of its write and is taken in
       ``T0 + 72`` of the first crossing at or after that, and an access
       sees the flag of its cycle ``A + 1``.
     - ``menu_commit_clear``, ``menu_commit_edges``
   * - A soft reset or ``RELOCK`` meeting the crossing that takes a commit
       left open whether the commit was taken, kept or lost.
     - medium
     - A commit is taken only by a crossing that enters the decision unit out
       of reset. A reset from ``T0 + 72`` or earlier keeps it pending for the
       first crossing after the release.
     - ``menu_commit_reset``
   * - Changing the receive offset under traffic, or relocking to another
       marker phase, made crossings overlap in the lockstep read.
     - high
     - ``RX_OFFSET`` is written only in soft reset, and ``RELOCK`` performs a
       soft datapath reset.
     - ``soft_reset``, ``relock``
   * - Only node and leaf words had SECDED. A flipped bit in a base score,
       coefficient or feature definition gave wrong scores with no flag.
     - high
     - Every banked item is stored with SECDED and checked in the unit that
       uses it.
     - ``global_item_errors``, ``model_errors``, ``unit-feat``,
       ``unit-tree``, ``unit-xform``, ``secded_item`` and ``secded_pair``
       proofs
   * - What a word with an uncorrectable error gives the crossing was not
       specified. A double-bit error that clears a leaf flag sends the
       traversal into a pair that may never have been loaded, so the sums
       and ``XFORM`` of that flagged crossing were undefined.
     - low
     - The word is used as stored and the crossing is flagged ``MODEL``.
       Scores are defined when the pair below every leaf is loaded, which
       the testbench does wherever a flip clears a flag.
     - ``model_dbe_fields``, ``casc_pair_dbe_fields``

Cascade variant and monitor
---------------------------

The specification of the cascade variant and the monitor was checked the same
way before their RTL was written, with only the requirements and the
specification at hand. Each case below broke the text as it then stood, and
the specification now carries the fix.

.. list-table::
   :header-rows: 1
   :widths: 36 8 32 24

   * - failing case
     - severity
     - fix
     - tests
   * - A double-bit error in the partner's ``XF_CTRL`` cut its class count,
       so it sent zero sums for some classes without a flag, and the summing
       chip presented half an ensemble.
     - high
     - All four class sums are sent whatever the class count, and the summing
       chip applies its own ``XF_CTRL``.
     - ``unit-casc`` (all four sums on the port), ``casc_pair_xf_dbe`` (a
       double-bit error in the partner's ``XF_CTRL``)
   * - At ``R = 63`` and ``W = 15`` the last crossing on the old bank was
       still in the transform when the 143-cycle drain ended, so a load could
       rewrite its coefficients.
     - medium
     - The cascade top drains for 15 slots (165 cycles).
     - ``casc_swap``
   * - A spy freeze in the cycle in which a soft reset, ``ARM`` or ``STOP``
       took effect had two outcomes.
     - medium
     - The freeze happens first. A soft reset then keeps the buffer frozen,
       and ``ARM`` or ``STOP`` discards the capture.
     - ``spy_freeze_edges`` (a ``STOP`` and a soft reset in the freeze
       cycle), ``spy_arm_freeze`` (an ``ARM`` in the freeze cycle), ``spy``
       proof (a frozen record stays until a ``SPY_CTRL`` command)
   * - An ``ARM`` written while the soft reset was held could be kept or
       lost.
     - medium
     - The soft reset acts on the spy when it begins, so the arm is kept.
     - ``spy_soft_reset``
   * - ``SPY_CTRL`` writes with several commands had no defined outcome.
     - medium
     - They are refused.
     - ``spy_capture_l176``
   * - With lanes of different skews no playback skew avoided every cut.
     - low
     - The advice is a skew equal to the largest lane skew, which leaves only
       the crossing before playback exposed.
     - ``pb_skew``
   * - A reset in the middle of a partial-score word was said to send
       nothing, but beat 0 had already left.
     - low
     - A reset can cut a word, and the partner drops it.
     - ``casc_reset_hard``
   * - ``W >= d`` assumed that both chips see the marker in the same cycle.
     - low
     - The rule is ``W >= d + D`` for a partner ``D`` cycles later.
     - ``casc_partner_timing`` (partner delays within and beyond ``W``)
   * - It was open whether partner flags moved this chip's counters and
       interrupt sources.
     - low
     - They act like the chip's own at ``T0 + L`` but move no lane counter,
       ``MARKER_ERRORS`` or lock state.
     - ``casc_partner_words``
   * - ``LMIN`` gave one reset value for both tops.
     - low
     - 76 in the standalone top and 78 in the cascade top.
     - ``casc_path_regs``
   * - Reads of an invalid spy record, a ``SPY_ADDR`` word above 37 and a
       ``PB_DATA_HI`` write past word 87 were undefined.
     - low
     - Each is specified (zero, refused, refused).
     - ``spy_capture_l176``, ``spy_hard_reset``, ``pb_refusals``

Later cases
-----------

These cases came up after the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 36 8 32 24

   * - failing case
     - severity
     - fix
     - tests
   * - A ``CTRL`` write of 2 in soft reset, clearing ``SOFT_RESET`` and
       setting ``RELOCK``, held the datapath in reset one more cycle, so a
       marker in ``A + 2`` did not lock, although ``RELOCK`` has no effect
       while ``SOFT_RESET`` is 1.
     - low
     - The register block ignores ``RELOCK`` when ``SOFT_RESET`` was 1 before
       the write, and the specification says that the earlier value decides.
     - ``relock_in_soft_reset``
   * - The generators refused a ``FORCE`` in a release cycle, a partner word
       completing early in its slot, ``SWAP_CTRL`` and ``PB_CTRL`` writes
       without a command bit and ``START`` or ``STOP`` outside phase 1 to 8.
     - low
     - Each outcome follows from the specification and is modelled.
     - ``spy_force_release``, ``casc_partner_lock``, ``swap_ctrl_neither``,
       ``pb_ctrl_neither``, ``pb_start_phases``
   * - A swap arm was judged against the slot in which the model store took
       the write, somewhere in ``A + 1`` to ``A + 3``, so an arm exactly 4
       or 2047 ahead had no single outcome. An arm judged in ``M + 1`` of the
       locking marker also saw the sequencer locked but the slot ID from
       before the reset.
     - medium
     - The rule names the slot that holds ``A + 1``, whose ID the model
       store holds from ``M + 2``, and the model store takes the lock as it
       was in ``A + 1``, so the arm needs the sequencer locked in ``A``.
     - ``meet_arm_ahead``
   * - ``PB_CTRL`` was said to follow the swap arm's rule, which was open.
     - low
     - The injector judges in ``A + 1`` against the slot that holds ``A + 1``
       and needs the sequencer locked in ``A``, which is now the arm's rule
       too.
     - ``meet_pb_ctrl_ahead``
   * - The model window and swap registers answer later than the other
       registers, and ``STATUS`` bits 0 and 1 are sampled a cycle after bits
       2 to 4, but only the ``A + 3`` judgement was written down.
     - low
     - A table under AXI4-Lite behaviour gives the judgement, the write and
       the response cycle of every model store access.
     - ``meet_swap_model_write``, ``casc_meet_swap_model_write``,
       ``meet_gen_active_read``
   * - A hardware reset first low in ``A + 5`` of a ``MODEL_DATA`` write had
       an open outcome.
     - low
     - Global items are kept from ``A + 5`` and engine items from ``A + 6``.
       The response rises in ``A + 10``. A soft reset cannot meet the write.
     - ``meet_hrst_model_write``
   * - Only the lane counts and the marker check were given for a soft reset
       that meets a due event. ``PB_DONE`` due in the reset's first cycle is
       dropped, ``RATE_DONE`` then ends only an interval of 1, and
       ``SWAP_DONE`` moves to the cycle after.
     - low
     - A table under Soft datapath reset gives each source for ``E = F`` and
       ``E > F``, and the swap slot that a reset cancels.
     - ``meet_soft_reset_events_link``, ``meet_soft_reset_events_model``,
       ``meet_soft_reset_events_monitor``, ``casc_meet_soft_reset_events``
   * - A partner word whose beat 0 came before the locking marker and whose
       beat 2 came after it had no stated outcome, and the deadline rule alone
       would have kept it.
     - low
     - The alignment buffer takes beats from the locking marker's cycle on, so
       such a word is dropped. The specification now gives the bound, which
       is beat 0 in ``M`` or later.
     - ``casc_meet_partner_lock``
   * - With two frame starts in one receive window, which words of the cut
       frame the crossing used and which checks the cut frame had were not
       stated, and a frame start in place of word 10 was not named as a cut.
     - medium
     - Specified word by word as the receiver does it. A cut frame keeps the
       words it received, a later frame replaces only the words it receives,
       and a cut in-window frame has a length error and no CRC check.
     - ``meet_frame_recut``, ``casc_meet_frame_recut`` and the lane-fault
       runs of ``make soak``
   * - A reset whose first cycle is the last played cycle fell under both the
       rule that events due in a reset's first cycle still happen and the rule
       that a reset ends playback without ``PB_DONE``.
     - low
     - The injector gates ``PB_DONE`` with both resets. The specification
       says that ``PB_DONE`` is set only when no reset is active in that
       cycle.
     - ``meet_pb_done_reset``, ``casc_meet_pb_done_reset``
   * - A ``PB_CTRL`` read or a playback register write accepted next to the
       first or last played cycle had no stated outcome.
     - low
     - The access sees the injector's state in ``A + 1``. The specification
       gives the three ranges of ``A`` in a table.
     - ``meet_pb_access_edges``, ``meet_pb_ctrl_edges``
   * - A ``MODEL_DATA`` read accepted in ``M - 2`` of a swap slot is judged
       in the swap cycle, and the model store sent it to the bank that was
       becoming active, which the pipeline reads. The checker's
       ``a_shadow_only`` assertion stopped the simulation.
     - medium
     - The model store refuses a read judged in the swap cycle, as it
       refuses one during the drain. The specification's refusal window for
       reads now starts at ``M - 2``.
     - ``meet_gen_active_read``
   * - The model store timing table gave the sampling cycle of ``STATUS``
       bits 0 and 1 (``A + 4``) but not the cycle from which bit 0 shows a new
       lock, and the arm rule counts the marker cycle as locked, so a read in
       ``M - 4`` of the locking marker was expected to read locked.
     - low
     - The specification says that bit 0 is set from ``M + 1``, with
       ``SEQ_LOCKED``, so a read accepted in ``M - 3`` or later reads it.
     - ``meet_arm_ahead``

Track trigger
-------------

The track trigger plan was read the same way before its RTL was written, by
working concrete crossings through it against the classifier's rules and the
budgets. Every case below broke the plan as it stood, and the design carries
the fix. The tests column names the track trigger's cases as in
``dv/tests/cases/trk``, its unit testbenches by their make target and its
timing runs by ``make synth-trk-units``.

.. list-table::
   :header-rows: 1
   :widths: 36 8 32 24

   * - failing case
     - severity
     - fix
     - tests
   * - The old bank was released when its last crossing left the fitter, but
       the selector reads the chi-square cuts and ``DUP_MIN`` later. A shadow
       write accepted a few cycles after the fitter was done reached
       ``DUP_MIN`` while the crossing before the swap was still being
       de-duplicated with it.
     - medium
     - The old bank stays locked until its last crossing has left the last
       unit that reads a banked item, the output controller reading
       ``GENERATION`` at ``T0 + 57``. The drain is 11 slots.
     - ``trk_swap`` (every banked item different in the two banks),
       ``trk_swap_drain_edges`` (shadow writes accepted in ``M + 118`` and
       ``M + 119``), ``trk_meet_model_write`` (shadow writes accepted in
       ``M + 117`` to ``M + 120`` and in ``M - 4`` to ``M - 1`` of the swap
       slot), ``trk_swap_arm_refusals``, ``trk_meet_arm``, the
       ``trk_swap_reset_*`` cases (swaps that meet a soft reset, ``RELOCK`` or
       a hardware reset)
   * - The chi-square was to be exact in float64, but the datapath squares
       saturated integer residuals. A residual of 2.5 LSB squared to 9, not
       6.25, and one of 40,000 saturated, so both could not hold.
     - medium
     - Parameters and residuals are float64 rounded once and then saturated.
       The chi-square is the exact sum of the squares of those integers,
       saturated once to 14 bits. The model computes the same chain and
       checks every fit against float64.
     - ``trk_saturation``, ``unit-trk-fit``, every case (each generated fit
       is compared with float64)
   * - The output buffer of about 12,700 bits would have been a one-port
       macro, whose write (one per crossing at a fixed phase) and read (at a
       phase set by ``L``) meet for one ``L`` in every 11.
     - medium
     - Flip-flop arrays of at most 4,096 bits each, never a one-port macro.
     - ``trk_latency_59`` to ``trk_latency_69`` and ``trk_latency_176``
       (one ``L`` from every residue modulo 11, 176 standing for 66)
   * - The road list carried no constant set and is overwritten by the next
       crossing's first beat, so the selector would have read another
       crossing's pattern indices. An empty layer's stub number compared
       equal to another road's, so two roads that share 4 real stubs and both
       omit a layer counted 5 and one was removed at ``DUP_MIN`` 5.
     - medium
     - Road entries carry the constant set, and every fit slot carries its
       road's pattern index and hit mask to the selector. Stub numbers carry
       a valid bit per layer, and only layers valid in both tracks are
       compared.
     - ``trk_new_roads``, ``trk_occupancy``, ``trk_duplicates``
   * - The pattern bank row gave 1,408 bits per lane, which is both banks.
     - low
     - A lane holds 704 bits per bank, 1,408 in all, and the bank 180,224
       flip-flops.
     - the matcher's lane group in ``make synth-trk-units``, with its
       flip-flop count in Implementation
