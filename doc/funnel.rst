===========================================
apron_funnel: trace funnel
===========================================

apron_funnel merges the record streams of up to eight apron-trace monitors into one
AXI4-Stream, without ever dropping a record, and drives the shared 64-bit time that puts
every monitor's records on one time axis. It is a companion block of apron-trace: it has
its own top module, file list (``rtl/apron_funnel.f``) and tests, and needs no monitor
instance. It reuses the monitor's ``apron_axil_slave``, ``apron_ram_1r1w`` and
``apron_axis_master``; the record format is the monitor's (see the apron-trace block
specification, "Trace records"), with the SOURCE and MALFORMED records defined here.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                  s_axis_*[i]            q_valid, q_data, q_last,
   monitor i  -------------------+       q_final (one per input)
   (EXT_TIMEBASE = 1)            v              |
        ^            +------------------+       |      +-------------------+
        |            | funnel_input [i] |-------+----->| funnel_arbiter    |  out_*  +-------------+
        |            | FIFO (ram_1r1w), |<--- q_pop ---| round-robin, run  |-------->| axis_master |--> m_axis_tvalid,
        |            | record check,    |              | framing, SOURCE,  |<--------| (slice)     |    _tdata, _tlast,
        |            | counters         |              | tlast, tid        | out_ready+-------------+    _tid
        |            +------------------+              +-------------------+
        |               x NUM_SOURCES                    ^    ^        ^
        |                  | counts, err_*, in_session   |    | hold,  | enable
        |                  |                             |    | run_idle
        |                  v                             |    |        |
        |            +--------------+   reg bus  +--------------------+
        |            | axil_slave   |<---------->| funnel_regs        |--> irq
   s_axil_* <------->|              |            | CTRL, HOLD, RUN_IDLE|
        |            +--------------+            | counters, sticky    |
        |                                        +--------------------+
        |            +------------------+            ^ ts_value
        +------------| funnel_timebase  |------------+-------------------> ts_value (port)
                     +------------------+

Units
-----

==========================  ==================================================================
unit                        role
==========================  ==================================================================
``apron_funnel``            top level: ports, parameter legality, wiring only
``apron_funnel_input``      one per source: tready, IN_DEPTH-record FIFO over
                            ``apron_ram_1r1w``, enable gate, record-sequence check and the
                            MALFORMED rewrite, counters
``apron_funnel_arbiter``    round-robin choice, runs, SOURCE records, idle close, tlast and
                            tid
``apron_funnel_timebase``   the shared 64-bit time ``ts_value``
``apron_funnel_regs``       register map, SLVERR decode, sticky bits, interrupt
``apron_axil_slave``        the monitor's AXI4-Lite protocol engine (unchanged)
``apron_axis_master``       the monitor's AXI4-Stream register slice (unchanged), here
                            TDATA_WIDTH + 3 bits wide: the record and ``tid``
``apron_ram_1r1w``          the monitor's storage wrapper (unchanged)
==========================  ==================================================================

Parameters
==========

==============  =========  =========  ===================================================
parameter       legal      default    meaning
==============  =========  =========  ===================================================
NUM_SOURCES     1 .. 8     4          number of inputs (monitors)
TDATA_WIDTH     128, 256   128        record width, the monitors' TDATA_WIDTH
IN_DEPTH        2 .. 32    4          records held in each input's FIFO
==============  =========  =========  ===================================================

Any other value fails elaboration: ``apron_funnel`` then instantiates a module that does
not exist, ``apron_illegal_parameter_combination``. All inputs share one TDATA_WIDTH; a
monitor at TDATA_WIDTH 128 feeds a funnel at 128.

The PARAM register carries the parameters as one word:

=========  =========================================
bits       field
=========  =========================================
[3:0]      NUM_SOURCES
[4]        TDATA_WIDTH is 256
[7:5]      zero
[13:8]     IN_DEPTH
[31:14]    zero
=========  =========================================

Ports
=====

