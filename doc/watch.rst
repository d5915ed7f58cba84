==================================================
apron_watch: PC-range and watchpoint trigger unit
==================================================

apron_watch watches the same core tap as the apron-trace monitor and raises triggers on
address and data conditions: for the monitor's trace freeze (its ``trig_in``), for an
interrupt, or for a run-control block that halts the core. It is a companion block of
apron-trace: it has its own top module, file list (``rtl/apron_watch.f``) and tests, and
needs no monitor instance. It reuses the monitor's ``apron_axil_slave``.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

   core tap pins
        |
        v
   +---------------+  cap_*   +-------------+ head, retire
   | watch_capture |--------->| watch_queue |--------------+
   +---------------+    |     +-------------+              |
                        |                                  v
                        |     +-----------+ x NUM_CMP  +----------+
                        +---->| watch_cmp |----------->|  watch_  |--> trig_pulse[NUM_CMP-1:0]
                              +-----------+  cmp_hit   |  slots   |--> trig_out
                                                       +----------+
                                                            | fire, event pc
                                                            v
   s_axil_* <--> apron_axil_slave <--> +------------+
                                        | watch_regs |--> irq
                                        +------------+
                                        config, capture, counters

Parameters
==========

==============  =========  =========  ===============================================
parameter       legal      default    meaning
==============  =========  =========  ===============================================
XLEN            32, 64     32         core PC and register width
NUM_CMP         1 .. 8     4          comparators, and trigger slots (one per comparator)
INFLIGHT_MAX    1 .. 8     4          stored entries of the retire-PC queue
EXT_TIMEBASE    0, 1       0          0: own cycle counter; 1: time from ``ts_value``
==============  =========  =========  ===============================================

Any other value fails elaboration (``apron_watch`` then instantiates the missing module
``apron_illegal_parameter_combination``). The PARAM register reads
[0] XLEN is 64, [4:1] NUM_CMP, [8:5] INFLIGHT_MAX, [9] EXT_TIMEBASE, [31:10] zero.

Ports
=====

==================================  ======  =====================================================
port                                dir     meaning
==================================  ======  =====================================================
``clk``, ``rst_n``                  in      the core's clock; synchronous active-low reset
``tap_fetch_valid``, ``_pc``        in      as the monitor's tap contract
``tap_decode_fire``, ``_pc``        in      one instruction issues
``tap_exec_fire``, ``_kill``,       in      the oldest in-flight instruction completes; kill:
``_redirect``, ``_target``                  wrong path; redirect: fetch moves to target
``tap_wb_en``, ``_rd``, ``_data``   in      a register-file write
``tap_dmem_valid``, ``_write``      in      a data-memory request by the oldest in-flight instr.
``tap_pipe_empty``                  in      nothing in flight at the start of the cycle
``ts_value[63:0]``                  in      shared time (EXT_TIMEBASE = 1), else unused
``s_axil_*``                        --      AXI4-Lite slave, 32-bit data, 12-bit address, as
                                            the monitor's
``trig_pulse[NUM_CMP-1:0]``         out     register: slot *i* fired in the previous cycle
``trig_out``                        out     register: a slot with OUT_EN fired (a *hit*)
``irq``                             out     register: any IRQ_STATUS bit whose IRQ_ENABLE bit is 1
==================================  ======  =====================================================

The tap pins have the meaning of the monitor's tap contract (the monitor's specification,
section "The tap contract"); epochs and the instruction word are not needed here.

Timing
======

==========  ====================================================================
cycle       what happens
==========  ====================================================================
t           the core drives its pins
t + 1       capture cycle: comparators and slots judge the registered pins; the
            queue, counters, sequence state and capture update at its end
t + 2       ``trig_pulse``, ``trig_out`` (and IRQ_STATUS); ``irq`` from t + 3
==========  ====================================================================

