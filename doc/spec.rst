=====================================
apron-trace: block specification
=====================================

apron-trace is a passive monitor beside one small in-order RV32I or RV64I core. It
registers the core's pipeline tap pins, keeps a shadow scoreboard, raises a violation
pulse no later than two cycles after the offending pins, captures the first violation
for software over AXI4-Lite, and streams one record per retired instruction over
AXI4-Stream. It never stalls the core; its only outputs towards the core side are the
violation pulses, ``irq`` and ``trigger``.

The hazard rules follow "Pipelined RISC-V Processors" (sections 1.1, 1.2 and 2.1:
scoreboard, epochs, split redirection, the redirect fetch) and "Vhdl Implementation of A
Mips-32 Pipeline Processor" (sections II and III: hazard detection and forwarding).

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

   core tap pins, trig_in                                           ts_value
        |                                                              |
        v                                                              v
   +-------------+  cap_*   +-----------+                        +----------+
   | tap_capture |--------->| arm_ctrl  |-- check_active,        | timebase |-- cycle_count,
   +-------------+    |     +-----------+   trace_active,        +----------+   elapsed,
                      |           ^         arm_start, session_end              ts_step_err
                      |           | freeze_trigger
        +-------------+-----------|--------------------------+
        v                         |                          |
   +-----------+ dec_*  +------------+ comp_*, old_* +--------------+
   | rv_decode |------->| scoreboard |-------------->| retire       |-- orphan, lost writeback
   +-----------+        |            | comp_right    +--------------+
   (issuing instr.)     | stored     |                 | reg_write, ev_pc/_instr
                        | static     |                 v
                        | targets    |-------------->+--------------+
                        |            | rp_redirect,  | epoch_check  |-- stale reg/mem
                        |            | comp_right,   +--------------+
                        |            | comp_static_*
                        |            |-------------->| redirect_chk |-- redirect miss,
                        +------------+               +--------------+   PC sequence
                              | RAW, overrun                 |
                              v        class flags           v
                        +--------------+              +-----------+
                        | viol_capture |--cycle_class>| packer    |<-- elapsed, cycle_count
                        +--------------+              +-----------+
                         | pulses, irq,                    | write; room from the level only
                         | trigger, capture                v
                         v                          +-----------+   +-------------+
   s_axil_* <--> axil_slave <--> csr_regs           | sync_fifo |-->| axis_master |--> m_axis_*
                                                    | (ram_1r1w)|   +-------------+
                                                    +-----------+

Units
-----

==========================  ==================================================================
unit                        role
==========================  ==================================================================
``apron_trace``             top level: ports, parameter legality, wiring only
``apron_tap_capture``       one register stage on every tap pin and on ``trig_in`` (the capture
                            stage, ``cap_*``)
``apron_arm_ctrl``          OFF, WAIT_EMPTY, ARMED, FROZEN; arming, session end, freeze; the
                            checking-active and tracing-active cycles
``apron_rv_decode``         combinational RV32I/RV64I decode of the issuing instruction
``apron_scoreboard``        SB_SIZE + SB_SPARE in-order slots; insert, remove, search;
                            wrong-path bits; overrun, underrun, the RAW pause, the gap and the
                            fallback; RAW; the static target of each entry, computed at issue; the
                            one tracked right-path completion decision (``comp_right``)
``apron_epoch_check``       the monitor's execute epoch; stale register and memory writes
``apron_redirect_check``    redirect window; expected PC; retire PC sequence; static targets
``apron_retire``            completion to retire event; the register-write test and the
                            reported identity of the completing instruction (the one place
                            where an untracked completion becomes the expected PC and instr
                            0); orphan and lost writeback
``apron_viol_capture``      class mask, pulse vector, first capture, sticky bits, counters,
                            irq, trigger, cross-trigger
``apron_timebase``          64-bit cycle counter or shared-time sample with its step check;
                            elapsed count since the last written record
``apron_packer``            record formats, at most one FIFO write a cycle, drops and marker
``apron_sync_fifo``         FIFO_DEPTH + 1 entries of record plus tlast, with a write-through
                            path; room from its registered level only
``apron_ram_1r1w``          storage wrapper: one write port, one combinational read port
``apron_axis_master``       AXI4-Stream register slice
``apron_axil_slave``        AXI4-Lite protocol engine onto a one-cycle register bus
``apron_csr_regs``          register map, mode lock, SLVERR decode, 64-bit snapshots, counters
==========================  ==================================================================

The port lists of every unit are those of its instance in ``rtl/apron_trace.v``; the
names below are the wires there. Assertions live in bound checkers in ``sva/``.

Parameters
==========

==============  =========  =========  ==========================================
parameter       legal      default    meaning
==============  =========  =========  ==========================================
XLEN            32, 64     32         core register and PC width
NREGS           32, 16     32         architectural registers; index >= NREGS is unknown
SB_SIZE         1 .. 8     2          tracked scoreboard depth: more in flight is an
                                      overrun
SB_SPARE        0 .. 8     2          spare slots stored beyond SB_SIZE (see the
                                      shadow scoreboard); 0: none
EPOCH_W         1 .. 4     1          width of the fetch, decode and execute epochs
BYPASS          0, 1, 2    0          declared forwarding (see the bypass table)
REDIRECT_LAT    1 .. 3     1          cycles allowed from a redirect to its target fetch
TDATA_WIDTH     128, 256   128        record width; 256 is required at XLEN = 64
FIFO_DEPTH      4 .. 32    16         trace FIFO depth: the FIFO holds FIFO_DEPTH + 1
                                      records, not counting the output register
EXT_TIMEBASE    0, 1       0          1: absolute times are the shared time ``ts_value``
                                      (see Timebase)
==============  =========  =========  ==========================================

SB_SPARE is new in release 1.1. It is the last parameter of ``apron_trace``, after
EXT_TIMEBASE, so a positional 1.0 instance keeps its meaning (with SB_SPARE = 2).

Any value outside its range, and XLEN = 64 with TDATA_WIDTH = 128, fails elaboration:
``apron_trace`` then instantiates a module that does not exist,
``apron_illegal_parameter_combination``. TDATA_WIDTH = 256 at XLEN = 32 is legal; the
upper 128 bits of every record are zero.

The PARAM register and the start record carry the parameters as one word:

=========  =========================================
bits       field
=========  =========================================
[0]        XLEN is 64
[1]        NREGS is 16
[5:2]      SB_SIZE
[8:6]      EPOCH_W
[10:9]     BYPASS
[12:11]    REDIRECT_LAT
[13]       TDATA_WIDTH is 256
[19:14]    FIFO_DEPTH (the parameter, not the entry count)
[20]       EXT_TIMEBASE
[24:21]    SB_SPARE (release 1.1; zero in 1.0, which had no spare slots)
[31:25]    zero
=========  =========================================

Clock, reset and timing model
=============================

One clock ``clk`` (40 MHz, shared with the core and both buses) and one synchronous,
active-low reset ``rst_n``, which also resets both bus interfaces. The monitor may be
reset while the core runs.

Cycle numbers count ``clk`` cycles from the first cycle after reset (cycle 0). The core
drives its pins in cycle *t*; ``apron_tap_capture`` presents them in cycle *t + 1*, the
*capture cycle*. Every checker evaluates the capture-stage pins against the state left
by the previous cycle and updates that state at the end of the capture cycle. The
violation pulse vector is a register loaded at the end of the capture cycle, so a
violation on the pins in cycle *t* is on ``violation_pulse`` in cycle *t + 2*.

The **event cycle** of anything the monitor reports (capture register, record) is the
capture cycle: one more than the cycle in which the core drove the pins.

============  ===================  ==================================================
cycle         core                 monitor
============  ===================  ==================================================
t             drives pins          --
t + 1         --                   capture stage: checks run, state updates at the end
t + 2         --                   ``violation_pulse``, ``trigger``; packer writes the
                                   record of cycle t + 1
t + 3         --                   the record is on ``m_axis_tdata`` at the earliest
============  ===================  ==================================================

Timebase
========

``cycle_count`` (``apron_timebase``) is the 64-bit absolute time of the capture cycle. It
feeds exactly three things: the START record's absolute event cycle, CAP_CYCLE (its value
in the trigger cycle) and CYCLE_LO/_HI (its value in the read cycle).

============  ==============================================================================
EXT_TIMEBASE  ``cycle_count`` in cycle *c* (cycle 0 is the first cycle after reset)
============  ==============================================================================
0             *c*: a counter, reset to 0, +1 every cycle; ``ts_value`` is unused
1             ``ts_value`` of cycle *c* - 1: a capture-stage register like the tap pins
              (``cap_ts_value``), loaded in every cycle including reset cycles and not
              reset; in cycle 0 it holds ``ts_value`` of the last reset cycle
============  ==============================================================================

With EXT_TIMEBASE = 1 the absolute time of an event is therefore the shared time at which
the core drove its pins. DELTA, EXTENSION, MARKER and END counts are counts of the
monitor's own cycles at both settings, so the START cycle plus the deltas stays on the
shared axis as long as ``ts_value`` steps by one a cycle.