One clock ``clk`` (the monitors' clock) and one synchronous, active-low reset ``rst_n``.
Input *i* occupies bit *i* of every per-input vector and bits
[*i* x TDATA_WIDTH +: TDATA_WIDTH] of ``s_axis_tdata``.

==============================================  ====  ====================================================
port                                            dir   meaning
==============================================  ====  ====================================================
``clk``, ``rst_n``                              in    clock, synchronous active-low reset
``s_axis_tvalid[NUM_SOURCES-1:0]``              in    input streams, one per monitor
``s_axis_tready[NUM_SOURCES-1:0]``              out
``s_axis_tdata[NUM_SOURCES*TDATA_WIDTH-1:0]``   in
``s_axis_tlast[NUM_SOURCES-1:0]``               in
``m_axis_tvalid``                               out   merged stream
``m_axis_tready``                               in
``m_axis_tdata[TDATA_WIDTH-1:0]``               out
``m_axis_tlast``                                out   last beat of a run
``m_axis_tid[2:0]``                             out   source index of the run, on every beat
``ts_value[63:0]``                              out   shared time, to every monitor's ``ts_value``
``s_axil_awvalid`` .. ``s_axil_rresp``          --    AXI4-Lite slave: the monitor's 19 ports, same names
                                                      and widths (12-bit addresses, 32-bit data)
``irq``                                         out   interrupt (register)
==============================================  ====  ====================================================

Each monitor is built with EXT_TIMEBASE = 1, its ``ts_value`` input tied to the funnel's
``ts_value`` and its ``m_axis_*`` to ``s_axis_*[i]``.

Shared timebase
===============

``apron_funnel_timebase`` holds a 64-bit counter register that resets to 0 and adds one
in every cycle out of reset (modulo 2^64). Its output is that register out of reset and
all ones while ``rst_n`` is low:

==================================  =================================================
cycle                               ``ts_value``
==================================  =================================================
a cycle with ``rst_n`` low          2^64 - 1 (all ones)
cycle *c* after reset (*c* >= 0)    *c* (modulo 2^64)
==================================  =================================================

Cycle 0 is the first cycle with ``rst_n`` high. The value therefore steps by exactly one
from the last reset cycle into cycle 0, so a monitor reset together with the funnel, or
reset alone at any time, sees a step of one in every cycle and never sets its TS_STEP
bit. A funnel reset while the monitors run is a jump of the shared time, and they report
it. ``rst_n`` reaches ``ts_value`` through one gate level: a register alone cannot tell
the last reset cycle from cycle 0.

The funnel itself uses ``ts_value`` for the SOURCE record and the TIME registers. A
monitor samples it in its capture stage, so its absolute times are one less than the
funnel's time in the cycle it reports them (see the apron-trace block specification,
"Timebase").

Record types on m_axis
======================

Every beat on ``m_axis`` is one record; its TYPE field ([3:0]) is one of these:

======  ===========  ================================================================
TYPE    record       origin
======  ===========  ================================================================
1 .. 7  the monitor  an input record that passed the record-sequence check, payload
        records      untouched (the apron-trace block specification, "Trace records")
8       SOURCE       written only by the funnel: opens or closes a run (below)
15      MALFORMED    written only by the funnel: an input record that the check marked
                     malformed, type field rewritten (below)
======  ===========  ================================================================

Types 0 and 9 to 14 never leave the funnel: an input record of such a type is malformed
and leaves as MALFORMED. No input can therefore put a SOURCE record on ``m_axis``: every
type-8 beat is the funnel's own framing.

The SOURCE record
=================

Type 8, written only by the funnel; one beat of TDATA_WIDTH bits like every record:

==============  ==============================================================
bits            field
==============  ==============================================================
[3:0]           TYPE = 8
[6:4]           SOURCE: the input index of the run (equals ``m_axis_tid``)
[7]             zero
[8]             CLOSE: 0 opens a run, 1 closes one (see Runs)
[63:9]          zero
[127:64]        TIME: ``ts_value`` in the cycle the record is emitted
above 127       zero (TDATA_WIDTH 256)
==============  ==============================================================

A record is *emitted* in the cycle the arbiter hands it to the output slice
(``out_valid`` and ``out_ready``); it is on ``m_axis_tdata`` from the next cycle. An
*opening* SOURCE record (CLOSE = 0) is the first beat of every run and carries
``tlast`` = 0. A *closing* SOURCE record (CLOSE = 1) carries ``tlast`` = 1 and is emitted
only to end a run whose last record went out without tlast (see Runs).

