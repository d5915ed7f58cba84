# apron-trace build: lint, elab, formal, test, coverage and mutants (see README.md).
# Every test writes $(RESULTS)/<name>.result (PASS or FAIL) and a log; `test` sums them up.

SHELL     := /bin/bash
BUILD     ?= build
RESULTS   := $(BUILD)/results
LOGS      := $(BUILD)/logs
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE   ?= verible-verilog-format
TEST_TIMEOUT ?= 600

VFLAGS    := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Irtl -Isva
# Unit testbenches compile to large C++ functions; unoptimised they build several times
# faster and still run in seconds.
UNIT_VFLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+1

RTL_FILES := $(sort $(wildcard rtl/*.v))
SVA_FILES := $(sort $(wildcard sva/*.sv))
TB_FILES  := $(sort $(wildcard tests/tb/*.sv tests/unit/*/*.sv))
TEST_RESULTS :=

.PHONY: all lint elab test clean
all: lint elab formal test coverage mutants

# ------------------------------------------------------------------ programs and top-level tests
include tests/cases/cases.mk
include tests/model/selftest/selftest.mk
include tests/tb/tb.mk
include formal/formal.mk
include mutants/mutants.mk
include coverage/coverage.mk

# The core model's own self-test (every program, both pipelines, every fault kind).
TEST_RESULTS += $(RESULTS)/model/selftest.result
$(RESULTS)/model/selftest.result: $(MODEL_SELFTEST_BIN) $(CASES_ELF32) $(CASES_ELF64)
	@mkdir -p $(dir $@) $(LOGS)/model
	@if timeout $(TEST_TIMEOUT) $(MODEL_SELFTEST_BIN) $(CASES_ELF32) $(CASES_ELF64) > $(LOGS)/model/selftest.log 2>&1 \
	  && grep -q "^PASS" $(LOGS)/model/selftest.log; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cut -d' ' -f1 $@) model/selftest"

# ------------------------------------------------------------------ unit tests
# One test per tests/unit/<unit>/<config>.f (a Verilator command file naming its sources and top).
UNIT_F       := $(sort $(wildcard tests/unit/*/*.f))
UNIT_RESULTS := $(patsubst tests/unit/%.f,$(RESULTS)/unit/%.result,$(UNIT_F))
TEST_RESULTS += $(UNIT_RESULTS)

.PHONY: test-unit
test-unit: $(UNIT_RESULTS)

$(RESULTS)/unit/%.result: tests/unit/%.f $(RTL_FILES) $(SVA_FILES) $(wildcard tests/unit/*/*)
	@mkdir -p $(dir $@) $(dir $(LOGS)/unit/$*) $(BUILD)/unit/$*
	@log=$(LOGS)/unit/$*.log; obj=$(BUILD)/unit/$*; plus="$$(cat tests/unit/$*.plusargs 2>/dev/null)"; \
	if ! $(VERILATOR) $(VFLAGS) $(UNIT_VFLAGS) -f $< -Mdir $$obj -o Vtb > $$log 2>&1; then \
	  echo "FAIL build error" > $@; \
	elif timeout $(TEST_TIMEOUT) $$obj/Vtb $(RUNFLAGS) $$plus >> $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $@; \
	fi; \
	echo "$$(cut -d' ' -f1 $@) unit/$*"

# ------------------------------------------------------------------ test summary
# A failing test listed in tests/known_failures.txt (with its reason) is reported, not fatal.
test: $(TEST_RESULTS)
	@pass=0; fail=0; known=0; \
	for result in $(TEST_RESULTS); do \
	  name=$${result#$(RESULTS)/}; name=$${name%.result}; \
	  if [ ! -s $$result ]; then verdict=FAIL; else verdict=$$(cut -d' ' -f1 $$result); fi; \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass+1)); \
	  elif grep -qE "^$$name([[:space:]]|$$)" tests/known_failures.txt 2>/dev/null; then \
	    known=$$((known+1)); echo "known failure: $$name (see tests/known_failures.txt)"; \
	  else fail=$$((fail+1)); echo "FAILED: $$name ($$(cat $$result 2>/dev/null)) log: $(LOGS)/$$name.log"; fi; \
	done; \
	[ $$((pass+fail+known)) -gt 0 ] || { echo "no test was found"; fail=1; }; \
	echo "$$known known failures (listed in tests/known_failures.txt and README.md)"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# ------------------------------------------------------------------ lint
