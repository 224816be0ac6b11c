Ashland-BDT functional coverage plan
====================================

The block is checked by the 144 top-level cases of ``dv/tests/cases`` and by
the 11 unit testbenches under ``dv/unit``. The cases run on two testbenches,
103 on ``tb_top`` for the standalone top and 41 on ``tb_casc_top`` for a
cascade pair or one cascade chip facing a partner model. Every case compares
each decision, monitoring beat and partial-score beat with the reference
model, and ``irq_o`` in every cycle, so a cover point only says that a
situation was reached and checked. It does not add a check of its own.

Both testbenches share one coverage class (``dv/tb/tb_cover.svh``) with a
covergroup per feature below. Points seen at the ports are sampled by the port
monitors. The trigger sink samples each decision or result word that arrives
in its own cycle, the AXI host samples every SLVERR it receives and every
reset it performs, and a watcher keeps the link, marker and host activity of
every cycle for the reset points. Points that the ports do not show (the model
shape, the trigger candidates, the spy trigger cause, the end of a rate
interval and the cascade partner condition) come from ``cover.txt``, which the
generator writes next to ``expect.txt`` (see Reference model and top-level
test cases, Exchange files), and are sampled only when the decision of that
crossing has arrived. The cascade testbench checks the ``irq_o`` of both chips
in every cycle as well, but its interrupt points are sampled from each chip's
``irq.txt`` when the case is loaded, not from the check.

Collecting coverage
-------------------

Every simulation build of ``make test`` is instrumented with
``--coverage-line --coverage-user``, and ``dv/tb/run_case.sh`` passes,
through ``dv/tb/simulate.sh``,
``+verilator+coverage+file+build/cases/<case>/coverage.dat`` to every run
(a cascade case writes one file for both chips). ``make coverage`` merges
these files with those of the unit benches, leaving out the cases listed in
``dv/tests/known_issues.txt``, and checks the bins of the merged file with::

   dv/coverage/cover_points.py build/coverage/merged.dat

``cover_points.py`` lists every covergroup bin with its count. It fails when
a bin is unhit and not listed in ``dv/coverage/cover_misses.txt`` with its
reason, when a listed miss names no bin, and when the file is missing,
cannot be parsed or holds no covergroup bin. Bins of the cascade-only points
stay at zero in a run of the standalone cases alone, so the check is meant for
the merged data of both testbenches.

Cover points
------------

Bins are named ``covergroup.coverpoint.bin`` in the report. An array of bins
is numbered from its first value, so ``xform_cg.xform_order.order[0]`` is
order 3 and ``classes[0]`` is one class, while lanes, skews, fault kinds,
levels, depths, phases, trigger bits and interrupt sources are numbered by
their own value. Fault kinds use the codes of ``xings.txt`` (0 none, 1 CRC,
2 missing, 3 late, 4 early, 5 crossing ID, 6 length, 7 garbage).

