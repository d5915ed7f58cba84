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

   core tap pins
        |
        v
   +-------------+  cap_*   +-----------+
   | tap_capture |--------->| arm_ctrl  |---- check_active, arm_start, session_end
   +-------------+    |     +-----------+
                      |
        +-------------+------------------------------------------+
        v                                                        |
   +-----------+  dec_*  +------------+ comp_*, old_*  +--------------+
   | rv_decode |-------->| scoreboard |--------------->| epoch_check  |-- stale reg/mem
   +-----------+         |            |   rp_redirect  +--------------+
   (issue and head)      |            |--------------->| redirect_chk |-- redirect miss,
                         |            |                +--------------+   PC sequence
                         |            |--------------->| retire       |-- orphan, event
                         +------------+ RAW, overrun   +--------------+
                               |                             |
                               v       class flags           v  retire event
                         +--------------+             +-----------+   +----------+
                         | viol_capture |--cycle_class>| packer    |<--| timebase |
                         +--------------+             +-----------+   +----------+
                          | pulses, irq,                   | write, room
                          | trigger, capture               v
                          v                          +-----------+   +-------------+
   s_axil_* <--> axil_slave <--> csr_regs            | sync_fifo |-->| axis_master |--> m_axis_*
                                                     | (ram_1r1w)|   +-------------+
                                                     +-----------+

Units
-----

==========================  ==================================================================
unit                        role
==========================  ==================================================================
``apron_trace``             top level: ports, parameter legality, wiring only
``apron_tap_capture``       one register stage on every tap pin (the capture stage, ``cap_*``)
``apron_arm_ctrl``          OFF, WAIT_EMPTY, ARMED, FROZEN; arming, session end, freeze
``apron_rv_decode``         combinational RV32I/RV64I decode; instantiated twice, on the
                            issuing instruction and on the completing entry
``apron_scoreboard``        SB_SIZE in-order slots; insert, remove, search; wrong-path bits;
                            overrun, underrun and the untracked mode; RAW
``apron_epoch_check``       the monitor's execute epoch; stale register and memory writes
``apron_redirect_check``    redirect window; expected PC; retire PC sequence; static targets
``apron_retire``            completion to retire event; orphan writeback
``apron_viol_capture``      class mask, pulse vector, first capture, sticky bits, counters,
                            irq, trigger
``apron_timebase``          64-bit cycle counter; elapsed count since the last written record
``apron_packer``            record formats, at most one FIFO write a cycle, drops and marker
``apron_sync_fifo``         FIFO_DEPTH entries of record plus tlast, with a write-through path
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
SB_SIZE         1 .. 8     2          shadow scoreboard slots
EPOCH_W         1 .. 4     1          width of the fetch, decode and execute epochs
BYPASS          0, 1, 2    0          declared forwarding (see the bypass table)
REDIRECT_LAT    1 .. 3     1          cycles allowed from a redirect to its target fetch
TDATA_WIDTH     128, 256   128        record width; 256 is required at XLEN = 64
FIFO_DEPTH      4 .. 32    16         trace FIFO entries, not counting the output register
==============  =========  =========  ==========================================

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
[19:14]    FIFO_DEPTH
[31:20]    zero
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

The tap contract
================

===============================  ===========================================================
pins                             meaning in the cycle they are high
===============================  ===========================================================
``tap_fetch_valid, _pc,          the core fetches the instruction at pc, tagged with its
_epoch``                         fetch epoch
``tap_decode_fire, _pc, _instr,  one instruction issues: it reads its sources in this cycle
_epoch``                         and takes a scoreboard slot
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
issues (and, on a two-stage core, completes).

Prediction. The front end predicts PC + 4, as in both reference documents, so every
control transfer that leaves the sequential path is an execute redirect.

x0. A writeback with ``tap_wb_rd`` = 0 is not a register write and is ignored by every
check.

Arming
======

``apron_arm_ctrl`` holds one of four states (``STATUS.STATE``):

=====  ============  ==========================================================
code   state         meaning
=====  ============  ==========================================================
0      OFF           CTRL.ENABLE is 0; nothing is checked or traced
1      WAIT_EMPTY    enabled, waiting for a capture cycle with pipe_empty
2      ARMED         checking and tracing
3      FROZEN        stopped by the post-trigger freeze; left only by disable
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

