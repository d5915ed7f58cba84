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

The first issue of a session (its epoch is set from the fetch side, see the specification's
"Arming"), the undecided path after a reset with no fetch (its table of evidence, the
resyncs that mark every stored entry wrong-path) and the writebacks of instructions outside
the decoded subset:

================================  ==========================================  =================================
point                             condition                                   reached by
================================  ==========================================  =================================
``c_arm_first_issue_wrong_path``  an old-epoch first issue (wrong-path)       ``script_arm_*``
``c_arm_first_issue_own_fetch``   a fetch in another epoch in the first       ``script_arm_two_stage``
                                  issue's own cycle (not counted for a
                                  decided path)
``c_arm_first_issue_no_fetch``    no fetch since reset: the first issue's     ``script_stream``,
                                  cycle starts an undecided path, its         ``script_arm_stall_*``,
                                  decode epoch the working epoch              ``script_arm_undecided_*``
``c_arm_undecided_own_fetch``     undecided: a fetch in the first issue's     ``script_arm_stall_0``,
                                  own cycle decides (the fetch's epoch)       ``script_arm_stall_2``,
                                                                              ``script_arm_stall_9``
``c_arm_undecided_later_fetch``   undecided: a fetch in a later cycle         ``script_arm_undecided_issue``,
                                  decides                                     ``script_arm_undecided_kill``,
                                                                              ``script_arm_undecided_stale``,
                                                                              ``script_arm_undecided_two_old``,
                                                                              ``script_arm_undecided_three_old``,
                                                                              ``script_arm_undecided_bad_kill``
``c_arm_undecided_issue_resync``  undecided, no fetch: a younger issue of     ``script_arm_undecided_issue``
                                  another epoch than the working one
                                  resyncs (``path_resync``)
``c_arm_undecided_kill_resync``   undecided, no fetch nor issue of another    ``script_arm_undecided_kill``,
                                  epoch: a killed ``comp_unmarked``           ``script_arm_undecided_two_old``,
                                  completion resyncs (working epoch + 1)      ``script_arm_undecided_three_old``,
                                                                              ``script_arm_undecided_bad_kill``
``c_arm_undecided_redirect``      undecided: a right-path redirect decides    ``script_arm_undecided_redirect``
                                  (working epoch + 1; the table does not
                                  apply in its cycle)
``c_arm_undecided_resync_comp``   a resync in a cycle in which a stored       ``script_arm_undecided_issue``,
                                  entry completes (marked wrong-path)         ``script_arm_undecided_three_old``,
                                                                              ``script_arm_undecided_bad_kill``
``c_arm_undecided_old_wrong``     resynchronised, no fetch: an issue of       ``script_arm_undecided_two_old``,
                                  another epoch than the one in force is      ``script_arm_undecided_three_old``,
                                  judged wrong-path (no second resync)        ``script_arm_undecided_bad_kill``
``c_arm_undecided_fetch_back``    resynchronised: a fetch of another epoch    ``script_arm_undecided_bad_kill``
                                  than the working one moves the epoch back
                                  and decides (a faulty core's right-path
                                  kill)
``c_unknown_wb_accepted``         a write in a right-path UNKNOWN completion  ``script_unknown_wb``
``c_unknown_wb_wrong_path``       the same by a wrong-path one (STALE_REG)    ``script_unknown_wb``,
                                                                              ``fuzz_*``
``c_unknown_no_wb``               a right-path UNKNOWN retires with no write  ``script_unknown_wb``,
                                                                              ``fuzz_*``
================================  ==========================================  =================================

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

AXI4 data-port protocol checker
===============================

``apron_axi_check`` (its specification, section "Verification") is tested by:

* the unit test ``tests/unit/axi_check_units``: the byte-lane calculator at DATA_W 32, 64
  and 128 on every lane-checked shape (every size up to the bus, FIXED and INCR at every
  address of a 256-byte container, WRAP of 2, 4, 8 and 16 beats at every aligned address)
  at beats 0 .. 40, 250 .. 260, 500 .. 511 and some between, against the pseudocode of
  the *AMBA AXI* specification and the document's formula; the address rules at the six
  ADDR_W and DATA_W pairs on every length, size, burst and lock at the edges of each rule
  (a 4 KB page exactly filled and one size over, alignment and one byte off, the top of
  the address space) and every AxCACHE code; one handshake unit (drops, payload changes,
  port resets, time-outs 1 .. 9 and a wait of 65,535 cycles); one statistics unit;
* the top-level bench ``tests/axi_check/tb_axi_check.sv`` with its reference
  (``axi_check_ref_pkg.sv``), at two parameter sets in ``make test``
  (``a32_d32_i1_m1``: ADDR_W 32, DATA_W 32, ID_W 1, MAX_WRITES and MAX_READS 1;
  ``a64_d128_i8_m16``: 64, 128, 8, 16 and 16) and a third in ``make axi-check-long``
  (``a64_d64_i4_w1r16``: 64, 64, 4, 1 and 16). Each set runs:

  ==================  ====================================================================
  run                 what it drives
  ==================  ====================================================================
  ``legal``           legal random traffic: every burst type, narrow and unaligned bursts,
                      exclusives, data before address, B and R out of order across IDs,
                      interleaved reads, random back-pressure, random register reads and
                      clears; no error may be flagged
  ``legal_resets``    the same with port resets and system resets (``rst_n`` with the
                      port's reset) in operation
  ``legal_slow``      the same with VALID and READY rarely high (long waits)
  ``faults``          one injected fault of every rule after legal traffic, each flagged with
                      its rule (the captured RULE) by ``error_pulse`` two cycles after the pins
  ``registers``       reset values, every SLVERR case, byte strobes, snapshots, clears in the
                      cycle of an event, disabled rules and CTRL.ENABLE 0, then random accesses
  ``stress``          more requests in flight than tracked (the paused modes and their
                      drains), corrupted pins, time-outs, configuration changes, resets
  ``limits``          the counts' ends on a quiet port: beat counts past 511, ages and wait
                      counts past 65,535 (time-outs of 65,535 fire once), the paused counts
                      at 0, 255 and -255 (still paused) and one past them (the sync wait)
  ``sync_reset*``     a reset of the checker alone amid legal traffic: no error, the sync
                      wait ended by a quiet run (256 cycles, or RESP_TIMEOUT), then tracked
  ``paused_counts``   300 reads, then 300 writes, in flight: one capacity error each and
                      nothing else; the sync wait ended by a quiet run
  ``legal_alone_``    legal traffic with checker resets that leave the port running
  ``resets``
  ==================  ====================================================================

  The reference predicts ``error_pulse``, ``trigger`` and ``irq`` in every cycle and every
  bus response and read value. ``make axi-check`` prints the two figures: the legal
  transactions checked with no error, summed over the runs, and the fault table.

Cover points of ``sva/apron_axi_check_cover.sv``, bound to ``apron_axi_check``; a rule
point is the rule's bit of the rule vector in a capture cycle with ``rst_n`` high:

=====================================  ==========================================  =================
point                                  reached when                                reached by
=====================================  ==========================================  =================
``c_rule_<name>`` (49 points, the      the rule fires: every handshake, address    ``faults``,
rule names in lower case, e.g.         and tracker rule, the overflows and the     ``stress``
``c_rule_aw_valid_drop``,              time-outs
``c_rule_w_resp_timeout``)
``c_aw_fixed``, ``c_aw_incr``,         an AW or AR beat of that burst type         ``legal*``
``c_aw_wrap``, ``c_ar_fixed``,
``c_ar_incr``, ``c_ar_wrap``
``c_aw_narrow``, ``c_ar_narrow``       a beat with AxSIZE below the bus width      ``legal*``
``c_aw_unaligned``,                    an INCR or FIXED beat not aligned to its    ``legal*``
``c_ar_unaligned``                     size
``c_aw_exclusive``,                    a legal exclusive request                   ``legal*``
``c_ar_exclusive``
``c_aw_long``                          an INCR write of more than 16 beats         ``legal*``
``c_w_before_aw``                      a W burst starts before its AW beat         ``legal*``
``c_r_interleave``                     an R beat of another ID inside a burst      ``legal*``
                                                                                   (ID_W 8)
``c_w_paused``, ``c_r_paused``         a direction enters the paused mode          ``stress``,
                                       (overflow)                                  ``faults``
``c_w_drain``, ``c_r_drain``           a paused direction drains (not by a port    ``stress``,
                                       reset, not to the sync wait)                ``limits``
``c_w_pending_range``,                 a paused direction enters the sync wait (a  ``limits``,
``c_r_pending_range``                  pending count leaves its range)             ``paused_counts``
``c_w_sync_quiet``,                    the sync wait ends by a quiet run           ``sync_reset*``,
``c_r_sync_quiet``                                                                 ``paused_counts``
``c_w_sync_port_reset``,               the sync wait ends by a port-reset cycle    ``legal_resets``,
``c_r_sync_port_reset``                                                            ``limits``
``c_port_reset_in_operation``          a port-reset cycle with writes or reads     ``legal_resets``,
                                       tracked                                     ``stress``
``c_checker_reset_in_operation``       ``rst_n`` low with writes or reads tracked  ``legal_resets``,
                                                                                   ``stress``
``c_irq``                              ``irq`` rises                               ``faults``
``c_slverr_unmapped_read``,            SLVERR: a read or a write of an unmapped    ``registers``,
``c_slverr_unmapped_write``            address                                     ``legal*``
``c_slverr_read_only``                 SLVERR: a write to a read-only register     ``registers``
``c_slverr_cfg_enabled``               SLVERR: a CFG write while CTRL.ENABLE is 1  ``registers``
``c_clear_capture_with_error``,        CLEAR_CAPTURE or CLEAR_COUNTERS written in  ``registers``
``c_clear_counters_with_error``        a capture cycle with a rule firing
``c_clear_stats_with_completion``      CLEAR_STATS written in the cycle of a B     ``registers``
                                       beat or a last R beat
``c_sticky_clear_with_error``          a STICKY write in a capture cycle with a    ``registers``
                                       rule firing
``c_checker_reset_w_paused``,          ``rst_n`` low while that direction is       ``sync_port_reset``
``c_checker_reset_r_paused``           paused (not the first reset)
``c_w_sync_left_r_waiting``,           one direction's quiet run completes while   ``sync_one_channel*``
``c_r_sync_left_w_waiting``            the other stays in the sync wait
``c_w_valid_at_quiet_end``,            a VALID of the direction in the cycle that  ``sync_one_channel*``
``c_r_valid_at_quiet_end``             would complete its quiet run
``c_w_quiet_timeout_1``,               a quiet run completes with RESP_TIMEOUT 1   ``sync_quiet_len``
``c_r_quiet_timeout_1``
``c_w_quiet_timeout_max``,             a quiet run completes with RESP_TIMEOUT     ``sync_quiet_max``
``c_r_quiet_timeout_max``              65,535
``c_w_quiet_past_len``,                a quiet run completes with its count past   ``sync_quiet_max``,
``c_r_quiet_past_len``                 QUIET (the time-out lowered in the run)     ``sync_random``
``c_w_port_reset_mid_run``,            a port-reset cycle in the sync wait with    ``sync_port_reset``
``c_r_port_reset_mid_run``             quiet cycles counted
``c_w_quiet_disabled``,                a quiet run completes with CTRL.ENABLE 0    ``sync_quiet_len``
``c_r_quiet_disabled``
``c_w_sync_hs_rule``,                  a reset-VALID, VALID-drop, payload or       ``sync_judged``
``c_r_sync_hs_rule``                   READY time-out rule of the direction
                                       fires in its sync wait
``c_w_sync_ready_timeout``,            a READY time-out alone in the sync wait     ``stress``
``c_r_sync_ready_timeout``
=====================================  ==========================================  =================

Companion blocks
================

Two points of the companions' proved-property checkers, also listed in
``coverage/cover_points.txt`` (their files hold no other point):

======================================  ======================================================
point                                   reached by
======================================  ======================================================
``c_props_sync_ends_paused``            a sync cycle (``pipe_empty``) in the watch queue's
(``apron_watch_queue_props_sva``)       paused mode: ``unit/watch_queue/*`` (directed and
                                        random), the watch ``directed`` runs (``dir_sync``)
``c_props_idle_close``                  a run closed by RUN_IDLE with no other input waiting
(``apron_funnel_arbiter_props_sva``)    and its input enabled: ``unit/funnel_arbiter/*``
                                        (RUN_IDLE 0, 1, 2, 3 .. 42, 256 and changes), the
                                        funnel ``directed`` runs (``directed_idle``)
======================================  ======================================================

JTAG run control
================

Points of ``sva/apron_jtag_cover.sv``, bound to ``apron_jtag`` and judged from its ports
only: the checker follows the TAP with its own state table from ``tck``, ``tms`` and
``trst_n`` (known from the first ``trst_n`` edge or five TMS-high edges, so the random
initial state reaches nothing), and reads the fields of each capture from ``tdo`` and of
each update from ``tdi``. Top-level runs are those of ``tests/jtag/jtag.mk``
(``directed_fast``, ``directed_slow``, ``random_*``).

================================  ===========================================  ====================
point                             case                                         reached by
================================  ===========================================  ====================
``c_tap_<state>``                 each of the sixteen TAP states, e.g.         every top-level run
                                  ``c_tap_pause_dr``, ``c_tap_exit2_ir``
``c_ir_idcode``, ``_control``,    an Update-IR to each instruction, to         ``directed_*`` (all
``_bus``, ``_runctl``,            all-ones, and to an unused code              32 codes), ``random_*``
``_bypass``, ``_unused``
``c_bus_busy``                    a BUS capture with BUSY                      every top-level run
``c_busy_sticky``                 a CONTROL capture with BUSY_STICKY (a BUS    ``directed_*``,
                                  update refused while an access is held)      ``random_*``
``c_bus_slverr_read``,            SLVERR from the watch unit (unmapped,        ``directed_*``,
``c_bus_slverr_write``            read-only, enabled comparator)               ``random_*``
``c_bus_decerr_read``,            DECERR from the bench's error slave (no      ``directed_*``,
``c_bus_decerr_write``            slave at the address)                        ``random_*``
``c_halt_debugger``, ``_step``,   a RUNCTL capture with each CAUSE             ``directed_*``,
``_trigger``, ``_core``                                                        ``random_*``
``c_trigger_to_halt_req``         a ``trig_in`` cycle followed by              ``directed_*``,
                                  ``halt_req`` rising                          ``random_*``
``c_step_1``, ``c_step_n``        a STEP update with count 1, and above 1      ``directed_*``
``c_resume_wait``                 ``resume_req`` high with ``halted`` high     every top-level run
``c_clk_reset_in_operation``      ``rst_n`` falls with a bus access or a core  ``directed_*``,
                                  request in progress                          ``random_*``
``c_tap_reset_by_trst``           ``trst_n`` low at a TCK edge outside         ``directed_*``,
                                  Test-Logic-Reset                             ``random_*``
``c_tap_reset_by_tms``            TMS high into Test-Logic-Reset               ``directed_*``,
                                                                               ``random_*``
================================  ===========================================  ====================

The unit benches count their own cases and fail when one is missing: every TAP state left
with each TMS value at least 20 times and IR updates (``unit/jtag_tap/table``); every halt
cause, each trigger index, step 1 and N, every run-control state and resets
(``unit/jtag_runctl/n8``); words each way at random clock ratios, sends while busy, resets
and bit changes each way (``unit/sync_handshake/ratios``).

Points of ``sva/apron_jtag_link_cover.sv``, bound to ``apron_jtag_link``, one set per side
(``tck`` and ``clk``), reached by ``unit/jtag_link/*`` (random own resets of either side,
back-to-back, at random clock ratios; the tck side's late-echo rounds only at TCK near or
above clk, in ``any_ratio_seed43``):

=========================================  ====================================================
point                                      reached when
=========================================  ====================================================
``c_link_tck_round_by_request``,           a link reset begins outside the own reset, from the
``c_link_clk_round_by_request``            other side's request seen here
``c_link_tck_round_by_late_echo``,         a link reset begins from a late echo alone (the
``c_link_clk_round_by_late_echo``          view of an earlier short request)
``c_link_tck_round_waits_low_echo``,       a round that began with its echo high raises its
``c_link_clk_round_waits_low_echo``        request on a new low echo sample
=========================================  ====================================================

Lockstep comparator
===================

Points of ``sva/apron_lockstep_cover.sv``, bound to ``apron_lockstep_regs`` and written on
its ports only. A *core mismatch* is a bit of the compare's mismatch vector that is not the
self-test's own injected group. Runs are those of ``tests/lockstep/lockstep.mk`` at both
parameter sets (``x32_s0_a1``: XLEN 32, EPOCH_W 1, SKEW 0, AUX_W 1; ``x64_s3_a128``: XLEN 64,
EPOCH_W 4, SKEW 3, AUX_W 128); the unit tests ``lockstep_delay`` (STAGES 0 to 3 side by side)
and ``lockstep_cmp`` check the delay line and the group compare alone.

==================================  ==============================================  ========================
point                               case                                            reached by
==================================  ==============================================  ========================
``c_mismatch_<group>``              a core mismatch of FETCH, ISSUE, EXEC, WB,      ``faults``, ``races``,
                                    DMEM, EMPTY or AUX; 7 points                    ``reset_ops``
``c_mismatch_two_groups``           core mismatches of two groups in one cycle      ``races``
``c_selftest_pass``                 the injection makes the group under test        every run
                                    mismatch
``c_selftest_fail``                 it does not: a disabled group, or shadow pins   ``faults``, ``directed``
                                    that differ on the inverted bit
``c_selftest_with_core_error``      an injection cycle with a core error of         ``races``
                                    another group
``c_arming``                        the first active cycle after OFF or WAIT        every run
``c_slverr_unmapped_read``          read of a gap or a word beyond the last         ``directed``, every run
``c_slverr_unmapped_write``         write to a gap or a word beyond the last        ``directed``, every run
``c_slverr_read_only``              write to a read-only register                   ``directed``, every run
``c_slverr_mode_enabled``           MODE write while CTRL.ENABLE is 1               ``directed``, every run
``c_slverr_group_en_enabled``       GROUP_EN write while CTRL.ENABLE is 1           ``directed``, every run
``c_slverr_selftest_group7``        SELFTEST write with GROUP 7 after the strobes   ``directed``, every run
``c_error_pair_set``                ``lockstep_err`` reads 10                       ``faults``, MODE.ST_ERR
``c_error_pair_cleared``            10 back to 01 by CTRL.CLEAR_ERR                 ``faults``, ``races``
``c_irq``                           ``irq`` high                                    every run
``c_capture_trigger``               ``trigger`` after a capture                     ``faults``, ``races``
==================================  ==============================================  ========================

What each run checks, beside the points: a reference written from the specification
predicts ``mismatch_pulse``, ``lockstep_err``, ``irq`` and ``trigger`` every cycle, and
every bus response and read value (STATUS, counters, sticky bits, the capture words); the
bench replays one core-model trace on both sides, the shadow SKEW cycles behind.

=============  ===================================================================================
run            stimulus
=============  ===================================================================================
directed       every SLVERR case with its OKAY neighbours (strobes, ``addr[1:0]``), the constant
               registers, ENABLE and the pulses on their own strobes, a self-test started while
               disabled and a second start with another group ignored while it is pending;
               then random faults and self-tests (back-to-back starts into the judging cycle)
faults         random single-bit and field faults in either side at random cycles and groups,
               self-tests (some forced to fail), reconfigurations with random GROUP_EN and MODE
clean          25 runs of a program with random payloads under low valids on both sides and
               self-tests: no core error may be raised
reset_ops      resets in operation (at least 3), slow bus responses, more bad accesses
races          a fault in a quarter of the cycles with frequent clears: core errors in the cycle
               of each clear (capture, counters, sticky, IRQ_STATUS, error pair), at least 3 each
=============  ===================================================================================

``make lockstep-long`` (outside ``make test``) runs four more programs 400 times each on
both parameter sets with resets, and the default parameter set (SKEW 2, AUX_W 32).

The system runs ``system_faults_fast``, ``system_faults_mixed`` and ``system_clean``
(``tests/lockstep/tb_lockstep_jtag.sv``, one build at SKEW 3) wire ``trigger`` to
``trig_in[i]`` of ``apron_jtag`` (*i* from 1 to 3, the others masked and pulsed at random)
and the register slave behind its AXI4-Lite master; a bit-banged debugger, TCK up to clk/4,
sees three faults each halt the pair 3 cycles after the shadow drives the diverging point
(trigger in *t* + 2, ``halt_req`` one cycle later), reads RUNCTL (halted, cause TRIGGER, the
index, HALT_CYCLE) and the capture over the BUS DR, resumes and clears; the clean run never
halts.

Points not reached
==================

None.