The *event cycle* of a capture is the capture cycle: the cycle counter's value in
cycle t + 1 (own counter: cycles since reset, 0 in the first cycle after reset), or with
EXT_TIMEBASE = 1 the value of ``ts_value`` in cycle t, sampled by a capture register like
the tap pins. In general the *time* of a cycle *c* is the own counter's value in *c*, or
with EXT_TIMEBASE = 1 ``cap_ts_value`` in *c* (``ts_value`` of cycle *c* - 1, loaded in
reset cycles too, so in cycle 0 it holds the last reset cycle's value); CAP_CYCLE and
CYCLE_LO/_HI both read this time.

The retire-PC queue
===================

The tap carries no retire PC. ``apron_watch_queue`` keeps the issue PCs of up to
INFLIGHT_MAX instructions in flight, in issue order, and follows the tap contract: a
completion (``exec_fire``) applies to the oldest instruction in flight, counting one that
issues in the same cycle (in-cycle order: the issue first, then the completion).

* **Sync.** By the tap contract nothing is in flight at the start of a capture cycle with
  ``pipe_empty`` high, so every such cycle is a *sync cycle*: the queue starts it from the
  empty state (in-flight count 0, no entry stored, paused mode off), whatever it held, and
  follows that cycle's issue and completion from there by the rules below. After reset the
  queue is not synced and ignores issues and completions until its first sync cycle;
  STATUS.SYNCED is 1 from the cycle after that one until reset. See `Sync cycles`_.
* **Counts.** An in-flight count (8 bits, saturating at 255) counts every instruction in
  flight; an issue and a completion in one cycle leave it unchanged. The stored count
  counts the entries held (at most INFLIGHT_MAX).
* **Overflow.** An issue outside the paused mode that would leave more than INFLIGHT_MAX
  instructions in flight (not paused, in flight = INFLIGHT_MAX at the start of the cycle,
  an issue, no completion) is the *overflowing issue*; it starts the *paused* mode: that
  instruction and every later issue are counted but not stored, until the in-flight count
  returns to zero at the end of a cycle or a sync cycle comes, whichever is first.
  STATUS.PAUSED reads the mode's register (1 from the cycle after the overflowing issue,
  0 from the cycle after the cycle that ends the mode); STICKY.OVERFLOW and
  IRQ_STATUS.OVERFLOW are set by the overflowing issue only (an issue while already
  paused is not one).
* **Head.** The head is the oldest instruction in flight when it is a stored entry (or
  the same-cycle issue with nothing else in flight, not in the paused mode). Completions
  remove stored entries first; once none is left in the paused mode, a completion is
  *unknown* and the head is not valid.
* **Retire.** A completion without kill whose instruction is a known head is a *retire*
  with the head's PC. Killed completions remove their entry and retire nothing.
* **Underrun.** A completion with nothing in flight and no issue in the same cycle removes
  nothing and sets STICKY.UNDERRUN.

"At the start of the cycle" is the state the previous cycle left, except in a sync cycle,
where it is the empty state.

Sync cycles
-----------

A sync cycle's outcome depends only on its own issue and completion:

=========  ==========  ============================================  ===============
issue      completion  in the sync cycle                             in flight after
=========  ==========  ============================================  ===============
no         no          nothing                                       0
yes        no          the issue is stored as the only entry         1
yes        yes         the completion applies to the same-cycle      0
                       issue: without kill a retire with its pc
no         yes         an underrun (STICKY.UNDERRUN), no retire      0
=========  ==========  ============================================  ===============

A sync cycle never overflows (INFLIGHT_MAX >= 1), ends the paused mode, and drops every
entry the queue held before it; the first sync cycle after reset and every later one
follow the same table. From a sync cycle on, the queue's PCs are right again for as long
as the tap keeps its contract, whatever happened before it. A tap fault in between (an
underrun, a completion or an issue the tap did not show) shifts the queue against the
core's pipeline: RETIRE_PC, DMEM_WRITE and the head's event pcs are then those of the
wrong instruction until the next sync cycle. An underrun is the only such fault the queue
sees. A core that keeps its pipe busy shows ``pipe_empty`` rarely, and the window lasts
until it does.

In STATUS, for the cycle after a sync cycle: SYNCED reads 1, PAUSED 0, INFLIGHT 1 after an
issue without a completion and 0 otherwise.

Comparators
===========

Each comparator *i* has CFG (source, mode, rd), A and B (XLEN bits each), and a bit in
CMP_ENABLE. In each capture cycle it has an *event* (its source happened) and a *value*:

=====  ================  ==============================================  ===================
code   source            event                                           value
=====  ================  ==============================================  ===================
0      FETCH_PC          fetch valid                                     fetch pc
1      ISSUE_PC          decode fire                                     decode pc
2      RETIRE_PC         a retire (see the queue)                        the retire's pc
3      REDIRECT_TARGET   exec fire with redirect and without kill        exec target
4      WB_DATA           wb enable with wb rd = CFG.RD, RD not 0         wb data
5      WB_ANY            wb enable with wb rd = CFG.RD, RD not 0         (always matches)
6      DMEM_WRITE        dmem valid with write, and the head is known    head pc (the store's)
7      --                reserved: never written (SLVERR)                --
=====  ================  ==============================================  ===================

The tap carries no data address, so DMEM_WRITE watches the storing instruction's PC.

=====  ==========  ==================================================
code   mode        match (unsigned, XLEN bits)
=====  ==========  ==================================================
0      MASKED_EQ   ((value XOR A) AND B) = 0: B is the mask of compared bits
1      IN_RANGE    A <= value < B (empty when B <= A)
2      OUT_RANGE   value < A or value >= B
3      --          reserved: never written (SLVERR)
=====  ==========  ==================================================

``cmp_hit[i]`` = comparator enabled, event, and match (WB_ANY ignores the mode). Every
source also gives an *event pc* for the capture: fetch pc, decode pc, the retire's pc, and
for REDIRECT_TARGET, WB_DATA, WB_ANY and DMEM_WRITE the pc of the head, valid only when
the head is known (for a writeback: a completion without kill in that cycle with a known
head). ``event_pc_valid`` is 1 when the source's event happens and its pc is known, whatever
the enable and the match; ``event_pc`` is zero whenever ``event_pc_valid`` is 0. SRC 7 has
no event, and MODE 3 never matches (WB_ANY, which ignores the mode, still hits).

Trigger slots
=============

Slot *i* belongs to comparator *i*. Its SLOT_CFG has AND_NEXT, SEQ_EN, OUT_EN, ARM_SLOT
and COUNT; SLOT_WINDOW has W; its bit in SLOT_ENABLE turns it on. In each capture cycle:

* **qualified hit** = slot enabled and ``cmp_hit[i]`` and (not AND_NEXT or
  ``cmp_hit[(i + 1) mod NUM_CMP]``) and (not SEQ_EN or the slot is armed);
* **fire** = qualified hit and (COUNT = 0, or this qualified hit is the COUNT-th since
  the slot was enabled). With COUNT = K > 0 the slot fires once, on the Kth hit; later
  hits are counted but do not fire until the slot is disabled and enabled again. The
  per-slot hit count since enable is 16 bits and saturates.
* **Sequence.** With SEQ_EN the slot is a second step, armed by the fire of slot
  ARM_SLOT in a capture cycle *t*: it is armed from cycle *t* + 1 on, for W cycles
  (cycles *t* + 1 .. *t* + W) or, with W = 0, until it fires. Its own fire disarms it.
  A new fire of ARM_SLOT while armed restarts the window; a fire of ARM_SLOT in the cycle
  of the slot's own fire re-arms it (the arming wins over the disarming). A second step
  never fires in the cycle of its first step or before it. Steps chain: a second step can
  arm a third. A slot without SEQ_EN is never armed (it ignores ARM_SLOT).
* A disabled slot never fires, is not armed and its hit count since enable is zero, in
  every cycle its SLOT_ENABLE bit is 0; a fire of ARM_SLOT in such a cycle does not arm it.
* **Hit**: a fire of a slot with OUT_EN. ``trig_pulse[i]`` is slot *i*'s fire of the
  previous capture cycle (whatever OUT_EN); ``trig_out`` is the OR of the previous
  cycle's hits; IRQ_STATUS.HIT is set by a hit.
* **First-hit capture.** In the first cycle with a hit while CAP_INFO.VALID is 0, the
  capture takes the event cycle, the mask of slots hit, the lowest-numbered slot hit,
  and that slot's event pc with its valid bit (the pc reads 0 when PC_VALID is 0). It
  holds until CTRL.CLEAR_CAPTURE, which zeroes every capture field; a hit in the cycle of
  the clear is not captured.
* **Counters.** HIT_COUNT of each slot (32 bits, saturating) counts its qualified hits;
  CTRL.CLEAR_COUNTERS clears them (a hit in the cycle of the clear counts 1).
* **Status bits.** IRQ_STATUS and STICKY bits are set by their events and cleared by
  writing one; an event in the cycle of its clear keeps the bit set.

Register map
============

AXI4-Lite, 32-bit data, 12-bit address, ``addr[1:0]`` ignored. Comparator *i* at
0x100 + 0x20 x *i*, slot *i* at 0x200 + 0x10 x *i*, for *i* < NUM_CMP. Bits not named read
0 and ignore writes.

===========  ==============  ======  ==========  ================================================
offset       name            access  reset       fields
===========  ==============  ======  ==========  ================================================
0x000        ID              RO      0x41505457  "APTW"
0x004        VERSION         RO      0x00010100  1.1.0
0x008        PARAM           RO      parameters  see Parameters
0x010        CTRL            W1P     0           [0] CLEAR_CAPTURE; [1] CLEAR_COUNTERS
0x014        CMP_ENABLE      RW      0           [NUM_CMP-1:0] comparator enables
0x018        SLOT_ENABLE     RW      0           [NUM_CMP-1:0] slot enables
0x01C        STATUS          RO      --          [0] SYNCED; [1] PAUSED; [15:8] INFLIGHT;
                                                 [23:16] ARMED (slots armed, bit per slot)
0x020        IRQ_ENABLE      RW      0           [0] HIT; [1] OVERFLOW
0x024        IRQ_STATUS      W1C     0           as IRQ_ENABLE
0x028        STICKY          W1C     0           [0] OVERFLOW; [1] UNDERRUN
0x030        CAP_CYCLE_LO    RO      0           capture event cycle [31:0]
0x034        CAP_CYCLE_HI    RO      0           [63:32] (snapshot)
0x038        CAP_PC_LO       RO      0           capture event pc [31:0]
0x03C        CAP_PC_HI       RO      0           pc [63:32] at XLEN 64, else 0 (snapshot)
0x040        CAP_INFO        RO      0           [7:0] slots hit; [10:8] lowest slot hit;
                                                 [11] PC_VALID; [31] VALID
0x050        CYCLE_LO / _HI  RO      0           the time of the read cycle (0x054: snapshot)
+0x00        CMP_CFG         RW      0           [2:0] SRC; [5:4] MODE; [12:8] RD
+0x04        CMP_A_LO        RW      0           A [31:0]
+0x08        CMP_A_HI        RW      0           A [63:32]; XLEN 64 only
+0x0C        CMP_B_LO        RW      0           B [31:0]
+0x10        CMP_B_HI        RW      0           B [63:32]; XLEN 64 only
+0x00        SLOT_CFG        RW      0x00000004  [0] AND_NEXT; [1] SEQ_EN; [2] OUT_EN;
                                                 [6:4] ARM_SLOT; [31:16] COUNT
+0x04        SLOT_WINDOW     RW      0           [15:0] W
+0x08        HIT_COUNT       RO      0           qualified hits (saturating)
+0x0C        SLOT_STATE      RO      0           [15:0] hits since enable; [16] ARMED
===========  ==============  ======  ==========  ================================================

64-bit reads: a read of CAP_CYCLE_LO, CAP_PC_LO or CYCLE_LO returns the live low half and
stores the high half, which the HI read returns (zero after reset). The stored half is
the read's, not a capture field: CTRL.CLEAR_CAPTURE leaves it, so a LO and HI pair read
across a clear still returns one coherent value.

Bus errors (SLVERR, no side effect, read data zero for a read):

* an unmapped address: above the last comparator or slot, a comparator or slot at or above
  NUM_CMP, CMP_A_HI and CMP_B_HI at XLEN 32 (CAP_PC_HI stays mapped and reads 0), any
  gap;
* a write to a read-only register;
* a write to CMP_CFG, CMP_A or CMP_B of a comparator whose CMP_ENABLE bit is 1, or to
  SLOT_CFG or SLOT_WINDOW of a slot whose SLOT_ENABLE bit is 1 (the enables themselves are
  always writable);
* a write to CMP_CFG with SRC 7 or MODE 3, or to SLOT_CFG with ARM_SLOT >= NUM_CMP, as
  the register would be after the byte strobes (a field in a byte not strobed keeps its
  value and is not refused).

Protocol, byte strobes and response timing are those of the monitor's AXI4-Lite slave
(the monitor's specification, section "Register map"). A write takes effect at the end
of the cycle in which it is performed: a configuration written in cycle *c* judges the
capture cycles from *c* + 1 on.

Unit interfaces
===============

Every unit with state has ``clk`` and ``rst_n``. Inputs named ``cap_*`` are the
registered tap pins.

``apron_watch_capture`` (XLEN, EXT_TIMEBASE): one register stage on every tap pin used and
on ``ts_value`` (``cap_ts_value``); valid, fire, enable and pipe_empty bits reset to 0,
data fields are not reset.

``apron_watch_queue`` (XLEN, INFLIGHT_MAX), all outputs for the current capture cycle
unless marked *reg*:

===================  ======  ===================================================
signal               dir     meaning
===================  ======  ===================================================
``cap_decode_fire``  in      an issue
``cap_decode_pc``    in      its pc
``cap_exec_fire``    in      a completion
``cap_exec_kill``    in      qualifies the completion: wrong path
``cap_pipe_empty``   in      a sync cycle (see Sync)
``head_valid``       out     the head is known (see Head)
``head_pc``          out     the head's pc (don't care when not valid)
``retire_valid``     out     a retire: completion, no kill, head known
``synced``           out     *reg*: a sync cycle was seen since reset
``paused``           out     *reg*: the paused mode is on
``inflight_count``   out     *reg*: in-flight count [7:0]
``overflow_event``   out     this cycle's issue overflows
``underrun_event``   out     this cycle's completion is an underrun
===================  ======  ===================================================

``apron_watch_cmp`` (XLEN), combinational: inputs ``enable``, ``cfg_src[2:0]``,
``cfg_mode[1:0]``, ``cfg_rd[4:0]``, ``cfg_a``, ``cfg_b``, ``cap_fetch_valid``,
``cap_fetch_pc``, ``cap_decode_fire``, ``cap_decode_pc``, ``retire_valid``, ``head_valid``,
``head_pc``, ``cap_exec_fire``, ``cap_exec_kill``, ``cap_exec_redirect``,
``cap_exec_target``, ``cap_wb_en``, ``cap_wb_rd``, ``cap_wb_data``, ``cap_dmem_valid``,
``cap_dmem_write``; outputs ``hit``, ``event_pc``, ``event_pc_valid``.

``apron_watch_slots`` (NUM_CMP, XLEN): all slots and the sequencer; inputs the hit vector,
the event pcs, the slot configuration and enables; outputs ``slot_qual_hit`` (the
qualified hits, for HIT_COUNT), ``slot_fire``, ``slot_hit`` (fire with OUT_EN),
``trig_pulse`` and ``trig_out`` (*reg*), the capture candidates, the hit counts since
enable and armed bits.

``apron_watch_regs`` (XLEN, NUM_CMP, INFLIGHT_MAX, EXT_TIMEBASE): the register map behind
``apron_axil_slave``'s one-cycle register bus, the capture registers, the HIT_COUNT
counters, IRQ_STATUS and ``irq``, the cycle counter or sampled time.

Verification
============

* Unit tests of ``apron_watch_cmp`` (every source and mode at the range edges A - 1, A,
  B - 1, B, and masks) and of ``apron_watch_queue`` (the first sync, a sync cycle with
  entries held, in the paused mode and after an underrun or a hidden completion, each
  row of the sync-cycle table, same-cycle issue and completion, overflow and drain, kill,
  underrun, reset in operation), written from this document by someone other than the
  designer.
* A top-level testbench: the project's C core model runs the RV programs and drives the
  tap; a reference model written from this document predicts every ``trig_pulse``,
  ``trig_out``, capture, counter and ``irq``, and the testbench compares them exactly, on
  random configurations with fixed seeds, reset in operation and bus bad input, at XLEN 32
  and 64 and NUM_CMP 1 and 8.
* A system test wires ``trig_out`` into the monitor's ``trig_in`` and checks the freeze at
  the predicted cycle with the END record.
* A unit test of ``apron_watch_slots`` against its own reference (AND pairs, the Kth hit
  up to the saturation of the 16-bit count, sequences and windows, reset in operation).
* Proofs (SymbiYosys, unbounded): the queue's count, order, overflow and sync rules; a disabled
  slot never fires, a second step never before its first nor outside its window, the Kth
  hit and the count's saturation; the first-hit capture; every 32-bit HIT_COUNT counter
  at saturation from any state. Each property also runs as a bound checker.
