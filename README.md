# apron-trace

A retirement-trace and pipeline-hazard monitor, in Verilog-2005, for a small in-order
RV32I or RV64I core, and the companion blocks that grow around it. This tree is release
1.1 of the monitor (`VERSION`); below is what was run for it and what was not.

- **apron_trace**, the monitor ([doc/spec.rst](doc/spec.rst)). It registers the core's
  pipeline tap pins (fetch, decode issue, execute, writeback, data-memory request,
  pipe_empty), keeps a shadow scoreboard, raises a violation pulse no later than two
  cycles after the offending pins, captures the first violation for software over
  AXI4-Lite, and streams one record per retired instruction over AXI4-Stream. It never
  stalls the core. It can take its absolute time from a shared timebase (`ts_value`) and
  freeze its trace on a cross-trigger (`trig_in`).
- **apron_funnel**, the trace funnel ([doc/funnel.rst](doc/funnel.rst)): merges up to
  eight monitors' record streams into one AXI4-Stream with `m_axis_tid`, never dropping a
  record, and drives the shared 64-bit time to every monitor.
- **apron_watch**, the PC-range and watchpoint trigger unit ([doc/watch.rst](doc/watch.rst)):
  taps the same core pins and raises triggers on fetch, issue and retire PCs, redirect
  targets, register writes and stores, with AND pairs, hit counts and two-step sequences;
  its `trig_out` drives the monitor's `trig_in`.
- **apron_axi_check**, the AXI4 data-port protocol checker
  ([doc/axi_check.rst](doc/axi_check.rst)): watches the five channels of an AXI4 port
  and flags 49 handshake, address, burst, response, capacity and time-out rules within two
  cycles, with the first error captured, per-rule counters and latency statistics.
- **apron_jtag**, JTAG run control with a register bus master ([doc/jtag.rst](doc/jtag.rst)):
  an IEEE 1149.1 TAP on `tck` through which a debugger halts, steps and resumes the core
  and reads and writes any apron block's registers over one AXI4-Lite master on `clk`; it
  halts the core on any unmasked `trig_in` in the next clk cycle. It holds the project's
  one clock-domain crossing.
- **apron_lockstep**, the lockstep comparator for paired cores
  ([doc/lockstep.rst](doc/lockstep.rst)): compares two cores' taps and auxiliary bundles,
  the shadow SKEW cycles behind, in seven groups, and reports the first divergence from the
  arming cycle on, with a complementary error pair and a self-test.

Each block has its own top, file list (`rtl/<top>.f`), specification and tests, and builds
with no other block. The companions reuse the monitor's AXI4-Lite slave, RAM wrapper and
stream register slice.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the Verilog-2005 units (`apron_*.v`), the defines headers, one file list per block |
| `sva/` | bound SystemVerilog checkers and cover properties |
| `tests/unit/` | unit testbenches, one `.f` command file per test configuration |
| `tests/model/` | C core model and monitor reference, called over DPI |
| `tests/tb/` | the monitor's top-level testbench and the fault-injection scheduler |
| `tests/iss/` | the RV64I record stream against QEMU's commit sequence |
| `tests/funnel/`, `tests/watch/`, `tests/axi_check/`, `tests/jtag/`, `tests/lockstep/` | the companions' top-level and system testbenches and references |
| `tests/gate/` | gate-level tests of the synthesized netlist |
| `tests/cases/` | the project's RV programs and the random-program generator |
| `formal/` | SymbiYosys proofs |
| `coverage/`, `mutants/` | coverage judgement and the table of deliberate test bugs |
| `flow/` | OpenROAD flow settings: one constraint file per block (`flow/<top>.sdc`), one folder per layout or synthesis configuration |
| `doc/` | the specifications and the test plan |

## Build and test

Tools: Verilator 5.052, slang, verible-verilog-format, Yosys 0.69, SymbiYosys (abc pdr,
yices), eqy, GNU make, Python 3, `gcc-riscv64-unknown-elf` and `qemu-user` (Debian
packages), and for layout OpenROAD-flow-scripts with sky130hd and Icarus Verilog.
`.ci/run` installs the Debian packages and checks for the rest, which come with the
machine image.

The test command:

    make lint elab formal test coverage mutants

- `make lint`: for each block (monitor, funnel, watch unit, AXI4 checker, JTAG run control,
  lockstep comparator) at each of its configurations, Verilator `-Wall` and slang on the
  RTL alone (each waiver an inline `lint_off` with its reason beside it) and with the
  bound checkers; slang on every testbench; Verible's format check (`make format` fixes
  it). One make target per configuration: `make -j$(nproc) lint` runs them side by side.
- `make elab`: Yosys reads each block at each configuration (the monitor at the default,
  both requirement corners, EXT_TIMEBASE 1, SB_SPARE 0 and 8 and the layout's largest set;
  the funnel at NUM_SOURCES 1, 4 and 8 and both widths; the watch unit at every corner of
  XLEN, NUM_CMP and INFLIGHT_MAX; the AXI4 checker at both ends of every parameter; the
  JTAG block at both address widths and NUM_TRIG 1 and 8; the lockstep comparator at SKEW
  0 and 3, XLEN 32 and 64, AUX_W 1 and 128) and fails on a latch, a combinational loop,
  an undriven or a multiply driven net; every illegal configuration listed must fail to
  elaborate. For the JTAG block it also checks, with Yosys' own selections on the
  flattened design, that no flop or output of one clock's domain is in the fan-out cone of
  a flop or input of the other except through the synchronizer wrappers (a stray crossing
  planted on a copy was caught). One make target per configuration, as for lint.