lint:
	@set -e; \
	echo "lint: verilator -Wall on the RTL"; \
	$(VERILATOR) --lint-only -Wall -Irtl $(RTL_FILES) --top-module apron_trace; \
	echo "lint: verilator on the RTL with the bound checkers"; \
	$(VERILATOR) --lint-only --timing -Irtl -Isva $(RTL_FILES) $(SVA_FILES) --top-module apron_trace; \
	echo "lint: slang on the RTL and the bound checkers"; \
	$(SLANG) -q --timescale 1ns/1ps -Irtl --top apron_trace $(RTL_FILES) $(SVA_FILES); \
	echo "lint: slang on every testbench"; \
	for cmdfile in $(UNIT_F); do \
	  srcs=$$(grep -E '^[^-+#].*\.s?v$$' $$cmdfile | tr '\n' ' '); \
	  top=$$(grep -oE -- '--top-module +[A-Za-z0-9_]+' $$cmdfile | awk '{print $$2}'); \
	  $(SLANG) -q --timescale 1ns/1ps -Irtl -Isva --top $$top $$srcs || { echo "slang failed on $$cmdfile"; exit 1; }; \
	done; \
	if [ -f tests/tb/tb_top.sv ]; then \
	  $(SLANG) -q --timescale 1ns/1ps -Irtl -Isva --top tb_top $(RTL_FILES) $(SVA_FILES) $(wildcard tests/tb/*.sv) \
	    || { echo "slang failed on tests/tb"; exit 1; }; \
	fi; \
	echo "lint: verible format check"; \
	for source in $(RTL_FILES) $(SVA_FILES) $(TB_FILES); do \
	  $(VERIBLE) --verify $$source > /dev/null 2>&1 \
	    || { echo "verible: $$source needs formatting (run make format)"; exit 1; }; \
	done; \
	echo "lint: clean"

.PHONY: format
format:
	$(VERIBLE) --inplace $(RTL_FILES) $(SVA_FILES) $(TB_FILES)

# ------------------------------------------------------------------ elaboration
# Yosys reads the whole design at the default and both corner configurations and fails on a
# latch, a combinational loop, an undriven or a multiply driven net; an illegal combination
# must fail to elaborate.
ELAB_CONFIGS := default small large
ELAB_default :=
ELAB_small   := -set XLEN 32 -set SB_SIZE 1 -set FIFO_DEPTH 4
ELAB_large   := -set XLEN 64 -set SB_SIZE 8 -set FIFO_DEPTH 32 -set TDATA_WIDTH 256

elab:
	@set -e; mkdir -p $(LOGS)/elab; \
	for config in $(ELAB_CONFIGS); do \
	  case $$config in default) params="$(ELAB_default)";; small) params="$(ELAB_small)";; large) params="$(ELAB_large)";; esac; \
	  echo "elab: $$config $$params"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(LOGS)/elab/$$config.log -p "read_verilog -Irtl $(RTL_FILES); \
	    chparam $$params apron_trace; hierarchy -check -top apron_trace; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert; stat" \
	    || { echo "elab failed for $$config: see $(LOGS)/elab/$$config.log"; exit 1; }; \
	done; \
	echo "elab: an illegal combination (XLEN 64 with TDATA_WIDTH 128) must fail"; \
	if TMPDIR=/tmp $(YOSYS) -q -l $(LOGS)/elab/illegal.log -p "read_verilog -Irtl $(RTL_FILES); \
	    chparam -set XLEN 64 -set TDATA_WIDTH 128 apron_trace; hierarchy -check -top apron_trace" > /dev/null 2>&1; then \
	  echo "elab: the illegal combination elaborated"; exit 1; \
	fi; \
	echo "elab: clean"

clean:
	rm -rf $(BUILD)