The MALFORMED record
====================

Type 15, written only by the funnel. It is an input record that the record-sequence check
marked malformed (any kind), with its TYPE field [3:0] replaced by 15; every other bit of
the record and its tlast are kept as taken. The rewrite is made as the record is written
into the input's FIFO, so the record is queued, emitted and framed like any other (its
tlast is the run rule's *head_last*), and counted like every malformed record (PASSED,
MALFORMED, ERR_STICKY, IRQ_STATUS; see Record-sequence check). The original type is not
kept; the kind of the error is in ERR_STICKY.

Runs
====

The arbiter serves one input at a time, in a *run*: an opening SOURCE record, then
records of that input in their arrival order, the last beat of the run with
``m_axis_tlast``. ``m_axis_tid`` is the run's source index on every beat, SOURCE records
included. One beat is emitted at most per cycle, and only in a cycle in which the output
slice can load (``out_ready``: ``!m_axis_tvalid || m_axis_tready``).

Terms, for input *i* in a cycle:

* *queued(i)*: its FIFO holds at least one record (registered level above 0);
* *final(i)*: its FIFO holds exactly one record and none is written into it in this
  cycle (``q_final``); a pop of that record empties the FIFO;
* *head_last(i)*: the input's tlast stored with its oldest record;
* *enabled(i)*: its CTRL.ENABLE bit in this cycle.

The arbiter holds: ``run_open`` (a run's opening SOURCE record was emitted and the run
has not ended), ``run_source`` (the source of the current or last run; N - 1 after reset,
so that input 0 is first), ``run_count`` (records of the current run emitted so far,
16 bits, saturating at 65535) and ``idle_count`` (16 bits, saturating at 65535, 0 after
reset; see Idle close).

In a cycle, with *s* = ``run_source``:

* *idle*: ``run_open`` and not *queued(s)*: the run has no record to send;
* *idle_reached*: *idle*, RUN_IDLE is not 0 and ``idle_count`` + 1 >= RUN_IDLE.

In each cycle the arbiter chooses at most one beat, in this order:

1. **Run open, its input queued.** The head record of ``run_source`` *s* is emitted
   (and popped) with ``tlast`` = *end*, where

   *end* = (*final(s)* and not *enabled(s)*) or (*others* and (*head_last(s)* or
   *final(s)* or *hold_reached*))

   *others* is true when any other input is queued (enabled or not), and *hold_reached*
   when HOLD is not 0 and ``run_count`` + 1 >= HOLD. With *end* the run ends in this
   cycle (``run_open`` falls); otherwise it goes on. ``run_count`` adds one.
2. **Run open, its input not queued.** If *others* or not *enabled(s)* or
   *idle_reached*, a closing SOURCE record for *s* is emitted (``tlast`` = 1) and the run
   ends. Otherwise nothing is emitted and the run stays open: a record arriving on *s*
   continues it.
3. **No run open.** If any input is queued, the *winner* is the first queued input in the
   order ``run_source`` + 1, + 2, ..., ``run_source`` (modulo NUM_SOURCES): round-robin,
   starting after the last run's source. Its opening SOURCE record is emitted; the run
   opens with ``run_source`` = winner and ``run_count`` = 0.

At the end of every cycle ``idle_count`` becomes ``idle_count`` + 1 (saturating) if the
cycle was *idle* and no beat was emitted in it, and 0 otherwise. When ``out_ready`` is
low nothing is emitted and ``run_open``, ``run_source`` and ``run_count`` do not change;
``idle_count`` follows its rule in every cycle.

In words: a run ends at the record that carries its source's tlast, at the HOLD-th
record, or at the record that empties its input, in each case only if another input has
a record waiting at that emission; otherwise it goes on, until RUN_IDLE cycles without a
record close it. The decision is made at the emission of the record itself, from the FIFO
levels and the inputs' same-cycle writes, so tlast rides on that record with no
look-ahead and no bubble. A run that went on and then ran dry while
another input got a record cannot put tlast on a record that is already out: the closing
SOURCE record ends it. That costs one beat, only after the output had an idle slot.

