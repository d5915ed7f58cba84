=====================================================
apron_axi_check: AXI4 data-port protocol checker
=====================================================

apron_axi_check is a passive, synthesizable checker that watches one AXI4 port (the
core's data port, or any AXI4 master and slave pair) and flags the protocol errors that
make a bus hang or a burst break on the board, with the first error captured in
registers. It is a companion block of apron-trace: it has its own top module, file list
(``rtl/apron_axi_check.f``) and tests, and needs no monitor instance. It reuses the
monitor's ``apron_axil_slave``. Every pin it watches is an input; it drives nothing on
the observed port.

The protocol rules are those of the *AMBA AXI and ACE Protocol Specification* (AXI4),
cited below by section.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

  port pins (inputs only)
  AW W B AR R, port_aresetn
        |
        v
  +-----------------+  cap_*   +-------------------+ x5 (AW, W, B, AR, R)
  | axi_check_      |--------->| axi_check_hs      |--- reset-valid, valid-drop,
  | capture         |    |     | handshake rules,  |    payload, ready time-out
  +-----------------+    |     | READY time-out    |---+ fire (handshake)
                         |     +-------------------+   |
                         |     +-------------------+   |
                         +---->| axi_check_addr    |---|--- 8 address rules  (x2: AW, AR)
                         |     +-------------------+   |  lane_ok
                         |     +-------------------+   v
                         +---->| axi_check_wtrack  |<--+--- W and B rules, W overflow,
                         |     |  + axi_check_lanes|        write time-out, statistics events
                         |     +-------------------+
                         |     +-------------------+
                         +---->| axi_check_rtrack  |------- R rules, R overflow,
                               +-------------------+        read time-out, statistics events
                                        |
                                        v  rule vector [48:0], info per source
  s_axil_* <--> apron_axil_slave <--> +-----------------+
                                      | axi_check_regs  |--> error_pulse, trigger, irq
                                      | enables, sticky, |
                                      | counters, capture|
                                      | statistics       |
                                      +-----------------+

============================  ================================================================
unit                          role
============================  ================================================================
``apron_axi_check``           top level: ports, parameter legality, wiring only
``apron_axi_check_capture``   one register stage on every observed pin and ``port_aresetn``
``apron_axi_check_hs``        one per channel: handshake rules, READY time-out, handshake
``apron_axi_check_addr``      one per direction: the eight address rules (combinational)
``apron_axi_check_lanes``     the byte-lane calculator (combinational)
``apron_axi_check_wtrack``    the write tracker: AW and W matching, B matching, paused mode,
                              sync wait, ages and write time-outs
``apron_axi_check_rtrack``    the read tracker: R matching, paused mode, sync wait, ages and
                              read time-outs
``apron_axi_check_quiet``     one per tracker: the quiet count and the end of the sync wait's
                              quiet run
``apron_axi_check_stats``     one per direction: completed count, latency sum and maximum,
                              high-water mark
``apron_axi_check_regs``      register map, SLVERR decode, rule enables, sticky bits, rule
                              counters, first-error capture, ``error_pulse``, ``trigger``,
                              ``irq``
``apron_axil_slave``          the monitor's AXI4-Lite protocol engine (unchanged)
============================  ================================================================

Parameters
==========

==========  ================  =======  ===============================================
parameter   legal             default  meaning
==========  ================  =======  ===============================================
ADDR_W      32, 64            32       AxADDR width
DATA_W      32, 64, 128       64       WDATA and RDATA width; WSTRB is DATA_W / 8
ID_W        1 .. 8            4        AWID, BID, ARID and RID width
MAX_WRITES  1 .. 16           4        writes tracked at once (see Write tracker)
MAX_READS   1 .. 16           4        reads tracked at once (see Read tracker)
==========  ================  =======  ===============================================

Any other value fails elaboration (``apron_axi_check`` then instantiates the missing module
``apron_illegal_parameter_combination``). The PARAM register reads [0] ADDR_W is 64;
[2:1] DATA_W code (0: 32, 1: 64, 2: 128); [7:4] ID_W; [12:8] MAX_WRITES;
[20:16] MAX_READS; [31:24] the number of rules, 49.

Below, DBB = DATA_W / 8 is the number of byte lanes.

Ports
=====

The observed port's pins carry the AXI4 names in lower case behind the prefix ``axi_``;
all are inputs. USER signals are not observed.

=========================================  =======  ==============================================
port                                       dir      meaning
=========================================  =======  ==============================================
``clk``, ``rst_n``                         in       the port's clock; the checker's synchronous
                                                    active-low reset
``port_aresetn``                           in       the observed port's own ARESETn, as on its pins
``axi_awid[ID_W-1:0]``                     in       write address channel: AWID
``axi_awaddr[ADDR_W-1:0]``                 in       AWADDR
``axi_awlen[7:0]``, ``axi_awsize[2:0]``    in       AWLEN, AWSIZE
``axi_awburst[1:0]``, ``axi_awlock``       in       AWBURST, AWLOCK (1: exclusive)
``axi_awcache[3:0]``, ``axi_awprot[2:0]``  in       AWCACHE, AWPROT
``axi_awqos[3:0]``, ``axi_awregion[3:0]``  in       AWQOS, AWREGION
``axi_awvalid``, ``axi_awready``           in       AWVALID, AWREADY
``axi_wdata[DATA_W-1:0]``                  in       write data channel: WDATA
``axi_wstrb[DATA_W/8-1:0]``                in       WSTRB
``axi_wlast``                              in       WLAST
``axi_wvalid``, ``axi_wready``             in       WVALID, WREADY
``axi_bid[ID_W-1:0]``, ``axi_bresp[1:0]``  in       write response channel: BID, BRESP
``axi_bvalid``, ``axi_bready``             in       BVALID, BREADY
``axi_arid`` ... ``axi_arready``           in       read address channel, as the AW signals
                                                    (``axi_arid``, ``axi_araddr``, ``axi_arlen``,
                                                    ``axi_arsize``, ``axi_arburst``,
                                                    ``axi_arlock``, ``axi_arcache``,
                                                    ``axi_arprot``, ``axi_arqos``,
                                                    ``axi_arregion``, ``axi_arvalid``,
                                                    ``axi_arready``)
``axi_rid[ID_W-1:0]``                      in       read data channel: RID
``axi_rdata[DATA_W-1:0]``                  in       RDATA
``axi_rresp[1:0]``, ``axi_rlast``          in       RRESP, RLAST
``axi_rvalid``, ``axi_rready``             in       RVALID, RREADY
``s_axil_*``                               --       AXI4-Lite slave, 32-bit data, 12-bit address,
                                                    as the monitor's
``error_pulse``                            out      register: an enabled error in the previous
                                                    capture cycle
``trigger``                                out      register: the previous capture cycle's enabled
                                                    error was captured (the first one)
``irq``                                    out      register: IRQ_STATUS AND IRQ_ENABLE is not zero
=========================================  =======  ==============================================

The payload of a channel is every observed signal of it but VALID and READY: AW and AR
carry ID, ADDR, LEN, SIZE, BURST, LOCK, CACHE, PROT, QOS and REGION; W carries WDATA,
WSTRB and WLAST; B carries BID and BRESP; R carries RID, RDATA, RRESP and RLAST.

Timing
======

==========  ====================================================================
cycle       what happens
==========  ====================================================================
t           the port drives its pins
t + 1       capture cycle: every rule is judged from the capture registers and the
            trackers' state at the start of the cycle; trackers, counters, sticky
            bits, IRQ_STATUS and the capture update at its end
t + 2       ``error_pulse`` and ``trigger``; the new register values are readable
t + 3       ``irq``
==========  ====================================================================

Every statement below about "cycle *c*" means a capture cycle: the pins sampled at the
end of cycle *c* - 1 and judged in *c*. The *time* of cycle *c* is the 64-bit cycle
counter in *c*: 0 in the first cycle after ``rst_n`` is released, one more every cycle.
The capture registers reset to the idle values (every VALID and READY 0,
``port_aresetn`` 1), so the first cycle after ``rst_n`` is an ordinary cycle with every
VALID 0, not a port-reset cycle.

A *port-reset cycle* is a capture cycle whose sampled ``port_aresetn`` pin was 0. A channel
*fires* (a handshake, a *beat*) in a cycle that is not a port-reset cycle and has its
VALID and READY both 1. Trackers only see beats.

The checker judges one beat per channel per cycle on all five channels at once, with no
stall and no limit on run length.

Rules
=====

Every rule is a bit of the 49-bit rule vector, judged in each capture cycle. The code is
the bit position; it is also the capture priority (the lowest code of a cycle is
captured). The *info* column names the channel whose info (see Capture) is captured.
Channel codes: 0 AW, 1 W, 2 B, 3 AR, 4 R.

Handshake rules, one of each per channel X, where the channel index *x* is 0 (AW),
1 (W), 2 (B), 3 (AR), 4 (R); see the *AMBA AXI* specification, sections A3.1.2 "Reset"
and A3.2.1 "Handshake process":

========  ====================  ====  ===============================================================
code      name                  info  fires in cycle *c* when
========  ====================  ====  ===============================================================
0 + x     X_RESET_VALID         X     *c* is a port-reset cycle and X's VALID is 1
5 + x     X_VALID_DROP          X     X is *waiting* in *c* (below) and its VALID is 0
10 + x    X_PAYLOAD             X     X is waiting in *c*, its VALID is 1 and its payload differs
                                      from the payload of *c* - 1
15 + x    X_READY_TIMEOUT       X     X's VALID has been 1 with READY 0 for READY_TIMEOUT cycles in a
                                      row ending with *c* (READY_TIMEOUT not 0; once per wait)
========  ====================  ====  ===============================================================

X is *waiting* in cycle *c* when neither *c* - 1 nor *c* is a port-reset cycle, and in
*c* - 1 X's VALID was 1 and its READY 0. The VALID of the master's channels (AW, W, AR)
and of the slave's (B, R) are judged alike. READY may change at any time.

The *wait count* of X in cycle *c* is the number of consecutive cycles ending with *c*
in which X's VALID is 1, its READY is 0 and the cycle is not a port-reset cycle
(0 when *c* itself is not one of them). X_READY_TIMEOUT fires in the cycle in which the
wait count equals READY_TIMEOUT. The count is kept in 16 bits and stops at 65,535; it
fires only in the cycle it reaches the value, so a wait fires at most once.

Address rules, one set per direction: codes 20 .. 27 judge every AW beat (info AW),
codes 28 .. 35 every AR beat (info AR), in this order (section A3.4.1 "Address
structure", A4.4 "Memory types", A7.2 "Exclusive accesses"). Below, LEN = AxLEN + 1
beats, S = 2^AxSIZE bytes, A = AxADDR:

==========  ===================  ====================================================================
code        name                 fires on a beat with
==========  ===================  ====================================================================
20 / 28     x_BURST_RESERVED     AxBURST = 2'b11
21 / 29     x_WRAP_LEN           AxBURST = WRAP (2'b10) and LEN not 2, 4, 8 or 16
22 / 30     x_WRAP_ALIGN         AxBURST = WRAP and A not a multiple of S
23 / 31     x_FIXED_LEN          AxBURST = FIXED (2'b00) and LEN > 16
24 / 32     x_SIZE_WIDE          S > DBB
25 / 33     x_CROSS_4K           AxBURST = INCR (2'b01) and (A_al mod 4096) + LEN x S > 4096, where
                                 A_al is A rounded down to a multiple of S: the burst's last byte
                                 is in another 4 KB page than its first
26 / 34     x_EXCL               AxLOCK = 1 and any of: LEN x S is not a power of two, LEN x S is
                                 over 128, LEN > 16, A is not a multiple of LEN x S
27 / 35     x_CACHE_RESERVED     AxCACHE is 4'b0100, 4'b0101, 4'b1000, 4'b1001, 4'b1100 or 4'b1101
==========  ===================  ====================================================================

The reserved AxCACHE values are those absent from the memory type table of section A4.4:
the legal ones are 0000, 0001, 0010, 0011 (Device and Normal Non-cacheable), 0110, 0111,
1010, 1011, 1110 and 1111 (Write-through and Write-back with their allocate hints), for
reads and writes alike; in other words AxCACHE[3:2] is not zero while AxCACHE[1]
(Modifiable) is 0. The address rules are judged on the beat in every mode, paused or not.

Tracker rules (see Write tracker and Read tracker for when each is judged):

====  =================  ========  ===============================================================
code  name               info      fires on
====  =================  ========  ===============================================================
36    W_LAST_LEAD        AW        an AW beat whose write's data came first and whose beat count
                                   disagrees with AWLEN: the data burst ended with WLAST after a
                                   count other than LEN beats, or LEN or more beats came without
                                   WLAST
37    W_NO_BURST         W         a W beat that starts a data burst while MAX_WRITES data bursts
                                   already lead their addresses (no burst left to lead)
38    W_LAST             W         a W beat of a write whose address is known: WLAST on beat
                                   *n* < LEN - 1, or no WLAST on beat *n* = LEN - 1
39    W_STRB             W         a W beat of a lane-checked write with a WSTRB bit set outside
                                   the beat's byte lanes (see Byte lanes)
40    B_NO_WRITE         B         a B beat with no tracked write of its BID whose address and last
                                   data beat have both been seen
41    B_EXOKAY           B         a matched B beat with BRESP = EXOKAY (2'b01) to a write with
                                   AWLOCK = 0
42    R_NO_READ          R         an R beat with no tracked read of its RID
43    R_LAST             R         a matched R beat: RLAST on beat *n* < LEN - 1, or no RLAST on
                                   beat *n* = LEN - 1
44    R_EXOKAY           R         a matched R beat with RRESP = EXOKAY to a read with ARLOCK = 0
45    W_OVERFLOW         AW or W   a request that would leave more than MAX_WRITES writes tracked:
                                   info AW when the cycle's AW beat is part of it, else W
46    R_OVERFLOW         AR        an AR beat that would leave more than MAX_READS reads tracked
47    W_RESP_TIMEOUT     (entry)   a write without its B for RESP_TIMEOUT cycles
48    R_RESP_TIMEOUT     (entry)   a read without its last R beat for RESP_TIMEOUT cycles
====  =================  ========  ===============================================================

Beat numbers *n* count from 0. The response codes are those of section A3.4.4 "Read and
write response structure" (OKAY 00, EXOKAY 01, SLVERR 10, DECERR 11); only EXOKAY is
judged.

Port reset
----------

In a port-reset cycle the only rules judged are X_RESET_VALID. At the end of it every
tracker is emptied (both directions leave the paused mode and the sync wait), every wait
count is 0 and no channel is waiting in the next cycle: the transactions of the port are
abandoned, as the AXI reset abandons them.

Synchronisation
---------------

The checker's ``rst_n`` does not reset the port, so after it the checker may not have seen
the transactions in flight. Each direction is in one of three modes:

=========  ==================================  ==================================================
mode       tracker                             left at the end of
=========  ==================================  ==================================================
tracked    the list; every rule judged         an overflow cycle (to paused)
paused     the pending counts (see Capacity)   a drain (to tracked); a cycle whose beats would
                                               take a pending count outside its range (to the
                                               sync wait); a port-reset cycle (to tracked)
sync wait  empty; the quiet count              a completed quiet run or a port-reset cycle (to
                                               tracked, with an empty list)
=========  ==================================  ==================================================

Both directions are in the *sync wait* (*unsynchronised*) from ``rst_n``; a paused
direction enters it when a pending count would leave its range, as that count can no
longer prove a drain. A direction is never paused and in the sync wait at once.

While a direction is in the sync wait, its tracker is empty and judges nothing, exactly
the set that the paused mode does not judge (write: rules 36 .. 41, 45 and 47, W_OVERFLOW's
capacity check included; read: 42 .. 44, 46 and 48), and it has no entries, so no response
time-out of that direction fires. Its statistics count nothing, its tracker-derived capture
fields are 0 (see Info) and no pending counts are kept. Handshake rules, READY time-outs and
address rules are judged as always.

A direction leaves the sync wait, and is tracked from the next cycle with an empty list, at
the end of:

a. a port-reset cycle (it ends the paused mode and the sync wait of both directions); or
b. the cycle that completes a *quiet run* of that direction: QUIET consecutive capture
   cycles, none a port-reset cycle, in which none of the direction's channels has VALID 1
   (write: AW, W and B; read: AR and R).

QUIET is RESP_TIMEOUT when RESP_TIMEOUT is not 0, else 256. The *quiet count*, 16 bits per
direction, runs only in the sync wait: it is 0 when the sync wait begins, restarts at 0 in
any cycle with one of the direction's VALIDs 1 (so a cycle with a beat never synchronises)
and otherwise counts the cycle; the run completes in the first cycle in which the count,
that cycle included, is QUIET or more (more only when RESP_TIMEOUT is lowered during a run).
A transaction begun before the checker's reset that answers after a quiet run of
RESP_TIMEOUT cycles is late by the checker's own time-out anyway; with the time-outs off,
256 quiet cycles stand in for one.

STATUS.W_SYNC_WAIT and R_SYNC_WAIT read 1 in every capture cycle in which their direction
is in the sync wait: from the first cycle after ``rst_n``, or after the cycle that left the
paused mode for it, to the cycle that synchronises it, as W_PAUSED and R_PAUSED do for the
paused mode.

A port reset synchronises exactly; a quiet run does not. Known limits, each misjudged:

* with RESP_TIMEOUT 0, a response that comes more than 256 quiet cycles after its request
  across a checker reset or a pending count leaving its range (B_NO_WRITE or R_NO_READ);
* a write whose data led its address across the checker reset and whose address comes
  after the quiet run;
* a W burst that pauses for a whole quiet run (its later beats start a new write).

Byte lanes
==========

A write is *lane-checked* when its AW beat passes x_BURST_RESERVED, x_SIZE_WIDE,
x_WRAP_LEN and x_WRAP_ALIGN; W_STRB is judged on the beats of lane-checked writes only
(for the others the address rule has already fired). The lanes of beat *n* follow
section A3.4.1 "Address structure" and A3.4.3 "Data read and write structure", with
A = AWADDR, S = 2^AWSIZE, LEN = AWLEN + 1, A_al = A rounded down to a multiple of S:

=======  ============================================================================
burst    address of beat *n*
=======  ============================================================================
FIXED    a(*n*) = A for every beat
INCR     a(0) = A; a(*n*) = A_al + *n* x S for *n* >= 1
WRAP     with T = LEN x S and B = A rounded down to a multiple of T:
         a(*n*) = B + ((A - B + *n* x S) mod T)
=======  ============================================================================

The beat may drive byte lanes *lo* .. *hi* with *lo* = a(*n*) mod DBB and
*hi* = (a(*n*) rounded down to a multiple of S) mod DBB + S - 1. W_STRB fires when a
WSTRB bit outside *lo* .. *hi* is 1; strobes inside may be 0 (sparse writes are legal).
So an unaligned first beat loses its low lanes, narrow beats walk across the bus, FIXED
beats repeat the first beat's lanes and WRAP beats wrap at the container. The formula is
applied to every beat number, beats after beat LEN - 1 of a late burst included.
Beat numbers are counted in 9 bits and stop at 511.

Write tracker
=============

Writes in transaction order
---------------------------

AXI4 write data has no ID: W bursts come in AW order, and data may come before its
address. The tracker keeps a list of the *tracked writes*, in transaction order, at
most MAX_WRITES long. A write enters the list with its AW beat or with the first beat
of its data, whichever comes first, and leaves it with its B beat. A write *has its
address* once its AW beat is seen, and *has its data* once its WLAST beat is seen. The
writes with their address are always a prefix of the list, and so are the writes with
their data:

* the *address position* *pa* is the number of writes with their address: the next AW
  beat belongs to the write at that position (a write whose data came first), or to a
  new write at the end of the list;
* the *data position* *pd* is the number of writes with their data: the next W beat
  belongs to the write at that position, or starts a new write at the end of the list.

A write's data *leads* while it is in the list without its address. The number of
writes in the list is the *tracked count*.

One cycle
---------

In each capture cycle that is not a port-reset cycle, outside the paused mode and the
sync wait, the tracker judges the cycle's beats against the list at the start of the cycle,
in this order (every step sees the list at the start of the cycle; a write added or
changed in this cycle is seen by later cycles only):

1. **B beat.** The candidates are the writes with their address and their data whose
   AWID equals BID. None: B_NO_WRITE, and the beat is dropped. Else the oldest candidate
   is the B's write: B_EXOKAY when BRESP is EXOKAY and its AWLOCK is 0; the write
   completes (it leaves the list at the end of the cycle, and counts in the statistics).
2. **W beat.** Its write is the one at position *pd*, or a new write when *pd* is the
   tracked count.

   * A new write with MAX_WRITES writes in the list, none with its address: W_NO_BURST,
     and the beat is dropped (no burst is left for the data to lead).
   * A new write with the list full after step 1 (MAX_WRITES writes in the list, at
     least one with its address, and no completion in step 1): W_OVERFLOW, unless the
     cycle's AW beat also needs a new write (step 3 reports it); the beat is not judged
     and the paused mode starts (see Capacity).
   * Else the beat number *n* is the number of beats its write has taken so far (0 for
     a new write). When the write's address is *known in this cycle* (it had it at the
     start of the cycle, or the cycle's AW beat belongs to it), the beat is judged:
     W_LAST (WLAST with *n* < LEN - 1, or no WLAST with *n* = LEN - 1) and, for a
     lane-checked write, W_STRB with the lanes of beat *n*. Otherwise the beat leads its
     address and is only counted: its lanes are never checked (storing the strobes of
     up to MAX_WRITES leading bursts is not worth their area), and its count is judged
     when the address comes (W_LAST_LEAD).
   * The write takes the beat: its beat count becomes *n* + 1 (it stops at 511), and
     with WLAST it has its data. After an early WLAST the next beat starts the next
     write; after a missing WLAST the burst goes on until the master's WLAST, whose
     framing the tracker follows.
3. **AW beat.** Its write is the one at position *pa* (its data came first), or a new
   write when *pa* is the tracked count.

   * A new write with the list full after step 1: W_OVERFLOW; the paused mode starts.
   * For a write whose data came first, with *k* beats taken at the start of the cycle:
     W_LAST_LEAD when it has its data and *k* is not LEN, or it does not have its data
     and *k* >= LEN.
   * The write has its address from now on: AWID, AWADDR, AWLEN, AWSIZE, AWBURST,
     AWLOCK and whether it is lane-checked are stored. Its *age* starts: 0 in this cycle.
4. **Time-outs.** Every write that had its address at the start of the cycle has the age
   *c* - *c*\ :sub:`AW` (its AW cycle *c*\ :sub:`AW`, the age stops at 65,535). When
   RESP_TIMEOUT is not 0 and a write's age equals RESP_TIMEOUT, W_RESP_TIMEOUT fires,
   once per write, also when the write completes in this cycle. A write whose data
   leads has no age and never times out.

A completion in step 1 frees its place for a new write in steps 2 and 3 of the same
cycle. The tracked count at the end of a cycle is the count at its start, minus the
completion, plus the new write (at most one a cycle: when the AW and the W beat both
need a new write, it is the same write).

Capacity: the paused mode
-------------------------

A W_OVERFLOW request means the port has more writes in flight than the checker can
follow. From the end of the overflow cycle the write direction is *paused*: the list is
dropped, and rules 36 .. 41, 45 and 47 and the write statistics are not judged or
counted, until the paused mode ends. STATUS.W_PAUSED reads 1 from the cycle after the
overflow cycle to the cycle that ends the paused mode. While paused the tracker keeps
three counts, set at the end of the overflow cycle from the list after that cycle's
steps, the overflowing write included:

* ADDR_PENDING: writes with their address and without their B (AW beats - B beats);
* DATA_PENDING: writes with their address minus writes with their data (AW beats -
  WLAST beats; negative while data leads);
* W_OPEN: a data burst has begun (a beat without WLAST) and not ended.

Each paused cycle adds its beats, all at once: ADDR_PENDING becomes ADDR_PENDING + (AW
beat) - (B beat), DATA_PENDING becomes DATA_PENDING + (AW beat) - (W beat with WLAST);
a W beat with WLAST clears W_OPEN, one without WLAST sets it. The ranges are 0 .. 255 for
ADDR_PENDING and -255 .. 255 for DATA_PENDING. The paused mode ends at the end of the
first paused cycle (the overflow cycle itself not counted) that is:

* a port-reset cycle (see Port reset);
* a cycle whose beats would take a count outside its range: that count can no longer
  prove a drain, so the write direction enters the sync wait (STATUS.W_PAUSED 0 and
  W_SYNC_WAIT 1 from the next cycle) and synchronises as in Synchronisation;
* else a cycle after whose beats ADDR_PENDING = 0, DATA_PENDING = 0 and W_OPEN = 0: the
  direction *drains*, as every write in flight has had its address, its last data beat and
  its response, and tracking restarts in the next cycle with an empty list.

W_OVERFLOW fires only in the cycle that starts the paused mode.

Read tracker
============

The read tracker keeps a list of the *tracked reads* in AR order, at most MAX_READS
long. A read enters the list with its AR beat and leaves it with its last R beat. Reads
of one ID are answered in order; reads of different IDs may interleave their beats and
complete out of order (*AMBA AXI* specification, chapter A5 "Transaction Identifiers").
In each capture cycle that is not a port-reset cycle, outside the paused mode and the
sync wait:

1. **R beat.** The candidates are the reads in the list at the start of the cycle whose
   ARID equals RID. None: R_NO_READ, and the beat is dropped. Else the oldest candidate
   is the beat's read, and *n* is the number of beats it has taken: R_LAST (RLAST with
   *n* < LEN - 1, or no RLAST with *n* = LEN - 1), R_EXOKAY (RRESP is EXOKAY and its
   ARLOCK is 0). Its beat count becomes *n* + 1 (stops at 511). With RLAST the read
   completes (it leaves the list at the end of the cycle and counts in the
   statistics); after a missing RLAST it stays until the slave's RLAST.
2. **AR beat.** A new read at the end of the list. With the list full after step 1
   (MAX_READS reads and no completion in step 1): R_OVERFLOW, and the read direction is
   paused from the end of the cycle. Else ARID, ARADDR, ARLEN and ARLOCK are stored and
   its age starts: 0 in this cycle.
3. **Time-outs.** As for writes: every read in the list at the start of the cycle has
   the age *c* - *c*\ :sub:`AR`; R_RESP_TIMEOUT fires when it equals RESP_TIMEOUT (not
   0), once per read.

Paused read mode: the list is dropped and rules 42 .. 44, 46 and 48 and the read
statistics are not judged or counted. One count, READ_PENDING (8 bits), is set at the
end of the overflow cycle to MAX_READS + 1 (the full list and the overflowing read); each
paused cycle it becomes READ_PENDING + (AR beat) - (R beat with RLAST), in the range
0 .. 255. A paused cycle whose beats would take READ_PENDING outside 0 .. 255 ends the
paused mode for the sync wait (STATUS.R_PAUSED 0 and R_SYNC_WAIT 1 from the next cycle;
see Synchronisation). Else the direction drains at the end of the first paused cycle after
whose beats READ_PENDING = 0; tracking restarts in the next cycle with an empty list. A
port-reset cycle also ends the paused mode. STATUS.R_PAUSED reads 1 from the cycle after
the overflow cycle to the cycle that ends the paused mode. R_OVERFLOW fires only in the
cycle that starts the paused mode.

Time-outs
=========

=============  ===============  ===========================================================
register       rules            counts
=============  ===============  ===========================================================
READY_TIMEOUT  15 .. 19         per channel, consecutive cycles of VALID with READY 0
RESP_TIMEOUT   47, 48           per tracked write (from its AW beat) and read (from its AR
                                beat), cycles without its completion
=============  ===============  ===========================================================

Both are 16 bits; 0 turns the rules off. A transaction completed with latency *L*
(see Statistics) has timed out exactly when *L* >= RESP_TIMEOUT. Together they catch the
hung bus: a channel that never takes a beat, and a response that never comes.

Capture
=======

Reporting
---------

In each capture cycle *c* the *enabled errors* are the rule vector AND RULE_EN, all zero
when CTRL.ENABLE is 0. CTRL.ENABLE and RULE_EN gate reporting only: the trackers, wait
counts, quiet counts and statistics run whatever their values.

* ``error_pulse`` is 1 in *c* + 1 when *c* has an enabled error.
* Each enabled error sets its STICKY bit and adds 1 to its RULE_COUNT (32 bits,
  stopping at 0xFFFFFFFF); the cycle's enabled errors set IRQ_STATUS.ERROR.
* **First-error capture.** When *c* has an enabled error, CAP_INFO.VALID is 0 and
  CTRL.CLEAR_CAPTURE is not written in *c*, the capture takes: CAP_CYCLE = the time of
  *c*; CAP_RULES = the enabled errors of *c*; RULE = the lowest code among them; and the
  CHANNEL, ID, ADDR and BEAT of that rule's info. It holds until CTRL.CLEAR_CAPTURE,
  which zeroes every capture field; an error in the cycle of the clear is not captured.
* ``trigger`` is 1 in *c* + 1 when the capture was taken in *c*.

Info
----

The info of each source in cycle *c* (fields that do not apply are 0):

========  =======  =========================================  ==========================================
source    CHANNEL  ID                                         ADDR, BEAT
========  =======  =========================================  ==========================================
AW        0        AWID                                       AWADDR; BEAT 0
W         1        the AWID of the write the W channel is at  its AWADDR (same condition); BEAT the
                   (position *pd*, or a new write), when its  number of beats that write has taken at
                   address is known in *c*                    the start of *c* (0 for a new write)
B         2        BID                                        the AWADDR of the oldest write with its
                                                              address and data and AWID = BID (the
                                                              candidate of step 1), else 0; BEAT 0
AR        3        ARID                                       ARADDR; BEAT 0
R         4        RID                                        the ARADDR and beat count *n* of the
                                                              oldest read with ARID = RID, else 0, 0
W entry   2        AWID of the oldest write timing out        its AWADDR; BEAT 0
R entry   4        ARID of the oldest read timing out         its ARADDR; BEAT 0
========  =======  =========================================  ==========================================

The B and R candidates are searched with the captured BID and RID whether or not the
channel fires, so a B or R handshake rule also names the transaction it waits for. The ID
and address fields come from the capture registers in every cycle, valid or not;
the tracker-derived fields (W's ID and ADDR, B's and R's ADDR, the beats) are 0 in a
port-reset cycle, while their direction is paused and while it is in the sync wait. A W
beat that is W_NO_BURST has
the W info of a new write: ID, ADDR and BEAT 0. W_OVERFLOW takes the AW info when the
cycle's AW beat needs the new write, else the W info.

Statistics
==========

Per direction, from the tracker in tracked mode:

* COMPLETED (32 bits): writes completed by their B beat, reads by their last R beat
  (a completion with an error, such as B_EXOKAY or an early RLAST, counts);
* LAT_SUM (64 bits) and LAT_MAX (16 bits): the latency of each completion, *c* - *c*\
  :sub:`Ax` (the address beat's cycle to the completing beat's cycle, so at least 1),
  which is the transaction's age in its completion cycle and stops at 65,535;
* HIGH_WATER: the largest tracked count at the end of any cycle.

All saturate at their maximum. CTRL.CLEAR_STATS clears them; a completion in the cycle
of the clear counts after it, and HIGH_WATER becomes the tracked count at the end of that
cycle. Completions in the paused mode or the sync wait are not counted.

Register map
============

AXI4-Lite, 32-bit data, 12-bit address, ``addr[1:0]`` ignored, PROT ignored. RO
read-only, RW read-write, CFG read-write only while CTRL.ENABLE is 0, W1C write one to
clear, W1P write one for a pulse (reads 0). Bits not named read 0 and ignore writes.

===========  ==============  ======  ==========  ================================================
offset       name            access  reset       fields
===========  ==============  ======  ==========  ================================================
0x000        ID              RO      0x41504143  "APAC"
0x004        VERSION         RO      0x00010000  1.0.0
0x008        PARAM           RO      parameters  see Parameters
0x010        CTRL            RW      0x00000001  [0] ENABLE; [1] CLEAR_CAPTURE (W1P);
                                                 [2] CLEAR_COUNTERS (W1P); [3] CLEAR_STATS (W1P)
0x014        STATUS          RO      --          [0] W_PAUSED; [1] R_PAUSED; [2] CAPTURE_VALID;
                                                 [3] PORT_RESET (this cycle is a port-reset
                                                 cycle); [4] W_SYNC_WAIT; [5] R_SYNC_WAIT;
                                                 [12:8] W_TRACKED; [20:16] R_TRACKED
                                                 (tracked counts at the start of the cycle)
0x018        READY_TIMEOUT   CFG     0           [15:0]
0x01C        RESP_TIMEOUT    CFG     0           [15:0]
0x020        IRQ_ENABLE      RW      0           [0] ERROR
0x024        IRQ_STATUS      W1C     0           [0] ERROR: an enabled error
0x028        RULE_EN_LO      CFG     0xFFFFFFFF  rules 31 .. 0
0x02C        RULE_EN_HI      CFG     0x0001FFFF  [16:0] rules 48 .. 32
0x030        STICKY_LO       W1C     0           rules 31 .. 0
0x034        STICKY_HI       W1C     0           [16:0] rules 48 .. 32
0x040        CAP_CYCLE_LO    RO      0           capture time [31:0]
0x044        CAP_CYCLE_HI    RO      0           [63:32] (snapshot)
0x048        CAP_ADDR_LO     RO      0           capture ADDR [31:0]
0x04C        CAP_ADDR_HI     RO      0           [63:32] at ADDR_W 64, else 0 (snapshot)
0x050        CAP_INFO        RO      0           [5:0] RULE; [10:8] CHANNEL; [23:16] ID;
                                                 [31] VALID
0x054        CAP_BEAT        RO      0           [8:0] BEAT
0x058        CAP_RULES_LO    RO      0           enabled errors of the capture cycle, 31 .. 0
0x05C        CAP_RULES_HI    RO      0           [16:0] 48 .. 32
0x060        CYCLE_LO        RO      0           the time of the read cycle [31:0]
0x064        CYCLE_HI        RO      0           [63:32] (snapshot)
0x080        W_COMPLETED     RO      0           writes completed
0x084        W_LAT_MAX       RO      0           [15:0]
0x088        W_LAT_SUM_LO    RO      0           [31:0]
0x08C        W_LAT_SUM_HI    RO      0           [63:32] (snapshot)
0x090        W_HIGH_WATER    RO      0           [4:0]
0x0A0        R_COMPLETED     RO      0           reads completed
0x0A4        R_LAT_MAX       RO      0           [15:0]
0x0A8        R_LAT_SUM_LO    RO      0           [31:0]
0x0AC        R_LAT_SUM_HI    RO      0           [63:32] (snapshot)
0x0B0        R_HIGH_WATER    RO      0           [4:0]
0x100 + 4k   RULE_COUNT k    RO      0           enabled errors of rule *k*, *k* = 0 .. 48
                                                 (0x100 .. 0x1C0)
===========  ==============  ======  ==========  ================================================

CTRL reads [0] ENABLE and 0 elsewhere. CLEAR_COUNTERS clears every RULE_COUNT;
CLEAR_STATS every statistic. An event in the cycle of its clear is kept: a sticky or
status bit stays set and a counter reads 1 (for the capture, see Capture).

64-bit reads: a read of CAP_CYCLE_LO, CAP_ADDR_LO, CYCLE_LO, W_LAT_SUM_LO or
R_LAT_SUM_LO returns the live low half and stores the high half, which the HI read
returns (zero after reset); each pair has its own stored half. A clear does not change a
stored half.

Bus errors (SLVERR, no side effect, read data zero for a read):

* an unmapped address, read or write (every gap, and 0x1C4 and above);
* a write to a read-only register;
* a write to a CFG register (READY_TIMEOUT, RESP_TIMEOUT, RULE_EN_LO, RULE_EN_HI) while
  CTRL.ENABLE is 1. CTRL and IRQ_ENABLE are always writable.

Protocol, byte strobes and response timing are those of the monitor's AXI4-Lite slave
(the apron-trace block specification, section "Register map"). A write takes effect at
the end of the cycle in which it is performed: a configuration written in cycle *w*
judges the capture cycles from *w* + 1 on. A read of a live value (STATUS, a counter, a
statistic, CYCLE_LO) returns its value at the start of the read cycle.

Unit interfaces
===============

Every unit with state has ``clk`` and ``rst_n``. Inputs named ``cap_*`` are the
registered pins; all outputs are for the current capture cycle unless marked *reg*.

``apron_axi_check_capture`` (ADDR_W, DATA_W, ID_W): one register stage on every observed
pin and ``port_aresetn`` (``cap_`` plus the pin name without ``axi_``, and
``cap_aresetn``); every VALID and READY resets to 0 and ``cap_aresetn`` to 1, payloads
are not reset.

``apron_axi_check_hs`` (PAYLOAD_W): ``cap_aresetn``, ``cap_valid``, ``cap_ready``,
``cap_payload``, ``ready_timeout[15:0]`` in; ``fire``, ``rule_reset_valid``,
``rule_valid_drop``, ``rule_payload``, ``rule_ready_timeout`` out.

``apron_axi_check_addr`` (ADDR_W, DATA_W), combinational: ``addr``, ``len``, ``size``,
``burst``, ``lock``, ``cache`` in; ``rules[7:0]`` (codes 20 .. 27 order) and
``lane_ok`` (lane-checked) out.

``apron_axi_check_lanes`` (DATA_W), combinational: ``addr_lo[7:0]`` (A mod 256),
``size``, ``burst``, ``len``, ``beat[8:0]`` in; ``lanes[DATA_W/8-1:0]`` (bit *i* set for
lane *lo* <= *i* <= *hi*) out.

``apron_axi_check_wtrack`` (ADDR_W, DATA_W, ID_W, MAX_WRITES): the AW, W and B capture
registers and fires, ``aw_lane_ok``, ``resp_timeout`` in; ``rule_last_lead``,
``rule_no_burst``, ``rule_last``, ``rule_strb``, ``rule_b_no_write``, ``rule_b_exokay``,
``rule_overflow``, ``overflow_on_aw``, ``rule_timeout``; the W info (``w_info_id``,
``w_info_addr``, ``w_info_beat``), the B info address, the time-out entry's ID and
address; ``complete`` and ``complete_latency[15:0]``; ``paused`` (*reg*),
``sync_wait`` (*reg*) and ``tracked_count`` (*reg*) out.

``apron_axi_check_rtrack`` (ADDR_W, ID_W, MAX_READS): the AR and R capture registers and
fires, ``resp_timeout`` in; ``rule_no_read``, ``rule_last``, ``rule_exokay``,
``rule_overflow``, ``rule_timeout``; the R info (``r_info_addr``, ``r_info_beat``), the
time-out entry's ID and address; ``complete``, ``complete_latency``; ``paused``,
``sync_wait`` and ``tracked_count`` (*reg*) out.

``apron_axi_check_quiet``, one in each tracker: ``cap_aresetn``, ``dir_valid`` (any of the
direction's VALIDs), ``sync_wait``, ``resp_timeout`` in; ``quiet_done`` (this cycle completes
a quiet run in the sync wait) out; holds the direction's quiet count.

``apron_axi_check_stats``: ``clear``, ``complete``, ``complete_latency``,
``tracked_next`` (the tracked count at the end of the cycle) in; ``completed[31:0]``,
``lat_sum[63:0]``, ``lat_max[15:0]``, ``high_water[4:0]`` (*reg*) out.

``apron_axi_check_regs`` (ADDR_W, DATA_W, ID_W, MAX_WRITES, MAX_READS): the register map
behind ``apron_axil_slave``'s one-cycle register bus; the rule vector, every info and each
direction's ``paused``, ``sync_wait`` and tracked count in;
``ready_timeout``, ``resp_timeout``, the statistics clears in; ``error_pulse``,
``trigger``, ``irq`` out.

Implementation notes
====================

The tracked lists are collapsing queues: a completion closes its gap, so the oldest
candidate of an ID search is the lowest matching slot, and the address and data positions
are counters. The ID search over 16 entries, the lane calculator (on eight address bits,
because a lane-checked burst never spans more than 256 bytes of container) and the
capture's priority select are combinational in the capture cycle; the block is sized to
close the 25 ns clock at the slow corner at the largest legal parameters.

Verification
============

* Unit tests of ``apron_axi_check_lanes`` (every size, burst, alignment and beat at each
  DATA_W) and ``apron_axi_check_addr`` (each rule at its edges), written from this
  document by someone other than the designer.
* A top-level testbench: an AXI4 master and slave drive legal random traffic (every
  burst type, narrow and unaligned, data before address, out of order across IDs,
  interleaved reads, random back-pressure, port reset and ``rst_n`` in operation); a
  reference model written from this document predicts every ``error_pulse``,
  ``trigger``, ``irq``, sticky bit, counter, capture and statistic. No false error over
  long legal runs; one injected fault per rule, each flagged with its rule within two
  cycles of the pins.
* Bound checkers on the handshake units and the trackers' invariants (the prefixes, the
  counts, the paused mode's and the sync wait's empty list, the way out of the sync
  wait).