**Step check** (EXT_TIMEBASE = 1). Let *s(c)* be ``cycle_count`` in cycle *c*. For every
*c* >= 1, if *s(c)* differs from *s(c - 1)* + 1 (modulo 2^64), the sticky bit TS_STEP
(STATUS[6], ``ts_step_err``) is set at the end of cycle *c* and reads 1 from cycle *c* + 1.
Cycle 0 is not checked: a valid bit, reset to 0 and 1 from cycle 1, marks that a previous
sample exists. In pin terms: ``ts_value`` in cycle *t* >= 0 must be ``ts_value`` of cycle
*t* - 1 plus one (cycle -1 being the last reset cycle), and a mismatch on the pins of
cycle *t* sets TS_STEP at the end of cycle *t* + 1. The check runs in every arming state,
OFF included. CTRL[3] CLEAR_TS_STEP (write one for a pulse) clears the bit; a step error
in the cycle of the clear keeps it set. TS_STEP resets to 0 and is always 0 with
EXT_TIMEBASE = 0.

The tap contract
================

===============================  ===========================================================
pins                             meaning in the cycle they are high
===============================  ===========================================================
``tap_fetch_valid``, ``_pc``,     the core fetches the instruction at pc, tagged with its
``_epoch``                       fetch epoch
``tap_decode_fire``, ``_pc``,     one instruction issues: it reads its sources in this cycle
``_instr``, ``_epoch``           and takes a scoreboard slot
``tap_exec_fire``                the oldest in-flight instruction completes and frees its slot
``tap_exec_kill``                qualifies fire: the instruction was on the wrong path and
                                 was dropped
``tap_exec_redirect, _target``   qualifies fire: it mispredicted; fetch must move to target
``tap_wb_en, _rd, _data``        a register-file write; a right-path instruction with a
                                 destination writes in its completion cycle
``tap_dmem_valid, _write``       a data-memory request by the oldest in-flight instruction
``tap_pipe_empty``               at the start of this cycle no instruction is in flight and
                                 no redirect is pending
===============================  ===========================================================

In-cycle order. Within one cycle the monitor applies: the issue (insert) first, then the
completion (remove). A completion therefore applies to the oldest in-flight
instruction *counting one inserted in the same cycle*, so a two-stage core that issues
and completes an instruction in one cycle, from an empty scoreboard, is tracked exactly.
The RAW search of an issuing instruction looks at the entries in flight at the start of
the cycle; it never matches itself.

Load wait. A load issues, makes its data-memory request, and completes (execute fire and
writeback) in its load-wait cycle, one or more cycles later.

In flight. An instruction is in flight from the end of its issue cycle to the end of its
completion cycle. ``tap_pipe_empty`` may be high in a cycle in which an instruction
issues (and, on a two-stage core, completes). Instructions fetched before the last
redirect may still wait to issue at pipe_empty: the front end drops them by their epoch
later in the pipe (they issue with the old epoch and complete with kill), so at
pipe_empty only the fetch side is known to be on the right path.

