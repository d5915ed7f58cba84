====================================
apron_jtag: JTAG run control and bus
====================================

apron_jtag lets a debugger on the board's JTAG header halt, step and resume the core,
have the core halted on a trigger, and read and write any apron block's registers through
one AXI4-Lite master. It is a companion block of apron-trace with its own top module, file
list (``rtl/apron_jtag.f``) and tests; it needs no other apron block. It holds the
project's one clock-domain crossing: the TAP runs on ``tck``, the bus master and the run
control on ``clk``, and only the synchronizer wrappers connect the two.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                 tck domain               :                 clk domain
                                          :
   tck tms tdi trst_n                     :
        |                                 :
   +----v----------+ state, ir, strobes   :
   | jtag_tap      |-------+              :
   | 16 states, IR |       |              :
   | TDO (falling) |<-+    |              :
   +---+-----------+  |    v              :
       |        dr_tdo| +-----------+     :      +-------------------+
       v              +-| jtag_dr   |  request   | jtag_axil_master  |  m_axil_*
   tdo, tdo_en          | shift reg,|==[hs]=====>| one access at a   |<=========>
                        | CONTROL,  |<=[hs]======| time              |
                        | BUS,      |  response  +-------------------+
                        | RUNCTL    |           :
                        | views     |  command   +-------------------+  halt_req
                        |           |==[hs]=====>| jtag_runctl       |--> resume_req
                        |           |<=[hs]======| state, step,      |<-- halted
                        +-----------+  status    | trigger, cycle    |<-- tap_exec_*
                              ^                  +-------------------+<-- trig_in
                              | lr_tck            :        ^ lr_clk
                        +-----+-------------------:--------+-----+
                        | jtag_link: reset requests and echoes,  |
                        | four [sync_bit]                        |
                        +-----^-------------------:--------^-----+
                              |                   :        |
                        tck_rst (TLR, trst_n)     :      rst_n

Every arrow across the dotted boundary is an ``apron_sync_handshake`` (``==[hs]==>``)
or an ``apron_sync_bit`` inside ``apron_jtag_link``; no other signal crosses, and
``make elab`` checks it (see `Clock-domain crossings`_).

Parameters
==========

==========  ===================  =============  ================================================
parameter   legal                default        meaning
==========  ===================  =============  ================================================
ADDR_W      32, 64               32             AXI4-Lite address width (``m_axil_*addr``)
NUM_TRIG    1 .. 8               4              width of ``trig_in``
IDCODE      bit 0 = 1 and        32'h10A70001   the IDCODE register: [31:28] version,
            [11:1] != 11'h07F                   [27:12] part, [11:1] manufacturer, [0] 1
==========  ===================  =============  ================================================