* **Active cycle.** A capture cycle is checked and traced when the state is ARMED, or when
  the state is WAIT_EMPTY, CTRL.ENABLE is 1, ``cap_pipe_empty`` is high and the trace path
  can take the start record (``trace_start_ok``). That second case is the *arming cycle*: it is itself active,
  and the state is ARMED from the next cycle. Violations are raised only in active cycles.
* **Start.** In the arming cycle the packer writes the start record; the scoreboard is
  empty (it is held empty in every inactive cycle), the monitor epoch and the expected PC
  are not yet set.
* **First issue and first retire.** The first issue after arming sets the monitor epoch to
  its decode epoch, and that instruction is right-path. The first right-path retire after
  arming sets the expected PC; it is not itself checked for sequence.
* **Disable.** CTRL.ENABLE = 0 moves any state to OFF at the end of the cycle. A cycle in
  which the state is ARMED is active even if ENABLE has just been cleared. If the state
  was ARMED the session ends: the first inactive cycle is the *end cycle*, and the packer
  writes the end record (reason disable) for it.
* **Re-enable** goes to WAIT_EMPTY and arms again at the next pipe_empty capture cycle,
  with a new start record. Everything the checkers hold (scoreboard, epoch, window,
  expected PC) starts afresh; capture, sticky bits and counters are kept.