Instruction width. Every issued instruction is 32 bits (``tap_decode_instr[1:0]`` =
2'b11); compressed instructions are not supported.

Prediction. The front end predicts PC + 4, as in both reference documents, so every
control transfer that leaves the sequential path is an execute redirect.

Traps. An exception shows as the completion, without kill and with no register write, of
the trapping instruction, redirecting to the handler; an interrupt as the redirect to the
handler of an instruction that completes as usual. No violation is raised for an
exception of ECALL, EBREAK, an unknown (illegal) instruction or an instruction without a
destination that is not a BRANCH or JAL, nor for an interrupt taken on an instruction
that is not a BRANCH or JAL. On a stored entry, an exception of an instruction with a
destination raises LOST_WB, and a trap on a BRANCH or JAL raises PCSEQ (rule (d)).

x0. A writeback with ``tap_wb_rd`` = 0 is not a register write and is ignored by every
check. A **register write** is ``tap_wb_en`` with ``tap_wb_rd`` not 0; the test is made
once (``reg_write``, in ``apron_retire``) and used by every check.

Two more inputs are registered in the capture stage like the tap pins:

=====================  ==================================================================
input                  meaning
=====================  ==================================================================
``ts_value[63:0]``     the shared time, stepping by one a cycle; used only with
                       EXT_TIMEBASE = 1 (see Timebase)
``trig_in``            cross-trigger from another block (a watchpoint unit, another
                       monitor, a debugger), usually a one-cycle pulse; every cycle it
                       is high counts (see Cross-trigger); ``cap_trig_in`` resets to 0
=====================  ==================================================================

Top-level order: parameter EXT_TIMEBASE follows FIFO_DEPTH and SB_SPARE follows
EXT_TIMEBASE; inputs ``ts_value`` and ``trig_in``, in that order, follow
``tap_pipe_empty``. Every other port is unchanged.

Arming
======

``apron_arm_ctrl`` holds one of four states (``STATUS.STATE``):

=====  ============  ==========================================================
code   state         meaning
=====  ============  ==========================================================
0      OFF           CTRL.ENABLE is 0; nothing is checked or traced
1      WAIT_EMPTY    enabled, waiting for a capture cycle with pipe_empty
2      ARMED         checking and tracing
3      FROZEN        trace stopped by the post-trigger freeze, checking goes on;
                     left only by disable
=====  ============  ==========================================================

::

               enable=0 (from any state)
        +-------------------------------------------+
        v                                           |
     +-----+ enable=1 +------------+ pipe_empty  +-------+ freeze  +--------+
     | OFF |--------->| WAIT_EMPTY |------------>| ARMED |-------->| FROZEN |
     +-----+          +------------+ & start_ok  +-------+         +--------+

The state register resets to OFF; CTRL.ENABLE resets to 1, so a board checks from the
first program with no software. Transitions happen at the end of a cycle.

* **Arming cycle.** A capture cycle in which the state is WAIT_EMPTY, CTRL.ENABLE is 1,
  ``cap_pipe_empty`` is high and the trace path can take the start record
  (``trace_start_ok``). The state is ARMED from the next cycle.
* **Two notions of an active cycle** (release 1.1; in 1.0 they were one):

  ===================  ==========================================  =====================
  notion               capture cycles                              signal
  ===================  ==========================================  =====================
  *checking-active*    ARMED, FROZEN, and the arming cycle         ``check_active``
  *tracing-active*     ARMED and the arming cycle                  ``trace_active``
  ===================  ==========================================  =====================

  Checking-active cycles are checked: the scoreboard, the monitor epoch, the redirect
  window and the expected PC evaluate and update, and violations are raised, only in
  them. Tracing-active cycles are traced: the packer makes cycle records, and the freeze
  count advances, only in them. Where this specification says *active* without a
  qualifier in the checking sections (scoreboard, violation classes, capture), it means
  checking-active; in the trace sections it means tracing-active. 1.0's active cycle is
  the tracing-active one.
* **Start.** In the arming cycle the packer writes the start record; the scoreboard is
  empty (it is held empty in every cycle that is not checking-active: OFF, and
  WAIT_EMPTY other than the arming cycle), the monitor epoch and the expected PC are not
  yet set.
* **First issue and first retire.** The first issue after arming sets the monitor epoch
  from the fetch side, which at pipe_empty is on the right path, while instructions
  fetched before the last redirect may still wait to issue. When a fetch has been
  captured since reset in a cycle before the issue's capture cycle, the monitor epoch is
  the epoch of the latest such fetch (tracked in every cycle since reset, whatever the
  state) and the path is *decided*. A fetch in the first issue's own cycle does not count
  here, since a two-stage core may already fetch the target of that issue's redirect
  there. The first issue is judged against the monitor epoch like any other: with another
  decode epoch it is wrong-path. The first right-path retire after arming sets the
  expected PC; it is not itself checked for sequence.
* **Undecided path.** When no fetch has been captured since reset (a monitor reset while
  the core's front end waits, as in a debug halt), the path is *undecided* from the first
  issue's cycle until a fetch counted by the table below or a right-path redirect decides
  it, or the session ends (reset, or a cycle that is not checking-active). The *working epoch* is the first
  issue's own decode epoch in its cycle, and the monitor epoch register after it. In each
  undecided cycle, the first issue's own included, that has no execute fire with a
  redirect and without kill (whose same-cycle fetch may be its target), the first row
  that applies sets the epoch in force (in an undecided cycle with such a redirect it is
  the working epoch). The second and third rows apply only until the path is
  *resynchronised*, that is until the first cycle in which one of them moved the epoch:

  ==========================================  ===================  =================
  evidence in the cycle                       epoch in force       path after
  ==========================================  ===================  =================
  a captured fetch                            the fetch's epoch    decided
  an issue whose decode epoch differs from    that decode epoch    resynchronised
  the working epoch (not yet resynchronised)
  a killed completion of a stored entry not   working epoch + 1    resynchronised
  marked wrong-path or of the same-cycle
  insert (``comp_unmarked``; not yet
  resynchronised)
  none of these                               the working epoch    unchanged
  ==========================================  ===================  =================

  When the epoch in force differs from the working epoch (``path_resync``), every stored
  entry, the one completing in the cycle and the spare slots included, becomes
  wrong-path in that cycle; the issuing instruction is judged against the epoch in force.
  A right-path redirect, judged against the working epoch, decides the path as well, and
  moves the epoch to the working epoch + 1. The rows follow from the order in which a
  correct core issues at pipe_empty: zero or more instructions of the epoch before the
  last redirect, then instructions of the right epoch, which is that epoch + 1; only
  wrong-path instructions are killed. There is only one old epoch, since fetch and issue
  are in order: everything fetched before the previous redirect's target issued before
  the branch of the last one, so even at EPOCH_W 1 no waiting instruction aliases onto
  the right epoch. Until the path is resynchronised every stored entry
  not marked wrong-path has the working epoch, which is either the old epoch or the right
  one: a younger issue of another epoch then carries the right epoch, and a kill shows
  that the working epoch is the old one, so either marks all of them at once. From then
  on the epoch in force is the right one, and an old-epoch instruction still waiting
  behind (a correct core may hold several) is judged wrong-path against it; only the
  fetch side can still move it, and a right-path redirect still decides the path. On a faulty core the table can misjudge: a right-path
  instruction killed before the path is resynchronised raises no PCSEQ and moves the
  epoch to the wrong side until the next fetch (the entries then in flight stay
  wrong-path), and a wrong-path instruction completed without kill before any evidence
  is taken as right-path.
* **Disable.** CTRL.ENABLE = 0 moves any state to OFF at the end of the cycle. A cycle in
  which the state is ARMED (or FROZEN) is tracing-active (or checking-active) even if
  ENABLE has just been cleared. If the state was ARMED the session ends: the first cycle
  that is not tracing-active is the *end cycle*, and the packer writes the end record
  (reason disable) for it. A disable out of FROZEN writes no record: that session ended
  at the freeze.
* **Re-enable** goes to WAIT_EMPTY and arms again at the next pipe_empty capture cycle,
  with a new start record. Everything the checkers hold (scoreboard, epoch, window,
  expected PC) starts afresh; capture, sticky bits and counters are kept.
* **Trace idle.** ``trace_start_ok`` is low while an end record or a drop marker is still
  waiting to be written, and while the FIFO is full (its level is FIFO_DEPTH + 1, from
  registers only, so that the stream's tready never reaches the checking path).
  Arming waits for it, so a session never starts without its start record.
* **Freeze.** With MODE.FREEZE_EN = 1, a *freeze trigger* in tracing-active capture cycle
  *t* (``freeze_trigger``: the violation trigger, i.e. the first enabled violation, or a
  cross-trigger, see "Violation capture") starts the freeze count if none is running yet
  in the session. It leaves MODE.POST_COUNT more tracing-active cycles: the last
  tracing-active cycle is *t* + POST_COUNT and the state is FROZEN from the cycle after,
  which is the end cycle of the session (end record, reason freeze; IRQ_STATUS.FROZEN
  set). A disable in force in the last tracing-active cycle wins: the session ends by
  disable (END reason 1) and IRQ_STATUS.FROZEN is not set. A later freeze trigger does
  not move the freeze point; a violation trigger and a cross-trigger in the same cycle are
  one freeze trigger. FROZEN is left only by disable.
* **FROZEN stops the trace, not the checker** (release 1.1). From the end cycle of the
  freeze the packer writes the END record (reason freeze) and nothing after it until
  disable, as in 1.0 (a drop marker still waiting goes before the END, as always). Every
  FROZEN cycle is checking-active, exactly as an ARMED cycle: the scoreboard keeps
  inserting, removing, marking wrong-path entries and counting in flight (overrun, RAW
  pause, gap and fallback included), the monitor epoch keeps following right-path
  redirects, the redirect window keeps opening and closing, and the expected PC keeps
  following retires, so the checks in FROZEN are exactly those the same pins would get in
  ARMED. Violation pulses, sticky bits, class counters, the first capture, ``trigger``,
  the cross-trigger and the interrupt behave as in ARMED (see "Violation capture"); a
  freeze trigger in FROZEN has no effect on the state, the trace or IRQ_STATUS.FROZEN.
  The RETIRED counter goes on counting. Disable leaves FROZEN for OFF; the checkers then
  start afresh at the next arming.
* **Monitor reset** (``rst_n`` low) clears every control state, the FIFO and the stream;
  the monitor arms again at the next pipe_empty after reset.

Decode
======

``apron_rv_decode`` is combinational. An instruction is *known* when it is a base
RV32I instruction (or, at XLEN = 64, RV64I) with legal fields and every register index
its format uses is below NREGS. Unknown instructions take a slot with no sources and no
destination and are not checked beyond slot accounting.

============  ============================================  ===========  =====  =====  ======
opcode        legal encodings                               kind         rs1    rs2    rd
============  ============================================  ===========  =====  =====  ======
LUI           any                                           OTHER        --     --     yes
AUIPC         any                                           OTHER        --     --     yes
JAL           any                                           JAL          --     --     yes
JALR          funct3 = 000                                  JALR         yes    --     yes
BRANCH        funct3 000 001 100 101 110 111                BRANCH       yes    yes    --
LOAD          funct3 000 001 010 100 101; at 64 also        LOAD         yes    --     yes
              011 (LD) and 110 (LWU)
STORE         funct3 000 001 010; at 64 also 011 (SD)       STORE        yes    yes    --
OP-IMM        funct3 001: imm[11:5] = 0 (RV32),             OTHER        yes    --     yes
              imm[11:6] = 0 (RV64); funct3 101:
              imm[11:5] in {0, 0100000} (RV32),
              imm[11:6] in {0, 010000} (RV64); others any
OP            funct7 0 with any funct3; funct7 0100000      OTHER        yes    yes    yes
              with funct3 000 or 101
OP-IMM-32     XLEN 64 only: funct3 000; 001 with            OTHER        yes    --     yes
              funct7 0; 101 with funct7 0 or 0100000
OP-32         XLEN 64 only: funct3 000 or 101 with          OTHER        yes    yes    yes
              funct7 0 or 0100000; 001 with funct7 0
MISC-MEM      funct3 = 000 (FENCE; other fields ignored)    OTHER        --     --     --
SYSTEM        exactly 0x00000073 (ECALL) or 0x00100073      SYSTEM       --     --     --
              (EBREAK)
============  ============================================  ===========  =====  =====  ======

Everything else is unknown (kind UNKNOWN), including CSR instructions, FENCE.I and all
of the M, A, F and D extensions. A destination of x0 is no destination
(``dec_rd_used`` = 0). A source of x0 is reported as used but never matches.

Kinds (3 bits): OTHER 0, LOAD 1, STORE 2, BRANCH 3, JAL 4, JALR 5, SYSTEM 6, UNKNOWN 7.
``dec_offset`` (21 bits, sign-extended) is the B-type immediate for BRANCH and the J-type
immediate for JAL, zero otherwise.

The shadow scoreboard
=====================

Entries hold pc, instr, destination (index and valid), kind, the wrong-path bit and the
*static target*, in issue order. The static target is computed once, at issue, from the
issuing instruction: ``pc + dec_offset`` (sign-extended, modulo 2^XLEN) and a bit
"``dec_offset`` is 4". A completing stored entry only compares them; a same-cycle insert
that completes takes the values of the issue path directly.

The scoreboard stores up to SB_SIZE + SB_SPARE entries (the *slots*). SB_SIZE is the
depth the core is allowed: more than SB_SIZE in flight is an overrun. The SB_SPARE
*spare slots* beyond it store the instructions of an overrun, so that every check but
RAW keeps running on them. An in-flight count (8 bits, saturating at 255; an issue and a
completion in one cycle leave it unchanged) counts stored and untracked instructions
alike. All of this section happens in checking-active cycles (ARMED, FROZEN, the arming
cycle); in every other cycle the scoreboard is held empty, with the count, the RAW pause,
the gap and the fallback at zero.

* **Insert** on every issue, known or not, with or without a destination, unless the
  fallback is on at the start of the cycle or the issue finds all slots full (see Gap).
* **Remove** on every execute fire, killed or not: the completion applies to the oldest
  in-flight instruction counting a same-cycle insert, which is the oldest stored entry
  unless a gap is ahead of every stored entry (see Gap). A tracked completion in the cycle
  of an issue frees its slot before the issue is placed.
* **Search.** For each used source of the issuing instruction with a nonzero index, every
  stored entry with a destination equal to it blocks, spare slots and wrong-path entries
  included, subject to the bypass rule for the entry completing in the same cycle:

  ========  =================================================  ============================
  BYPASS    a producer completing in the issue cycle           stands for
  ========  =================================================  ============================
  0         still blocks                                       register file read before
                                                               write; the lab's scoreboard
  1         does not block unless it is a load                 execute result bypassed
  2         does not block                                     execute and load-wait
                                                               results bypassed
  ========  =================================================  ============================

  A blocking match is a **RAW** violation, raised on every issue (right or wrong path)
  unless RAW is paused at the start of the cycle. (The spare slots hold entries only
  while RAW is paused: the in-flight count cannot pass SB_SIZE without an overrun. The
  search covers them all the same.)
* **Wrong path.** An entry is wrong-path if its decode epoch differs from the monitor epoch
  at issue (the first issue of a session included, see Arming), or if a right-path instruction
  older than it redirects while it is in flight. A right-path redirect in a cycle marks
  every remaining stored entry, spare slots included, and an instruction issuing in the
  same cycle that is not itself the redirecting one, as wrong-path. The positional rule
  keeps the judgement exact when EPOCH_W aliases. While the path is undecided after a
  reset, ``path_resync`` marks every stored entry wrong-path in the same way, the one
  completing in that cycle included (see Arming).
* **Right-path redirect** (``rp_redirect``): an execute fire with redirect and without kill
  whose completing instruction is a stored right-path entry or an untracked instruction.
  A redirect from a wrong-path entry without kill is not followed (see PC sequence).
* **Tracked right-path completion** (``comp_right``): a completion of a stored entry (or
  the same-cycle insert) whose wrong-path bit is 0, killed or not. It is decided once, in
  the scoreboard; the retire unit (LOST_WB) and the redirect checker (PC sequence, expected
  PC) take this one signal and qualify it with the kill pin only.
* **Overrun.** An issue that leaves more than SB_SIZE instructions in flight at the end of
  the cycle is an **overrun** violation: in flight at the start plus one, minus one if the
  cycle has a completion, above SB_SIZE (in flight SB_SIZE at the start and no completion,
  or more than SB_SIZE at the start with or without one; at the saturated 255 every issue
  overruns). It is raised on *every* such issue, with a gap open or in the fallback too:
  each one is the core issuing into a full scoreboard again (release 1.1; 1.0 raised no
  overrun in its untracked mode).
* **RAW pause.** The first overrun pauses RAW checking from the next cycle (the
  overrunning issue itself is still searched) until the in-flight count is zero at the end
  of a cycle. STATUS.RAW_PAUSED (``raw_paused``) shows the pause live.
* **Spare slots.** An overrunning issue that finds a free slot is stored like any other
  entry. Every other check runs on stored entries exactly, wherever they sit: stale
  register and memory writes, orphan and lost writeback, static targets, the PC sequence
  and retire records with their real pc and instr.
* **Gap.** An issue is judged against the scoreboard as the cycle's completion leaves it:
  a tracked completion frees a slot, an untracked one shortens the gap, both before the
  issue is placed. The issues that find all SB_SIZE + SB_SPARE slots full are not stored;
  while they stay contiguous in the in-order stream they form one *gap*, kept as a *gap
  count* (untracked instructions in flight, 8 bits) and its position (every stored entry
  is either older or younger than the gap). Such an issue is always also an overrun.

  ==========================================================  ===============================
  issue that finds all slots full                             effect
  ==========================================================  ===============================
  no gap open (the gap count is zero after the completion)    starts a gap: gap count 1, every
                                                              stored entry older than it
  a gap open and no stored entry younger than it              joins it: gap count + 1
  a gap open and a stored entry younger than it (it would     the *fallback* (1.0's untracked
  start a second gap)                                         mode, below)
  ==========================================================  ===============================

  An issue that finds a free slot is stored as always, behind the gap if one is open:
  younger than it. Completions follow the in-order stream: they remove the stored entries
  older than the gap first, then are *untracked* while the gap count is nonzero (each
  lowers it by one), then remove the stored entries younger than the gap. Once the gap
  count is zero, tracking is exact again: every instruction in flight is stored. An issue
  at the saturated in-flight count of 255 is counted neither in flight nor in the gap (it
  never starts or joins one), so outside the fallback the gap count plus the stored
  entries is the in-flight count; such an issue still starts the fallback when a stored
  entry is younger than the gap. (The gap count never passes 255 - SB_SIZE - SB_SPARE, so
  at 255 outside the fallback every slot is full: an issue there finds a free slot only
  through a tracked completion in its own cycle, is stored, and leaves the count at 255.
  Nothing but the RAW pause and the fallback is cleared when the count reaches zero: the
  gap and the slots are empty by then.)
* **Fallback.** An issue that would start a second gap starts the fallback, release 1.0's
  untracked mode: that instruction and every later issue are counted in flight but stored
  nowhere, not even in the gap, until the in-flight count returns to zero at the end of a
  cycle. The open gap drains as above; the fallback's instructions are younger than every
  stored entry, so they complete, untracked, once the gap count is zero and no stored
  entry is left.
* **Untracked completions** (the gap's and the fallback's). STATUS.UNTRACKED
  (``untracked_mode``) is 1 while the gap count is nonzero or the fallback is on; RAW is
  paused throughout (a gap exists only after an overrun). These checks do not run on
  untracked completions and are listed so: RAW (paused), stale register write, orphan
  destination compare (a writeback with an untracked completion is accepted), lost
  writeback (the destination is unknown), static target. An untracked completion without
  kill is taken as right-path: its retire record carries the expected PC and instr 0
  (unknown) and the untracked flag, and a redirect from it is followed (it marks every
  stored entry, all younger, wrong-path). Stale memory write is not checked while the
  oldest in-flight instruction is untracked (the gap at the head, or only the fallback's
  instructions left).
* **Underrun.** An execute fire with nothing in flight and no issue in the same cycle
  removes nothing and is reported in the overrun class with the UNDERRUN sub-code (a
  duplicated completion).

Worked example (SB_SIZE 1, SB_SPARE 1: two slots; "older | gap | younger" after the cycle):

=====  =====  ==========  =========  ========  =======================  ========  ===========
cycle  issue  completion  in flight  overrun   slots: older | gap |     fallback  RAW_PAUSED,
                          after                younger                            UNTRACKED
=====  =====  ==========  =========  ========  =======================  ========  ===========
1      I1     --          1          --        I1 | -- | --             0         0, 0
2      I2     --          2          yes       I1 I2 | -- | --          0         1, 0
3      I3     --          3          yes       I1 I2 | 1 (I3) | --      0         1, 1
4      I4     --          4          yes       I1 I2 | 2 (I3 I4) | --   0         1, 1
5      I5     I1 tracked  4          yes       I2 | 2 | I5              0         1, 1
6      I6     --          5          yes       I2 | 2 | I5              1         1, 1
7      --     I2 tracked  4          --        -- | 2 | I5              1         1, 1
8      --     I3 untr.    3          --        -- | 1 | I5              1         1, 1
9      --     I4 untr.    2          --        -- | -- | I5             1         1, 1
10     --     I5 tracked  1          --        -- | -- | --             1         1, 1
11     --     I6 untr.    0          --        -- | -- | --             0         0, 0
=====  =====  ==========  =========  ========  =======================  ========  ===========

I2 is searched for RAW (the pause starts after it); I3 finds both slots full with no gap
and starts one; I4 joins it; I5 finds the slot that I1's completion frees and is stored
behind the gap, with its real pc and instr and every check but RAW; I6 finds the slots
full with I5 younger than the gap and starts the fallback. Without I6 the gap would have
closed at cycle 9 and every check would have run on the rest of the stream.

**SB_SPARE = 0 and release 1.0.** No spare slot exists, so every issue beyond SB_SIZE in
flight finds the slots full. Up to the first overrun the scoreboard is 1.0's exactly, and
RAW_PAUSED spans exactly 1.0's untracked mode (the first overrun to in-flight zero). After
an overrun it is no longer 1.0's: 1.0 stored nothing until the drain, while 1.1 puts the
overrunning instructions in a gap and stores every later issue that finds a free slot
(the slot that a completion older than the gap freed), so fewer completions are
untracked; and OVERRUN is raised on every issue that leaves more than SB_SIZE in flight,
where 1.0 raised it once. A run with no overrun is 1.0's in every cycle.

Violation classes
=================

The class vector is eight bits, all used.

===  ===============  ======================================================  ==================
bit  class            raised in a checking-active capture cycle when          pc / instr reported
===  ===============  ======================================================  ==================
0    RAW              an issue's source matches a blocking in-flight entry    issuing instruction
1    STALE_REG        writeback with a completion of a stored wrong-path      completing entry
                      entry
2    STALE_MEM        memory request with write while the oldest in-flight    oldest entry
                      instruction is a stored wrong-path entry (a
                      same-cycle insert counts as oldest when nothing else
                      is in flight)
3    REDIRECT         see the redirect window below                           redirecting instr.
4    PCSEQ            see the PC sequence below                               completing entry
5    ORPHAN           register write with no completion, with an underrun     completing entry;
                      fire, or with a stored completing entry that has no     else expected PC
                      destination or another one than ``tap_wb_rd``; a        and instr 0
                      write in the completion of an untracked instruction
                      or of a stored UNKNOWN one (destination not decoded)
                      is accepted
6    OVERRUN          an overrun issue (every issue that leaves more than     issuing instr.; for
                      SB_SIZE in flight), or an underrun (sub-code            underrun expected
                      UNDERRUN)                                               PC and instr 0
7    LOST_WB          a stored right-path entry with a destination            completing entry
                      completes without kill, with no register write in
                      that cycle
===  ===============  ======================================================  ==================

"Completing entry" and "expected PC and instr 0" are one signal pair, ``ev_pc`` /
``ev_instr`` of ``apron_retire``: the stored entry (or same-cycle insert) when the
completion is tracked, else, for an untracked completion or a cycle without a completion
(no fire, or an underrun fire), the expected PC and instr 0. The substitution is made
there only; every other unit takes ``ev_pc`` / ``ev_instr``. A stored entry in a spare
slot is tracked: it reports its own pc and instr.

Lost writeback. LOST_WB is the dual of ORPHAN: it is raised when ``comp_right`` (a
tracked right-path completion) and ``comp_dst_valid`` (a destination other than x0),
without kill, and ``reg_write`` is 0. A register write to another rd in that cycle is
ORPHAN, not LOST_WB, so the two are never raised together; a writeback with rd = 0 is no
register write, so it leaves the entry's write lost. A same-cycle insert that completes
counts as stored. Untracked completions (destination unknown), killed completions and
wrong-path completions are not checked.

Stale register and stale memory writes are the two halves of the stale-epoch class.

Redirect window. A right-path redirect in capture cycle *R* opens a window over cycles
*R* .. *R* + REDIRECT_LAT, with the target and the new epoch (monitor epoch + 1, modulo
2^EPOCH_W). In that window fetches with another epoch are ignored; the first fetch with
the new epoch closes it, and raises REDIRECT if its pc is not the target. If cycle
*R* + REDIRECT_LAT ends with the window still open, REDIRECT is raised in that cycle. The
offending pins of a late fetch are therefore those of the window's last cycle, and a core
that is right but two cycles slow on every branch is flagged on every branch. A new
right-path redirect while a window is open raises REDIRECT for the open one (unless it
closes in that cycle) and opens a new one. The window keeps running in FROZEN and is
cleared in cycles that are not checking-active.

PC sequence. The expected PC is set by the first right-path retire after arming and then
follows every right-path retire: its target if it redirects, else pc + 4. PCSEQ is raised
by a completion, in an active cycle, when:

* (a) a stored right-path entry (``comp_right``) completes without kill and its pc is
  not the expected PC (the expected PC then resynchronises to this instruction's
  successor);
* (b) a stored right-path entry (``comp_right``) completes with kill: a skipped retire
  (the expected PC moves to its pc + 4);
* (c) a stored wrong-path entry completes without kill: a wrong-path instruction retired
  (the expected PC is unchanged);
* (d) a stored right-path BRANCH or JAL (``comp_right``, without kill) redirects to a
  target other than pc + ``dec_offset``;
* (e) a stored right-path JAL (``comp_right``, without kill) completes without redirect
  although its offset is not 4.

Killed completions of wrong-path entries do not count as retires. Untracked completions
without kill take the expected PC as their pc and advance it (target or + 4); with kill
they are taken as wrong-path and leave the expected PC unchanged. JALR targets are not
checked.

Priority. All classes raised in a cycle are reported together in the pulse vector, the
sticky bits, the counters and the record. The capture and the violation record take the
pc and instr of the lowest-numbered class raised in that cycle (so LOST_WB, bit 7, comes
last).

Timing. Every class is raised in the capture cycle of the offending pins and is on
``violation_pulse`` in the next cycle: two cycles after the pins.

Violation capture, interrupt and trigger
========================================

* MODE.CLASS_EN masks classes before anything else: a masked class is not pulsed, not
  captured, not counted, not sticky and not recorded. The RAW pause, the gap and the
  fallback start whatever the mask.
* **In FROZEN** (release 1.1) everything in this section behaves as in ARMED: every
  FROZEN cycle is checking-active. Violations are pulsed, made sticky and counted; the
  first capture is taken if CAPTURE_VALID is 0 (after a CLEAR_CAPTURE, or when the freeze
  came from a cross-trigger), and otherwise the capture keeps the first violation; a
  violation trigger pulses ``trigger`` and sets IRQ_STATUS.VIOLATION; a cross-trigger sets
  IRQ_STATUS.TRIG_IN. Neither moves the freeze point nor writes a record.
* ``violation_pulse[7:0]`` is the masked class vector of the previous capture cycle.
* **First capture.** In the first cycle with an enabled violation while CAPTURE_VALID is 0,
  the capture registers take the event cycle (``cycle_count`` in that cycle), the pc and
  instr by priority, the masked class vector and the UNDERRUN sub-code, and CAPTURE_VALID
  is set. They hold until
  CTRL.CLEAR_CAPTURE, which zeroes them; a violation in the cycle of that clear, while a
  capture is still held, is not captured. That cycle is the *violation trigger*:
  ``trigger`` pulses in the next cycle, IRQ_STATUS.VIOLATION is set, and it is a freeze
  trigger (see "Arming").
* **Cross-trigger.** A *cross-trigger* is a checking-active capture cycle with
  ``cap_trig_in`` = 1 and MODE.TRIG_IN_EN = 1. It is a freeze trigger exactly as the violation trigger is (when
  FREEZE_EN, and only if no freeze count is running: same POST_COUNT, FROZEN state, END
  record with reason freeze and IRQ_STATUS.FROZEN), and it sets IRQ_STATUS.TRIG_IN whatever
  FREEZE_EN is. It never writes the capture registers, never sets CAPTURE_VALID and never
  pulses ``trigger``, which stays the violation trigger alone, so that two monitors wired
  ``trigger`` to ``trig_in`` cannot echo a trigger back and forth. In cycles that are not
  checking-active (OFF, WAIT_EMPTY other than the arming cycle) and with TRIG_IN_EN = 0,
  ``trig_in`` is ignored completely. In FROZEN it sets IRQ_STATUS.TRIG_IN only (1.0
  ignored it there).
* **Sticky bits** (STICKY, write one to clear) and **per-class counters** (32 bits,
  saturating; cleared by CTRL.CLEAR_COUNTERS) take every enabled violation.
* **Interrupt.** IRQ_STATUS bits VIOLATION (violation trigger), OVERFLOW (a record
  dropped), FROZEN (freeze) and TRIG_IN (cross-trigger) are set by their events and
  cleared by writing one; an event in the cycle of its clear keeps the bit set. ``irq``
  is a register loaded with the OR of the bits of IRQ_STATUS AND IRQ_ENABLE, so it rises
  one cycle after the status bit it reflects.

Register map
============

AXI4-Lite, 32-bit data, 12-bit address (4 KiB window), ``addr[1:0]`` ignored, PROT
ignored. RO read-only, RW read-write, W1C write one to clear, W1P write one for a pulse
(reads 0).

======  ==============  ======  ============  ======================================================
offset  name            access  reset         fields
======  ==============  ======  ============  ======================================================
0x000   ID              RO      0x41505254    "APRT"
0x004   VERSION         RO      0x00010100    1.1.0 ([23:16] major, [15:8] minor, [7:0] patch)
0x008   PARAM           RO      parameters    the parameter word above
0x010   CTRL            RW      0x00000001    [0] ENABLE; [1] CLEAR_CAPTURE (W1P);
                                              [2] CLEAR_COUNTERS (W1P); [3] CLEAR_TS_STEP (W1P)
0x014   MODE            RW      0x000002FF    [7:0] CLASS_EN; [8] TRACE_KILLED; [9] VIOL_RECORDS;
                                              [10] FREEZE_EN; [11] TRIG_IN_EN;
                                              [15:12] PACKET_LOG2; [31:16] POST_COUNT.
                                              Writable only while ENABLE = 0
0x018   STATUS          RO      --            [1:0] STATE; [2] RAW_PAUSED (live); [3] OVERRUN
                                              (STICKY[6]: enabled overruns and underruns;
                                              cleared through STICKY); [4] OVERFLOW (drops not
                                              yet reported by a marker); [5] CAPTURE_VALID;
                                              [6] TS_STEP (sticky); [7] UNTRACKED (live,
                                              release 1.1: gap count nonzero or fallback);
                                              [13:8] FIFO_LEVEL (0 .. FIFO_DEPTH + 1);
                                              [23:16] INFLIGHT
0x020   IRQ_ENABLE      RW      0             [0] VIOLATION; [1] OVERFLOW; [2] FROZEN;
                                              [3] TRIG_IN
0x024   IRQ_STATUS      W1C     0             as IRQ_ENABLE
0x030   CAP_CYCLE_LO    RO      0             capture event cycle [31:0]
0x034   CAP_CYCLE_HI    RO      0             [63:32] (snapshot)
0x038   CAP_PC_LO       RO      0             capture pc [31:0]
0x03C   CAP_PC_HI       RO      0             pc [63:32] at XLEN 64, else 0 (snapshot)
0x040   CAP_INSTR       RO      0             capture instr
0x044   CAP_CLASS       RO      0             [7:0] class vector; [8] UNDERRUN
0x050   STICKY          W1C     0             [7:0] classes; [8] UNDERRUN
0x060   CLASS_COUNT0-7  RO      0             0x060 + 4 x class: violations of that class
                                              (CLASS_COUNT7, LOST_WB, at 0x07C)
0x080   CYCLE_LO / _HI  RO      --            ``cycle_count`` (0x084 high half, snapshot)
0x088   RETIRED_LO/_HI  RO      0             retire events (completions without kill in
                                              checking-active cycles, FROZEN included)
0x090   DROPPED_LO/_HI  RO      0             records dropped
0x098   RECORDS_LO/_HI  RO      0             records written to the FIFO
======  ==============  ======  ============  ======================================================

Every MODE bit is writable (while ENABLE = 0). Bits of a register not named above read 0
and ignore writes. Capture registers reset to zero. CLEAR_COUNTERS clears CLASS_COUNT, RETIRED, DROPPED and
RECORDS, never CYCLE. An event in the same cycle as its clear is kept: a status or sticky
bit stays set, and a counter reads 1.

Bus errors (SLVERR, ``resp`` = 2'b10; OKAY is 2'b00):

* an unmapped address, read or write: no side effect; read data zero;
* a write to MODE while CTRL.ENABLE is 1: MODE unchanged;
* a write to a read-only register: no side effect.

Protocol. AW and W are each taken into a holding register (AWREADY is high while no
address is held, WREADY while no data is held), in either order or together. The write
is performed in the first cycle with both held and no response waiting; the register
changes at the end of that cycle, when BVALID rises, so the new value is in force from
the first cycle BVALID is high. BVALID and BRESP hold until BREADY. ARREADY is high while
no read response is waiting; the read is performed in the AR handshake cycle and RVALID,
RDATA and RRESP rise at the end of it and hold until RREADY. WSTRB selects bytes; a
write with no strobe is performed (and may still get SLVERR) but changes no byte.

64-bit registers. Each of CAP_CYCLE, CAP_PC, CYCLE, RETIRED, DROPPED and RECORDS has its
own snapshot: a read of the low half returns the live low half and stores the live high
half; a read of the high half returns the stored value (zero after reset).

Trace records
=============

Every record is one beat of TDATA_WIDTH bits. The layout is the same at both widths
(TDATA_WIDTH 128 and 256):

================================  ============================================
bits                              field
================================  ============================================
[3:0]                             TYPE
[11:4]                            CLASS (masked class vector of the event cycle,
                                  eight bits, LOST_WB in [11])
[12]                              UNDERRUN
[13]                              WB: a register write with this completion
[14]                              REDIRECT (fire with redirect and without kill)
[15]                              UNTRACKED
[31:16]                           DELTA: event cycles since the previous written
                                  record; DELTA_MAX = 65535
[63:32]                           INSTR
[64 +: XLEN]                      PC
[64 + XLEN +: XLEN]               WB DATA (zero without WB)
above 64 + 2 x XLEN               zero
================================  ============================================

=====  ===========  ===================================================================
TYPE   record       contents (fields not named are zero)
=====  ===========  ===================================================================
1      START        [7:4] fetch epoch on the tap in the arming cycle; [63:32] parameter
                    word (so SB_SPARE is in [56:53]); [127:64] absolute event cycle of
                    the arming cycle (``cycle_count`` in it, see Timebase)
2      RETIRE       a completion without kill: all header fields, INSTR, PC, WB DATA
3      KILLED       a completion with kill, when MODE.TRACE_KILLED: as RETIRE
4      VIOLATION    a cycle with an enabled violation and no RETIRE or KILLED record,
                    when MODE.VIOL_RECORDS: DELTA, CLASS, UNDERRUN, offender INSTR, PC
5      EXTENSION    DELTA = DELTA_MAX, in a cycle whose elapsed count reached DELTA_MAX
                    with no other record and no drops waiting
6      MARKER       [63:32] count of dropped records (saturating at 2^32 - 1), counting
                    the record it displaces; [127:64] elapsed event cycles since the last
                    written record
7      END          [7:4] reason (1 disable, 2 freeze); [127:64] elapsed event cycles
                    since the last written record; always with tlast
8      SOURCE       written only by the trace funnel (``apron_funnel``), never by the
                    monitor; its fields are given in the trace funnel's specification
15     MALFORMED    written only by the trace funnel, in place of the type of a record
                    it found malformed; never by the monitor
=====  ===========  ===================================================================

START and END keep their 4-bit epoch or reason in [7:4] (the low half of the CLASS
field). The monitor never writes type 0 and types 8 to 15. Violations ride on the RETIRE or
KILLED record of their cycle.

Record rules
------------

The packer is one stage behind the capture stage: in cycle *P* it handles the event
cycle *E* = *P* - 1 (the start record alone is written in the arming cycle itself). Let
*elapsed* be *E* minus the event cycle of the last written record.

1. In a tracing-active event cycle (ARMED or the arming cycle, never FROZEN) the *cycle
   record* is, in order of choice: RETIRE; KILLED
   (if TRACE_KILLED); VIOLATION (if VIOL_RECORDS and the masked vector is nonzero);
   EXTENSION (if *elapsed* = DELTA_MAX and no drops are waiting). At most one.
2. The FIFO has **room** in a cycle when its level at the start of the cycle is below
   FIFO_DEPTH + 1. Room is decided from registers only: ``m_axis_tready`` reaches neither
   this decision nor any record written.
3. No drops waiting: a cycle record is written if there is room, with DELTA = *elapsed*;
   otherwise it is dropped, counted (DROPPED, IRQ OVERFLOW), and drops are now waiting.
4. Drops waiting: in the first cycle with room the MARKER is written instead of that
   cycle's record, with count = drops + 1 if there was a cycle record (it is displaced and
   counted), else drops; elapsed as defined. Without room, a cycle record is dropped and
   counted. Markers never chain.
5. The END record belongs to the end cycle. It is never dropped: it waits for a cycle
   with room and no drops waiting (the marker goes first), with elapsed up to that cycle.
6. A written record's event cycle becomes the last written one. Hence the start cycle plus
   the DELTA of every later RETIRE, KILLED, VIOLATION and EXTENSION record and the elapsed
   count of every MARKER and END equals each record's event cycle exactly, through drops
   and saturation alike.

Worked example (DELTA_MAX = 65535). The start record is at event cycle 100 and a retire
at cycle 200 is written with DELTA 100; then the core stalls. With room, event cycle
200 + 65535 = 65735 reaches DELTA_MAX with no record and an EXTENSION is written with
DELTA 65535. Now let the FIFO be full and tready low from cycle 65730 instead: the
EXTENSION of cycle 65735 finds no room and is dropped (drops = 1), and so is a retire at
65740 (drops = 2). Tready rises and the first cycle with room is event cycle 65800,
which has a retire: the MARKER is written in its place with count 3 and elapsed
65800 - 200 = 65600. The sum 100 + 100 + 65600 = 65800 is the marker's event cycle,
and the next record's DELTA counts from 65800.

Stream packets. Records of a session are numbered from 0 (the start record) in the
order written, markers and END included; a dropped record takes no number. With
MODE.PACKET_LOG2 = *n* > 0, record *k* carries tlast when (*k* + 1) is a multiple of
2^*n*. The END record always carries tlast. A marker or end record written after its session
ended uses MODE.PACKET_LOG2 as it is when written. A monitor reset ends a stream without
tlast.

FIFO and stream
---------------

``apron_sync_fifo`` holds FIFO_DEPTH + 1 entries of TDATA_WIDTH + 1 bits (the record
and its tlast) in ``apron_ram_1r1w``, the only storage array of the design (flops on
sky130hd by design, 33 x 257 bits at the largest configuration; the scoreboard's few
slots are registers, since every slot is searched in parallel). Pointers and level
reset; storage does not. Room and ``full`` come from the level register alone: room is
level < FIFO_DEPTH + 1, ``full`` is level = FIFO_DEPTH + 1, and a full FIFO takes no write
even in a cycle in which it is read. The extra entry pays for that: it is the slack that
a room decided from the read side would otherwise give. When the FIFO is empty and the
output register loads in the same cycle, the record written passes straight to the
output register (write-through) and the level stays zero. FIFO_LEVEL in STATUS is this
level, 0 .. FIFO_DEPTH + 1 (the output register not counted).

``apron_axis_master`` is a register slice: ``m_axis_tvalid``, ``m_axis_tdata`` and
``m_axis_tlast`` are registers; it loads when ``!tvalid || tready``; tvalid never waits
for tready; the payload is stable while tvalid is high and tready low.

Capacity: FIFO_DEPTH + 1 records plus the output register. With tready high the stream
sustains one record every cycle, with the FIFO empty (write-through), and also after a
burst has left records in the FIFO: the level then stays constant, one in and one out a
cycle. From such a steady stream (FIFO empty, output register loaded), a tready-low
burst of FIFO_DEPTH cycles at one record a cycle leaves the level at FIFO_DEPTH and loses
nothing, and the record of the next cycle still finds room whatever tready does. A
tready-low burst of FIFO_DEPTH + 1 cycles at one record a cycle fills the FIFO (level
FIFO_DEPTH + 1) and loses nothing; the record of the next cycle is the first drop, with
tready still low and equally with tready high in that cycle, since room is judged from
the level at the start of the cycle. Latency: a record of event
cycle *E* is written in *E* + 1 and is on the stream from *E* + 2 at the earliest; the
start record of arming cycle *T* from *T* + 1.

Unit interfaces
===============

Port names are those of the instances in ``rtl/apron_trace.v``. All flags below are
combinational in the capture cycle unless marked *reg*; every unit that holds state has
``clk`` and ``rst_n``. Vectors of classes are eight bits, class 0 in bit 0; the interrupt
vectors are four bits (VIOLATION, OVERFLOW, FROZEN, TRIG_IN from bit 0).

Capture and arming
------------------

``apron_tap_capture`` (XLEN, EPOCH_W): ``cap_<pin>`` is ``tap_<pin>`` delayed one cycle,
and ``cap_trig_in`` is ``trig_in`` delayed one cycle. Valid, fire, enable and pipe_empty
bits and ``cap_trig_in`` reset to 0; pc, instr, data and epoch fields are not reset.
(``ts_value`` is sampled by ``apron_timebase``, see below.)

``apron_arm_ctrl``: inputs ``ctrl_enable``, ``mode_freeze_en``, ``mode_post_count[15:0]``,
``cap_pipe_empty``, ``trace_start_ok``, ``freeze_trigger`` (a freeze trigger in this
cycle, from ``apron_viol_capture``: the violation trigger or a cross-trigger). Outputs
``arm_state`` (*reg*, the state code), ``check_active`` (this capture cycle is
checking-active: ARMED, FROZEN or the arming cycle), ``trace_active`` (new in 1.1: this
capture cycle is tracing-active: ARMED or the arming cycle; 1.0's ``check_active``),
``arm_start`` (this is the arming cycle), ``session_end`` (*reg*: high in the end cycle,
the first cycle after a session that is not tracing-active), ``end_is_freeze`` (with
session_end: the reason is freeze, else disable), ``frozen_event`` (*reg*: high in the
end cycle of a freeze). The freeze count starts when ``trace_active``,
``mode_freeze_en`` and ``freeze_trigger`` are high and no count is running, and counts
tracing-active cycles.

Checking path
-------------

``apron_rv_decode`` (XLEN, NREGS), combinational on ``instr``, one instance, on
``cap_decode_instr``: ``dec_known``, ``dec_kind``, ``dec_rs1/_used``, ``dec_rs2/_used``,
``dec_rd/_used`` (rd_used is 0 for x0 and for unknown instructions; rs used bits are 0
for unknown instructions), ``dec_offset[20:0]``.

``apron_scoreboard`` (XLEN, SB_SIZE, SB_SPARE, BYPASS, EPOCH_W; SB_SPARE new in 1.1,
default 2; the slot vectors are SB_SIZE + SB_SPARE entries wide). Inputs:
``check_active`` (checking-active), the
capture-stage decode pins (``cap_decode_fire/_pc/_instr/_epoch``) and the issue decoder's
outputs (``dec_known``, ``dec_kind``, ``dec_rs1/_used``, ``dec_rs2/_used``,
``dec_rd/_used``, ``dec_offset``), ``cap_exec_fire/_kill/_redirect``, ``mon_epoch`` (the
monitor epoch in force in this cycle, see ``apron_epoch_check``) and ``path_resync``
(every stored entry becomes wrong-path in this cycle: ``comp_wrong`` and ``old_wrong`` of
a stored entry are its bit OR ``path_resync``, and the stored bits are set at the end of
the cycle, as for a right-path redirect). Outputs, all for the current capture cycle:

========================  ===========================================================
signal                    meaning
========================  ===========================================================
``comp_valid``            an active fire applies to an in-flight instruction (stored,
                          same-cycle insert, or untracked); 0 for an underrun
``comp_tracked``          with comp_valid: it is a stored entry (or the same-cycle insert)
``comp_pc/_instr``        that entry's pc and instr (don't care when not tracked)
``comp_kind``             its decoded kind
``comp_dst/_dst_valid``   its destination
``comp_wrong``            its wrong-path bit (0 when untracked)
``comp_unmarked``         the completion is of a stored entry whose stored wrong-path
                          bit is 0, or of the same-cycle insert; from registers and
                          the fire and issue pins only, not from ``mon_epoch``
``comp_right``            new in 1.1: a tracked right-path completion, ``comp_valid``
                          and ``comp_tracked`` and not ``comp_wrong`` (kill not
                          considered); the one such decision of the design
``comp_static_target``    its static target, ``pc + dec_offset`` computed at issue
                          (XLEN bits; for a same-cycle insert the issue-path sum; don't
                          care when not tracked)
``comp_offset_is_4``      its ``dec_offset`` was 4 (don't care when not tracked)
``old_valid``             the oldest in-flight instruction is a stored entry or a
                          same-cycle insert with nothing else in flight (not untracked)
``old_pc/_instr/_wrong``  that entry
``rp_redirect``           right-path redirect in this cycle
``raw_flag``              RAW
``overrun_flag``          overrun issue (every issue that leaves more than SB_SIZE in
                          flight)
``underrun_flag``         underrun fire
``raw_paused``            new in 1.1, *reg*: RAW checking is paused (STATUS.RAW_PAUSED)
``untracked_mode``        *reg*: the gap count is nonzero or the fallback is on
                          (STATUS.UNTRACKED; in 1.0 the untracked mode, which also
                          drove RAW_PAUSED)
``inflight_count``        *reg*: in-flight count, saturating at 255
========================  ===========================================================

Internal state of the scoreboard named for bound checkers and proofs (not ports):
``slot_valid_reg`` and the other ``slot_*_reg`` vectors (slot 0 oldest),
``slot_ahead_reg`` (one bit a slot: the entry is older than the open gap; zero without a
gap), ``gap_count_reg``, ``fallback_reg``, ``raw_paused_reg``, ``inflight_reg``.

``apron_epoch_check`` (EPOCH_W): inputs ``check_active``, ``cap_decode_fire``,
``cap_decode_epoch``, ``rp_redirect``, ``cap_exec_fire``, ``cap_exec_kill``,
``cap_exec_redirect``, ``comp_tracked``, ``comp_wrong``, ``comp_unmarked``, ``reg_write``
(from ``apron_retire``), ``cap_dmem_valid``, ``cap_dmem_write``, ``old_valid``,
``old_wrong``, ``cap_fetch_valid``, ``cap_fetch_epoch``. It holds the fetch epoch register
with its valid bit (``fetch_epoch_reg``, ``fetch_seen_reg``: the epoch of the latest
captured fetch, loaded in every cycle with ``cap_fetch_valid``, cleared only by reset), the
monitor epoch register ``epoch_reg`` with its valid bit, ``undecided_reg`` (the path is
undecided, see Arming) and ``resynced_reg`` (the undecided path is resynchronised); the
monitor epoch's valid bit, ``undecided_reg`` and ``resynced_reg`` are cleared by reset and
in cycles that are not checking-active. A *first-issue cycle* is checking-active with an issue and
the valid register 0; an *undecided cycle* is a first-issue cycle with ``fetch_seen_reg``
0, or a checking-active cycle with ``undecided_reg`` 1. Outputs:

====================  ==================================================================
signal                meaning
====================  ==================================================================
``mon_epoch``         the epoch in force in this cycle: in a first-issue cycle with
                      ``fetch_seen_reg`` 1, ``fetch_epoch_reg``; in an undecided cycle,
                      the table of Arming; else the register. A redirect window opened in
                      the cycle expects it + 1
``mon_epoch_valid``   *reg*: the valid register
``path_resync``       an undecided cycle whose epoch in force differs from its working
                      epoch
``stale_reg_flag``    active, ``reg_write``, fire, ``comp_tracked`` and ``comp_wrong``
``stale_mem_flag``    active, a memory write request, ``old_valid`` and ``old_wrong``
====================  ==================================================================

At the end of a checking-active cycle the register takes the epoch in force, + 1 if
``rp_redirect``; the valid register is set by an issue; ``undecided_reg`` is 1 after an
undecided cycle that neither has a fetch counted by the table nor ``rp_redirect``, and
``resynced_reg`` is 1 after such a cycle when it was already 1 or the cycle had
``path_resync``.

``apron_redirect_check`` (XLEN, EPOCH_W, REDIRECT_LAT): the window and the expected PC.
Inputs ``check_active``, ``cap_fetch_valid/_pc/_epoch``, ``mon_epoch``, ``rp_redirect``,
``cap_exec_fire/_kill/_redirect/_target``, ``comp_valid``, ``comp_tracked`` (for the
untracked retire only), ``comp_wrong`` (for the wrong-path retire only), ``comp_right``
(new in 1.1: the right-path retire and kill of PCSEQ (a), (b), (d), (e) and the expected
PC), ``comp_pc``, ``comp_kind``, ``comp_static_target``, ``comp_offset_is_4``
(PCSEQ rules (d) and (e) compare these, with no adder of their own), and ``ev_pc`` /
``ev_instr`` from ``apron_retire`` (the redirecting instruction as reported). Outputs
``redirect_miss_flag`` with ``miss_pc/_instr`` (the redirecting instruction, ``ev_pc`` /
``ev_instr`` of its redirect cycle; the open window's when both windows fail),
``pcseq_flag``, ``expected_pc`` (*reg*, zero until set) and ``expected_pc_valid`` (*reg*).

``apron_retire`` (XLEN), combinational. Inputs ``check_active``,
``cap_exec_fire/_kill/_redirect``, ``cap_wb_en/_rd/_data``, ``comp_valid``,
``comp_tracked``, ``comp_right`` (new in 1.1, in place of 1.0's ``comp_wrong``, which
the unit no longer takes), ``comp_pc``, ``comp_instr``, ``comp_dst``,
``comp_dst_valid``, ``comp_kind`` (a stored UNKNOWN entry accepts any register write in
its completion cycle), ``expected_pc``. Outputs:

==================  ================================================================
signal              meaning
==================  ================================================================
``reg_write``       ``cap_wb_en`` and ``cap_wb_rd`` not 0 (not gated by the active
                    cycle); the one register-write test of the design
``orphan_flag``     ORPHAN
``lost_wb_flag``    LOST_WB: active, ``comp_right``, ``comp_dst_valid``, no kill, not
                    ``reg_write``
``ev_valid``        checking-active and ``comp_valid`` (FROZEN included; the
                    packer traces it only in tracing-active cycles)
``ev_killed``       the kill pin
``ev_pc/_instr``    ``comp_pc`` / ``comp_instr`` when ``comp_tracked``, else
                    ``expected_pc`` and 0 (untracked completion, or no completion);
                    the design's one untracked substitution
``ev_wb``           ``reg_write``
``ev_wb_data``      ``cap_wb_data`` with ``reg_write``, else 0
``ev_redirect``     redirect and not kill
``ev_untracked``    ``comp_valid`` and not ``comp_tracked``
``retire_inc``      ``ev_valid`` and not killed
==================  ================================================================

``apron_viol_capture`` (XLEN). Inputs: ``check_active`` (checking-active); the eight class flags
``raw_flag``, ``stale_reg_flag``, ``stale_mem_flag``, ``redirect_miss_flag``,
``pcseq_flag``, ``orphan_flag``, ``overrun_flag``, ``lost_wb_flag``, and
``underrun_flag``; the offender candidates ``issue_pc/_instr`` (the capture-stage decode
pins), ``ev_pc/_instr``, ``old_pc/_instr`` and ``miss_pc/_instr``; ``cycle_count``;
``mode_class_en[7:0]``, ``mode_trig_in_en``, ``cap_trig_in``; the strobes
``ctrl_clear_capture``, ``ctrl_clear_counters``, ``sticky_clear[7:0]``,
``sticky_underrun_clear``, ``irq_clear[3:0]``; ``irq_enable[3:0]``, ``drop_event``,
``frozen_event``. Offender by class: RAW the issue pair; STALE_REG, PCSEQ, ORPHAN and
LOST_WB the ``ev`` pair; STALE_MEM the ``old`` pair; REDIRECT the ``miss`` pair; OVERRUN
the ``ev`` pair for an underrun, else the issue pair. Outputs ``violation_pulse[7:0]``
(*reg*), ``cycle_class[7:0]`` (the masked, active vector of this cycle),
``cycle_underrun``, ``cycle_pc/_instr`` (offender by priority), ``freeze_trigger``
(violation trigger or cross-trigger in this cycle), ``trigger`` (*reg*, the violation
trigger only), the capture registers ``cap_valid``, ``cap_cycle[63:0]``, ``cap_pc``,
``cap_instr``, ``cap_class[7:0]``, ``cap_underrun``, ``sticky_classes[7:0]`` /
``sticky_underrun``, ``class_counts[255:0]`` (eight 32-bit counters, class 0 in the low
bits), ``irq_status[3:0]`` and ``irq`` (*reg*). Write-one-to-clear strobes and the CTRL
strobes are one-cycle pulses from ``apron_csr_regs``; an event in the same cycle as its
clear wins (the bit stays set).

Trace path
----------

``apron_timebase`` (EXT_TIMEBASE): inputs ``ts_value[63:0]`` (unused with
EXT_TIMEBASE = 0), ``ts_step_clear`` (the CTRL.CLEAR_TS_STEP pulse), ``start_write``,
``pack_write``. Outputs ``cycle_count`` (*reg*, see Timebase: the counter, or the sample
``cap_ts_value``); ``elapsed`` (*reg*, the packer-stage elapsed count: next value 0 after
``start_write``, 1 after ``pack_write``, else +1, at both EXT_TIMEBASE settings);
``delta_sat`` (elapsed equals DELTA_MAX); ``ts_step_err`` (*reg*, TS_STEP, always 0 with
EXT_TIMEBASE = 0).

``apron_packer`` (XLEN, TDATA_WIDTH, EPOCH_W): registers the capture-stage event
(``check_active``, ``ev_*``, ``cycle_class[7:0]``, ``cycle_underrun``,
``cycle_pc/_instr``, ``session_end``, ``end_is_freeze``) and applies the record rules.
Its ``check_active`` input is the tracing-active cycle: the top wires ``trace_active``
to it (the port keeps its 1.0 name and meaning).
``arm_start`` with ``cycle_count``, ``cap_fetch_epoch`` and ``param_word`` makes the start
record in the same cycle. ``fifo_wr_room`` and ``fifo_full`` come from the FIFO's level
register. Outputs ``fifo_wr_en``, ``fifo_wr_data``, ``fifo_wr_last``, ``start_write``
(the start record is written this cycle), ``pack_write`` (a packer-stage record is
written), ``drop_event`` (a record dropped this cycle), ``drops_pending`` (*reg*),
``trace_start_ok`` (nothing waiting, no end record in the stage register, and
``fifo_full`` low). No output depends on ``m_axis_tready``.

``apron_sync_fifo`` (WIDTH, DEPTH 2 .. 63; the top instantiates DEPTH = FIFO_DEPTH + 1):
DEPTH entries. ``wr_room`` = level < DEPTH and ``full`` = (level = DEPTH), both from the
level register only (neither depends on ``rd_ready`` or ``wr_en``); ``level[5:0]``
(*reg*); ``rd_valid`` = not empty or ``wr_en`` (write-through); ``rd_data`` is the oldest
entry, or ``wr_data`` when empty; a read takes place when ``rd_valid`` and ``rd_ready``. A
write when empty with ``rd_ready`` passes straight through and is not stored; any other
write with room is stored. A write without room is a protocol error (bound checker) and
is not stored.

``apron_ram_1r1w`` (WIDTH, DEPTH, ADDR_W): ``wr_en``, ``wr_addr``, ``wr_data``,
``rd_addr``, ``rd_data`` (combinational read of the addressed word).

``apron_axis_master`` (WIDTH): ``s_ready`` = not tvalid or tready; loads ``s_data`` and
``s_last`` when ``s_valid`` and ``s_ready``; tvalid falls when the beat is taken with
nothing to load.

Bus side
--------

``apron_axil_slave``: drives a one-cycle register bus. ``reg_wr_en`` with
``reg_wr_addr/_data/_strb`` in the write cycle, ``reg_wr_err`` answered combinationally;
``reg_rd_en`` with ``reg_rd_addr`` in the AR handshake cycle, ``reg_rd_data`` and
``reg_rd_err`` answered combinationally.

``apron_csr_regs`` (XLEN, PARAM_WORD): the register map. Outputs ``ctrl_enable``, the
CTRL strobes ``ctrl_clear_capture``, ``ctrl_clear_counters``, ``ctrl_clear_ts_step``; the
MODE fields ``mode_class_en[7:0]``, ``mode_trace_killed``, ``mode_viol_records``,
``mode_freeze_en``, ``mode_trig_in_en``, ``mode_packet_log2[3:0]``,
``mode_post_count[15:0]``; ``irq_enable[3:0]``, ``irq_clear[3:0]``, ``sticky_clear[7:0]``,
``sticky_underrun_clear``. Inputs for reads: ``arm_state``, ``raw_paused`` (new in 1.1,
STATUS[2]), ``untracked_mode`` (STATUS[7]; in 1.0 STATUS[2]),
``drops_pending``, ``fifo_level[5:0]``, ``inflight_count``, ``ts_step_err``, the capture
registers (``cap_class[7:0]``), ``sticky_classes[7:0]``, ``sticky_underrun``,
``class_counts[255:0]``, ``irq_status[3:0]``, ``cycle_count``. It keeps the RETIRED,
DROPPED and RECORDS counters from ``retire_inc``, ``drop_inc`` and ``record_inc``, and the
snapshots.

Verification
============

* Unit tests per unit (``tests/unit/``), written from this specification by someone other
  than the unit's designer: directed and random on fixed seeds, bad input, reset in
  operation, random initial state, bound checkers on.
* A C model over DPI (``tests/model/``): a cycle-level two- and three-stage core after
  "Pipelined RISC-V Processors" that runs the project's RV programs (``tests/cases/``)
  and injects faults with ground truth, and an independent monitor reference that
  predicts every pulse, capture register and record.
* The top-level testbench (``tests/tb/``) compares the DUT with the reference exactly and
  reports the detection rate against the injection ground truth.
* The cover points, each one required by ``make coverage``: `the test plan <testplan.rst>`_.
