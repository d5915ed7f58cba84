=====================================================
apron_lockstep: lockstep comparator for paired cores
=====================================================

Two identical control cores run the same program; the *shadow* runs SKEW cycles behind the
*primary*, so that one upset cannot hit both at the same point of the program.
``apron_lockstep`` compares their pipeline taps cycle by cycle and reports the first cycle
in which they part. It is a companion block of apron-trace: its own top, file list
(``rtl/apron_lockstep.f``) and tests, no monitor instance needed. It reuses the monitor's
``apron_axil_slave``.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

   primary tap + aux --> [ delay line: SKEW stages ] --> [ capture ] --+
                                                                       +--> [ group compare ] --> mismatch vector
   shadow tap + aux  -------------------------------> [ capture ] --+         |   (7 groups)      (register)
                                                                              |
                              self-test inversion (shadow side, one cycle) ---+
                                                                              v
   s_axil_* <--> apron_axil_slave <--> [ lockstep_regs: arming, self-test, capture, ] --> mismatch_pulse[6:0]
                                       [ sticky, counters, irq, lockstep_err         ] --> lockstep_err[1:0]
                                                                                       --> irq, trigger

Parameters
==========

==========  =========  =======  ======================================================
parameter   legal      default  meaning
==========  =========  =======  ======================================================
XLEN        32, 64     32       core PC and register width
EPOCH_W     1 .. 4     1        epoch tag width of the tap
SKEW        0 .. 3     2        cycles the shadow runs behind the primary
AUX_W       1 .. 128   32       width of each core's auxiliary bundle
==========  =========  =======  ======================================================

Any other value fails elaboration (the top then instantiates the missing module
``apron_illegal_parameter_combination``). PARAM reads [0] XLEN is 64, [2:1] SKEW,
[5:3] EPOCH_W - 1, [15:8] AUX_W - 1, [31:16] zero.

Ports
=====

===========================================  ======  ============================================
port                                         dir     meaning
===========================================  ======  ============================================
``clk``, ``rst_n``                           in      the cores' clock; synchronous active-low reset
``pri_tap_*``                                in      the primary's tap pins, as the monitor's tap
                                                     contract: ``fetch_valid``, ``fetch_pc``,
                                                     ``fetch_epoch``, ``decode_fire``,
                                                     ``decode_pc``, ``decode_instr[31:0]``,
                                                     ``decode_epoch``, ``exec_fire``,
                                                     ``exec_kill``, ``exec_redirect``,
                                                     ``exec_target``, ``wb_en``, ``wb_rd[4:0]``,
                                                     ``wb_data``, ``dmem_valid``,
                                                     ``dmem_write``, ``pipe_empty``, in this order
``pri_aux_valid``, ``pri_aux[AUX_W-1:0]``    in      primary outputs the tap lacks (data-port
                                                     address, write data, strobes) and their valid
``shd_tap_*``, ``shd_aux_valid``,            in      the same for the shadow
``shd_aux``
``s_axil_*``                                 --      AXI4-Lite slave, 32-bit data, 12-bit address,
                                                     as the monitor's
``mismatch_pulse[6:0]``                      out     *reg*: group *g* mismatched in the previous
                                                     capture cycle (enabled groups, self-test
                                                     included)
``lockstep_err[1:0]``                        out     *reg*: 01 no core error since reset or
                                                     CTRL.CLEAR_ERR (nothing is compared before
                                                     the arming cycle), 10 error; 00 and 11 are
                                                     never driven and mean a fault of this path
``irq``                                      out     *reg*: an IRQ_STATUS bit whose IRQ_ENABLE
                                                     bit is 1, one cycle behind the status bit
``trigger``                                  out     *reg*: a first divergence was captured in the
                                                     previous capture cycle (one-cycle pulse)
===========================================  ======  ============================================

Timing
======

===============  =================================================================
cycle            what happens
===============  =================================================================
*t* - SKEW       the primary drives the pins of a point of the program
*t*              the shadow drives the pins of the same point
*t* + 1          capture cycle: both bundles are in the capture registers; groups
                 are compared; sticky bits, counters, capture, IRQ_STATUS and the
                 error pair update at its end
