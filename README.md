# apron-trace

A retirement-trace and pipeline-hazard monitor, in Verilog-2005, for a small in-order
RV32I or RV64I core, and the companion blocks that grow around it. This tree is release
1.0 of the monitor (`VERSION`); below is what was run for it and what was not.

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

Each block has its own top, file list (`rtl/apron_trace.f`, `rtl/apron_funnel.f`,
`rtl/apron_watch.f`), specification and tests, and builds with no other block. The
companions reuse the monitor's AXI4-Lite slave, RAM wrapper and stream register slice.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the Verilog-2005 units (`apron_*.v`), the defines headers, one file list per block |
| `sva/` | bound SystemVerilog checkers and cover properties |
| `tests/unit/` | unit testbenches, one `.f` command file per test configuration |
| `tests/model/` | C core model and monitor reference, called over DPI |
| `tests/tb/` | the monitor's top-level testbench and the fault-injection scheduler |
| `tests/iss/` | the RV64I record stream against QEMU's commit sequence |
| `tests/funnel/`, `tests/watch/` | the companions' top-level and system testbenches and references |
| `tests/gate/` | gate-level tests of the synthesized netlist |
| `tests/cases/` | the project's RV programs and the random-program generator |
| `formal/` | SymbiYosys proofs |
| `coverage/`, `mutants/` | coverage judgement and the table of deliberate test bugs |
| `flow/` | OpenROAD flow settings: one constraint file per block (`flow/<top>.sdc`), one folder per layout configuration |
| `doc/` | the specifications and the test plan |

## Build and test

Tools: Verilator 5.052, slang, verible-verilog-format, Yosys 0.69, SymbiYosys (abc pdr,
yices), eqy, GNU make, Python 3, `gcc-riscv64-unknown-elf` and `qemu-user` (Debian
packages), and for layout OpenROAD-flow-scripts with sky130hd and Icarus Verilog.
`.ci/run` installs the Debian packages and checks for the rest, which come with the
machine image.

The test command:

    make lint elab formal test coverage mutants

- `make lint`: for each block (monitor, funnel, watch unit) at each of its configurations,
  Verilator `-Wall` and slang on the RTL alone (each waiver an inline `lint_off` with its
  reason beside it) and with the bound checkers; slang on every testbench; Verible's
  format check (`make format` fixes it).
- `make elab`: Yosys reads each block at each configuration (the monitor at the default,
  both requirement corners, EXT_TIMEBASE 1 and the layout's largest set; the funnel at
  NUM_SOURCES 1, 4 and 8 and both widths; the watch unit at every corner of XLEN, NUM_CMP
  and INFLIGHT_MAX) and fails on a latch, a combinational loop, an undriven or a multiply
  driven net; every illegal configuration listed must fail to elaborate.
- `make formal`: the SymbiYosys proofs in `formal/`, one target per file (`make -j$(nproc)
  formal` runs them side by side); an undecided or timed-out proof fails.
- `make test`: every unit test, top-level test, ISS comparison, funnel and watch test,
  the model self-test and the detection table; each writes `build/results/<name>.result`
  and a log in `build/logs/`. The closing line is `N passed, N failed`; a failing test
  listed in `tests/known_failures.txt` is reported, not counted. Use `make -j$(nproc) test`.
- `make coverage`: merges the coverage file that every simulation of `make test` writes
  (it builds nothing of its own) and fails below 90% of the lines or branches of `rtl/`
  (exclusions, each with its reason, in `coverage/exclusions.txt`; none today), on any
  failed run or missing coverage file, or on a cover point of the test plan
  ([doc/testplan.rst](doc/testplan.rst), `coverage/cover_points.txt`) absent or unreached.
