# apron-trace

A retirement-trace and pipeline-hazard monitor, in Verilog-2005, for a small in-order
RV32I or RV64I core. It registers the core's pipeline tap pins (fetch, decode issue,
execute, writeback, data-memory request, pipe_empty), keeps a shadow scoreboard, raises a
violation pulse no later than two cycles after the offending pins, captures the first
violation for software over AXI4-Lite, and streams one record per retired instruction
over AXI4-Stream. It never stalls the core.

The specification is [doc/spec.rst](doc/spec.rst): block diagram, parameters, the tap
contract, the scoreboard rules, the violation classes, the register map and the record
formats.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the Verilog-2005 units (`apron_*.v`), `apron_defs.vh`, `apron_trace.f` |
| `sva/` | bound SystemVerilog checkers, one per unit with a handshake or an invariant |
| `tests/unit/` | unit testbenches, one `.f` command file per test configuration |
| `tests/model/` | C core model and monitor reference, called over DPI |
| `tests/tb/` | the top-level testbench |
| `tests/cases/` | the project's RV programs and the random-program generator |
| `doc/` | the specification |

## Build and test

Tools: Verilator 5.052, slang, verible-verilog-format, Yosys 0.69, SymbiYosys (abc pdr,
yices), GNU make, Python 3 and `gcc-riscv64-unknown-elf` (Debian package). `.ci/run`
installs the Debian packages and checks for the rest, which come with the machine image.

The test command:

    make lint elab formal test coverage mutants

- `make lint`: Verilator `-Wall` on the RTL (each waiver is an inline
  `lint_off` with its reason beside it), Verilator and slang on the RTL with the bound checkers, slang
  on every testbench, and Verible's format check (`make format` fixes it).
- `make elab`: Yosys reads the whole design at the default configuration and at the
  corners (XLEN 32, SB_SIZE 1, FIFO_DEPTH 4) and (XLEN 64, SB_SIZE 8, FIFO_DEPTH 32,
  TDATA_WIDTH 256) and fails on a latch, a combinational loop, an undriven or a multiply
  driven net; it also checks that an illegal combination fails to elaborate.
- `make formal`: the SymbiYosys proofs in `formal/`; an undecided or timed-out proof fails.
- `make coverage`: rebuilds every unit and top-level test with Verilator line coverage,
  runs them all, and fails below 90% of the lines or branches of `rtl/` (exclusions, each
  with its reason, in `coverage/exclusions.txt`; none today), on any failed run or missing
  coverage file, or on an unreached cover property of `sva/`.
- `make mutants`: applies each of the 30 deliberate one-line RTL faults of
  `mutants/mutants.tsv` (lines drawn by `mutants/draw.sh`, half in control logic) to a copy
  of the tree and runs the test named for it; a build error or time-out is no kill, and
  the target fails unless every mutant is killed or waived (at most two, with reasons).
- `make test`: every unit test and top-level test; each writes
  `build/results/<name>.result` and a log in `build/logs/`. The closing line is
  `N passed, N failed`. Use `make -j$(nproc) test`.

## What works today

Every unit of the specification is built and wired at the top level, and every target
below ran on this tree (results in `build/results/`).

- RTL: all sixteen units in `rtl/`, Verilog-2005, lint-clean under Verilator `-Wall` and
  slang, and latch-, loop- and multiple-driver-free in Yosys at the default and both corner
  configurations (`make lint`, `make elab`).
- Checking: tap capture, arming (OFF, WAIT_EMPTY, ARMED, FROZEN with the post-trigger
  freeze), RV32I/RV64I decode, the shadow scoreboard with the three BYPASS modes, wrong-path
  marking by epoch and position, overrun, the untracked mode and underrun, the stale
  register and memory write checks, the redirect window, the retire PC sequence and static
  targets, orphan writeback, the class mask, first-violation capture, sticky bits,
  counters, irq and trigger.
- Trace: start, retire, killed, violation, extension, drop marker and end records at
  TDATA_WIDTH 128 and 256, the FIFO over the RAM wrapper, the AXI4-Stream register slice,
  packets and tlast.
