Ashland-BDT functional coverage plan
====================================

We check the block with the 164 top-level cases in ``dv/tests/cases`` and the
11 unit testbenches under ``dv/unit``. The cases run on two testbenches.
``tb_top`` holds the standalone top and runs 113 of them. ``tb_casc_top``
holds a cascade pair, or one cascade chip facing a partner model, and runs the
other 51. Every case compares each decision, monitoring beat and
partial-score beat with the reference model, and ``irq_o`` in every cycle. A
cover point adds no check of its own. It only tells us that a situation was
reached while those comparisons were running.

Both testbenches share one coverage class (``dv/tb/tb_cover.svh``), which
holds a covergroup per feature. Each point is sampled by the testbench
component that sees it:

* the link source and the marker driver sample each lane fault, skew and
  marker kind as they drive it,
* the trigger sink samples each decision or result word that arrives in its
  own cycle,
* the AXI host samples every SLVERR it receives, and every reset, swap command
  and playback start it performs,
* the interrupt checker of ``tb_top`` samples each change of ``IRQ_STATUS`` as
  it checks it,
* a watcher records the link, marker and host activity of every cycle for the
  reset points.

The ports do not show the model shape, the trigger candidates, the spy
trigger cause, the end of a rate interval or the cascade partner condition.
The generator writes these into ``cover.txt`` next to ``expect.txt`` (see
Reference model and top-level test cases, Exchange files), and the trigger
sink samples them when the decision of that crossing arrives. The cascade
testbench also checks the ``irq_o`` of both chips in every cycle, but its
interrupt points are sampled from the ``irq.txt`` of each chip when the case
is loaded.

Cover points
------------

The report names a bin ``covergroup.coverpoint.bin``. An array of bins is
numbered from its first value, so ``xform_cg.xform_order.order[0]`` is order
3 and ``classes[0]`` is one class. Lanes, skews, fault kinds, levels, depths,
phases, trigger bits and interrupt sources start at 0 and are numbered by
their own value. Fault kinds use the codes of ``xings.txt`` (0 none, 1 CRC,
2 missing, 3 late, 4 early, 5 crossing ID, 6 length, 7 garbage).

.. list-table::
   :header-rows: 1

   * - feature
     - covergroup
     - bins
     - cases that hit it
   * - lane faults
     - ``lane_cg``
     - each fault kind on each of the 16 lanes, each skew from 0 to 8
     - ``lane_fault_grid`` (every kind but garbage on every lane),
       ``pb_garbage`` (garbage), ``skew_max``
   * - host events
     - ``event_cg``
     - an accepted ``SWAP_CTRL`` write with ``ARM`` or ``NOW``, a hardware
       reset, and an accepted ``CTRL`` write that sets ``SOFT_RESET`` or
       ``RELOCK``
     - every case (``SWAP_CTRL.NOW`` in the setup, ``SOFT_RESET`` at the end),
       ``hard_reset``, ``relock``
   * - markers
     - ``marker_cg``
     - normal, missing, mistimed and wrong-ID markers
     - ``markers``, ``prescale_errors``, ``irq_sources``
   * - error flags
     - ``flag_cg``
     - each flag bit in a decision or result word
     - ``irq_sources``, ``model_errors``, ``xform_flag`` (``XFORM``),
       ``casc_partner_words`` (``CASCADE``)
   * - default decision
     - ``cause_cg``
     - a decision with exactly one flag, for each flag
     - ``irq_sources``, ``prescale_errors``, ``xform_flag``,
       ``casc_partner_words``
   * - output transform
     - ``xform_cg``
     - each mode by order 3 to 6 by class count 1 to 4 (32 crossed bins)
     - ``xform_shapes``
   * - trees
     - ``early_leaf_cg``, ``depth_cg``
     - a reachable leaf at each level 0 to 5, and tree depths 0 to 5 and full
       depth
     - ``xform_shapes``, ``random_trees``, ``pb_idle``
   * - windows
     - ``window_cg``
     - A only, A and B, B over both beats, zero length, overflow, B only
     - ``xform_shapes`` (the only case with zero-length windows), ``swap``,
       ``softmax``
   * - bank swap
     - ``arm_cg``, ``swap_cg``
     - an accepted arm in each phase of the slot, and a swap slot with clean
       frames and with a CRC error
     - ``xform_shapes`` (phases 0 to 10), ``swap``, ``swap_crc``
   * - trigger bits
     - ``trigger_cg``
     - each of the 8 bits fired, vetoed and held back by the prescaler
     - ``lane_fault_grid`` (all 24), ``vetoes_menu``, ``rate_counters``
   * - interrupts
     - ``irq_cg``
     - each of the 14 sources raised and cleared
     - ``irq_sources``, ``xform_flag``, ``rate_counters``, ``spy_hard_reset``,
       ``pb_idle``, ``casc_partner_words``
   * - register access
     - ``refuse_cg``
     - each kind of refused access in the table below, and SLVERR on the
       write and on the read channel
     - ``lane_fault_grid``, ``xform_shapes``, ``soft_reset_first_cycle``,
       ``menu_commit_clear``, ``swap``, ``soft_reset``, ``spy_capture_l176``,
       ``pb_refusals``, ``casc_path_regs``
   * - rate counters
     - ``rate_cg``
     - the end of an interval of one crossing and of a longer one
     - ``rate_counters``
   * - spy buffer
     - ``spy_cg``
     - a trigger by a trigger bit, an error, an ID match and ``FORCE``
     - ``spy_error_l76``, ``spy_soft_reset``, ``spy_capture_l176``
   * - playback
     - ``playback_cg``
     - an accepted ``START`` with ``COUNT`` zero (continuous) and above zero
       (counted)
     - ``pb_idle``, ``pb_skew``, ``pb_resets``
   * - cascade partner
     - ``partner_cg``
     - on time, late, missing, another ID, another generation, flagged,
       ignored
     - ``casc_partner_timing``, ``casc_partner_words``, ``casc_pair_random``
   * - resets
     - ``reset_cg``
     - a hardware reset, a soft reset and a ``RELOCK``, each with link traffic
       in the slot before its first cycle and each with a marker, a frame
       start or a host access in the first cycle after it ends
     - ``reset_record_cut``, ``pb_resets``, ``hard_reset_first_cycle``,
       ``soft_reset_first_cycle``, ``relock_phase_move``