*t* + 2          ``mismatch_pulse``, ``lockstep_err``, ``trigger``
*t* + 3          ``irq``
===============  =================================================================

The delay line is SKEW register stages on every primary pin (tap and aux). SKEW = 0 is no
stage. Then one capture register stage takes both sides. The ten one-bit fields of
captured-bundle word 0 (valids and fires, their qualifiers ``exec_kill``,
``exec_redirect`` and ``dmem_write``, and ``pipe_empty``) reset to 0 in the delay line and
the capture stage; the other fields are not reset.

The *time* of a cycle is a 64-bit count of cycles since reset (0 in the first cycle after
reset). The *line-full* condition holds in a cycle from SKEW + 1 cycles after reset on:
only then do both capture registers hold pins driven after reset.

Groups
======

Each group has a valid and a payload. A group *mismatches* in a capture cycle when its
valids differ, or when both valids are high and the payloads differ. A payload under a low
valid is never looked at, so a core may drive anything there.

=====  ======  ==================  ====================================================
bit    group   valid               payload compared
=====  ======  ==================  ====================================================
0      FETCH   ``fetch_valid``     ``fetch_pc``, ``fetch_epoch``
1      ISSUE   ``decode_fire``     ``decode_pc``, ``decode_instr``, ``decode_epoch``
2      EXEC    ``exec_fire``       ``exec_kill``, ``exec_redirect``; ``exec_target``
                                   only when ``exec_redirect`` is high on both sides
3      WB      ``wb_en``           ``wb_rd``, ``wb_data``
4      DMEM    ``dmem_valid``      ``dmem_write``
5      EMPTY   (always)            ``pipe_empty`` (the bit is its own payload)
6      AUX     ``aux_valid``       ``aux``
=====  ======  ==================  ====================================================

GROUP_EN selects the groups that count; a disabled group never mismatches.

Arming
======

========  ======  ==============================================================
code      state   meaning
========  ======  ==============================================================
0         OFF     CTRL.ENABLE is 0: nothing is compared
1         WAIT    enabled, waiting for the arming cycle
2         ARMED   comparing every capture cycle
========  ======  ==============================================================

The state resets to OFF and CTRL.ENABLE resets to 1, so the pair is checked from the first
program with no software. A capture cycle is *active* when the state is ARMED, or when the
state is WAIT, CTRL.ENABLE is 1, line-full holds and both captured ``pipe_empty`` bits are
high (as captured: a self-test inversion never arms or holds off arming): that is the
*arming cycle*, itself compared, and the state is ARMED from the next cycle. Nothing
bounds WAIT: a pair whose captured ``pipe_empty`` bits never coincide is never compared;
STATUS.STATE shows it. CTRL.ENABLE = 0 moves any state to OFF at the end of the cycle (an
ARMED cycle is compared even if ENABLE was just cleared); ENABLE = 1 from OFF moves to
WAIT. Mismatches are raised only in active cycles.

Errors, capture and outputs
===========================

In an active capture cycle the *mismatch vector* is the mismatch of every enabled group.
A bit is a *self-test mismatch* in the cycle of a self-test injection for the group under
test, else a *core error*.

* **mismatch_pulse[g]** is the previous capture cycle's mismatch vector bit *g*, whatever
  its kind.
* **Sticky and counters.** A core error of group *g* sets STICKY bit *g* and adds one to
  COUNT_g (32 bits, saturating). CTRL.CLEAR_COUNTERS zeroes every COUNT_g; a core error in
  the cycle of the clear counts 1. STICKY and IRQ_STATUS bits are written one to clear; an
  event in the cycle of its clear keeps the bit set.