- Bus: the full register map over AXI4-Lite with SLVERR on unmapped addresses, on MODE
  writes while enabled and on writes to read-only registers; coherent 64-bit reads.
- Unit tests (`tests/unit/`): one or more per unit against references written from the
  specification, directed and random on fixed seeds, with reset in operation, random
  initial state and the bound checkers of `sva/` on.
- Top-level tests (`tests/tb/`): the C core model (two- and three-stage pipelines after
  "Pipelined RISC-V Processors", sections 1.1, 1.2 and 2.1) runs the project's RV programs
  (`tests/cases/`, built with `gcc-riscv64-unknown-elf` for rv32i and rv64i) and drives
  the tap; an independent C reference of the specification predicts every violation pulse,
  trigger, irq, stream beat and register, and the testbench compares them exactly. The
  suites cover every program on both pipelines and each BYPASS build, one directed run per
  fault kind, random fault injection with the detection rate, the requirements' corner
  cases, bus bad input, monitor reset and disable mid-program, and seven parameter sets
  including both corners.
- Targets measured by `make test`:
  - one record per beat per cycle sustained with tready high, and no loss through a
    tready-low burst of exactly FIFO_DEPTH cycles (first drop one cycle later), at FIFO
    depths 4, 16 and 32: `unit/trace_path/*` and `tb/*/script_stream`;
  - exact cycle accounting (start cycle plus every delta, marker and end count equals each
    record's event cycle), through saturation and overflow in the same cycle:
    `unit/trace_path/*`, `tb/*/script_sat_overflow`;
  - detection of injected violations with the right class on the pulse vector within two
    cycles of the offending pins: 88 of 88 (100%, target 98%) over the random-injection
    runs `tb/*/inject_*`, and 131 of 131 over every run that injects faults.
- `make coverage`: 100.0% of the RTL's lines (801 of 801) and 99.7% of its branches (286
  of 287; the one not taken is the saturation of the marker's drop count), and all 7
  cover properties reached.
- `make mutants`: 28 of 30 mutants killed; the two survivors are waived as equivalent
  (m04 proved by eqy with `mutants/m04.eqy`, m27 argued in the table).
- `make formal`: SymbiYosys proves the scoreboard's slot accounting
  unbounded at SB_SIZE 1, 2 and 8 for each BYPASS mode; the same properties run in
  simulation as `sva/apron_scoreboard_acct_sva.sv`.

## Known issues

Each failing test stays in the suite and is listed in `tests/known_failures.txt` too.
No test fails today. Limits and weaknesses, each with its reason:

- Not built yet: `make synth` and `make pnr` and the flow settings in `flow/`; no timing
  figure has been measured by a make target.
- Mutant m27 is waived by an argument, not a proof: its changed default of the oldest
  entry's instr is read only behind old_valid at the top level.
- A design review of the pre-layout netlist found long single-cycle paths at the largest
  configuration: the completing entry's static-target adder and compare into the
  violation registers, and the 32-entry FIFO read multiplexer into the stream register.
  They are to be measured and restructured in RTL before layout.
- The largest configuration's FIFO (32 x 257 bits) exceeds the flow's 4,096-bit memory
  limit; the layout flow setting will need raising, with the reason beside it.
- The comparison of the XLEN = 64 record stream with Spike's commit log is not done:
  Spike is not served by Debian's package registry here, and no other ISS has been chosen.
- JALR targets are not checked (the monitor keeps no register values), so a wrong JALR
  redirect target is caught only if the fetch after it goes elsewhere.
- A right-path completion with a destination but no writeback is not a violation class;
  its retire record shows the missing write.
- A memory request with nothing in flight, or by an untracked instruction, is not
  checked.
- The in-flight count saturates at 255, beyond which slot accounting is no longer exact
  (unreachable on a core that follows its own scoreboard).
- Saturation of the 32-bit class counters and marker drop counts is not reached in
  simulation.
- A three-stage core at full throughput with BYPASS 2 shows pipe_empty only at reset and at
  the end of a program, so a monitor reset or re-enable mid-program re-arms only there.
- `apron_ram_1r1w` reads combinationally; a memory macro with a registered read would need
  a prefetch stage in `apron_sync_fifo`.