- `make formal`: the SymbiYosys proofs in `formal/`, one target per file (`make -j$(nproc)
  formal` runs them side by side); an undecided or timed-out proof fails.
- `make test`: every unit test, top-level test, ISS comparison, companion test and system
  test, the model self-test and the detection table; each writes
  `build/results/<name>.result` and a log in `build/logs/`. The closing line is
  `N passed, N failed`; a failing test listed in `tests/known_failures.txt` is reported,
  not counted (none is listed today). Use `make -j$(nproc) test`.
- `make coverage`: merges the coverage file that every simulation of `make test` writes
  (it builds nothing of its own) and fails below 90% of the lines or branches of `rtl/`
  (exclusions, each with its reason, in `coverage/exclusions.txt`; none today), on any
  failed run or missing coverage file, or on a cover point of the test plan
  ([doc/testplan.rst](doc/testplan.rst), `coverage/cover_points.txt`) absent or unreached.
- `make mutants`: applies each of the 50 deliberate one-line RTL faults of
  `mutants/mutants.tsv` (deliberate test bugs; lines drawn by `mutants/draw.sh`: 30 over
  the monitor's units and, with `--set funnel` and `--set watch`, 10 over each of those
  companions' own files, half in control logic in each set) to a copy of the tree and
  runs the test named for it; a build error or time-out is no kill. A survivor passes
  only with its eqy proof of equivalence (`mutants/<id>.eqy`) passing in the same run, at
  most two per block. The AXI4 checker, the JTAG block and the lockstep comparator join
  `make formal` and `make mutants` at their release closure; they have neither yet.
- Outside the per-landing CI: `make synth`, `make pnr` and `make gate` (below), the
  longer random runs `make axi-check-long`, `make jtag-long`, `make lockstep-long` and
  `make tb-arming-probe`, and the JTAG handshake's two-clock proof `make
  formal-sync-handshake`.

## What works today

Every target below ran on this tree unless a line says otherwise; figures name the target
that measured them.

### Monitor (apron_trace), release 1.1

- RTL: sixteen units in `rtl/`, Verilog-2005, lint- and elaboration-clean (`make lint`,
  `make elab`). Checking: tap capture, arming (OFF, WAIT_EMPTY, ARMED, FROZEN with the
  post-trigger freeze), RV32I/RV64I decode, the shadow scoreboard with the three BYPASS
  modes, wrong-path marking by epoch and position, overrun, the RAW pause, the gap and its
  fallback, underrun, stale register and memory writes, the redirect window, the retire PC
  sequence and static targets (stored at issue), orphan and lost writeback (class bit 7),
  first-violation capture, sticky bits, counters, irq and trigger; the shared timebase
  (EXT_TIMEBASE, `ts_value`, the step check) and the cross-trigger (`trig_in`).
- Arming and unknown instructions (the specification's "Arming" and "Violation classes"):
  the first issue of a session takes the epoch of the latest fetch captured before it
  (the fetch side is on the right path at pipe_empty, while an instruction fetched before
  the last redirect may still wait to issue) and is judged against it; with no fetch
  captured since reset the path is undecided until a fetch or a right-path redirect
  decides it, and the first younger issue of another epoch or kill meanwhile moves the
  epoch once and marks every stored entry wrong-path; a register write in
  the completion of an instruction outside the decoded subset (a CSR read, an M-extension
  result) is accepted, not ORPHAN.
- New in 1.1 (the specification's sections "The shadow scoreboard" and "Arming"):
  - SB_SPARE (0 to 8, default 2) spare slots beyond SB_SIZE. An issue that leaves more
    than SB_SIZE in flight is an overrun, raised on every such issue; RAW checking pauses
    from the first overrun until nothing is in flight (STATUS.RAW_PAUSED); every other
    check keeps running on the entries in the spare slots, with their real pc and instr.
  - The instructions that find every slot full form one *gap* (counted, not stored);
    tracking resumes behind it and is exact again once the gap has completed. Only a
    second exhaustion with entries stored behind an open gap falls back to 1.0's
    untracked mode until the pipe drains (STATUS.UNTRACKED covers both). SB_SPARE 0 is
    1.0's scoreboard up to the first overrun.
  - The freeze stops the trace, not the checker: FROZEN cycles are checked as ARMED ones
    (pulses, sticky bits, counters, capture, irq, trigger); the packer writes the END
    record and nothing after it until disable.
  - The tracked right-path completion is decided once, in the scoreboard, for the retire
    and redirect units; the untracked "expected PC and instr 0" substitution is made once,
    in the retire unit. PARAM and the START record carry SB_SPARE; VERSION 1.1.0.
- Trace: start, retire, killed, violation, extension, drop marker and end records at
  TDATA_WIDTH 128 and 256; a FIFO of FIFO_DEPTH + 1 records over the RAM wrapper whose
  room comes from its level register, so `m_axis_tready` reaches no packer decision.
- Bus: the register map over AXI4-Lite with SLVERR on unmapped addresses, MODE writes
  while enabled and writes to read-only registers; coherent 64-bit reads.
- Tests: unit tests per unit against references written from the specification; the C
  core model (two- and three-stage pipelines after "Pipelined RISC-V Processors",
  sections 1.1, 1.2 and 2.1) runs the project's RV programs and drives the tap, and an
  independent C reference predicts every violation pulse, trigger, irq, stream beat and
  register, compared exactly, over ten parameter sets (the requirement corners, the
  layout's largest set at SB_SPARE 8 and a set at SB_SPARE 0 among them). Directed tests
  for every fault kind, the requirements' corner cases, bus bad input, monitor reset and
  disable mid-program, the shared timebase with an offset start, a wrap and a bad step,
  the cross-trigger alone, with a violation, while FROZEN and disabled; arming next to an
  old-epoch instruction waiting to issue, after a re-enable and after a monitor reset, and
  CSR and M-extension writebacks on the right and the wrong path (`tb/*/script_arm_*`,
  `tb/*/script_unknown_wb`); a monitor reset while the front end waits behind a taken
  branch, the old-epoch instruction issuing first after 0, 2 and 9 idle pipe_empty cycles
  (`tb/*/script_arm_stall_*`), the undecided path resynchronised by a younger issue and
  by a kill, decided by a right-path redirect, two and three old-epoch instructions
  waiting, a faulty core's right-path kill, a stale write after the path is decided, a
  first-issue branch whose target comes a cycle late, taken branches after a resync, an
  old-epoch load waiting for memory, a store after a resync and a second monitor reset
  while an old-epoch instruction is in flight (`tb/*/script_arm_undecided_*`); an arming probe (`tb/*/arm_probe_*`; 170 more runs
  over every program, both pipelines and EPOCH_W 1 to 4 in `make tb-arming-probe`):
  fault-free programs with CTRL.ENABLE written 0 then 1 and monitor resets at random
  points, half right after a taken redirect, where any violation pulse fails the run;
  around three in four resets stall the core model's front end as a debug halt does
  (in half of them with one or two more old-epoch instructions queued behind decode), so
  that the first issue often comes with no fetch captured since the reset, and half the
  runs use its `hold_stale` front end, which keeps an old-epoch instruction waiting in
  decode across the redirect fetch so that it issues at pipe_empty (in `make
  tb-arming-probe`: 11,277 arming events, 2,674 with an old-epoch first issue, 2,728
  undecided paths, 1,001 of them with an old-epoch first issue; first evidence a fetch in
  the first issue's cycle 452, a later fetch 1,030, a younger issue 91, a kill 772 (156
  with an old-epoch issue behind it), a right-path redirect 338, none before the
  session's end 45; 248 with two or more old-epoch instructions first; no false
  violation); and
  for 1.1,
  checks on spare-slot entries (lost and orphan writeback, wrong static target, stale
  register and memory writes, repeated overruns), exhaustion into the gap, tracking
  resumed behind a gap, the fallback, the gap at the head with a store, and violations of
  every kind while FROZEN.
- Targets measured by `make test`:
  - one record per beat per cycle sustained with tready high, also after a burst has
    filled the FIFO; no loss through a tready-low burst of FIFO_DEPTH cycles with records
    going on after it; the FIFO holds FIFO_DEPTH + 1 records, so a burst of FIFO_DEPTH + 1
    cycles fills it and the record of the next cycle is the first drop; at FIFO_DEPTH 4,
    16 and 32 (`unit/trace_path/*`, `unit/sync_fifo/*`, `tb/*/script_stream*`);
  - exact cycle accounting (start cycle plus every delta, marker and end count equals each
    record's event cycle), through saturation and overflow in the same cycle and on the
    shared time axis (`unit/trace_path/*`, `tb/*/script_sat_overflow`,
    `tb/default_ext/*`);
  - detection of injected faults with the right class within two cycles: 15,873 of
    16,101 fired faults (98.6%, target 98%: met) over 65 runs on the nine parameter sets of
    1.0, both pipelines and every fault kind, a deep overfill that exhausts the spare
    slots and hard places included (`tb/detection_table`, the table printed by `make
    test`). Every miss is in a blind window of the specification: 189 RAW faults in the RAW
    pause and 39 faults on untracked completions while a gap or the fallback is open. The
    lowest set is BYPASS 2 (96.4%), whose three-stage core seldom drains, so RAW stays
    paused longest; 1.0 reached 96.1%;
  - the RETIRE records of a clean run of every RV64I program (9 directed, 8 random) on
    both pipelines equal the commit sequence of an independent ISS: 34 of 34 (`iss/*`).
    The requirements name Spike's commit log, but Spike is not served by the package
    registries this project can reach; QEMU's user-mode `qemu-riscv64` (Debian package
    `qemu-user`, bare RV64I CPU, one instruction per translation block with its
    per-instruction CPU-state log) stands in (`tests/iss/`).
- `make formal`: unbounded proofs of the scoreboard's slot accounting (SB_SIZE 1, 2 and 8
  with SB_SPARE 0, 2 and 8, each BYPASS: the gap count plus the stored entries is the
  in-flight count outside the fallback, completion order, the RAW pause; k-induction with
  proved lemmas); arming (checking-active in ARMED, FROZEN and the arming cycle,
  tracing-active and the freeze count in ARMED and the arming cycle only, FROZEN left
  only by disable, one end per session, the freeze point); the epoch unit (the first
  issue's adopted epoch, the fetch register from reset, at EPOCH_W 1 and 4); the packer
  (every cycle record written or counted, none in FROZEN, the marker's count, END never
  dropped and always with tlast); the FIFO (level, no overflow or underflow, order, at 2 to 33 entries and
  both record widths); the AXI4-Lite slave with the register decode (one response per
  request, held until taken, SLVERR exactly in the specification's cases); the stream
  slice; the counters at saturation, from any state (the eight class counters, the
  marker's drop count and the cycle delta's extension, the in-flight count at 255). For
  the funnel: the input unit (tready rule, FIFO level and order, the check table and the
  MALFORMED rewrite, its counters) and the arbiter with the output slice against a model
  of the run rule with the idle close, one input at a time, per input no record lost,
  duplicated or reordered. For the watch unit: the retire-PC queue (count, order, the
  overflow rule, the sync cycles), the slots (never while disabled, a second step never
  before its first nor outside its window, the Kth hit, the 16-bit count's saturation),
  the first-hit capture and the 32-bit HIT_COUNT counters at saturation. Each property
  also runs as concurrent SVA in `sva/*_props_sva.sv` in the unit and top-level tests.
- `make coverage`: 2,753 of the 2,754 lines and 99.5% of the branches (1,052 of 1,057) of
  every block's RTL, no exclusions; not reached: the default arm of the watch unit's
  SLOT_STATE read case (a line and a branch; the lockstep registers' state-decode default
  arm is reached in this run only from random initial state), and the saturation arms of the packer's drop count, the funnel's idle count and the
  AXI4 checker's completed count and latency sum (the first proved in `make formal`, the
  others not yet). Test-plan cover points: 272 of 272; every cover property of `sva/`
  (300) reached.
- `make mutants`: 47 of 50 mutants killed (30 monitor rows, re-pointed where the 1.1
  changes moved their lines, none redrawn since no drawn statement was removed; 10 funnel,
  10 watch); m04 and m27
  (monitor) survive and are proved equivalent by eqy at the `apron_trace` top, m37 (funnel,
  an unreachable default arm of the register read) at `apron_funnel_regs` (default
  parameters).
- `make synth`, pre-layout, data pins only; "buffered" after fanout buffering alone
  (slack in ns at the slow corner ss 100 C 1.60 V and the fast corner ff -40 C 1.95 V):

  | config | top | cells | area (um^2) | slow raw | slow buffered | fast raw | fast buffered |
  | --- | --- | --- | --- | --- | --- | --- | --- |
  | default | apron_trace | 14,959 | 185,276 | -6.376 | +6.728 | +7.242 | +7.242 |
  | largest | apron_trace | 31,611 | 465,622 | -7.136 | +5.630 | +7.000 | +7.242 |
  | funnel_default | apron_funnel | 9,340 | 127,272 | +0.814 | +6.515 | +8.419 | +10.641 |
  | watch_default | apron_watch | 9,602 | 77,064 | +6.728 | +6.728 | +7.242 | +7.242 |
  | axi_check_largest | apron_axi_check | 50,839 | 395,021 | +5.153 | +5.153 | +7.242 | +7.242 |
  | jtag_default | apron_jtag | 2,928 | 30,601 | +10.111 | +10.111 | +11.745 | +11.745 |
  | lockstep_default | apron_lockstep | 6,676 | 64,610 | +6.439 | +6.439 | +7.207 | +7.207 |

  (`make synth FLOW_CONFIGS="..."`: default, largest, axi_check_largest and jtag_default
  on this tree; the funnel, watch and lockstep rows
  on the same RTL of those blocks before the constraints gained their minimum delays,
  which change no setup figure; the largest
  monitor set is SB_SIZE 8 with
  SB_SPARE 8 at XLEN 64, the AXI4 checker's largest ADDR_W 64, DATA_W 128, ID_W 8 and 16
  writes and reads.) The raw figures below +1 ns (negative for both monitor rows) are
  single unbuffered enable nets (a trace FIFO row's write enable: 192 loads in the
  largest, 128 in the default), which buffering clears; +6.728 and +7.242 are
  flop-to-port paths into the 0.70 output budget of `trigger`, `trig_out` and
  `trig_pulse`. The worst buffered
  paths are the AXI4 checker's write-tracker position into the first-error capture and
  `m_axis_tready` into the stream slice (largest). The JTAG block is timed with both
  clocks (clk 25 ns, tck 100 ns, asynchronous groups with the handshakes' held words
  bounded to one clk period, the one timing exception, in `flow/apron_jtag.sdc`); its
  figure is the worse of the two clocks.

- Layout (`make pnr`, sky130hd, one 25 ns clock; constraints `flow/<top>.sdc`, every port
  with a maximum and a minimum delay; no false or multicycle path in the single-clock
  blocks; sign-off takes the worst slack over every path group at each corner): `make pnr
  NUM_CORES=4 FLOW_CONFIGS="default largest"` in a clean clone of commit 9026f12, the two
  at once on eight cores (default 33 min, largest 1 h 13 min); each build's record
  (`<config>/source.txt`) names that commit for the RTL and the settings, and `make
  pnr-report` in this tree prints its RTL, constraint and settings hashes as the same as
  this tree's, with no variable set from outside the configuration's files. The funnel
  and watch rows come from an earlier `make pnr NUM_CORES=3` (1 h 51 min and 1 h 55 min),
  made before the flow kept a record, on those blocks' RTL and constraint files as they
  are in this tree; each:
  every net routed, 0 router DRC violations, no negative setup or hold slack at either
  corner, no slew, capacitance or fanout violation:

  | config | top | cells | utilisation | slow setup | slow hold | fast setup | fast hold |
  | --- | --- | --- | --- | --- | --- | --- | --- |
  | default | apron_trace | 23,026 | 46.7% | +4.637 | +0.548 | +6.411 | +0.185 |
  | largest | apron_trace | 56,847 | 36.3% | +2.979 | +0.593 | +6.168 | +0.203 |
  | funnel_default | apron_funnel | 15,605 | 50.5% | +0.763 | +0.439 | +3.529 | +0.177 |
  | watch_default | apron_watch | 13,007 | 48.9% | +4.934 | +0.390 | +6.537 | +0.192 |

  (slack in ns, from the extracted routed design; slow ss 100 C 1.60 V, fast ff -40 C
  1.95 V.) Hold repair at clock-tree synthesis inserted 510, 1,151, 687 and 375 hold
  buffers, mostly on the port paths that the minimum delays now time. The default runs at
  CORE_UTILIZATION 39 (at 40 a met4 power strap ended beside the right-edge pins and left
  21 spacing violations that detailed route did not clear); the largest at 30 with
  PLACE_DENSITY 0.50; the largest and the watch unit repair slew and capacitance 20%
  inside their limits (SLEW_MARGIN, CAP_MARGIN), the default and the funnel set neither
  margin.

- Gate level (`make gate-default gate-largest GATE_SYNTH=0` in this tree on the netlists
  of the monitor's two layouts above, 4 passed; an earlier `make gate GATE_SYNTH=0` on the
  funnel's and watch unit's, 4 passed):
  the synthesized netlist of every laid-out configuration runs one top-level test
  against its reference, in Verilator with the PDK's functional cell models, and a
  from-X reset check in Icarus with unit delays (every flop starting unknown, 300 idle
  cycles after reset, every control output known, and the values the specifications give
  out of reset): the monitor's default (`random_1_s3`: random faults and tready) and
  largest (`inject_calls_s3` with long tready-low stretches, which fill the 33-entry
  FIFO and drop records), the funnel (`n4_w128_races`) and the watch unit
  (`x32_n4_reset_ops_s3`, resets in operation and SLVERR cases). Verilator runs the
  PDK's cell models with the four primitives of `tests/gate/sky130_udp_verilator.v` in
  place of `primitives.v`: with the stock primitives a flop's new value reaches the next
  flop within the same edge in Verilator (seen on a three-flop chain).
- CI time: `.ci/run` in a fresh clone of this tree with an empty HOME, restricted to two
  cores (`taskset -c 0,1`, nproc 2; the other six cores carried the end of the monitor's
  largest layout and the gate-level runs for its first 25 minutes): 2,307 s (38.5 minutes), closing `897
  passed, 0 failed` (the run was of the tree before the README's layout lines and a
  shared set-up task of the watch bench, whose two tests were rerun and pass). Test builds link one shared
  build of Verilator's run-time library and compile each model as one C++ file, lint and
  elab run one target per configuration, and the funnel's test builds are unoptimised
  (before those changes the suite took 74.2 minutes).

### Trace funnel (apron_funnel)

- RTL, specification and tests as above: one input unit per source, a round-robin arbiter
  framing runs with SOURCE records (type 8) and tlast, `m_axis_tid` on every beat, the
  shared 64-bit timebase, registers with per-input counters behind the monitor's
  AXI4-Lite slave. An input holds tready low in reset, so a monitor keeps or counts what
  it could not send. New in this tree (VERSION 1.1.0): RUN_IDLE (reset 256 cycles, 0
  never) closes a run whose input has sent nothing for that long with its closing SOURCE
  beat and tlast, so a lone monitor's records come framed; a record that the check table
  marks malformed leaves with its type rewritten to MALFORMED (type 15), payload kept and
  counted, so no input can forge a SOURCE record.
- Tests: unit tests of the input unit, arbiter and timebase; a top-level testbench whose
  SystemVerilog reference checks every output beat, tready, `ts_value`, counter, irq and
  bus response at NUM_SOURCES 1, 3, 4 and 8 and both widths, with malformed records of
  each kind, disabled sources, idle closes (RUN_IDLE 0, 1, 256, lowered, racing a record,
  HOLD, another input waiting, a disable), reset in operation, a monitor reset alone
  while its record waits for tready (the record withdrawn, never taken nor emitted) and
  bus bad input; system
  tests of three monitors driven by the core model through one funnel (exact cycle
  accounting on the shared axis, back-pressure, a funnel reset while the monitors run)
  (`funnel/*`).
- Measured by `make test` (`make funnel-figures` prints them): one record per cycle with
  one busy source (20,000 records in 20,000 cycles at 3, 4 and 8 sources); SOURCE records
  take 5.92% of the output beats with three sources busy at the HOLD default 16 (1,183 of
  20,000; 1/17 = 5.88% is the floor), 5.91% with four and eight, and 16.9% with short
  sessions of 1 to 40 records (3,373 of 20,000), whose tlast ends runs before HOLD.

### Watchpoint trigger unit (apron_watch)

- RTL, specification and tests as above: tap capture, the retire-PC queue, NUM_CMP
  comparators over seven sources in masked-equal, in-range and out-of-range modes, slots
  with AND pairs, hit counts and two-step sequences with windows, first-hit capture,
  per-slot counters and irq behind the monitor's AXI4-Lite slave. New in this tree
  (VERSION 1.1.0): every pipe_empty capture cycle resynchronises the retire-PC queue (the
  tap contract says nothing is in flight then), ending its paused mode and any count a
  hidden completion or an underrun left.
- Tests: unit tests of the comparator (every source and mode at the range edges) and of
  the queue (sync cycles, overflow and drain, the in-flight count at 255, reset in
  operation); a top-level testbench whose C reference predicts every `trig_pulse`,
  `trig_out`, capture, counter, irq and bus response on the core model's programs, at
  XLEN 32 and 64 and NUM_CMP 1, 4 and 8, with random configurations, reset in operation
  and every SLVERR case, a second write taken while the first write's response waits
  for BREADY, and a directed test of a hidden completion, an underrun and the
  paused mode each ended by pipe_empty, with RETIRE_PC and DMEM_WRITE matching again; a
  system test wiring `trig_out` into the monitor's `trig_in` that checks the freeze and
  its END record at the predicted cycle (`watch/*`); a unit test of the slots (AND pairs,
  the Kth hit up to the 16-bit count's saturation, sequences and windows, reset in
  operation; `unit/watch_slots/*`).

### AXI4 data-port protocol checker (apron_axi_check)

- RTL ([doc/axi_check.rst](doc/axi_check.rst)): a capture stage on every AW, W, B, AR and
  R pin but USER and on `port_aresetn`; per channel the handshake rules (VALID dropped
  before READY, payload changed while waiting, VALID in port reset) and a READY time-out;
  per direction the eight address rules (reserved burst, WRAP length and alignment, FIXED
  length, size above the bus, INCR across 4 KB, exclusive size, alignment and length,
  reserved AxCACHE); the write tracker (W may lead AW by up to MAX_WRITES bursts, WLAST
  early or late, W with no burst left, WSTRB against the byte lanes of address, size,
  burst and beat, B only after address and last beat, EXOKAY only after an exclusive);
  the read tracker (R to the oldest read of its ID, other IDs interleaving, RLAST early or
  late, EXOKAY); capacity overflow with tracking paused until drained; the sync wait
  (after the checker's own reset, and after a paused count leaves its range, a direction
  tracks nothing until a port-reset cycle or a quiet run of RESP_TIMEOUT cycles, 256 with
  the time-outs off; STATUS.W_SYNC_WAIT and R_SYNC_WAIT); a response time-out
  per tracker entry; per rule an enable, a sticky bit and a 32-bit counter; first-error
  capture; completed count, summed and maximum latency and high-water mark per direction;
  `error_pulse`, `irq`, `trigger`; registers over the monitor's AXI4-Lite slave with its
  SLVERR rules. ADDR_W 32/64, DATA_W 32/64/128, ID_W 1 to 8, MAX_WRITES and MAX_READS 1
  to 16.
- Tests (`axi_check/*`, `unit/axi_check_units/default`): an AXI4 master and slave drive
  legal random traffic (every burst type, narrow and unaligned, W before AW, out of order
  across IDs, interleaved reads, exclusives, random back-pressure, port and checker resets
  in operation) against a reference written from the specification that predicts every
  `error_pulse`, capture, counter, statistic, irq and bus response, at ADDR 32 / DATA 32 /
  ID 1 / MAX 1 and ADDR 64 / DATA 128 / ID 8 / MAX 16 (a third set, ADDR 64 / DATA 64 /
  ID 4 / one write and 16 reads, in `make axi-check-long`); directed tests of a checker
  reset alone amid legal traffic (1 to 3 cycles, with and without RESP_TIMEOUT:
  `axi_check/*/sync_reset*`), of random checker resets that leave the port running
  (`legal_alone_resets`) and of 300 reads and then 300 writes in flight
  (`paused_counts`: one capacity error each and nothing else), and the same at the
  default parameters (ADDR 32 / DATA 64 / ID 4 / MAX 4) in `make axi-check-long`, as
  they need a build of their own; directed and random tests of the sync wait's edges
  (`axi_check/*/sync_*`: a quiet run broken by one VALID on each channel in its last
  cycle, QUIET 1 and 65,535 and a time-out changed mid-run, STATUS at every edge of the
  wait and the paused mode, a port reset mid-run, the rules still judged in the wait,
  statistics frozen in it, the specification's stated limits of the quiet run, random
  checker resets with idle stretches near QUIET); a unit test of the lane
  calculator at every DATA_W, the address rules at every ADDR_W and DATA_W pair, a
  handshake unit and a statistics unit.
- Measured by `make test` (`make axi-check` prints them): 160,133 legal transactions with
  no error; 49 of 49 rules, one injected fault each, flagged with their rule on
  `error_pulse` exactly two cycles after the pins, at both sets. Of `make
  axi-check-long`, the six default-parameter sync-wait tests passed on the RTL before
  the quiet run moved into its own unit (the checker proved equivalent to that RTL by
  Yosys `equiv_induct`) and were not rerun since; the third set and the long runs were not
  run on it (on the previous tree: 49 of 49 at
  the third set, 1,115,180 legal transactions in all).

### JTAG run control (apron_jtag)

- RTL ([doc/jtag.rst](doc/jtag.rst)): the sixteen-state TAP with a 5-bit IR (capture 01),
  IDCODE selected after reset, BYPASS for all-ones and unused codes, TDO and its enable
  from falling-edge flops, reset by five TCK with TMS high and by `trst_n` sampled on TCK
  (the specification states this deviation from an asynchronous TRST); CONTROL, BUS
  (address, 32-bit data, read or write, status done, error, busy, sticky busy) and RUNCTL
  (halt, resume, step N, halt-on-trigger mask, status with cause, trigger index and the
  clk cycle of the halt) data registers on `tck`; the AXI4-Lite master (one access at a
  time, SLVERR and DECERR reported) and the run control (`halt_req` held until `halted`,
  `resume_req` held until it falls, step N by counting `exec_fire` without `exec_kill`,
  halt on any unmasked `trig_in` in the next clk cycle) on `clk`. Only the two
  synchronizer wrappers cross: a two-flop bit synchronizer and a four-phase
  (return-to-zero) request/acknowledge handshake whose word is held until acknowledged.
  A reset of either side resets the other's handshake ends through the link, whose every
  link reset is a round answered only by an echo sampled since it began, so each side
  leaves its link reset only after the other has entered its own.
- Tests (`jtag/*`, `unit/jtag_tap/table`, `unit/jtag_runctl/n8`,
  `unit/sync_handshake/ratios`): a bit-banged JTAG driver at random TCK-to-clk ratios and
  phases (TCK from clk/2, beyond the specification's clk/4, to slower) against a
  reference that predicts every captured DR value and
  core-side pin: IDCODE after every reset, all 32 IR codes, BYPASS chains, scans through
  the Pause states, reads and writes of a real watch unit behind the bus master with busy,
  SLVERR and DECERR, halt, resume, step 1 and N, halt on each trigger, TAP reset by TMS
  and by `trst_n` from every state, resets of either side in operation, a core responder
  with random latency; the TAP against an independent state table; the run control alone;
  both wrappers at clock ratios up to 12 to 1 changing during the run (no word lost,
  duplicated or torn). Resets near a crossing (`jtag/bus_reset_sweep_*`,
  `jtag/status_reset_sweep_*`, TCK clk/4 and clk/5, several phases): a clk-side reset
  0 to 16 clk cycles after a BUS response leaves the clk side ends the access cut or done
  with the slave's own response and data, and a RUNCTL capture never shows a status
  snapshot that was not sent; the handshake's source keeps its held word through its
  reset. The wrapper alone under resets of either side at every offset
  (`unit/sync_handshake/resets_*`), with a link of two or three edges: no word taken
  twice, torn or never sent. The refusal windows after LINK_UP rises and after BUSY falls,
  an Update-DR at each offset 0 to 8 (`jtag/link_window_*`, `jtag/busy_window_*`). The
  link alone (`unit/jtag_link/*`): random own resets of either side, back-to-back and
  across each other's rounds, at random clock ratios (also TCK above clk), against the
  specification's guarantee, LINK_UP bound and reset values.
- Proof outside `make formal` (`make formal-sync-handshake`, SymbiYosys with two free
  clocks, WIDTH 4, each synchronizer's first flop free to settle one edge late): under the
  link's guarantee of the specification ("Clock-domain crossings"), the handshake takes no
  word twice, none that no send loaded, in send order, with the specification's edge
  counts (proven, abc pdr, 65 s); behind the link itself (`apron_jtag_link`) from free
  resets of both sides, one task per direction, the same properties and the link's own:
  its guarantee and LINK_UP within the specification's 16 tck periods at TCK up to clk/4
  (proven, 950 s and 3,225 s; both tasks fail on the previous link); the covers of the
  timing corners, the reset outcomes, either side leaving first and back-to-back resets
  are reached. All five tasks passed on this tree.
- Measured by `make test`: halt on trigger 1 clk cycle from `trig_in` to `halt_req` in
  every trigger halt of every run.

### Lockstep comparator (apron_lockstep)

- RTL ([doc/lockstep.rst](doc/lockstep.rst)): a delay line of SKEW (0 to 3) register
  stages on the primary's tap and AUX_W-bit bundle, a capture stage for both sides, the
  compare of seven groups (fetch, issue, execute, writeback, data-memory request,
  pipe_empty, aux: a payload only while both valids are high, a valid that differs is a
  mismatch), arming at the first cycle with the line full and both pipe_empty, the
  registered mismatch vector two cycles after the shadow's pins, first-divergence capture
  of both sides' bundles read word by word, per-group sticky bits and counters, irq,
  `trigger`, the complementary `lockstep_err` pair held until cleared, and a self-test
  that inverts one group's shadow valid for a cycle and reports pass or fail; registers
  over the monitor's AXI4-Lite slave with its SLVERR rules.
- Tests (`lockstep/*`, `unit/lockstep_delay/default`, `unit/lockstep_cmp/default`): one
  core-model run replayed on both sides with the shadow SKEW cycles behind; random bit and
  field faults on either side at random cycles and groups, each flagged at the predicted
  cycle and group with the captured fields read back; long clean runs with random
  payloads under low valids raising nothing; self-test passes and forced fails (a
  disabled group, pins that differ on the inverted bit); resets in operation and every
  SLVERR case; at XLEN 32 / SKEW 0 / AUX_W 1 and XLEN 64 / SKEW 3 / AUX_W 128 (a third
  set in `make lockstep-long`). A system test (`lockstep/system_*`) wires the lockstep
  `trigger` into the JTAG block's `trig_in`: each injected divergence raises `halt_req`
  3 clk cycles after the shadow's diverging pins (SKEW + 3 after the primary's), as the two
  specifications predict; the debugger reads the halt's cause, index and cycle and the
  lockstep capture over JTAG, clears and resumes, and a clean run halts nothing.

## Known issues

Each failing test stays in the suite and is listed in `tests/known_failures.txt` too; none
is listed today.

- The AXI4 checker after a reset of its own alone, or after a paused count left its
  range, waits for a port-reset cycle or a quiet run of QUIET cycles (RESP_TIMEOUT, or 256
  with the time-outs off) before it tracks again; the specification lists what a quiet
  run can misjudge (a response later than 256 quiet cycles with the time-outs off, a write
  whose data led its address across the reset, a W burst paused for a whole quiet run).
- After a monitor reset with no fetch captured since, the undecided path trusts the
  core's kill until it is resynchronised (the specification's "Arming"): on a faulty core
  a right-path instruction killed in that window raises no PCSEQ and moves the epoch to
  the wrong side until the next fetch (the instructions then in flight stay wrong-path;
  `tb/*/script_arm_undecided_bad_kill`), and a wrong-path one completed without kill
  before any fetch or younger issue of another epoch is taken as right-path. That a
  correct core is never misjudged rests on the specification's reasoning and the runs
  above (no false violation in the 2,728 undecided paths of `make tb-arming-probe`), not
  on a proof over a core.
- The core model executes RV32I and RV64I only (an unknown encoding on the right path
  stops it), so CSR and M-extension writebacks are tested by directed scripts
  (`tb/*/script_unknown_wb`), not in random programs or the arming probe.
- A BUS start refused in the tck edges after BUSY falls (allowed by the specification's
  "Handshake timing" while the request handshake returns to zero) is modelled by the JTAG
  reference but never produced in simulation, where every synchronizer settles at its
  first edge: `jtag/busy_window_*` reach every offset, not that outcome. The reference
  times both refusal windows from the block's own link resets and BUSY register.
- The detection misses (228 of 16,101 fired faults, `tb/detection_table`) all sit in the
  specification's blind windows: RAW is not checked from the first overrun until the pipe
  drains (the requirements ask for that pause), and an untracked completion (one in the
  gap or the fallback) has no stored destination, so its stale write, lost or misdirected
  writeback and static target are not checked, and a store is not checked while the gap
  is at the head.
- JALR targets are not checked (the monitor keeps no register values), so a wrong JALR
  redirect target is caught only if the fetch after it goes elsewhere.
- A memory request with nothing in flight, or by an untracked instruction, is not checked.
- The in-flight count saturates at 255, beyond which slot accounting is no longer exact
  (unreachable on a core that follows its own scoreboard); an issue at 255 that finds a
  free slot is stored, and the specification does not say more.
- Saturation of the 32-bit class counters, the marker's drop count and the funnel's and
  the watch unit's 32-bit counters is not reached in simulation; `make formal` proves each
  of them there from any state (`formal/counters_*.sby`, `formal/funnel_input.sby`), and
  the same properties run as bound SVA in the simulations. The AXI4 checker's, the JTAG
  block's and the lockstep comparator's counters at saturation, and their 64-bit time
  registers above 2^32, are not reached in simulation and not yet proved (two branch arms
  of the AXI4 checker's statistics stay unreached for that reason).
- A three-stage core at full throughput with BYPASS 2 shows pipe_empty only at reset and at
  the end of a program, so a monitor reset or re-enable mid-program re-arms only there,
  and the RAW pause after an overrun lasts until then.
- `apron_ram_1r1w` reads combinationally; a memory macro with a registered read would need
  a prefetch stage in `apron_sync_fifo` and in the funnel's input FIFO.
- After a funnel reset alone, each monitor's first record is not a START and is counted
  malformed (it leaves as MALFORMED); the shared time jumps and the monitors' TS_STEP bits
  say so.
- The watch unit's DMEM_WRITE source watches the storing instruction's PC: the tap
  carries no data address.
- Combinational paths across block boundaries, each budgeted in the constraints: the
  funnel's `rst_n` to `ts_value` (the specification's reset view of the shared time) and
  to each `s_axis_tready` (low in reset).
- Structure left as is: the watch unit's queue, capture stage and counters re-implement
  the monitor's in-flight accounting, tap capture and timebase for itself; sharing them
  would mean new ports between units and their tests.
- The mutant proofs (m04, m27, m37) hold at the default parameters only.
- The AXI4 checker, the JTAG block and the lockstep comparator have no proofs in `make
  formal` and no mutant rows yet (they join at their release closure; the JTAG handshake
  and link proof runs in `make formal-sync-handshake`, outside CI); they have not been
  laid out, only synthesized (`make synth`).
- The JTAG block's `rst_n` drops its bus master's valids without a handshake (the
  specification's "The AXI4-Lite master"), and AXI4-Lite has one reset for master and
  slave, but the specification does not say that the slaves it drives share that reset:
  with a reset apart, a reset during an access breaks the protocol and the slaves' bound
  checkers would stop a simulation. The tests give both one reset.
- The JTAG block's IR and DR parallel registers update on the rising TCK edge that leaves
  Update-IR or Update-DR, half a period after the standard's falling edge (its
  specification states it); a debugger sees no difference.
- The largest legal funnel (NUM_SOURCES 8, IN_DEPTH 32, TDATA_WIDTH 256: 65,792 FIFO
  flops) is not laid out.
- `make pnr`, `make gate` and `make synth` stay outside the per-landing CI (`make pnr` of
  the four configurations took 3 h 30 min on six cores; about 10 minutes for `make gate`
  with its synthesis).
