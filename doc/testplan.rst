=====================================
apron-trace: test plan
=====================================

The cover points the test suite must reach, beside the line and branch figures of
``make coverage``. Each point is a cover property of the checker
``sva/apron_trace_cover.sv``, bound to ``apron_trace``, or of the class points' module
``sva/apron_trace_class_cover.sv`` that it instances, and is listed by name in
``coverage/cover_points.txt``. ``make coverage`` fails when a listed point is absent from
the merged coverage data or was never reached, and when either file holds a point that is
not listed.

.. contents::
   :local:
   :depth: 1

Counting
========

* Coverage is merged over every unit test and top-level run of ``make test``; a point is
  reached when any run reached it.
* **Pipeline.** The top-level runs that drive the tap from the core model name its pipeline
  with ``+stages=2`` or ``+stages=3``; the checker reads the same plusarg. Runs of
  hand-written tap sequences (``+test=script``) pass none and count for neither pipeline.
* **BYPASS** is a parameter: the checker holds its one instance ``u_class_cover`` of the
  class points in the generate block ``g_bypass0``, ``g_bypass1`` or ``g_bypass2``, so that
  the point's name carries the mode and only a build at that mode has them. Verilator sums
  a cover property over every instance of its module in a build, under one name; the mode
  stays in it because no build holds monitors of two modes (one that did would fail
  ``make coverage`` on the combined name).
* A class is reached when it is in the masked class vector of an active capture cycle
  (``cycle_class``), that is, when it is pulsed.
* The checker's own history (the arming transitions, the reset mid-program) counts only
  after a first reset cycle, so that the random initial state never reaches a point.

Violation classes
=================

Names ``g_bypass<B>.u_class_cover.c_<class>_s<S>``: B is 0, 1 or 2, S is 2 or 3; 48 points.

=========  ===============  ================================================================
bit        ``<class>``      reached by (top-level runs of ``tests/tb/tb.mk``)
=========  ===============  ================================================================
0          ``raw``          three-stage: ``fault_raw_s3``, ``fault_raw_at*_s3`` (BYPASS 1),
                            ``inject_*``, ``scale_*``; two-stage: ``fault_raw_s2`` and
                            ``scale_*`` (each BYPASS build)
1          ``stale_reg``    ``fault_stale_reg_s*``, ``inject_*``, ``scale_*``
2          ``stale_mem``    ``fault_stale_mem_s*``, ``inject_*``, ``scale_*``
3          ``redirect``     ``fault_late_fetch_s*``, ``fault_misdirected_fetch_s*``,
                            ``inject_*``, ``scale_*``
4          ``pcseq``        ``fault_skip_retire_s*``, ``fault_wrong_target_s*``,
                            ``freeze_s3``, ``inject_*``, ``scale_*``
5          ``orphan``       ``fault_spurious_wb_s*``, ``fault_misdirected_wb_s*``,
                            ``freeze_s2``, ``inject_*``, ``scale_*``; at NREGS 16 every
                            write of x16 to x31
6          ``overrun``      three-stage: ``fault_sb_overfill_s3``, ``scale_store_fill_s3``;
                            two-stage: the underrun of ``fault_dup_retire_s2`` and
                            ``scale_*``
7          ``lost_wb``      ``lost_wb_s*``, ``inject_*``, ``scale_*``
=========  ===============  ================================================================

The directed ``fault_*`` runs are mostly at BYPASS 0 (the ``default`` build); at BYPASS 1
(``bypass1``) and 2 (``bypass2``, ``release_large``) the random-injection runs ``scale_*``
on both pipelines reach every class; ``inject_*`` leaves RAW out on the two-stage core.

Corner cases
============

The requirements' corner cases, each a point on the monitor's own state in a capture cycle:

``c_corner_loaduse_mispredict``
  A load-use hazard right after a misprediction, while a wrong-path entry still holds a
  slot: an issue reads the destination of a stored right-path load while a stored
  wrong-path entry holds a slot. Reached by ``script_loaduse_mispredict`` (default,
  large, release_large), and by ``fuzz_*`` and ``scale_calls_s3``.

``c_corner_store_branch_fill``
  A scoreboard filled by stores and branches: SB_SIZE entries stored (the spare slots
  empty), each a store or a branch, both kinds present (with SB_SIZE 1, either). Reached by ``script_store_branch_fill``,
  ``store_fill_s3``, ``fault_sb_overfill_s3`` and ``scale_store_fill_s3``.

``c_corner_x0_outstanding``
  x0 reads with an x0 write outstanding: an issue reads x0 while a stored instruction
  writes x0 (rd field 0 on an opcode that writes rd). Reached by ``script_x0_outstanding``
  and by most three-stage program runs, since a NOP is an x0 write.

``c_corner_sat_overflow_tready_low``
  tready low across a delta saturation and an overflow in the same cycle: in the packer's
  cycle the elapsed count is DELTA_MAX and a record is dropped, with ``m_axis_tready`` low.
  Reached by ``script_sat_overflow`` (default, small, default_ext) only.

``c_corner_reset_mid_program``
  A monitor reset mid-program: ``rst_n`` falls after an ARMED cycle with an issue or an
  instruction in flight. Reached by ``reset_mid_s2``, ``reset_mid_s3`` and the ``fuzz_*``
  runs with reset operations.

Spare slots and checking in FROZEN
==================================