A disabled input is never waited for: its records already queued are emitted (the last
one ends the run with tlast, whatever the other inputs do), and a run whose input is
disabled and empty is closed at the next free slot.

With NUM_SOURCES = 1 there is never another input: a run lasts from its first record
until RUN_IDLE cycles without a record close it, or until the input is disabled (with
RUN_IDLE 0, the only way).

HOLD
----

HOLD (register, 16 bits, reset 16) is the number of records after which a run yields to
a waiting input. 0 means no limit: a run then ends only at its source's tlast or when
its input runs dry. A write to HOLD applies from the next emission, to the run in
progress too (the comparison is ``run_count`` + 1 >= HOLD).

Idle close
----------

RUN_IDLE (register, 16 bits, reset 256) closes a run whose input has gone quiet, so that
a consumer framing packets on tlast gets them also from a single active monitor (or at
NUM_SOURCES 1). 0 means never: a run then waits for its input without limit, as long as
no other input waits. ``idle_count`` counts the run's consecutive *idle* cycles so far;
the *idle_reached* cycle, the RUN_IDLE-th idle cycle in a row, offers the closing SOURCE
record. If the run's last record is emitted in cycle *t* and nothing is queued on its
input after it, cycles *t* + 1 .. *t* + RUN_IDLE are idle and the closing record is
emitted in cycle *t* + RUN_IDLE if the slot is free (on ``m_axis`` from *t* + RUN_IDLE
+ 1); with RUN_IDLE 1 a run closes as soon as its input is empty.

::

   cycle        t       t+1     t+2   ...  t+R      (R = RUN_IDLE, slot free)
   queued(s)    1       0       0          0
   idle_count   0       0       1          R-1
   beat         record  -       -          CLOSE (tlast)

* An idle cycle is one in which the run is open and its input holds no record, judged
  from the FIFO level register: a record written into the input in an idle cycle is
  queued from the next one. A record written in the *idle_reached* cycle does not save
  the run: the closing record goes out, and the record opens a new run.
* A cycle in which the input holds a record is not idle, whether or not the record is
  emitted (``out_ready`` low): the count restarts at 0 when the input is empty again.
  The count goes on in cycles with ``out_ready`` low; the close stays offered until it
  is emitted, unless a record is queued first, which rule 1 then emits instead.
* HOLD counts records and ``idle_count`` cycles without them: neither affects the
  other. A run that reached HOLD with no other input waiting goes on, and can then be
  closed by RUN_IDLE.
* Another input waiting, or the run's input disabled, closes an idle run at the first
  free slot whatever ``idle_count`` is: RUN_IDLE only matters when no other input has a
  record and the run's input is enabled.
* The run's own tlast: a record that carries its source's tlast and goes out without
  tlast (no other input waiting) is a record like any other: the idle cycles are counted
  from the cycle after it.
* A write to RUN_IDLE applies from the cycle after the write cycle, to the run in
  progress too (the comparison is ``idle_count`` + 1 >= RUN_IDLE): lowering it below the
  run's idle count closes the run at the next free slot.

The idle close costs two beats per quiet period of RUN_IDLE cycles or more (the closing
record, and the opening one of the run that follows): at the reset value, two beats in
at least 257 cycles. The reset value is far below the monitor's 65,535-cycle EXTENSION
period, so the EXTENSION records of a monitor whose core is stopped each come in a
packet of their own.

Flow control
============

* An input's ``s_axis_tready`` is 0 in every cycle with ``rst_n`` low (a record taken
  then would be cleared with the FIFO; held off, the monitor keeps it or counts its drop).
  Out of reset it is 1 when its enable bit is 0, else 1 exactly when its FIFO holds fewer
  than IN_DEPTH records, from the registered level only (a pop in the same cycle does not
  make room). ``m_axis_tready`` never reaches an ``s_axis_tready``.
* A record taken (``s_axis_tvalid`` and ``s_axis_tready``) while the input is enabled is
  written into the FIFO with its tlast and is emitted later, exactly once, in arrival
  order. The funnel never drops a record it has taken, except those still queued when
  the funnel itself is reset; a monitor held off by tready low counts and marks its own
  drops.