- `make mutants`: applies each of the 50 deliberate one-line RTL faults of
  `mutants/mutants.tsv` (deliberate test bugs; lines drawn by `mutants/draw.sh`: 30 over
  the monitor's units and, with `--set funnel` and `--set watch`, 10 over each
  companion's own files, half in control logic in each set) to a copy of the tree and
  runs the test named for it; a build error or time-out is no kill. A survivor passes
  only with its eqy proof of equivalence (`mutants/<id>.eqy`) passing in the same run, at
  most two per block.
- Outside the per-landing CI: `make synth`, `make pnr` and `make gate` (below).

## What works today

Every target below ran on this tree (the layout targets, `make synth`, `make pnr` and
`make gate`, on a snapshot of commit a9c75f2, whose `rtl/` and `flow/` are this tree's but
for the watch unit's repair margins, whose own run is said below); figures name the
target that measured them.

### Monitor (apron_trace), release 1.0

- RTL: sixteen units in `rtl/`, Verilog-2005, lint- and elaboration-clean (`make lint`,
  `make elab`). Checking: tap capture, arming (OFF, WAIT_EMPTY, ARMED, FROZEN with the
  post-trigger freeze), RV32I/RV64I decode, the shadow scoreboard with the three BYPASS
  modes, wrong-path marking by epoch and position, overrun, the untracked mode and
  underrun, stale register and memory writes, the redirect window, the retire PC sequence
  and static targets (stored at issue), orphan and lost writeback (class bit 7),
  first-violation capture, sticky bits, counters, irq and trigger; the shared timebase
  (EXT_TIMEBASE, `ts_value`, the step check) and the cross-trigger (`trig_in`).
- Trace: start, retire, killed, violation, extension, drop marker and end records at
  TDATA_WIDTH 128 and 256; a FIFO of FIFO_DEPTH + 1 records over the RAM wrapper whose
  room comes from its level register, so `m_axis_tready` reaches no packer decision.
- Bus: the register map over AXI4-Lite with SLVERR on unmapped addresses, MODE writes
  while enabled and writes to read-only registers; coherent 64-bit reads.
- Tests: unit tests per unit against references written from the specification; the C
  core model (two- and three-stage pipelines after "Pipelined RISC-V Processors",
  sections 1.1, 1.2 and 2.1) runs the project's RV programs and drives the tap, and an
  independent C reference predicts every violation pulse, trigger, irq, stream beat and
  register, compared exactly, over nine parameter sets (the requirement corners and the
  layout's largest set among them). Directed tests for every fault kind, the
  requirements' corner cases, bus bad input, monitor reset and disable mid-program, the
  shared timebase with an offset start, a wrap and a bad step, and the cross-trigger
  alone, with a violation, while FROZEN and disabled.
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
  - detection of injected faults with the right class within two cycles: 14,961 of
    15,570 fired faults (96.1%) over 65 runs on every parameter set, both pipelines and
    every fault kind, hard places included (`tb/detection_table`, the table printed by
    `make test`; target 98%, missed: see known issues);
  - the RETIRE records of a clean run of every RV64I program (9 directed, 8 random) on
    both pipelines equal the commit sequence of an independent ISS: 34 of 34 (`iss/*`).
    The requirements name Spike's commit log, but Spike is not served by the package
    registries this project can reach; QEMU's user-mode `qemu-riscv64` (Debian package
    `qemu-user`, bare RV64I CPU, one instruction per translation block with its
    per-instruction CPU-state log) stands in (`tests/iss/`).
- `make formal`: unbounded proofs (abc pdr, or k-induction with proved lemmas where pdr
  did not finish) of the scoreboard's slot accounting (SB_SIZE 1, 2, 8, each BYPASS);
  arming (active only when ARMED or arming, FROZEN left only by disable, one end per
  session, the freeze point); the packer (every cycle record written or counted, the
  marker's count, END never dropped and always with tlast); the FIFO (level, no overflow
  or underflow, order, at 2 to 33 entries and both record widths); the AXI4-Lite slave
  with the register decode (one response per request, held until taken, SLVERR exactly
  in the specification's cases); the stream slice; the counters at saturation, from any
  state (the eight class counters, the marker's drop count and the cycle delta's
  extension, the in-flight count at 255). For the funnel: the input unit (tready rule,
  FIFO level and order, the check table, its counters) and the arbiter with the output
  slice against a model of the run rule, one input at a time, per input no record lost,
  duplicated or reordered. For the watch unit: the retire-PC queue (count, order, the
  overflow rule), the slots (never while disabled, a second step never before its first
  nor outside its window, the Kth hit, the 16-bit count's saturation), the first-hit
  capture and the 32-bit HIT_COUNT counters at saturation. Each property also runs as
  concurrent SVA in `sva/*_props_sva.sv` in the unit and top-level tests.
- `make coverage`: 99.9% of the lines (1,453 of 1,454) and 99.6% of the branches
  (521 of 523) of every block's RTL, no exclusions; not reached: the default arm of the
  watch unit's SLOT_STATE read case and the saturation arm of the packer's drop count
  (proved in `make formal`). Test-plan cover points: 80 of 80; every cover property of
  `sva/` (67) reached.
- `make mutants`: 47 of 50 mutants killed; m04 and m27 (monitor) survive and are proved
  equivalent by eqy at the `apron_trace` top, m37 (funnel, an unreachable default arm of
  the register read) at `apron_funnel_regs` (default parameters).
- Layout of this tree's RTL (sky130hd, one 25 ns clock, slow corner ss 100 C 1.60 V, fast
  corner ff -40 C 1.95 V; constraints `flow/apron_trace.sdc`, `flow/apron_funnel.sdc`,
  `flow/apron_watch.sdc`, every port with a delay, no false or multicycle path):
  - `make synth`, pre-layout, data pins only; "buffered" after fanout buffering alone:

    | config | top | cells | area (um^2) | slow raw | slow buffered | fast raw | fast buffered |
    | --- | --- | --- | --- | --- | --- | --- | --- |
    | default | apron_trace | 13,731 | 171,976 | +0.685 | +6.728 | +7.242 | +7.242 |
    | largest | apron_trace | 27,046 | 404,205 | -6.959 | +5.630 | +7.000 | +7.242 |
    | funnel_default | apron_funnel | 9,268 | 126,896 | -0.823 | +6.856 | +7.957 | +10.537 |
    | watch_default | apron_watch | 9,134 | 76,118 | +6.728 | +6.728 | +7.242 | +7.242 |

    The raw negative figures are single unbuffered enable nets (257 loads in the
    largest's FIFO, 138 in the funnel's run counter), which placement buffers; +6.728
    and +7.242 are flop-to-port paths into the 0.70 output budget of `trigger`,
    `trig_out` and `trig_pulse`. The largest's deepest logic is the same-cycle static
    target compare into the capture and freeze registers.
  - `make -j4 pnr NUM_CORES=4`, end to end, all four configurations in about two hours
    on eight cores: every net routed, 0 router DRC violations, no negative slack:

    | config | cells | utilisation | slow setup | slow hold | fast setup | fast hold | slew / cap violations |
    | --- | --- | --- | --- | --- | --- | --- | --- |
    | default | 20,771 | 47.0% | +4.668 | +0.849 | +6.425 | +0.247 | 0 / 0 |
    | largest | 48,396 | 35.7% | +3.521 | +0.873 | +5.945 | +0.245 | 2 / 1 |
    | funnel_default | 14,840 | 48.2% | +1.849 | +0.915 | +3.915 | +0.289 | 0 / 0 |
    | watch_default | 12,145 | 47.0% | +4.836 | +0.903 | +6.501 | +0.294 | 0 / 0 |

    (slack in ns, from the extracted routed design.) The worst setup paths: the
    monitor's registered `trigger` into its 0.70 output budget at both monitor
    configurations; the funnel's `rst_n` through the reset view of `ts_value` (the
    specification's one-gate path) into the 0.50 budget that the monitors' constraints
    take it at. The largest configuration runs at CORE_UTILIZATION 30 and PLACE_DENSITY
    0.50 (at 40 and 0.60 its detailed route stalled with met3 spacing violations);
    the others at 40 and 0.60. The watch unit's row is a second run of
    `make pnr FLOW_CONFIGS=watch_default` with slew and capacitance repaired 20% inside
    their limits (SLEW_MARGIN, CAP_MARGIN), which cleared the three slew and one
    capacitance violation of the first; the largest's are in the known issues.
- Gate level (`make gate`, 2 passed): the default configuration's synthesized netlist
  runs the top-level test `random_1_s3` (random faults, random tready) and matches the RTL
  run exactly, and, started from X in Icarus with sky130's cell models and unit delays,
  leaves reset with every control output known. Verilator runs the PDK's cell models with
  the four primitives of `tests/gate/sky130_udp_verilator.v` in place of `primitives.v`:
  with the stock primitives a flop's new value reaches the next flop within the same edge
  in Verilator (seen on a three-flop chain).
- CI time: `.ci/run` in a fresh clone with an empty HOME, restricted to two cores
  (`taskset -c 0,1 .ci/run`, nproc 2): 54.5 minutes (3,267 s), beside a layout run on
  the other six cores; on all eight cores (nproc 8) beside the four layout runs: 37.7
  minutes (2,259 s). Both closed with `698 passed, 0 failed`; the build folder held
  1.1 GB at the end (each test build keeps its executable alone). The half-hour aim is
  not met on two cores (known issues).

### Trace funnel (apron_funnel)

- RTL, specification and tests as above: one input unit per source, a round-robin arbiter
  framing runs with SOURCE records (type 8) and tlast, `m_axis_tid` on every beat, the
  shared 64-bit timebase, registers with per-input counters behind the monitor's
  AXI4-Lite slave. An input holds tready low in reset, so a monitor keeps or counts what
  it could not send.
- Tests: unit tests of the input unit, arbiter and timebase; a top-level testbench whose
  SystemVerilog reference checks every output beat, tready, `ts_value`, counter, irq and
  bus response at NUM_SOURCES 1, 3, 4 and 8 and both widths, with malformed records,
  disabled sources, reset in operation and bus bad input; system tests of three monitors
  driven by the core model through one funnel (exact cycle accounting on the shared axis,
  back-pressure, a funnel reset while the monitors run) (`funnel/*`).
- Measured by `make test` (`make funnel-figures` prints them): one record per cycle with
  one busy source (20,000 records in 20,000 cycles at 3, 4 and 8 sources); SOURCE records
  take 5.92% of the output beats with all sources busy at the HOLD default 16 (1,183 of
  20,000; 1/17 = 5.88% is the floor), 17.2% with short sessions of 1 to 40 records, whose
  tlast ends runs before HOLD.

### Watchpoint trigger unit (apron_watch)

- RTL, specification and tests as above: tap capture, the retire-PC queue, NUM_CMP
  comparators over seven sources in masked-equal, in-range and out-of-range modes, slots
  with AND pairs, hit counts and two-step sequences with windows, first-hit capture,
  per-slot counters and irq behind the monitor's AXI4-Lite slave.
- Tests: unit tests of the comparator (every source and mode at the range edges) and of
  the queue (overflow and drain, the in-flight count at 255, reset in operation); a
  top-level testbench whose C reference predicts every `trig_pulse`, `trig_out`, capture,
  counter, irq and bus response on the core model's programs, at XLEN 32 and 64 and
  NUM_CMP 1, 4 and 8, with random configurations, reset in operation and every SLVERR
  case; a system test wiring `trig_out` into the monitor's `trig_in` that checks the
  freeze and its END record at the predicted cycle (`watch/*`); a unit test of the slots
  (AND pairs, the Kth hit up to the 16-bit count's saturation, sequences and windows,
  reset in operation; `unit/watch_slots/*`).

## Known issues

Each failing test stays in the suite and is listed in `tests/known_failures.txt` too.

- Detection target missed: 96.1% (14,961 of 15,570 fired faults) is below the 98%
  target (`tb/detection_table`, listed in `tests/known_failures.txt`). Every miss is a
  fault that the specification leaves unseen: in the untracked mode after an overrun
  (RAW search paused, wrong-path and lost writes of untracked completions accepted,
  static targets and stale memory writes not checked, a further overrun not raised) or
  after FROZEN. The three-stage core at BYPASS 2 stays untracked until the pipe drains,
  which is where the rate is lowest. Outside those two situations every fired fault was
  detected.
- The two-stage core's RAW fault (issuing behind a waiting load) is in the random mix of
  the detection runs only where the core model can issue there (SB_SIZE 2 or more, load
  waits of two cycles or more: 20 of the 28 two-stage detection runs, on every BYPASS
  build); the `small` set, the two-stage runs at a one-cycle load wait and the short
  `inject_*` and `register_ops_*` runs leave it out. It also runs as a directed test on
  each BYPASS build.
- JALR targets are not checked (the monitor keeps no register values), so a wrong JALR
  redirect target is caught only if the fetch after it goes elsewhere.
- A memory request with nothing in flight, or by an untracked instruction, is not checked.
- The in-flight count saturates at 255, beyond which slot accounting is no longer exact
  (unreachable on a core that follows its own scoreboard).
- Saturation of the 32-bit class counters, the marker's drop count and the funnel's and
  the watch unit's 32-bit counters is not reached in simulation; `make formal` proves each
  of them there from any state (`formal/counters_*.sby`, `formal/funnel_input.sby`), and
  the same properties run as bound SVA in the simulations.
- A three-stage core at full throughput with BYPASS 2 shows pipe_empty only at reset and at
  the end of a program, so a monitor reset or re-enable mid-program re-arms only there.
- `apron_ram_1r1w` reads combinationally; a memory macro with a registered read would need
  a prefetch stage in `apron_sync_fifo` and in the funnel's input FIFO.
- The funnel does not mark a type-8 record that arrives on an input (malformed, passed
  on); it looks like a SOURCE record, so a consumer checks MALFORMED before trusting the
  framing. After a funnel reset alone, each monitor's first record is not a START and is
  counted malformed; the shared time jumps and the monitors' TS_STEP bits say so.
- The watch unit's DMEM_WRITE source watches the storing instruction's PC: the tap
  carries no data address.
- The funnel's tlast marks a change of source, not a session's end: a run ends only when
  another input is waiting (or its input is disabled), so with one active monitor, or
  NUM_SOURCES 1, tlast does not come until the input is disabled; a consumer that frames
  packets on tlast waits for it. An idle time-out that closes a run is not built.
- The watch unit's retire-PC queue synchronizes once after reset and never again: after
  an underrun or a completion the tap did not show, RETIRE_PC and DMEM_WRITE compare
  wrong PCs until the next reset.
- Combinational paths across block boundaries, each budgeted in the constraints: the
  funnel's `rst_n` to `ts_value` (the specification's reset view of the shared time) and
  to each `s_axis_tready` (low in reset).
- Structure left as is: the "tracked right-path completion" decision is built in both
  `apron_retire` and `apron_redirect_check` (with variants in `apron_scoreboard`), and
  the watch unit's queue, capture stage and counters re-implement the monitor's in-flight
  accounting, tap capture and timebase for itself; sharing them would mean new ports
  between units and their tests.
- The mutant proofs (m04, m27, m37) hold at the default parameters only.
- After detailed route, one net of the largest configuration exceeds its driver's limits
  (slew 1.56 ns against 1.50 ns, capacitance by under 0.01 pF over 0.05 pF); the flow
  repairs no electrical rule after routing. Timing at both corners includes that slew.
  The margins that cleared the same fault on the watch unit (SLEW_MARGIN, CAP_MARGIN 20)
  are not yet tried on it (a two-hour layout). The largest legal funnel (NUM_SOURCES 8, IN_DEPTH 32, TDATA_WIDTH 256: 65,792
  FIFO flops) is not laid out; the funnel and the watch unit are laid out at their
  defaults only.
- CI on a two-core machine takes about 55 minutes (measured beside a layout run), over
  the half-hour aim and inside the two-hour limit; most of it is the top-level test builds
  and the 50 mutant runs.
- `make pnr`, `make gate` and `make synth` stay outside the per-landing CI (about two
  hours for `make pnr` on eight cores, 5 to 8 minutes for `make gate` with its synthesis).