* **Trace idle.** ``trace_start_ok`` is low while an end record or a drop marker is still
  waiting to be written, and while the FIFO is full (its level is FIFO_DEPTH, whatever
  tready does in the cycle, so that the stream's tready never reaches the checking path).
  Arming waits for it, so a session never starts without its start record.
* **Freeze.** With MODE.FREEZE_EN = 1, a trigger in capture cycle *t* (the first enabled
  violation, see below) leaves MODE.POST_COUNT more active cycles: the last active cycle
  is *t* + POST_COUNT and the state is FROZEN from the cycle after, which is the end cycle
  of the session (end record, reason freeze; IRQ_STATUS.FROZEN set). FROZEN is left only
  by disable.
* **Monitor reset** (``rst_n`` low) clears every control state, the FIFO and the stream;
  the monitor arms again at the next pipe_empty after reset.

Decode
======

``apron_rv_decode`` is combinational. An instruction is *known* when it is a base
RV32I instruction (or, at XLEN = 64, RV64I) with legal fields and every register index
its format uses is below NREGS. Unknown instructions take a slot with no sources and no
destination and are not checked beyond slot accounting; ``instr[1:0]`` must be 2'b11.

============  ========================================  ===========  =====  =====  ======
opcode        legal encodings                           kind         rs1    rs2    rd
============  ========================================  ===========  =====  =====  ======
LUI           any                                       OTHER        --     --     yes
AUIPC         any                                       OTHER        --     --     yes
JAL           any                                       JAL          --     --     yes
JALR          funct3 = 000                              JALR         yes    --     yes
BRANCH        funct3 000 001 100 101 110 111            BRANCH       yes    yes    --
LOAD          funct3 000 001 010 100 101; at 64 also    LOAD         yes    --     yes
              011 (LD) and 110 (LWU)
STORE         funct3 000 001 010; at 64 also 011 (SD)   STORE        yes    yes    --
OP-IMM        funct3 001: imm[11:5] = 0 (RV32),          OTHER        yes    --     yes
              imm[11:6] = 0 (RV64); funct3 101:
              imm[11:5] in {0, 0100000} (RV32),
              imm[11:6] in {0, 010000} (RV64); others any
OP            funct7 0 with any funct3; funct7 0100000   OTHER        yes    yes    yes
              with funct3 000 or 101
OP-IMM-32     XLEN 64 only: funct3 000; 001 with         OTHER        yes    --     yes
              funct7 0; 101 with funct7 0 or 0100000
OP-32         XLEN 64 only: funct3 000 or 101 with       OTHER        yes    yes    yes
              funct7 0 or 0100000; 001 with funct7 0
MISC-MEM      funct3 = 000 (FENCE; other fields ignored) OTHER        --     --     --
SYSTEM        exactly 0x00000073 (ECALL) or 0x00100073   SYSTEM       --     --     --
              (EBREAK)
============  ========================================  ===========  =====  =====  ======

Everything else is unknown (kind UNKNOWN), including CSR instructions, FENCE.I and all
of the M, A, F, D and C extensions. A destination of x0 is no destination
(``dec_rd_used`` = 0). A source of x0 is reported as used but never matches.

Kinds (3 bits): OTHER 0, LOAD 1, STORE 2, BRANCH 3, JAL 4, JALR 5, SYSTEM 6, UNKNOWN 7.
``dec_offset`` (21 bits, sign-extended) is the B-type immediate for BRANCH and the J-type
immediate for JAL, zero otherwise.

The shadow scoreboard
=====================

Entries hold pc, instr, destination (index and valid), kind and the wrong-path bit, in
issue order. ``SB_SIZE`` slots are stored; an in-flight count (8 bits, saturating at
255; an issue and a completion in one cycle leave it unchanged) counts stored and
untracked instructions alike.

* **Insert** on every issue in an active cycle, known or not, with or without a
  destination, unless the untracked mode is on or the issue overruns.
* **Remove** the oldest entry on every execute fire, killed or not. A completion applies to
  the oldest in-flight instruction counting a same-cycle insert.
* **Search.** For each used source of the issuing instruction with a nonzero index, every
  stored entry with a destination equal to it blocks, wrong-path entries included, subject
  to the bypass rule for the entry completing in the same cycle:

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
  in an active cycle, unless the untracked mode is on at the start of the cycle.
* **Wrong path.** An entry is wrong-path if its decode epoch differs from the monitor epoch
  at issue (not when the monitor epoch is not yet set), or if a right-path instruction
  older than it redirects while it is in flight. A right-path redirect in a cycle marks
  every remaining stored entry, and an instruction issuing in the same cycle that is not
  itself the redirecting one, as wrong-path. The positional rule keeps the judgement
  exact when EPOCH_W aliases.
* **Right-path redirect** (``rp_redirect``): an execute fire with redirect and without kill
  whose completing instruction is a stored right-path entry or an untracked instruction.
  A redirect from a wrong-path entry without kill is not followed (see PC sequence).
* **Overrun.** If an issue would leave more than SB_SIZE instructions in flight at the end
  of the cycle (in flight = SB_SIZE at the start, an issue, no completion), the issue is
  an **overrun** violation and the *untracked mode* starts: that instruction and every
  later issue are counted in flight but not stored, until the in-flight count returns to
  zero at the end of a cycle. Further issues in the untracked mode raise no new overrun.
* **Untracked mode.** Completions remove stored entries first (they are older); once none
  is left, a completion is *untracked*. STATUS.RAW_PAUSED shows the mode live. These checks
  do not run on untracked completions and are listed so: RAW (paused for the whole mode),
  stale register write, orphan destination compare (a writeback with an untracked
  completion is accepted), static target. An untracked completion without kill is taken as
  right-path: its retire record carries the expected PC and instr 0 (unknown) and the
  untracked flag, and a redirect from it is followed. Stale memory write is not checked
  while the oldest in-flight instruction is untracked.
* **Underrun.** An execute fire with nothing in flight and no issue in the same cycle
  removes nothing and is reported in the overrun class with the UNDERRUN sub-code (a
  duplicated completion).

Violation classes
=================

The class vector is eight bits; bit 7 is spare and always zero.

===  ===============  ======================================================  ==================
bit  class            raised in an active capture cycle when                  pc / instr reported
===  ===============  ======================================================  ==================
0    RAW              an issue's source matches a blocking in-flight entry    issuing instruction
1    STALE_REG        writeback with a completion of a stored wrong-path      completing entry
                      entry
2    STALE_MEM        memory request with write while the oldest in-flight    oldest entry
                      instruction is a stored wrong-path entry (a same-cycle
                      insert counts as oldest when nothing else is in flight)
3    REDIRECT         see the redirect window below                           redirecting instr.
4    PCSEQ            see the PC sequence below                               completing entry
5    ORPHAN           writeback with no completion, with an underrun fire,    completing entry;
                      or with a stored completing entry that has no           else expected PC
                      destination or another one than ``tap_wb_rd``          and instr 0
6    OVERRUN          an overrun issue, or an underrun (sub-code UNDERRUN)    issuing instr.; for
                                                                              underrun expected
                                                                              PC and instr 0
===  ===============  ======================================================  ==================

Stale register and stale memory writes are the two halves of the stale-epoch class.

Redirect window. A right-path redirect in capture cycle *R* opens a window over cycles
*R* .. *R* + REDIRECT_LAT, with the target and the new epoch (monitor epoch + 1, modulo
2^EPOCH_W). In that window fetches with another epoch are ignored; the first fetch with
the new epoch closes it, and raises REDIRECT if its pc is not the target. If cycle
*R* + REDIRECT_LAT ends with the window still open, REDIRECT is raised in that cycle. The
offending pins of a late fetch are therefore those of the window's last cycle, and a core
that is right but two cycles slow on every branch is flagged on every branch. A new
right-path redirect while a window is open raises REDIRECT for the open one (unless it
closes in that cycle) and opens a new one. The window is cleared in inactive cycles.

PC sequence. The expected PC is set by the first right-path retire after arming and then
follows every right-path retire: its target if it redirects, else pc + 4. PCSEQ is raised
by a completion, in an active cycle, when:

* (a) a stored right-path entry completes without kill and its pc is not the expected
  PC (the expected PC then resynchronises to this instruction's successor);
* (b) a stored right-path entry completes with kill: a skipped retire (the expected PC
  moves to its pc + 4);
* (c) a stored wrong-path entry completes without kill: a wrong-path instruction retired
  (the expected PC is unchanged);
* (d) a right-path BRANCH or JAL redirects to a target other than pc + ``dec_offset``;
* (e) a right-path JAL completes without redirect although its offset is not 4.

Killed completions of wrong-path entries do not count as retires. Untracked completions
take the expected PC as their pc and advance it (target or + 4). JALR targets are not
checked.

Priority. All classes raised in a cycle are reported together in the pulse vector, the
sticky bits, the counters and the record. The capture and the violation record take the
pc and instr of the lowest-numbered class raised in that cycle.

Timing. Every class is raised in the capture cycle of the offending pins and is on
``violation_pulse`` in the next cycle: two cycles after the pins.

Violation capture, interrupt and trigger
========================================

* MODE.CLASS_EN masks classes before anything else: a masked class is not pulsed, not
  captured, not counted, not sticky and not recorded. The untracked mode starts whatever
  the mask.
* ``violation_pulse[6:0]`` is the masked class vector of the previous capture cycle.
* **First capture.** In the first cycle with an enabled violation while CAPTURE_VALID is 0,
  the capture registers take the event cycle, the pc and instr by priority, the masked
  class vector and the UNDERRUN sub-code, and CAPTURE_VALID is set. They hold until
  CTRL.CLEAR_CAPTURE, which zeroes them; a violation in the cycle of that clear, while a
  capture is still held, is not captured. That cycle is the *trigger*: ``trigger`` pulses in the next cycle,
  IRQ_STATUS.VIOLATION is set, and the freeze count starts.
* **Sticky bits** (STICKY, write one to clear) and **per-class counters** (32 bits,
  saturating; cleared by CTRL.CLEAR_COUNTERS) take every enabled violation.
* **Interrupt.** IRQ_STATUS bits VIOLATION (trigger), OVERFLOW (a record dropped) and FROZEN
  (freeze) are set by their events and cleared by writing one. ``irq`` is a register
  loaded with the OR of IRQ_STATUS and IRQ_ENABLE, so it rises one cycle after the status
  bit it reflects.

Register map
============

AXI4-Lite, 32-bit data, 12-bit address (4 KiB window), ``addr[1:0]`` ignored, PROT
ignored. RO read-only, RW read-write, W1C write one to clear, W1P write one for a pulse
(reads 0).

======  ==============  ======  ============  ======================================================
offset  name            access  reset         fields
======  ==============  ======  ============  ======================================================
0x000   ID              RO      0x41505254    "APRT"
0x004   VERSION         RO      0x00010000    1.0.0
0x008   PARAM           RO      parameters    the parameter word above
0x010   CTRL            RW      0x00000001    [0] ENABLE; [1] CLEAR_CAPTURE (W1P);
                                              [2] CLEAR_COUNTERS (W1P)
0x014   MODE            RW      0x0000027F    [6:0] CLASS_EN; [8] TRACE_KILLED; [9] VIOL_RECORDS;
                                              [10] FREEZE_EN; [15:12] PACKET_LOG2;
                                              [31:16] POST_COUNT. Writable only while ENABLE = 0
0x018   STATUS          RO      --            [1:0] STATE; [2] RAW_PAUSED; [3] OVERRUN (sticky);
                                              [4] OVERFLOW (drops not yet reported by a marker);
                                              [5] CAPTURE_VALID; [13:8] FIFO_LEVEL;
                                              [23:16] INFLIGHT
0x020   IRQ_ENABLE      RW      0             [0] VIOLATION; [1] OVERFLOW; [2] FROZEN
0x024   IRQ_STATUS      W1C     0             as IRQ_ENABLE
0x030   CAP_CYCLE_LO    RO      0             capture event cycle [31:0]
0x034   CAP_CYCLE_HI    RO      0             [63:32] (snapshot)
0x038   CAP_PC_LO       RO      0             capture pc [31:0]
0x03C   CAP_PC_HI       RO      0             pc [63:32] at XLEN 64, else 0 (snapshot)
0x040   CAP_INSTR       RO      0             capture instr
0x044   CAP_CLASS       RO      0             [6:0] class vector; [8] UNDERRUN
0x050   STICKY          W1C     0             [6:0] classes; [8] UNDERRUN
0x060   CLASS_COUNT0-6  RO      0             0x060 + 4 x class: violations of that class
0x080   CYCLE_LO / _HI  RO      0             cycle counter (0x084 high half, snapshot)
0x088   RETIRED_LO/_HI  RO      0             retire events (completions without kill, active)
0x090   DROPPED_LO/_HI  RO      0             records dropped
0x098   RECORDS_LO/_HI  RO      0             records written to the FIFO
======  ==============  ======  ============  ======================================================

Capture registers reset to zero. CLEAR_COUNTERS clears CLASS_COUNT, RETIRED, DROPPED and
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

Every record is one beat of TDATA_WIDTH bits. The layout is the same at both widths:

================================  ============================================
bits                              field
================================  ============================================
[3:0]                             TYPE
[10:4]                            CLASS (masked class vector of the event cycle)
[11]                              UNDERRUN
[12]                              WB: a register write with this completion
[13]                              REDIRECT (fire with redirect and without kill)
[14]                              UNTRACKED
[15]                              zero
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
                    word; [127:64] absolute event cycle of the arming cycle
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
=====  ===========  ===================================================================

Type 0 is never written. Violations ride on the RETIRE or KILLED record of their cycle.

Record rules
------------

The packer is one stage behind the capture stage: in cycle *P* it handles the event
cycle *E* = *P* - 1 (the start record alone is written in the arming cycle itself). Let
*elapsed* be *E* minus the event cycle of the last written record.

1. In an active event cycle the *cycle record* is, in order of choice: RETIRE; KILLED
   (if TRACE_KILLED); VIOLATION (if VIOL_RECORDS and the masked vector is nonzero);
   EXTENSION (if *elapsed* = DELTA_MAX and no drops are waiting). At most one.
2. The FIFO has **room** in a cycle when its level is below FIFO_DEPTH, or when the
   output register is empty or being read (``!tvalid || tready``).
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

Stream packets. Records of a session are numbered from 0 (the start record). With
MODE.PACKET_LOG2 = *n* > 0, record *k* carries tlast when (*k* + 1) is a multiple of
2^*n*. The END record always carries tlast. A marker or end record written after its session
ended uses MODE.PACKET_LOG2 as it is when written. A monitor reset ends a stream without
tlast.

FIFO and stream
---------------

``apron_sync_fifo`` holds FIFO_DEPTH entries of TDATA_WIDTH + 1 bits (the record and
its tlast) in ``apron_ram_1r1w``, the only storage array of the design (flops on
sky130hd; the scoreboard's few slots are registers, since every slot is searched in
parallel). Pointers and level reset; storage does not. A write while full is accepted
only with a read in the same cycle. When the FIFO is empty and the output register loads
in the same cycle, the record written passes straight to the output register and the
level stays zero. FIFO_LEVEL in STATUS is this level (the output register not counted).

``apron_axis_master`` is a register slice: ``m_axis_tvalid``, ``m_axis_tdata`` and
``m_axis_tlast`` are registers; it loads when ``!tvalid || tready``; tvalid never waits
for tready; the payload is stable while tvalid is high and tready low.

Capacity: FIFO_DEPTH records plus the output register. With tready high the stream
sustains one record every cycle, with the FIFO empty. A tready-low burst of FIFO_DEPTH
cycles at one record a cycle fills the FIFO exactly and loses nothing; the record of
the next cycle with tready still low is the first drop. Latency: a record of event
cycle *E* is written in *E* + 1 and is on the stream from *E* + 2 at the earliest; the
start record of arming cycle *T* from *T* + 1.

Unit interfaces
===============

Port names are those of the instances in ``rtl/apron_trace.v``. All flags below are
combinational in the capture cycle unless marked *reg*; every unit that holds state has
``clk`` and ``rst_n``.

Capture and arming
------------------

``apron_tap_capture`` (XLEN, EPOCH_W): ``cap_<pin>`` is ``tap_<pin>`` delayed one cycle.
Valid, fire, enable and pipe_empty bits reset to 0; pc, instr, data and epoch fields are
not reset.

``apron_arm_ctrl``: inputs ``ctrl_enable``, ``mode_freeze_en``, ``mode_post_count[15:0]``,
``cap_pipe_empty``, ``trace_start_ok``, ``trigger_now`` (the first enabled violation is
captured in this cycle). Outputs ``arm_state`` (*reg*, the state code), ``check_active``
(this capture cycle is active), ``arm_start`` (this is the arming cycle),
``session_end`` (*reg*: high in the end cycle, the first inactive cycle after a session),
``end_is_freeze`` (with session_end: the reason is freeze, else disable),
``frozen_event`` (*reg*: high in the end cycle of a freeze).

Checking path
-------------

``apron_rv_decode`` (XLEN, NREGS), combinational on ``instr``: ``dec_known``,
``dec_kind``, ``dec_rs1/_used``, ``dec_rs2/_used``, ``dec_rd/_used`` (rd_used is 0 for
x0 and for unknown instructions; rs used bits are 0 for unknown instructions),
``dec_offset[20:0]``.

``apron_scoreboard`` (XLEN, SB_SIZE, BYPASS, EPOCH_W). Inputs: ``check_active``, the
capture-stage decode pins and the issue decoder's outputs, ``cap_exec_fire/_kill/_redirect``,
``mon_epoch`` and ``mon_epoch_valid`` (the monitor epoch in force in this cycle, see
``apron_epoch_check``).
Outputs, all for the current capture cycle:

======================  ===========================================================
signal                  meaning
======================  ===========================================================
``comp_valid``          an active fire applies to an in-flight instruction (stored,
                        same-cycle insert, or untracked); 0 for an underrun
``comp_tracked``        with comp_valid: it is a stored entry (or the same-cycle insert)
``comp_pc/_instr``      that entry's pc and instr (don't care when not tracked)
``comp_kind``           its decoded kind
``comp_dst/_dst_valid`` its destination
``comp_wrong``          its wrong-path bit (0 when untracked)
``old_valid``           the oldest in-flight instruction is a stored entry or a
                        same-cycle insert with nothing else in flight (not untracked)
``old_pc/_instr/_wrong`` that entry
``rp_redirect``         right-path redirect in this cycle
``raw_flag``            RAW
``overrun_flag``        overrun issue
``underrun_flag``       underrun fire
``untracked_mode``      *reg*: the untracked mode is on (RAW paused)
``inflight_count``      *reg*: in-flight count, saturating at 255
======================  ===========================================================

``apron_epoch_check`` (EPOCH_W): holds the monitor epoch register and its valid bit
(cleared in inactive cycles, set by the first active issue, advanced by ``rp_redirect``;
when the first issue also redirects, the epoch becomes its decode epoch + 1).
``mon_epoch_valid`` is the valid register; ``mon_epoch`` is the epoch in force in this
cycle: the register when valid, else the issuing instruction's decode epoch (so the
first issue compares equal, and a redirect window opened by it expects decode epoch + 1).
Flags ``stale_reg_flag`` and ``stale_mem_flag``.