* A monitor and its input have separate resets, so AXI4-Stream's hold rule does not bind
  the source: a monitor reset may drop ``s_axis_tvalid`` of a record held off by tready,
  without a handshake, and change its payload. Such a record is never taken: it is not
  written, emitted or counted as passed or discarded; its waiting cycles count as stall
  cycles.
* ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tlast`` and ``m_axis_tid`` are registers
  of ``apron_axis_master``, stable while tvalid is high and tready low.
* Records pass with their payload untouched; SOURCE records are added, and a malformed
  record's type field is rewritten to MALFORMED (see The MALFORMED record).

Throughput and latency
----------------------

========================================================  ====================================
case                                                      result
========================================================  ====================================
one busy source, a record offered every cycle,            one record per cycle after the
``m_axis_tready`` high, no other input queued             opening SOURCE beat; IN_DEPTH 2
                                                          holds tready low for one cycle at the
                                                          start of each run (the level reaches
                                                          2 in the SOURCE cycle), IN_DEPTH >= 3
                                                          never
several busy sources, tready high                         one beat per cycle; each run of
                                                          *k* records costs *k* + 1 beats
                                                          (*k* <= HOLD when HOLD is not 0)
record taken in cycle *t*, its run open, slot free        emitted *t* + 1, on ``m_axis`` from
                                                          *t* + 2
record taken in cycle *t*, no run open, slot free         SOURCE emitted *t* + 1, the record
                                                          *t* + 2, on ``m_axis`` from *t* + 3
closing SOURCE record                                     only after a run went on without
                                                          tlast; one beat
run's input quiet, no other input queued, RUN_IDLE = R    closing SOURCE emitted R cycles
                                                          after the run's last record
malformed record taken in cycle *t*                       counter and sticky bit from *t* + 1,
                                                          IRQ_STATUS from *t* + 1, ``irq``
                                                          from *t* + 2
========================================================  ====================================

Capacity per input: IN_DEPTH records; the output slice holds one more beat.

Record-sequence check
=====================

Each input checks the records it takes while enabled (records discarded by a disabled
input are not checked). It keeps one state bit, *in_session* (STATUS.SESSION), reset to
0 and cleared at the end of every cycle in which the input is disabled. A taken record
with type *T* is judged in its handshake cycle, in this order, and gets at most one
kind:

=============  ===============================================  =========================
kind           the record is malformed when                     in_session afterwards
=============  ===============================================  =========================
TYPE           *T* is 0 or 8 .. 15 (outside the monitor's       unchanged
               record table 1 .. 7; a funnel input never
               carries SOURCE or MALFORMED records)
FIRST          in_session is 0 and *T* is not 1 (START)         1, or 0 if *T* is 7 (END)
END_NO_LAST    *T* is 7 (END) and its tlast is 0                0
=============  ===============================================  =========================

Records that are not malformed move the state too: START sets it to 1 (also inside a
session: a monitor reset ends its stream without an END), END clears it, every other
type leaves it at 1. A session is thus the records from its first one to its END; its
first record must be START, and a session that starts otherwise (an input enabled in
the middle of a monitor's session, a lost START) is counted once, at its first record.

A malformed record is still passed on, as a MALFORMED record (TYPE rewritten to 15, every
other bit and its tlast kept). It adds one to the input's PASSED counter like any record
taken while enabled and one to its MALFORMED counter, sets the sticky bit of its kind and
input (ERR_STICKY) and sets IRQ_STATUS.MALFORMED. The check judges the type as taken, not
the rewritten one, and the session state moves as the table says.

Disabled inputs
===============

An input whose CTRL.ENABLE bit is 0 holds ``s_axis_tready`` high out of reset; each record it takes
is discarded, not written into the FIFO, not checked, and counted in DISCARDED. Records
queued before the disable are emitted as usual (they were counted as passed when taken),
and the arbiter treats the input as described in Runs: never waited for. Clearing an
enable bit while a run is open on that input therefore ends the run after its queued
records, or with a closing SOURCE record if none is queued. Enabling it again starts
with in_session = 0.

Register map
============

AXI4-Lite, 32-bit data, 12-bit address (4 KiB window), ``addr[1:0]`` ignored, PROT
ignored, with the protocol of the monitor's ``apron_axil_slave`` (see the apron-trace
block specification, "Register map"). RO read-only, RW read-write, W1C write one to
clear, W1P write one for a pulse (reads 0). Bits not named read 0 and ignore writes.