Any other value fails elaboration (``apron_jtag`` then instantiates the missing module
``apron_illegal_parameter_combination``). Manufacturer code 11'h07F is reserved by IEEE 1149.1
(in JEP106 it is the continuation code, no manufacturer's).

Ports
=====

==================================  ======  ====================================================
port                                dir     meaning
==================================  ======  ====================================================
``clk``, ``rst_n``                  in      system clock; synchronous active-low reset of the
                                            clk domain
``tck``                             in      JTAG test clock, up to clk / 4, no phase relation
``trst_n``                          in      JTAG test reset, active low, sampled on rising tck
``tms``, ``tdi``                    in      sampled on rising tck
``tdo``                             out     from a flop on falling tck; 0 when ``tdo_en`` is 0
``tdo_en``                          out     from a flop on falling tck: 1 in Shift-DR and Shift-IR
``m_axil_aw*``, ``_w*``, ``_b*``    --      AXI4-Lite master, write channels: ``awvalid``,
                                            ``awready``, ``awaddr[ADDR_W-1:0]``,
                                            ``awprot[2:0]``, ``wvalid``, ``wready``,
                                            ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``,
                                            ``bready``, ``bresp[1:0]``
``m_axil_ar*``, ``_r*``             --      read channels: ``arvalid``, ``arready``,
                                            ``araddr[ADDR_W-1:0]``, ``arprot[2:0]``,
                                            ``rvalid``, ``rready``, ``rdata[31:0]``,
                                            ``rresp[1:0]``
``halt_req``                        out     register: asks the core to halt; held until
                                            ``halted`` is seen high
``resume_req``                      out     register: asks the core to resume; held until
                                            ``halted`` is seen low
``halted``                          in      level from the core: 1 while it is halted
``tap_exec_fire``,                  in      the tap pins: an instruction completes; kill: it was
``tap_exec_kill``                           on the wrong path. A *retire* is fire without kill
``trig_in[NUM_TRIG-1:0]``           in      trigger inputs (a monitor's ``trigger``, a watch
                                            unit's ``trig_out``, ...), clk domain, level or pulse
==================================  ======  ====================================================

Every output is a flop output. ``m_axil_*``, ``halt_req``, ``resume_req`` and every
clk-side input belong to the clk domain; ``tms``, ``tdi``, ``trst_n``, ``tdo`` and
``tdo_en`` to the tck domain. Signals below are named without the ``m_axil_`` prefix
where the channel is clear.

The TAP controller
==================

The controller has the sixteen states of IEEE 1149.1 ("IEEE Standard for Test Access
Port and Boundary-Scan Architecture", the TAP controller clause), with that standard's
state encoding. The state changes on each rising ``tck`` edge from the present state and
``tms``:

============  ====  ============  ============  ============================================
state         code  tms = 0       tms = 1       action at the rising edge that leaves it
============  ====  ============  ============  ============================================
Test-Logic-   0xF   Run-Test/     Test-Logic-   tck-domain reset (below); IR = IDCODE
Reset               Idle          Reset
Run-Test/     0xC   Run-Test/     Select-DR     --
Idle                Idle
Select-DR     0x7   Capture-DR    Select-IR     --
Capture-DR    0x6   Shift-DR      Exit1-DR      DR shift register = the selected DR's capture
Shift-DR      0x2   Shift-DR      Exit1-DR      shift one bit: ``tdi`` in at the top, bit 0 out
Exit1-DR      0x1   Pause-DR      Update-DR     --
Pause-DR      0x3   Pause-DR      Exit2-DR      --
Exit2-DR      0x0   Shift-DR      Update-DR     --
Update-DR     0x5   Run-Test/     Select-DR     the selected DR takes the shift register
                    Idle
Select-IR     0x4   Capture-IR    Test-Logic-   --
                                  Reset
Capture-IR    0xE   Shift-IR      Exit1-IR      IR shift register = 5'b00001
Shift-IR      0xA   Shift-IR      Exit1-IR      shift one bit: ``tdi`` into bit 4, bit 0 out
Exit1-IR      0x9   Pause-IR      Update-IR     --
Pause-IR      0xB   Pause-IR      Exit2-IR      --
Exit2-IR      0x8   Shift-IR      Update-IR     --
Update-IR     0xD   Run-Test/     Select-DR     IR = IR shift register
                    Idle
============  ====  ============  ============  ============================================

Five rising edges with ``tms`` high reach Test-Logic-Reset from any state.

* **tck-domain reset.** ``tck_rst`` is 1 at a rising edge when ``trst_n`` is 0 at that
  edge or the present state is Test-Logic-Reset. At such an edge the state becomes
  Test-Logic-Reset (``trst_n`` low) or follows the table (state Test-Logic-Reset, ``trst_n``
  high), the IR becomes IDCODE, and every tck-domain register takes its reset value.
* **TDO.** At every falling edge of ``tck``, ``tdo_en`` becomes 1 if the state is Shift-DR
  or Shift-IR and 0 otherwise, and ``tdo`` becomes bit 0 of the IR shift register
  (Shift-IR), bit 0 of the DR shift register (Shift-DR), or 0. These falling-edge flops
  never sample ``trst_n`` (the debugger changes it on that edge); they reset through the
  state, at the first falling edge in Test-Logic-Reset. So the first bit of a scan
  (bit 0 of the captured value) appears at the falling edge after Capture-xR, and the
  debugger samples each bit on the next rising edge, the edge that shifts it out.
* **Scan order.** Bit 0 first out of ``tdo``; the first bit into ``tdi`` ends in bit 0 after
  a scan of exactly the register's length. A longer scan leaves the last *length* bits;
  ``tdo`` then returns the bits shifted in *length* edges before.

**Deviations from IEEE 1149.1, stated here:**

* ``trst_n`` is sampled on the rising edge of ``tck`` (a synchronous reset), not
  asynchronous: the TAP resets only while ``tck`` runs.
* The IR and the DRs' parallel registers are updated on the rising edge that leaves
  Update-IR or Update-DR, half a period later than the standard's falling edge in that
  state. No scan sees the difference: the next capture is at least two edges later.
* The block has no boundary-scan register: EXTEST, SAMPLE and PRELOAD are not provided and
  their codes select BYPASS.

Instructions
============

The IR is 5 bits. Capture-IR loads 5'b00001 (the two low bits 01, as the standard asks).

=========  ==========  ==============  ===========  ===================================
code       name        DR              length       notes
=========  ==========  ==============  ===========  ===================================
5'h01      IDCODE      IDCODE          32           selected after every tck-domain reset
5'h08      CONTROL     CONTROL         32           version, parameters, sticky bits
5'h09      BUS         BUS             37 + ADDR_W  69 at ADDR_W 32, 101 at 64
5'h0A      RUNCTL      RUNCTL          72           halt, resume, step, trigger mask
5'h1F      BYPASS      BYPASS          1            captures 0
others     (BYPASS)    BYPASS          1            every unused code
=========  ==========  ==============  ===========  ===================================

The IDCODE DR captures the IDCODE parameter; its update does nothing. BYPASS captures 0.

The CONTROL DR
==============

32 bits, tck side only.

=======  =================  ===========================================================
bits     capture            update (1 = act; 0 = no change)
=======  =================  ===========================================================
[7:0]    VERSION = 8'h01    ignored
[15:8]   ADDR_W (32 or 64)  ignored
[19:16]  NUM_TRIG (1 .. 8)  ignored
[20]     BUSY_STICKY        1 clears BUSY_STICKY
[21]     BUS_ERR_STICKY     1 clears BUS_ERR_STICKY
[22]     LINK_RESET         1 clears LINK_RESET
[23]     LINK_UP (live)     ignored
[31:24]  0                  ignored
=======  =================  ===========================================================

* **BUSY_STICKY** is set by a BUS update with a read or write op that is not started
  (an access outstanding, or the link down) and by a RUNCTL update that is not sent
  (the command handshake still busy with the previous command, or the link down).
* **BUS_ERR_STICKY** is set when an access completes with an error response (RESP[1] = 1).
* **LINK_RESET** is set at every rising edge at which the tck side's link is in reset
  (see `Resets`_), so it reads 1 after every TAP reset and after every clk-side reset the
  link has seen, until cleared.
* **LINK_UP** is 1 when the tck side's link is out of reset: the clk side is out of reset
  and both sides have finished the link reset.
* A setting event at the edge of a clear wins: the bit stays 1. A tck-domain reset
  clears BUSY_STICKY and BUS_ERR_STICKY and sets LINK_RESET (every such edge is a link
  reset edge too).

The BUS DR
==========

Length 37 + ADDR_W. One access at a time; it moves 32 bits.

==================  ==========================================  =============================
bits                capture                                     update
==================  ==========================================  =============================
[0]                 DONE: the last access completed             OP[0]
[1]                 ERROR: its response was an error (RESP[1])  OP[1]
[2]                 BUSY: an access is outstanding              ignored
[4:3]               RESP: the last completed access's response  ignored
[36:5]              DATA                                        write data
[36 + ADDR_W:37]    ADDR: the address of the last access        address
==================  ==========================================  =============================

OP: 2'b00 nop, 2'b01 read, 2'b10 write, 2'b11 nop.

* **Start.** At the edge that leaves Update-DR with OP read or write, the access starts if
  the link is up and no access is outstanding (BUSY = 0 and the request handshake idle):
  BUSY = 1, DONE = 0, RESP = 0, ERROR = 0, ADDR = the address, DATA = the write data for a
  write and 0 for a read. Otherwise nothing of the BUS DR changes and BUSY_STICKY is set.
  A nop update changes nothing and sets nothing.
* **Completion.** When the response reaches the tck side while an access is outstanding:
  BUSY = 0, DONE = 1, RESP = the AXI response, ERROR = RESP[1], and for a read DATA = the
  read data (0 if RESP[1] is 1); a write keeps its write data in DATA. An error response
  sets BUS_ERR_STICKY. A response that arrives with no access outstanding (possible only
  after a link reset) is discarded.
* **Link reset** on the tck side (any cause) clears BUSY and leaves DONE, ERROR, RESP,
  DATA and ADDR as they are. An access cut by a link reset reads BUSY = 0 and DONE = 0;
  it may or may not have been performed on the bus.
* **Reset value** (tck-domain reset): every field 0.
* **Polling.** A debugger starts an access with one BUS scan and reads its result with the
  next BUS scans (the update of a nop scan changes nothing), repeating while BUSY = 1.

The RUNCTL DR
=============

Length 72. Every update sends its command word to the clk side; every capture shows the
latest run-control status snapshot received from the clk side.

=========  ===================================  ==============================================
bits       capture (status)                     update (command)
=========  ===================================  ==============================================
[0]        HALTED: the ``halted`` pin           HALT
[1]        RUNNING: STATE = RUN                 RESUME
[2]        STEPPING                             STEP
[3]        STATUS_VALID                         SET_MASK
[5:4]      STATE                                [4] CLEAR; [5] ignored
[8:6]      CAUSE                                ignored
[11:9]     TRIG_INDEX                           ignored
[15:12]    0                                    ignored
[23:16]    TRIG_MASK (bits >= NUM_TRIG are 0)   TRIG_MASK (bits >= NUM_TRIG ignored)
[39:24]    STEP_REMAINING                       STEP_COUNT
[71:40]    HALT_CYCLE                           ignored
=========  ===================================  ==============================================

* **Send.** At the edge that leaves Update-DR the command word (HALT, RESUME, STEP,
  SET_MASK, CLEAR, TRIG_MASK, STEP_COUNT) is sent if the link is up and the command
  handshake is idle (the previous command taken and the handshake back to idle, see
  `Handshake timing`_); otherwise it is dropped and BUSY_STICKY is set.
  A command with no bit set is sent and does nothing.
* **Status.** STATUS_VALID is 1 once a snapshot has arrived since the tck side's link
  came out of reset; while it is 0 every other field reads 0. The fields are those of
  one clk cycle (a snapshot is never mixed). STATE: 0 RUN, 1 HALT_WAIT, 2 HALTED,
  3 RESUME_WAIT. CAUSE: 0 NONE, 1 DEBUGGER, 2 STEP, 3 TRIGGER, 4 CORE.

Run control (clk side)
======================

States and the core-side handshake
----------------------------------

===========  ============================  =================================================
state        outputs                       meaning
===========  ============================  =================================================
RUN          halt_req 0, resume_req 0      the core runs (as far as this block knows)
HALT_WAIT    halt_req 1                    a halt was decided; waiting for ``halted`` = 1
HALTED       both 0                        the core is halted
RESUME_WAIT  resume_req 1                  a resume was asked; waiting for ``halted`` = 0
===========  ============================  =================================================

``halt_req`` = (state = HALT_WAIT) and ``resume_req`` = (state = RESUME_WAIT), both
registers. ``halted``, ``tap_exec_fire``, ``tap_exec_kill`` and ``trig_in`` are sampled
at each rising ``clk`` edge with no capture stage. In each cycle, with *running* =
(state = RUN) or (state = RESUME_WAIT and ``halted`` = 0), the first matching line applies:

==  ===========================================================  ===========================
#   condition in cycle *t*                                       state in *t* + 1 and record
==  ===========================================================  ===========================
1   running and a halt reason (below)                            HALT_WAIT; record the cause
2   state RUN and ``halted``                                     HALTED; record cause CORE
3   state RESUME_WAIT and not ``halted``                         RUN
4   state HALT_WAIT and ``halted``                               HALTED
5   state HALTED and not ``halted``                              RUN
6   state HALTED and a STEP command with STEP_COUNT > 0          RESUME_WAIT, stepping
7   state HALTED and a RESUME command                            RESUME_WAIT
==  ===========================================================  ===========================

Halt reasons, in priority order (the first gives the cause):

#. TRIGGER: some ``trig_in[i]`` is 1 with TRIG_MASK[i] = 0; TRIG_INDEX = the lowest such *i*.
#. STEP: stepping, a retire in *t*, and STEP_REMAINING = 1 at the start of *t*.
#. DEBUGGER: a HALT command presented in *t*.

A halt reason outside *running* (in HALT_WAIT, HALTED or RESUME_WAIT with ``halted`` high)
is ignored: it is not remembered. A command bit that no line takes in the present state
(RESUME or STEP outside HALTED, HALT outside *running*, STEP with count 0) does nothing.
A command is *presented* in the one cycle *D* in which the command handshake's
``dst_valid`` is 1; its HALT, STEP and RESUME bits count in *D* only.

* **Record.** Lines 1 and 2 write CAUSE, TRIG_INDEX (0 unless TRIGGER) and HALT_CYCLE =
  the cycle counter in *t*: the cycle of the trigger, of the Nth retire, of the command's
  presentation, or the first cycle ``halted`` was seen high. The record holds until the next
  such write or a CLEAR command, which sets CAUSE NONE, TRIG_INDEX 0, HALT_CYCLE 0 (a
  record written in the clear's cycle wins).
* **Step.** Line 6 loads STEP_REMAINING = STEP_COUNT and sets stepping. In each *running*
  cycle with stepping and a retire (``tap_exec_fire`` and not ``tap_exec_kill``)
  STEP_REMAINING decreases by one; the retire that takes it to 0 is the STEP halt reason.
  Entering HALT_WAIT or HALTED clears stepping and STEP_REMAINING whatever the cause (a
  trigger or a HALT cancels a step). Retires outside *running* are not counted.
* **Trigger mask.** A SET_MASK command loads TRIG_MASK[NUM_TRIG-1:0] at the end of its
  presentation cycle (any state): it masks triggers from the next cycle. Reset value: all
  ones (no trigger halts until the debugger unmasks one).
* **Cycle counter.** 32 bits, 0 in the first cycle after ``rst_n`` and in reset cycles, +1
  a cycle, wrapping. Reset state: RUN, stepping 0, record zero.

Timing in clk cycles
--------------------

====================================  ======================================================
event in cycle *t*                    at the pins
====================================  ======================================================
unmasked ``trig_in`` (running)        ``halt_req`` = 1 from *t* + 1: no crossing on this path
Nth retire while stepping             ``halt_req`` = 1 from *t* + 1
``halted`` first high in HALT_WAIT    ``halt_req`` = 0 from *t* + 1
``halted`` first low in RESUME_WAIT   ``resume_req`` = 0 from *t* + 1
command presented in cycle *D*        ``halt_req`` or ``resume_req`` = 1 from *D* + 1
====================================  ======================================================

A command leaves the tck side at the edge that leaves Update-DR; it is presented in cycle
*D*, which begins at the third or fourth rising ``clk`` edge after that ``tck`` edge (see
`Handshake timing`_), so ``halt_req`` rises at the fourth or fifth ``clk`` edge after it.
``halt_req`` is always high for at least one cycle, even when ``halted`` is already high.

The AXI4-Lite master (clk side)
===============================

One access at a time. States IDLE, WRITE, READ, RESPOND.

* A request is presented (cycle *D*) only in IDLE. In *D* + 1 the master drives, for a
  write, ``awvalid`` = ``wvalid`` = 1 with ``awaddr`` = ADDR, ``wdata`` = DATA,
  ``wstrb`` = 4'hF; for a read, ``arvalid`` = 1 with ``araddr`` = ADDR. ``awprot`` =
  ``arprot`` = 3'b001 (privileged, secure, data). Each valid stays high until its
  handshake and is low from the next cycle; address and data do not change meanwhile.
* ``bready`` is 1 from the cycle after both the AW and W handshakes have completed until
  the B handshake; ``rready`` is 1 from the cycle after the AR handshake until the R
  handshake. The cycle of the B or R handshake is *E*.
* In *E* + 1 (RESPOND) the master sends the response {data, resp} to the tck side: data =
  ``rdata`` for a read with ``rresp[1]`` = 0, else 0; resp = ``bresp`` or ``rresp``. OKAY
  and EXOKAY are successes; SLVERR and DECERR are errors, reported as RESP. The response
  leaves at the edge ending *E* + 1 (later only if the response handshake is still
  returning to zero after the previous response, possible only for an access started
  within a few ``tck`` periods of the previous completion); IDLE follows.
* There is no time-out: a slave that never answers leaves BUSY at 1 until ``rst_n``.
* ``rst_n`` drops every valid and ready in the reset cycles and returns to IDLE.
* **Link reset** on the clk side (any cause) while the master is in WRITE, READ or
  RESPOND, or in a cycle *D*, marks the access *discarded*: it completes on the bus as
  usual and its response is not sent. A request is never presented while the master is
  busy, so an access started after the link came back waits until the discarded one ends.

End to end, a read whose slave answers AR in *D* + 1 and R in *D* + 2 (*E*) has ``arvalid``
from the fourth or fifth ``clk`` edge after the Update-DR edge; the response leaves at the
``clk`` edge ending *E* + 1 = *D* + 3, and BUSY = 0 with DONE = 1 from the fourth or fifth
``tck`` edge after that one, so a Capture-DR at a later edge reads them.

Clock-domain crossings
======================

Two wrappers, one module per file, are the only cells that connect the domains.

``apron_sync_bit`` (parameter RESET_VALUE): two flops in the destination domain, the first
of which samples the asynchronous input. Ports ``clk``, ``rst_n`` (destination reset,
synchronous, both flops take RESET_VALUE), ``bit_in``, ``bit_out``. A change of
``bit_in`` before destination edge *k*\ :sub:`1` shows on ``bit_out`` after edge
*k*\ :sub:`1` + 1; *k*\ :sub:`1` is the first or, when that edge samples near the change,
the second destination edge after the change. Used for the link's reset requests and
echoes, and inside the handshake for its request and acknowledge.

``apron_sync_handshake`` (parameter WIDTH): a four-phase (return-to-zero)
request/acknowledge handshake carrying a WIDTH-bit word. Only a rising request asks for a
take; the falling request and acknowledge return the handshake to idle.

=================  ======  ========  =======================================================
port               dir     domain    meaning
=================  ======  ========  =======================================================
``src_clk``        in      src       source clock
``src_rst_n``      in      src       source reset (the source side's link reset)
``src_send``       in      src       at this edge, if not busy: hold ``src_word``, raise the
                                     request
``src_word``       in      src       the word to send
``src_busy``       out     src       the request or the synchronized acknowledge is high
``dst_clk``        in      dst       destination clock
``dst_rst_n``      in      dst       destination reset (the destination's link reset)
``dst_ready``      in      dst       the destination may take a word at this edge
``dst_valid``      out     dst       register: one cycle, ``dst_word`` is a new word
``dst_word``       out     dst       register: the last word taken
=================  ======  ========  =======================================================

The four phases, each seen by the other end through an ``apron_sync_bit``:

#. **Send.** At a source edge with ``src_busy`` 0 and ``src_send`` 1 the source loads the
   held word from ``src_word`` and raises the request. A ``src_send`` while busy is
   ignored (the users never do it).
#. **Take.** At a destination edge with the synchronized request high, the acknowledge
   low and ``dst_ready`` 1, the destination loads ``dst_word`` from the held word, raises
   the acknowledge and sets ``dst_valid`` for the next cycle.
#. **Request low.** At the first source edge at which the synchronized acknowledge is
   high, the source lowers the request.
#. **Acknowledge low.** At the first destination edge at which the synchronized request
   is low, the destination lowers the acknowledge, whatever ``dst_ready``.

``src_busy`` = request or synchronized acknowledge: the next send waits until the
acknowledge has been seen low. Between two takes the destination has seen the request
low, and only a send raises it, so each send is taken at most once. The held word is
stable from at least two destination edges before the edge that loads it until after that
load: the take needs the request sampled high two edges earlier, the request rose at the
send that loaded the word, and the next send needs the acknowledge of this take back low.
The constraints bound that path to one clk period (see `Constraints`_). Out of reset, a
word is taken exactly once.

* **Reset.** The source's reset lowers the request (a return to zero, never a request)
  and resets its acknowledge synchronizer to 1, so after the reset the source is busy
  until it has seen the acknowledge low from the destination's present state. The held
  word keeps its value through the reset: it is data held until acknowledged, and only a
  send loads it. The destination's reset raises the acknowledge, resets its request
  synchronizer to 1, and clears ``dst_word`` and ``dst_valid``: after its reset the
  destination takes nothing until it has seen the request low, so a request that is high
  when it leaves reset, which it may already have taken, is acknowledged without a take
  and its word, in flight when the reset began, is dropped.
* **The link's guarantee.** The handshake relies on one property of the link (see
  `Resets`_): while either end is in reset, the other end's reset begins before the first
  end leaves its own. The ends may leave reset in either order, some edges apart.

Why no word is taken twice or torn, for any interleaving of the two resets with the four
crossings at edge granularity (each synchronizer settling one or two edges after a
change):

* *No take twice* needs nothing of the link: a take needs the acknowledge low; after a
  take and after a destination reset the acknowledge is high and falls only once the
  destination has sampled the request low, after which a take needs a new rise of the
  request, that is a new send. A source reset only lowers the request.
* *No torn or stale word*: every send finds no older request that the destination can
  still take. Without a source reset, the send needs the acknowledge seen low after it was
  seen high for the previous request (taken, or dropped by a destination reset). After a
  source reset, the acknowledge seen low was sampled after the reset, and the destination
  has been reset since the source's reset began, so only a request raised after that
  reset can be taken. So a take loads the word of the latest send, held stable since that
  send; a take of the request in flight at a source reset happens while the source is
  still in reset, when no send can change the held word.
* *No hang*: from every state the phases move on, and a reset only moves the handshake
  into one of them: request high, acknowledge low: take (once ``dst_ready``); both high:
  request low; request low, acknowledge high: acknowledge low; both low: idle. While the
  destination is in reset the acknowledge stays high, so the source sends nothing into a
  destination in reset.

A word in flight at the first edge of a reset, by how far the destination had got with
it at that edge (its request not yet sampled high, sampled high but not taken, or taken)
and by which end is reset first (the other end follows within that reset, as the link
guarantees):

==================  ==========================================  ======================
at the first edge   source reset first                          destination reset first
==================  ==========================================  ======================
not sampled         dropped: the request falls before the       dropped: the
                    destination samples it high (else as the    acknowledge is high
                    next line)                                  from the reset
sampled, not taken  taken whole if the destination takes it     dropped
                    before its own reset begins (the source is
                    still in reset), else dropped
taken               taken once: the falling request and the     taken once
                    destination's reset lead only to idle
==================  ==========================================  ======================

A send in the edges between a destination reset and the source's own (the source has not
yet seen the raised acknowledge) is dropped the same way. Whether a synchronizer settles
one edge or two after a change only moves a case from one line to the next; each line
ends idle, with the word taken once or not at all, and no word taken that no send loaded.

Handshake timing
----------------

With the send at source edge *e*:

* the destination loads the word (phase 2) at its third or fourth edge after *e*, and
  ``dst_valid`` is high in the following cycle, *D*, so the user acts at the fourth or
  fifth destination edge after *e*;
* the source lowers the request at its third or fourth edge after the loading edge;
* the destination lowers the acknowledge at its third or fourth edge after that;
* ``src_busy`` falls after the second or third source edge after that, and the next send
  can happen at the following edge.

Each of the four phases takes three or four edges of the clock that sees it. At TCK =
clk / 4 a handshake accepts a new send within 10 ``tck`` periods of the previous one, in
either direction.

After its own reset the source is busy until its acknowledge synchronizer has sampled the
acknowledge low: ``src_busy`` falls after the second source edge out of reset at the
earliest, later while the destination holds the acknowledge high (during its reset and up
to its third edge out of it, when it has sampled the request low).

==============================  =============  ============================================
handshake                       width          word
==============================  =============  ============================================
request, tck to clk             ADDR_W + 33    {address, write data, write (1) / read (0)}
response, clk to tck            34             {data[31:0], resp[1:0]}
command, tck to clk             29             {STEP_COUNT[15:0], TRIG_MASK[7:0], CLEAR,
                                               SET_MASK, STEP, RESUME, HALT}
status, clk to tck              66             {HALT_CYCLE[31:0], STEP_REMAINING[15:0],
                                               TRIG_MASK[7:0], TRIG_INDEX[2:0], CAUSE[2:0],
                                               STATE[1:0], stepping, halted}
==============================  =============  ============================================

The status source sends a snapshot whenever it is not busy and its link is up: the word
holds the run-control registers' values in the cycle of the send (the ``halted`` pin in
that cycle). Snapshots arrive in order; a change of the run-control state appears in
RUNCTL captures within 16 ``tck`` periods (TCK at most clk / 4): a snapshot sent just
before the change is loaded within 4 periods, the next send follows within 6 more, its
load within 4 more, and a capture shows it within 2. The request
destination is ready only in the master's IDLE in a cycle with no request presented; the
others are always ready.

The BUS request handshake may still be returning to zero when the response arrives: with
a slave that answers at once, a start up to 5 ``tck`` edges after BUSY has fallen can
find it busy and is refused (BUSY_STICKY). A start at the end of a full BUS scan whose
capture read DONE never meets it.

Resets
======

Each domain has a synchronous reset: ``tck_rst`` (``trst_n`` low at a rising ``tck`` edge,
or Test-Logic-Reset) and ``rst_n`` for ``clk``. A reset of one side resets that side's
logic only; the other side sees it through the *link*:

* **Link rounds.** Each side keeps a request flop, and every link reset of a side (below)
  is a *round* of that side, which lasts until the side has seen its *echo* (the other
  side's synchronized view of the request, synchronized back) high in a new sample and then
  low. The own reset sets the request and resets the echo synchronizer, so every echo
  sample after it is new: the request is cleared at the first edge out of reset that sees
  the echo high. A link reset that begins otherwise (the other side's request seen here,
  or a late echo) begins a round at its first edge, which discards the two echo samples
  the synchronizer already holds; the request is set at that edge if the echo is low, else
  at the first edge that sees a new sample of it low (the view of the earlier request has
  then fallen), and cleared at the first edge after that which sees a new sample of the
  echo high, the round's fourth edge at the earliest. Four ``apron_sync_bit`` carry the
  two requests and the two echoes (each reset by its own domain's reset to 0).
* **Link reset in a domain** = own reset, or own request, or own echo, or the other
  side's request as seen here. While it is 1 the domain's ends of all four handshakes
  are held in reset. A round's request, once the other side sees it, puts that side in
  link reset too; if that side was out of it, this begins a round there, whose request
  comes back here while this side is still in its own round.
* **The guarantee.** The one property the handshakes rely on (see `Clock-domain
  crossings`_): while either side is in link reset, the other side's link reset begins
  before the first side leaves its own, for any sequence of resets of either side, at any
  clock ratio. A side leaves only once its echo has fallen after a new sample of it high:
  the other side's view of the request was high after the round began and has fallen
  since, and the edge at which it fell is an edge of the other side in link reset (the
  view is a term of its link reset), before this side leaves. By case:

  - *A reset while an earlier round's view is still high* (at the other side, or on its
    way back): that view may clear the new request at once, but it was sampled after the
    reset, and its fall is still to come, at an edge of the other side in link reset.
  - *A request cleared so* may be short and reach the other side only after this side has
    left: there it begins a link reset out of the own reset, that is a round, which holds
    that side until this one has been in link reset again.
  - *A reset of the other side during the round* resets its view to 0: the edge at which
    the view falls is a reset edge, again one in link reset.
  - *A link reset begun by the other side's request, or by a late echo*, is a round like
    any other and is covered the same way; begun by a late echo, it raises its request
    only once that echo has fallen, so the late view is not taken for the answer to it.
  - *A synchronizer settling one edge or two after a change* only moves these edges.

* **No deadlock.** Once both own resets stay off and both clocks run, every round ends: it
  waits for a low echo only while its request is low, so the other side's view of it
  falls; its request then stays high only until the view of it has come back, and its echo
  falls once that view has. Only a request cleared by an earlier request's view (after an
  own reset) can reach the other side late; the round that its late view or late echo
  begins raises a request that its own echo answers, and a round begun by the other
  side's request sends its request back while that side is still in its round (half a
  round trip against a whole one, at any steady clock ratio), so it begins no further
  round there, and both sides come out.
* **No word lost or duplicated** once both sides are out of the link reset: every word
  sent after that is taken exactly once. A word in flight when a link reset begins is
  dropped whole or taken whole as sent, never taken twice, and no word is taken that no
  send loaded (see `Clock-domain crossings`_). So a BUS access whose request was taken is
  performed once; it completes with the slave's response if that response reaches the tck
  side before the link reset does, else it is cut and its response discarded.
* **Handshakes after a link reset.** Each handshake source is busy after its link reset
  until it has seen its destination's acknowledge low (see `Handshake timing`_). The clk
  side leaves the link reset at most three ``clk`` edges after the tck side, and before it
  after a clk-side reset of a link that was up, whose round on the tck side ends last.
  With TCK at most clk / 4, the BUS request and RUNCTL command handshakes accept a send
  from the third ``tck`` edge after the tck side leaves the link reset (LINK_UP 1) when the
  clk side has left before it, and from the fifth at the latest; an update before that is
  refused (BUSY_STICKY). An update in a scan after the capture that read LINK_UP 1 never
  meets it. The first status snapshot reaches RUNCTL captures within 10 ``tck`` periods
  after the tck side leaves the link reset.
* **Duration.** The link needs both clocks to come up. With both running and TCK at most
  clk / 4, LINK_UP reads 1 in captures from 16 ``tck`` periods after the last reset edge
  of either side. The longest case is a reset of one side just after a round of it: an
  earlier view clears the new request early, and its late view or late echo begins two
  more rounds, one on each side (each crossing takes two or three edges of the clock that
  sees it; a capture samples the link reset of the edge before it). With ``tck`` stopped
  the clk side stays in link reset after ``rst_n``; halt on trigger, steps already running
  and the bus master's access in flight go on.

What each side's reset does to the other side's view:

``tck_rst`` (Test-Logic-Reset or ``trst_n``)
   *tck side*: the TAP, the IR (IDCODE), the CONTROL sticky bits, every BUS DR field and
   the status view are reset; LINK_RESET is set; the link goes through reset.
   *clk side*: the run-control state, trigger mask, record and cycle counter are
   unchanged (a running core keeps running, a held ``halt_req`` stays); an access in
   flight completes on the bus with its response discarded; a command in flight is
   presented as sent or dropped.

``rst_n``
   *clk side*: everything is reset: run control to RUN with ``halt_req`` and
   ``resume_req`` 0, the mask all ones, record and cycle counter 0, the master in IDLE with
   every AXI valid and ready 0.
   *tck side*: the link goes through reset: BUSY is cleared, STATUS_VALID reads 0 until
   a new snapshot arrives, LINK_RESET is set, a command not yet taken is dropped; the TAP,
   the IR and the other DR fields are unchanged.

Constraints
===========

``flow/apron_jtag.sdc``: ``clk`` at 25 ns and ``tck`` at 100 ns, in asynchronous clock
groups. The one timing exception of the project is a maximum data-path delay of one clk
period (25 ns) from each handshake's held word register to the destination's word
register: the word is stable for at least two destination periods before it is loaded,
and the bound keeps the path and its bits' skew within one period of the faster clock,
which is what that argument needs. OpenSTA drops every path between asynchronous groups,
that bound included, unless the groups allow paths; they do, so the synchronizers' first
flops are also timed, at the nearest pair of edges (one clk period), which a single wire
meets. There is no false path. Every port but the clocks has an input or output delay in
its own clock.

Units
=====

======================  ==========  ================================================================
unit                    domain      interface
======================  ==========  ================================================================
apron_jtag              both        top: parameters, legality check, wiring only
apron_jtag_tap          tck         in: ``tck``, ``trst_n``, ``tms``, ``tdi``, ``dr_tdo``; out:
                                    ``tck_rst`` = not ``trst_n`` or present state Test-Logic-Reset;
                                    ``capture_dr``, ``shift_dr``, ``update_dr`` = present state is
                                    Capture-DR, Shift-DR, Update-DR (combinational from the state
                                    register alone, acted on at the next rising edge);
                                    ``ir`` (the IR register); ``tdo``, ``tdo_en`` (falling-edge flops)
apron_jtag_dr           tck         in: ``tck_rst``, ``lr_tck``, ``ir``, the DR strobes, ``tdi``;
                                    handshake ends (request and command sources, response and
                                    status destinations); out: ``dr_tdo``
apron_jtag_link         both        out: ``lr_tck`` (tck side link reset), ``lr_clk``; four sync_bit
apron_jtag_link_side    either      one side's rounds: in: ``clk``, ``own_rst``, ``echo``,
                                    ``other_rq_seen`` (both synchronized); out: ``rq``, ``lr``
apron_jtag_axil_master  clk         request destination, response source, ``m_axil_*``, ``lr_clk``
apron_jtag_runctl       clk         command destination, status source, core pins, ``trig_in``
apron_sync_bit          dst         two-flop bit synchronizer
apron_sync_handshake    both        four-phase request/acknowledge handshake, held word
======================  ==========  ================================================================

Bound checkers: ``sva/apron_sync_handshake_sva.sv`` (the four phases in order on each
side and within the edge counts of `Handshake timing`_, busy and the acknowledge high after a reset, held word stable while busy and for two
destination edges before a take, no send while busy accepted, the word taken equal to the
held one and to the latest word a send loaded, through any reset, no loaded word taken
twice, ``dst_valid`` one cycle per taken word), ``sva/apron_jtag_tap_sva.sv`` (the state table, five TMS-high edges to
Test-Logic-Reset, IR = IDCODE after a reset, ``tdo_en`` only in shift states, ``tdo`` 0
when not enabled), ``sva/apron_jtag_runctl_sva.sv`` (never both requests, each held until
its answer, a trigger halting in the next cycle), ``sva/apron_jtag_axil_master_sva.sv``
(valids held and payload stable until the handshake, one access at a time) and
``sva/apron_jtag_link_side_sva.sv`` (a side's link reset as its four terms, every link reset
a round with its request set at the first edge and cleared only by a new echo) and
``sva/apron_jtag_link_sva.sv`` (each side leaving its link reset only after an edge of the
other side in link reset since it began).

What is checked where
=====================

* ``make lint``: Verilator ``-Wall`` and slang at every listed configuration.
* ``make elab``: Yosys at each configuration, the illegal ones failing, and the crossing
  check: with the two wrappers kept as hierarchy and removed from the netlist, no flop
  clocked by ``tck`` and no tck-side output (``tdo``, ``tdo_en``) is in the fan-out cone of
  a flop clocked by ``clk`` or of a clk-side input, none of the clk side in the cone of
  the tck side's flops and inputs (``tms``, ``tdi``, ``trst_n``), and every flop is
  clocked by one of the two clocks.
