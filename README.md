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

Tools: Verilator 5.052, slang, verible-verilog-format, Yosys 0.69, GNU make, Python 3 and
`gcc-riscv64-unknown-elf` (Debian package). `.ci/run` installs the Debian packages and
checks for the rest.

The test command:

    make lint elab test

- `make lint`: Verilator `-Wall` on the RTL (each waiver is an inline
  `lint_off` with its reason beside it), Verilator and slang on the RTL with the bound checkers, slang
  on every testbench, and Verible's format check (`make format` fixes it).
- `make elab`: Yosys reads the whole design at the default configuration and at the
  corners (XLEN 32, SB_SIZE 1, FIFO_DEPTH 4) and (XLEN 64, SB_SIZE 8, FIFO_DEPTH 32,
  TDATA_WIDTH 256) and fails on a latch, a combinational loop, an undriven or a multiply
  driven net; it also checks that an illegal combination fails to elaborate.
- `make test`: every unit test and top-level test; each writes
  `build/results/<name>.result` and a log in `build/logs/`. The closing line is
  `N passed, N failed`. Use `make -j$(nproc) test`.

## What works today

To be completed as units land.

## Known issues

Each failing test stays in the suite and is listed in `tests/known_failures.txt` too.

- None yet.