===============  ============  ======  =============  ===============================================
offset           name          access  reset          fields
===============  ============  ======  =============  ===============================================
0x000            ID            RO      0x4150464E     "APFN"
0x004            VERSION       RO      0x00010100     1.1.0
0x008            PARAM         RO      parameters     the parameter word above
0x010            CTRL          RW      all inputs     [7:0] ENABLE, bit *i* for input *i* (bits
                                       enabled        >= NUM_SOURCES read 0); [8] CLEAR_COUNTERS
                                                      (W1P)
0x014            HOLD          RW      0x00000010     [15:0] HOLD (0: no limit)
0x018            STATUS        RO      --             [2:0] RUN_SOURCE; [3] RUN_OPEN;
                                                      [15:8] SESSION (in_session per input);
                                                      [23:16] QUEUED (queued per input)
0x01C            RUN_IDLE      RW      0x00000100     [15:0] RUN_IDLE, cycles (0: never)
0x020            IRQ_ENABLE    RW      0              [0] MALFORMED
0x024            IRQ_STATUS    W1C     0              [0] MALFORMED: a malformed record was taken
0x028            ERR_STICKY    W1C     0              [7:0] TYPE, [15:8] FIRST, [23:16] END_NO_LAST,
                                                      bit *i* of each byte for input *i*
0x030            TIME_LO       RO      --             ``ts_value`` [31:0] in the read cycle
0x034            TIME_HI       RO      0              [63:32] (snapshot)
0x100 + 16 *i*   PASSED_i      RO      0              records taken while enabled
0x104 + 16 *i*   DISCARDED_i   RO      0              records taken while disabled
0x108 + 16 *i*   STALLED_i     RO      0              cycles with tvalid high and tready low
0x10C + 16 *i*   MALFORMED_i   RO      0              malformed records
===============  ============  ======  =============  ===============================================

The per-input registers exist for *i* < NUM_SOURCES; the others are unmapped. CTRL resets
to 2^NUM_SOURCES - 1 (every input enabled), so a board merges from the first cycle with
no software.

* Counters are 32 bits and saturate at 2^32 - 1. CTRL.CLEAR_COUNTERS clears all of them;
  an event in the cycle of the clear is kept (the counter reads 1).
* Sticky bits and IRQ_STATUS are set by their events and cleared by writing one; an
  event in the cycle of its clear keeps the bit set.
* ``irq`` is a register loaded with the OR of the IRQ_STATUS bits whose IRQ_ENABLE bit is
  set (the OR of IRQ_STATUS AND IRQ_ENABLE), so it rises one cycle after the status bit it
  reflects.
* TIME: a read of TIME_LO returns ``ts_value`` [31:0] of the read cycle (the AR
  handshake cycle) and stores [63:32]; a read of TIME_HI returns the stored half (zero
  after reset).
* A register write takes effect at the end of the write cycle, in force from the first
  cycle BVALID is high (CTRL.ENABLE, HOLD, RUN_IDLE and the clears alike). WSTRB selects
  bytes: ENABLE is byte 0, CLEAR_COUNTERS bit 8 is byte 1; HOLD and RUN_IDLE are bytes 0
  and 1.