The AXI host tells the refused accesses apart by address and data, and by its
own record of ``CTRL.SOFT_RESET``.

.. list-table::
   :header-rows: 1

   * - ``refuse_cg`` bin
     - refused access
     - case
   * - ``path_running``
     - a ``RX_OFFSET``, ``LATENCY`` or ``CASCADE_CFG`` write while running
     - ``soft_reset``
   * - ``path_value``
     - the same write in soft reset, with a value out of range
     - ``soft_reset``
   * - ``menu_pending``
     - a menu register write while a commit is pending
     - ``menu_commit_clear``
   * - ``swap_arm``, ``swap_now``, ``swap_both``
     - a ``SWAP_CTRL`` write with ``ARM``, with ``NOW`` and with both
     - ``swap``, ``soft_reset_first_cycle`` (``NOW`` while running),
       ``lane_fault_grid`` (both)
   * - ``model_write``, ``model_read``
     - a ``MODEL_DATA`` write and read
     - ``swap``, ``xform_shapes`` (a read in a drain)
   * - ``spy_ctrl``
     - a ``SPY_CTRL`` write
     - ``spy_capture_l176``
   * - ``spy_setup``
     - a ``SPY_TRIG`` or ``SPY_POST`` write
     - ``spy_capture_l176``
   * - ``spy_addr``
     - a ``SPY_ADDR`` write
     - ``spy_capture_l176``
   * - ``spy_read``
     - a ``SPY_DATA`` read
     - ``spy_capture_l176``
   * - ``pb_start``, ``pb_stop``, ``pb_both``
     - a ``PB_CTRL`` write with ``START``, with ``STOP`` and with both
     - ``pb_refusals``
   * - ``pb_setup``
     - a ``PB_CFG``, ``PB_ADDR``, ``PB_DATA_LO`` or ``PB_DATA_HI`` write
     - ``pb_refusals``
   * - ``absent``
     - a read or write of a register that the cascade top does not have
     - ``casc_path_regs``
   * - ``unlisted_write``, ``unlisted_read``
     - any other refused write or read, such as one to an unlisted address
     - ``lane_fault_grid``

The arm phase is the phase of the slot in which the arm write is accepted. A
swap is seen at the decision port as the first decision with the other bank
tag, so a ``SWAP_CTRL.NOW`` in soft reset counts as well.

The ``MISSING`` flag, its default decision and its interrupt source need a
crossing released without its decision, which no input can cause in a working
design. Their bins are listed with that reason in
``dv/coverage/cover_misses.txt``, and no other bin is.

Collecting coverage
-------------------

Every simulation build of ``make test`` is instrumented for coverage, and
each case writes its own ``coverage.dat``, one file for both chips of a
cascade case. ``make coverage`` merges these files with those of the unit
benches, leaving out the cases listed in ``dv/tests/known_issues.txt`` (see
Reference model and top-level test cases, Coverage), and checks the bins of
the merged file::

   dv/coverage/cover_points.py build/coverage/merged.dat

``cover_points.py`` lists every covergroup bin with its count. It fails in
these cases:

* a bin is unhit and not listed in ``dv/coverage/cover_misses.txt`` with its
  reason,
* a listed miss names no bin,
* the file is missing, cannot be parsed or holds no covergroup bin.

The bins of the cascade-only points stay at zero in a run of the standalone
cases alone, so the check is meant for the merged data of both testbenches.