Points of release 1.1 on the scoreboard's spare slots (SB_SPARE) and on checking in FROZEN,
each on the monitor's own state in a capture cycle. The spare-slot points need a build with
SB_SPARE > 0 (every build but those that set SB_SPARE = 0); a spare-slot entry is one placed
at slot SB_SIZE or above (only an overrun issue is), followed in issue order beside the
scoreboard's slots. The untracked mode is a gap or the fallback.

==============================  ==============================================  ==========================
point                           case                                            reached by
==============================  ==============================================  ==========================
``c_spare_overrun_stored``      an overrun issue stored in a spare slot         ``script_spare_slots``,
                                                                                ``fault_sb_overfill_s3``,
                                                                                ``fault_deep_overfill_s3``,
                                                                                ``scale_store_fill_s3``,
                                                                                ``fuzz_*``
``c_spare_entry_checked``       STALE_REG, PCSEQ, ORPHAN or LOST_WB on a        ``script_spare_slots``,
                                tracked completion, or STALE_MEM on the oldest  ``scale_wrong_path_s3``,
                                entry, when that entry is a spare-slot entry    ``scale_random_s3``,
                                                                                ``fuzz_*``
``c_untracked_by_exhaustion``   the untracked mode entered by an issue that     ``script_spare_exhaust``,
                                finds every slot, spare slots included, stored  ``fault_deep_overfill_s3``,
                                                                                ``scale_store_fill_s3``
``c_violation_frozen``          a violation pulsed in a FROZEN cycle            ``script_frozen_checks``,
                                                                                ``script_frozen_capture``,
                                                                                ``freeze_s3``, ``freeze_s2``,
                                                                                ``fuzz_*``
==============================  ==============================================  ==========================

Records
=======

``c_rec_<type>_tready_low`` and ``c_rec_<type>_tready_high``: a record of that type is
written to the FIFO (stored or passed straight through) in a cycle with ``m_axis_tready``
low, or high. Types ``start``, ``retire``, ``killed``, ``violation``, ``extension``,
``marker`` and ``end``; 14 points.

=============  ===================================================================
type           reached by
=============  ===================================================================
START          every run (high); the runs with ``+tready=random``, ``long`` or
               ``burst`` and ``script_sat_overflow`` (low)
RETIRE         every program run (high); the same tready patterns (low)
KILLED         ``mode_killed_packets_s3`` and ``fuzz_*`` (both), ``disable_enable_s*``
               (high)
VIOLATION      the ``fault_*`` runs (high); ``fuzz_*``, ``inject_*``, ``scale_*`` (low)
EXTENSION      ``extension_after_program_s3``, ``script_extension`` (high);
               ``extension_tready_long_s3`` (both)
MARKER         program runs with ``long`` or ``random`` tready, ``fuzz_*`` (both)
END            every run (high); ``fuzz_*``, ``mode_killed_packets_s3``,
               ``register_ops_trig_s3`` (low)
=============  ===================================================================

Bus errors
==========

SLVERR cases, on the register bus between ``apron_axil_slave`` and ``apron_csr_regs``, by
the register map's address classes:

==============================  ================================  =====================
point                           case                              reached by
==============================  ================================  =====================
``c_slverr_unmapped_read``      read of an unmapped address       ``bus_bad_s2`` (rv64),
``c_slverr_unmapped_write``     write to an unmapped address      ``bus_bad_s3``
``c_slverr_mode_enabled``       MODE write while CTRL.ENABLE = 1
``c_slverr_read_only``          write to a read-only register
==============================  ================================  =====================

Arming
======

Transitions of ``STATUS.STATE`` at the end of a cycle with ``rst_n`` high (a reset to OFF
is not counted as a disable):

==============================  =============================  ================================
point                           transition                     reached by
==============================  =============================  ================================
``c_arm_off_wait_empty``        OFF to WAIT_EMPTY (enable)     every top-level run
``c_arm_wait_empty_armed``      WAIT_EMPTY to ARMED            every top-level run
``c_arm_armed_frozen``          ARMED to FROZEN (freeze)       ``freeze_*``, ``script_trig_*``,
                                                               ``fuzz_*``
``c_arm_wait_empty_off``        WAIT_EMPTY to OFF (disable)    ``disable_at_arming``, ``fuzz_*``
``c_arm_armed_off``             ARMED to OFF (disable)         every top-level run (its end)
``c_arm_frozen_off``            FROZEN to OFF (disable)        ``freeze_*``, ``script_trig_*``,
                                                               ``fuzz_*``
==============================  =============================  ================================

Post-trigger freeze
===================

``c_freeze_post_count_<n>``: ARMED to FROZEN with MODE.POST_COUNT = *n*, for *n* = 0, 1 and
the largest value, 65535. A violation trigger and a cross-trigger count alike.

====================================  =========================================================
point                                 reached by
====================================  =========================================================
``c_freeze_post_count_0``             ``freeze_s2`` (small); ``fuzz_*`` (random MODE, POST_COUNT
                                      0 to 23)
``c_freeze_post_count_1``             ``freeze_post_one_s2`` (small); ``fuzz_*``
``c_freeze_post_count_65535``         ``freeze_post_max_s3``: the violation trigger early in the
                                      program, FROZEN 65535 active cycles later
====================================  =========================================================

Points not reached
==================

None.