Bus errors (SLVERR, ``resp`` = 2'b10), as in the monitor:

* an unmapped address, read or write (including per-input registers of absent inputs and
  0x00C, 0x02C): no side effect; read data zero;
* a write to a read-only register (ID, VERSION, PARAM, STATUS, TIME_LO/_HI, counters):
  no side effect.

Unit interfaces
===============

Port names are exact; every unit with state has ``clk`` and ``rst_n``. *reg* marks a
register output; everything else is combinational in the cycle. N is NUM_SOURCES, W is
TDATA_WIDTH. Definitions (offsets, fields, record codes) are in
``rtl/apron_funnel_defs.vh``.

``apron_funnel_input`` (TDATA_WIDTH, IN_DEPTH)
----------------------------------------------

==============================  =====  =======================================================
port                            dir    meaning
==============================  =====  =======================================================
``s_axis_tvalid``               in     the input stream
``s_axis_tready``               out    ``rst_n`` and (``!enable`` or level < IN_DEPTH, level
                                       register only)
``s_axis_tdata[W-1:0]``         in
``s_axis_tlast``                in
``enable``                      in     CTRL.ENABLE bit of this input
``counter_clear``               in     CTRL.CLEAR_COUNTERS pulse
``q_valid``                     out    level > 0 (*queued*)
``q_data[W-1:0]``               out    oldest record as stored: TYPE 15 if it was
                                       malformed (don't care when not q_valid)
``q_last``                      out    its tlast
``q_final``                     out    level = 1 and no FIFO write in this cycle
``q_pop``                       in     remove the oldest record; only with q_valid
``in_session``                  out    *reg*, the record-sequence state
``err_type``                    out    a record of kind TYPE is taken in this cycle
``err_first``                   out    kind FIRST
``err_end_no_last``             out    kind END_NO_LAST
``passed_count[31:0]``          out    *reg*, PASSED
``discarded_count[31:0]``       out    *reg*, DISCARDED
``stall_count[31:0]``           out    *reg*, STALLED
``malformed_count[31:0]``       out    *reg*, MALFORMED
==============================  =====  =======================================================

The FIFO write is ``s_axis_tvalid && s_axis_tready && enable``; its data is
``s_axis_tdata`` with [3:0] replaced by 15 when ``err_type``, ``err_first`` or
``err_end_no_last`` is 1 in the cycle, and ``s_axis_tlast``. The FIFO has no
write-through (a record is queued from the cycle after it is taken). Storage is one
``apron_ram_1r1w`` of IN_DEPTH words of W + 1 bits ({tlast, record}); pointers wrap at
IN_DEPTH; pointers and level reset, storage does not. A pop and a write in the same cycle
leave the level unchanged.

``apron_funnel_arbiter`` (NUM_SOURCES, TDATA_WIDTH)
---------------------------------------------------

==============================  =====  =======================================================
port                            dir    meaning
==============================  =====  =======================================================
``q_valid[N-1:0]``              in     per input, from ``apron_funnel_input``
``q_final[N-1:0]``              in
``q_last[N-1:0]``               in
``q_data[N*W-1:0]``             in     input *i* at [*i* x W +: W]
``q_pop[N-1:0]``                out    the head of that input is emitted in this cycle
``enable[N-1:0]``               in     CTRL.ENABLE
``hold[15:0]``                  in     HOLD
``run_idle[15:0]``              in     RUN_IDLE
``ts_value[63:0]``              in     for the SOURCE record's TIME
``out_valid``                   out    a beat is offered (SOURCE or record)
``out_ready``                   in     the slice loads in this cycle; emission is
                                       out_valid and out_ready
``out_data[W-1:0]``             out    the beat
``out_last``                    out    its tlast
``out_tid[2:0]``                out    its source index
``run_open``                    out    *reg*
``run_source[2:0]``             out    *reg*
==============================  =====  =======================================================

``out_valid``, ``out_data``, ``out_last`` and ``out_tid`` do not depend on ``out_ready``
and may change between cycles while not taken (this is not an AXI4-Stream port; the
slice behind it is). The internal ``run_count`` and ``idle_count`` are not ports.

``apron_funnel_timebase``
-------------------------

``ts_value[63:0]``: out, see Shared timebase. The counter register ``count_reg`` is
internal.

``apron_funnel_regs`` (NUM_SOURCES, PARAM_WORD)
-----------------------------------------------

==================================  ====  ========================================================
port                                dir   meaning
==================================  ====  ========================================================
``reg_wr_en``                       in    the register bus of ``apron_axil_slave``
``reg_wr_addr[11:0]``               in
``reg_wr_data[31:0]``               in
``reg_wr_strb[3:0]``                in
``reg_wr_err``                      out   answered in the write cycle
``reg_rd_en``                       in
``reg_rd_addr[11:0]``               in
``reg_rd_data[31:0]``               out   answered in the read cycle
``reg_rd_err``                      out   answered in the read cycle
``ctrl_enable[N-1:0]``              out   *reg*, CTRL.ENABLE
``ctrl_clear_counters``             out   CTRL.CLEAR_COUNTERS pulse (write cycle)
``hold[15:0]``                      out   *reg*, HOLD
``run_idle[15:0]``                  out   *reg*, RUN_IDLE
``passed_counts[N*32-1:0]``         in    input *i* at [*i* x 32 +: 32]; likewise the next three
``discarded_counts[N*32-1:0]``      in
``stall_counts[N*32-1:0]``          in
``malformed_counts[N*32-1:0]``      in
``err_type[N-1:0]``                 in    per-input error pulses
``err_first[N-1:0]``                in
``err_end_no_last[N-1:0]``          in
``in_session[N-1:0]``               in    STATUS.SESSION
``queued[N-1:0]``                   in    STATUS.QUEUED (``q_valid``)
``run_open``                        in    STATUS.RUN_OPEN
``run_source[2:0]``                 in    STATUS.RUN_SOURCE
``ts_value[63:0]``                  in    TIME
``irq``                             out   *reg*
==================================  ====  ========================================================

``apron_axis_master`` is instantiated with WIDTH = W + 3, ``s_data`` =
{``out_tid``, ``out_data``}, ``s_valid`` = ``out_valid``, ``s_ready`` = ``out_ready``.

Verification
============

Tests are written from this document by someone other than the designer.

* Unit tests: ``apron_funnel_input`` (tready rule, FIFO order and capacity at IN_DEPTH
  2 and 32, q_final with and without a same-cycle write, the check table and the
  MALFORMED rewrite of each kind, disable while queued, counters and their saturation by
  force); ``apron_funnel_arbiter`` against a reference of the rule in Runs (random q_*
  stimulus consistent with a FIFO, random out_ready, HOLD 0, 1 and larger, RUN_IDLE 0, 1,
  small and changed during a run, a record arriving in the idle_reached cycle,
  disables); ``apron_funnel_timebase``
  (reset value, step); ``apron_funnel_regs`` (every offset, SLVERR cases, strobes,
  W1C and W1P, clear-versus-event, snapshot).
* Top-level tests at NUM_SOURCES 1, 4 and 8 and both widths: random record sequences per
  input (legal sessions and injected malformed records), random tvalid and
  ``m_axis_tready``, enable changes and reset in operation, from random initial state,
  bound checkers on. The reference predicts every output beat (data, tlast, tid) and
  register. Invariants: every taken record of an enabled input appears exactly once, in
  order, with tid its input; every run opens with a SOURCE record whose SOURCE field
  equals tid and whose TIME is the emission cycle's ``ts_value``; tid is constant from an
  opening SOURCE record to the next tlast; every type-8 beat is a SOURCE record of the
  funnel (no input record of type 8 leaves as type 8); a malformed record leaves with
  TYPE 15 and its other bits; PASSED equals the records emitted plus those queued; with
  one active input, every run closes RUN_IDLE cycles after its last record.
* A system test with several monitors (EXT_TIMEBASE = 1) on one funnel checks that every
  START record's cycle and delta chain is on the funnel's time axis.
* Bound checkers: AXI4-Stream rules on ``m_axis`` (the slice's checker); on each
  ``s_axis`` the funnel's side only: ``s_axis_tready`` 0 in reset, else from the enable
  bit and the level alone, high until a take or a re-enable, and the FIFO written exactly
  with the records taken while enabled. The source's hold rule is not checked: a monitor
  reset apart from the funnel withdraws a record held off by tready, which is never
  written nor emitted. Every record out is one taken on its input, once and in order; ``q_pop``
  only with ``q_valid``, at most one ``q_pop`` a cycle, FIFO level never above IN_DEPTH,
  ``out_valid`` only with a queued input or an open run, tid constant within a run, the
  idle close exactly at *idle_reached*, ``ts_value`` + 1 each cycle out of reset.
* Proofs (SymbiYosys, unbounded): the input unit's tready rule, FIFO level and order, check
  table, the MALFORMED rewrite and counters (with their saturation, from any state); the
  arbiter with the output slice against a model of the run rule, idle close included
  (beat, tid, tlast and pop in every cycle), one
  input served at a time, and per input no record lost, duplicated or reordered. Each
  property also runs as a bound checker.