``apron_redirect_check`` (XLEN, EPOCH_W, REDIRECT_LAT): the window and the expected PC.
``head_offset`` comes from the second decoder on ``comp_instr``. Outputs
``redirect_miss_flag`` with ``miss_pc/_instr`` (the redirecting instruction; for an
untracked one, the expected PC at its completion and 0), ``pcseq_flag``,
``expected_pc`` (*reg*, zero until set) and ``expected_pc_valid`` (*reg*).

``apron_retire`` (XLEN), combinational: ``orphan_flag``; the retire event ``ev_valid``
(active and comp_valid), ``ev_killed`` (kill pin), ``ev_pc/_instr`` (entry, or expected
PC and 0 when untracked), ``ev_wb`` (a register write in this cycle, rd not 0),
``ev_wb_data``, ``ev_redirect`` (redirect and not kill), ``ev_untracked``; and
``retire_inc`` (ev_valid and not killed).

``apron_viol_capture`` (XLEN): takes the seven class flags and ``underrun_flag``, the
offender candidates (issuing, completing, oldest, redirecting instruction and the
expected PC) and ``cycle_count``. Outputs ``violation_pulse[7:0]`` (*reg*),
``cycle_class[6:0]`` (the masked, active vector of this cycle), ``cycle_underrun``,
``cycle_pc/_instr`` (offender by priority), ``trigger_now``, ``trigger`` (*reg*), the
capture registers, ``sticky_classes``/``sticky_underrun``, ``class_counts`` (seven 32-bit
counters, class 0 in the low bits), ``irq_status`` and ``irq`` (*reg*). Write-one-to-clear
strobes (``sticky_clear``, ``sticky_underrun_clear``, ``irq_clear``) and the CTRL strobes
are one-cycle pulses from ``apron_csr_regs``; an event in the same cycle as its clear
wins (the bit stays set).