* **Capture.** In the first capture cycle with a core error while CAP_INFO.VALID is 0, the
  capture takes the time, the core-error vector, and both sides' captured bundles as they
  are in the capture registers (the shadow's without the self-test inversion). It holds
  until CTRL.CLEAR_CAPTURE, which zeroes every capture field; a core error in the cycle of
  the clear is not captured.
* **trigger** pulses in the cycle after a capture cycle that took a capture.
* **lockstep_err** is two registers, ``err_reg`` and ``err_n_reg``, driven to 1 and 0 by a
  core error (or, with MODE.ST_ERR = 1, by a self-test mismatch) and to 0 and 1 by
  CTRL.CLEAR_ERR and by reset; an error in the cycle of the clear wins. The output is
  {``err_reg``, ``err_n_reg``}; each register has its own driver so that a stuck output
  shows as 00 or 11.
* **IRQ_STATUS.MISMATCH** is set by a core error; **IRQ_STATUS.SELFTEST** by the end of a
  self-test (ST_DONE rising). ``irq`` is the registered OR of the bits of IRQ_STATUS AND
  IRQ_ENABLE.

Self-test
=========

Writing CTRL.SELFTEST_START makes a self-test *pending*, with the group in SELFTEST.GROUP
at the time of the write (a start while one is pending or running is ignored; GROUP 7 is
refused with SLVERR on the SELFTEST write). The *injection cycle* is the first active
capture cycle after the write: in it the shadow's valid of that group (``pipe_empty`` for
EMPTY) is inverted at the compare's input, so the group mismatches unless the pins
themselves differed on that bit; then the valids agree after the inversion and the group
mismatches only if both are high and the payloads differ. In the next cycle the self-test
is judged on ``mismatch_pulse`` of that group: 1 is a pass, 0 a fail. At the end of that
cycle STATUS.ST_DONE is set, STATUS.ST_PASS takes the verdict and IRQ_STATUS.SELFTEST is
set; the next start clears ST_DONE and ST_PASS. STATUS.ST_PENDING reads 1 from the cycle
after the start write to the end of the judging cycle. A self-test of a disabled group
fails.

A self-test mismatch sets no sticky bit, adds to no counter, is never captured and never
triggers; it drives ``lockstep_err`` only when MODE.ST_ERR is 1, so the output pair and the
software that reads it can be tested too. Other groups in the injection cycle count as
usual.

Register map
============

AXI4-Lite, 32-bit data, 12-bit address, ``addr[1:0]`` ignored. Bits not named read 0 and
ignore writes.

=============  ============  ======  ==========  ===========================================
offset         name          access  reset       fields
=============  ============  ======  ==========  ===========================================
0x000          ID            RO      0x4150544C  "APTL"
0x004          VERSION       RO      0x00010000  1.0.0
0x008          PARAM         RO      parameters  see Parameters
0x00C          MODE          RW      0           [0] ST_ERR
0x010          CTRL          RW/W1P  0x00000001  [0] ENABLE (RW); W1P, read 0: [8]
                                                 CLEAR_CAPTURE, [9] CLEAR_COUNTERS,
                                                 [10] CLEAR_ERR, [11] SELFTEST_START
0x014          GROUP_EN      RW      0x7F        [6:0] group enables
0x018          SELFTEST      RW      0           [2:0] GROUP
0x01C          STATUS        RO      --          [1:0] STATE; [4] ST_PENDING; [5] ST_DONE;
                                                 [6] ST_PASS; [7] LINE_FULL; [9:8]
                                                 lockstep_err
0x020          IRQ_ENABLE    RW      0           [0] MISMATCH; [1] SELFTEST
0x024          IRQ_STATUS    W1C     0           as IRQ_ENABLE
0x028          STICKY        W1C     0           [6:0] core errors per group
0x030          CAP_CYCLE_LO  RO      0           capture time [31:0]
0x034          CAP_CYCLE_HI  RO      0           [63:32] (snapshot)
0x038          CAP_INFO      RO      0           [6:0] core-error vector; [31] VALID
0x040          CYCLE_LO      RO      0           the time of the read cycle [31:0]
0x044          CYCLE_HI      RO      0           [63:32] (snapshot)
0x060 + 4g     COUNT_g       RO      0           core errors of group *g*, *g* < 7
0x100 + 4w     CAP_PRI_w     RO      0           primary's captured bundle, word *w* < 14
0x180 + 4w     CAP_SHD_w     RO      0           shadow's captured bundle, word *w* < 14
=============  ============  ======  ==========  ===========================================

Captured bundle words (each side):