.. list-table::
   :header-rows: 1

   * - feature
     - covergroup and bins
     - cases that hit it
   * - lane faults
     - ``lane_cg``: each fault kind on each of the 16 lanes, each skew 0 to 8
     - ``lane_fault_grid`` (every kind but garbage on every lane),
       ``pb_garbage`` (garbage), ``skew_max``
   * - host events
     - ``event_cg``: an accepted ``SWAP_CTRL`` arm or ``NOW``, a hardware reset,
       and an accepted write that sets ``SOFT_RESET`` or ``RELOCK``
     - every case (``SWAP_CTRL.NOW`` in the setup, ``SOFT_RESET`` at the end),
       ``hard_reset``, ``relock``
   * - markers
     - ``marker_cg``: normal, missing, mistimed, wrong ID
     - ``markers``, ``prescale_errors``, ``irq_sources``
   * - error flags
     - ``flag_cg``: each flag bit in a decision or result word
     - ``irq_sources``, ``model_errors``, ``xform_flag`` (``XFORM``),
       ``casc_partner_words`` (``CASCADE``)
   * - default decision
     - ``cause_cg``: a decision with exactly one flag, per flag
     - ``irq_sources``, ``prescale_errors``, ``xform_flag``,
       ``casc_partner_words``
   * - output transform
     - ``xform_cg``: mode by order 3 to 6 by class count 1 to 4 (32 bins)
     - ``xform_shapes``
   * - trees
     - ``early_leaf_cg`` (a reachable leaf at levels 0 to 5) and ``depth_cg``
       (tree depths 0 to 5 and full depth)
     - ``xform_shapes``, ``random_trees``, ``pb_idle``
   * - windows
     - ``window_cg``: A only, A and B, B over both beats, zero length, overflow,
       B only
     - ``xform_shapes`` (the only case with zero-length windows), ``swap``,
       ``softmax``
   * - bank swap
     - ``arm_cg`` (an accepted arm in each phase of the slot) and ``swap_cg`` (a
       swap slot with clean frames and with a CRC error)
     - ``xform_shapes`` (phases 0 to 10), ``swap``, ``swap_crc``
   * - trigger bits
     - ``trigger_cg``: each of the 8 bits fired, vetoed and held back by the
       prescaler
     - ``lane_fault_grid`` (all 24), ``vetoes_menu``, ``rate_counters``
   * - interrupts
     - ``irq_cg``: each of the 14 sources raised and cleared
     - ``irq_sources``, ``xform_flag``, ``rate_counters``, ``spy_hard_reset``,
       ``pb_idle``, ``casc_partner_words``
   * - register access
     - ``refuse_cg``: each kind of refused access, SLVERR on the write and on
       the read channel
     - ``lane_fault_grid`` (``ARM`` with ``NOW``, unlisted address),
       ``xform_shapes`` (``MODEL_DATA`` read in a drain),
       ``soft_reset_first_cycle`` (``NOW`` while running), ``menu_commit_clear``
       (menu register while a commit is pending), ``swap``, ``soft_reset``,
       ``spy_capture_l176``, ``pb_refusals``, ``casc_path_regs``
   * - rate counters
     - ``rate_cg``: the end of an interval of one crossing and of a longer one
     - ``rate_counters``
   * - spy buffer
     - ``spy_cg``: a trigger by a trigger bit, an error, an ID match and
       ``FORCE``
     - ``spy_error_l76``, ``spy_soft_reset``, ``spy_capture_l176``
   * - playback
     - ``playback_cg``: an accepted ``START`` with ``COUNT`` zero (continuous)
       and above zero (counted)
     - ``pb_idle``, ``pb_skew``, ``pb_resets``
   * - cascade partner
     - ``partner_cg``: on time, late, missing, another ID, another generation,
       flagged, ignored
     - ``casc_partner_timing``, ``casc_partner_words``, ``casc_pair_random``
   * - resets
     - ``reset_cg``: hardware reset, soft reset and ``RELOCK`` with link traffic
       in the slot before the first reset cycle, and with a marker, a frame
       start or a host access in the first cycle after the reset ends
     - ``reset_record_cut``, ``pb_resets``, ``hard_reset_first_cycle``,
       ``soft_reset_first_cycle``, ``relock_phase_move``

The refused-access kinds are told apart by address, data and the host's own
record of ``CTRL.SOFT_RESET``: a path-length register written while running
or with a value out of range, a menu register while a commit is pending,
``SWAP_CTRL`` with ``ARM``, ``NOW`` or both, ``MODEL_DATA`` written or read,
``SPY_CTRL``, ``SPY_TRIG`` or ``SPY_POST``, ``SPY_ADDR``, ``SPY_DATA``,
``PB_CTRL`` with ``START``, ``STOP`` or both, the other playback registers,
a register the cascade top does not have, and an unlisted address read or
written. The arm phase is the phase of the slot in which the arm write is
accepted. A swap is seen at the decision port as the first decision with the
other bank tag, so a ``SWAP_CTRL.NOW`` in soft reset counts as well.

Bins that no case can hit are listed in ``dv/coverage/cover_misses.txt``.
They are the ``MISSING`` flag and interrupt source, which need a crossing
released without its decision.