Trace path
----------

``apron_timebase``: ``cycle_count`` (*reg*, 0 in the first cycle after reset, +1 each
cycle); ``elapsed`` (*reg*, the packer-stage elapsed count: next value 0 after
``start_write``, 1 after ``pack_write``, else +1); ``delta_sat`` (elapsed equals
DELTA_MAX).

``apron_packer`` (XLEN, TDATA_WIDTH, EPOCH_W): registers the capture-stage event
(``check_active``, ``ev_*``, ``cycle_class``, ``cycle_underrun``, ``cycle_pc/_instr``,
``session_end``, ``end_is_freeze``) and applies the record rules. ``arm_start`` with
``cycle_count``, ``cap_fetch_epoch`` and ``param_word`` makes the start record in the
same cycle. Outputs ``fifo_wr_en``, ``fifo_wr_data``, ``fifo_wr_last``, ``start_write``
(the start record is written this cycle), ``pack_write`` (a packer-stage record is
written), ``drop_event`` (a record dropped this cycle), ``drops_pending`` (*reg*),
``trace_start_ok`` (nothing waiting, no end record in the stage register, and
``fifo_full`` low).

``apron_sync_fifo`` (WIDTH, DEPTH): ``wr_room`` = not full or ``rd_ready``; ``rd_valid``
= not empty or ``wr_en`` (write-through); a read takes place when ``rd_valid`` and
``rd_ready``; ``full`` (level = DEPTH) and ``level[5:0]``, both from registers. A write without room is a protocol error (bound checker).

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

``apron_csr_regs`` (XLEN, PARAM_WORD): the register map; outputs the CTRL and MODE fields
and the clear strobes; keeps the RETIRED, DROPPED and RECORDS counters from
``retire_inc``, ``drop_inc`` and ``record_inc``, and the snapshots.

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