=====  =====================================================================================
word   fields
=====  =====================================================================================
0      [0] fetch_valid; [1] decode_fire; [2] exec_fire; [3] exec_kill; [4] exec_redirect;
       [5] wb_en; [6] dmem_valid; [7] dmem_write; [8] pipe_empty; [9] aux_valid;
       [19:16] fetch_epoch; [23:20] decode_epoch; [28:24] wb_rd (unused bits 0)
1, 2   fetch_pc [31:0], [63:32]
3, 4   decode_pc [31:0], [63:32]
5      decode_instr
6, 7   exec_target [31:0], [63:32]
8, 9   wb_data [31:0], [63:32]
10-13  aux [31:0], [63:32], [95:64], [127:96]
=====  =====================================================================================

At XLEN 32 the [63:32] words and aux bits at or above AUX_W read 0; they stay mapped.
64-bit reads: a read of CAP_CYCLE_LO or CYCLE_LO returns the live low half and stores the
high half, which the HI read returns (zero after reset), as in the watch unit. The stored
half is the read's, not a capture field: CTRL.CLEAR_CAPTURE leaves it.

Bus errors (SLVERR, no side effect, read data zero for a read): an unmapped address (any
gap, a COUNT or capture word beyond the last); a write to a read-only register; a write to
MODE or GROUP_EN while CTRL.ENABLE is 1 (as the register is before the write); a write to
SELFTEST with GROUP 7 (after byte strobes). Protocol, byte strobes and response timing are
those of the monitor's AXI4-Lite slave; a write takes effect at the end of the cycle in
which it is performed.

Unit interfaces
===============

Every unit with state has ``clk`` and ``rst_n``.

A side's *bundle* is 448 bits in the layout of the captured-bundle words above: word *w*
at bits [32 *w* +: 32], every field narrower than its place zero-extended (at XLEN 32 the
high PC and data words, above AUX_W the aux bits, above EPOCH_W the epoch bits). The
layout is fixed at every parameter set, so the compare and the capture words need no
parameters; the constant padding costs no register after synthesis.

``apron_lockstep_pack`` (XLEN, EPOCH_W, AUX_W), combinational, one per side: inputs the
side's tap pins (``tap_*``, without the side prefix), ``aux_valid`` and ``aux``; output
``bundle[447:0]``.

``apron_lockstep_delay`` (WIDTH, CTRL_W, STAGES): STAGES register stages on a WIDTH-bit
bundle whose low CTRL_W bits are reset to 0 and whose other bits are not; STAGES = 0 is a
wire. Used with WIDTH 448 and CTRL_W 10 for the delay line (STAGES = SKEW) and, with
STAGES = 1, for each side's capture stage.

``apron_lockstep_cmp``, combinational: inputs both captured bundles (``pri_bundle``,
``shd_bundle``), ``group_en[6:0]``, ``active``, ``inject_valid`` and
``inject_group[2:0]``; output ``mismatch[6:0]`` (enabled groups in an active cycle,
injection applied).

``apron_lockstep_regs`` (XLEN, EPOCH_W, SKEW, AUX_W): the register map behind
``apron_axil_slave``'s one-cycle register bus, arming, line-full, the self-test, sticky
bits, counters, capture, IRQ, the error pair and the outputs. Inputs the register bus,
both captured bundles (``pri_cap``, ``shd_cap``, the shadow's without the inversion) and
``mismatch``; outputs ``group_en``, ``active``, ``inject_valid``, ``inject_group`` (to
the compare), ``mismatch_pulse``, ``lockstep_err``, ``irq`` and ``trigger``.

Verification
============

* Unit tests of the delay line (every SKEW, reset in operation) and the group compare
  (every group, valid differences, don't-care payloads, the EXEC target rule), written
  from this document by someone other than the designer.
* A top-level testbench: two instances of the project's C core model on the same program,
  the shadow driven SKEW cycles later; random single-bit and field faults injected into
  either side at random cycles and groups, each flagged at the right cycle and group with
  the right captured fields; long clean runs with random payloads under low valids raise
  nothing; self-test pass and a forced fail; reset in operation; every SLVERR case; SKEW 0
  and 3, XLEN 32 and 64, AUX_W 1 and 128.
