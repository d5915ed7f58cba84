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
# Unit and top-level test builds carry line, branch and cover-point coverage of rtl/ and sva/ (the
# testbenches none: coverage/testbench.vlt), and each run writes its coverage file next to its
# result, for `make coverage` to merge (coverage/coverage.mk).
COV_VFLAGS := --coverage-line --coverage-user coverage/testbench.vlt
RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+1
# Verilator's run-time library (verilated*.cpp) compiles the same in every build of one set of
# flags (VFLAGS and COV_VFLAGS): it is compiled once per set, into a folder of VLRT_ROOT named by
# a hash of the set and the Verilator version, and each test build links those objects, in the
# same order, instead of compiling its own (some 25 CPU seconds a build). A build that changes
# the library's own C++ flags (OPT_GLOBAL, -CFLAGS) must not use it.
VLRT_ROOT ?= $(abspath $(BUILD))/vlrt
vlrt_dir   = $(VLRT_ROOT)/$(shell printf '%s' '$(strip $(1)) $(shell $(VERILATOR) --version)' | md5sum | cut -c1-12)
VLRT_DIR  := $(call vlrt_dir,$(VFLAGS) $(COV_VFLAGS))
VLRT      := $(VLRT_DIR)/vlrt.status
VLRT_VFLAGS = -MAKEFLAGS "VK_GLOBAL_OBJS= 'LINK=c++ \$$(addprefix $(VLRT_DIR)/,\$$(addsuffix .o,\$$(VM_GLOBAL_FAST) \$$(VM_GLOBAL_SLOW)))'"
# Each test build compiles its model as one C++ file (VM_PARALLEL_BUILDS=0: Verilator's files
# joined, no precompiled headers), which takes a half to a quarter of the CPU time of the split
# build, whose every file parses the model's headers again; `make -j` runs builds side by side.
TEST_BUILD_VFLAGS = $(VLRT_VFLAGS) -MAKEFLAGS VM_PARALLEL_BUILDS=0
# $(call vlrt_rule,folder,flags): the library of a set, built with a one-module model (a delay and
# a DPI export, so that the timing and DPI parts are in it) and kept alone.
define vlrt_rule
$(1)/vlrt.status:
	@rm -rf $(1); mkdir -p $(1)/obj
	@printf '%s\n' 'module vlrt_stub;' '  export "DPI-C" function vlrt_stub_fn;' \
	  '  function int vlrt_stub_fn();' '    return 0;' '  endfunction' '  initial begin' '    #1;' \
	  '    $$$$finish;' '  end' 'endmodule' > $(1)/obj/vlrt_stub.sv
	@if $(VERILATOR) $(2) --top-module vlrt_stub -Mdir $(1)/obj -o Vvlrt_stub $(1)/obj/vlrt_stub.sv \
	     > $(1)/build.log 2>&1 && $(1)/obj/Vvlrt_stub +verilator+coverage+file+$(1)/obj/coverage.dat >> $(1)/build.log 2>&1; then \
	  mv $(1)/obj/verilated*.o $(1)/ && rm -rf $(1)/obj && echo PASS > $$@; \
	else \
	  echo "Verilator run-time library build failed: see $(1)/build.log"; exit 1; \
	fi
endef
$(eval $(call vlrt_rule,$(VLRT_DIR),$(VFLAGS) $(COV_VFLAGS)))
# A test build keeps its executable alone: Verilator's precompiled headers, objects and
# libraries take about 170 MB a build, some 20 GB over the whole suite and its mutants.
VPRUNE     = find $(1) -type f \( -name '*.gch' -o -name '*.o' -o -name '*.a' -o -name '*.cpp' \) -delete

RTL_FILES := $(sort $(wildcard rtl/*.v))
SVA_FILES := $(sort $(wildcard sva/*.sv))
TB_FILES  := $(sort $(wildcard tests/tb/*.sv tests/unit/*/*.sv tests/funnel/*.sv tests/watch/*.sv \
  tests/axi_check/*.sv tests/jtag/*.sv tests/lockstep/*.sv tests/lockstep/*.svh tests/gate/*.sv))
TEST_RESULTS :=

.PHONY: all lint elab test clean
all: lint elab formal test coverage mutants

# ------------------------------------------------------------------ programs and top-level tests
include tests/cases/cases.mk
include tests/model/selftest/selftest.mk
include tests/tb/tb.mk
include formal/formal.mk
include mutants/mutants.mk
include flow/flow.mk
include tests/iss/iss.mk
include tests/funnel/funnel.mk
include tests/watch/watch.mk
include tests/axi_check/axi_check.mk
include tests/jtag/jtag.mk
include tests/lockstep/lockstep.mk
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

$(RESULTS)/unit/%.result: tests/unit/%.f $(RTL_FILES) $(SVA_FILES) $(wildcard tests/unit/*/*) $(VLRT)
	@mkdir -p $(dir $@) $(dir $(LOGS)/unit/$*) $(BUILD)/unit/$*
	@log=$(LOGS)/unit/$*.log; obj=$(BUILD)/unit/$*; plus="$$(cat tests/unit/$*.plusargs 2>/dev/null)"; \
	dat=$(@:.result=.dat); rm -f $$dat; \
	if ! $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(UNIT_VFLAGS) -f $< -Mdir $$obj -o Vtb > $$log 2>&1; then \
	  echo "FAIL build error" > $@; \
	elif $(call VPRUNE,$$obj); timeout $(TEST_TIMEOUT) $$obj/Vtb $(RUNFLAGS) $$plus +verilator+coverage+file+$$dat >> $$log 2>&1 \
	     && grep -q "TEST PASSED" $$log; then \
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
	[ ! -f $(LOGS)/tb/detection_table.log ] || cat $(LOGS)/tb/detection_table.log; \
	[ $$((pass+fail+known)) -gt 0 ] || { echo "no test was found"; fail=1; }; \
	echo "$$known known failures (listed in tests/known_failures.txt and README.md)"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# ------------------------------------------------------------------ lint and elaboration
# Every block (the monitor and each companion) has its top, its file list rtl/<top>.f and its
# configurations: parameters as -GNAME=VALUE, commas between the parameters of one. lint and
# elab take each configuration; each illegal one must fail to elaborate on the missing module
# apron_illegal_parameter_combination.
BLOCKS := trace funnel watch axi_check jtag lockstep
trace_TOP     := apron_trace
trace_CONFIGS := -GXLEN=32 -GSB_SIZE=1,-GFIFO_DEPTH=4 \
  -GXLEN=64,-GSB_SIZE=8,-GFIFO_DEPTH=32,-GTDATA_WIDTH=256 -GEXT_TIMEBASE=1 \
  -GSB_SPARE=0 -GSB_SIZE=1,-GSB_SPARE=8 \
  -GXLEN=64,-GNREGS=32,-GSB_SIZE=8,-GEPOCH_W=4,-GBYPASS=2,-GREDIRECT_LAT=3,-GTDATA_WIDTH=256,-GFIFO_DEPTH=32,-GEXT_TIMEBASE=1,-GSB_SPARE=8
trace_ILLEGAL := -GXLEN=64,-GTDATA_WIDTH=128 -GSB_SIZE=9 -GFIFO_DEPTH=3 -GEXT_TIMEBASE=2 -GSB_SPARE=9
# the funnel: the default, NUM_SOURCES 1 and 8 at both widths, and the IN_DEPTH ends
funnel_TOP     := apron_funnel
funnel_CONFIGS := -GNUM_SOURCES=4 -GNUM_SOURCES=1,-GTDATA_WIDTH=128,-GIN_DEPTH=2 \
  -GNUM_SOURCES=1,-GTDATA_WIDTH=256,-GIN_DEPTH=32 -GNUM_SOURCES=8,-GTDATA_WIDTH=128,-GIN_DEPTH=2 \
  -GNUM_SOURCES=8,-GTDATA_WIDTH=256,-GIN_DEPTH=32
funnel_ILLEGAL := -GNUM_SOURCES=9 -GNUM_SOURCES=0 -GTDATA_WIDTH=64 -GIN_DEPTH=1 -GIN_DEPTH=33
# the watch unit: the default and every corner of XLEN, NUM_CMP and INFLIGHT_MAX, with
# EXT_TIMEBASE 0 and 1 at each XLEN
watch_TOP     := apron_watch
watch_CONFIGS := -GNUM_CMP=4 \
  -GXLEN=32,-GNUM_CMP=1,-GINFLIGHT_MAX=1,-GEXT_TIMEBASE=0 -GXLEN=32,-GNUM_CMP=1,-GINFLIGHT_MAX=8,-GEXT_TIMEBASE=1 \
  -GXLEN=32,-GNUM_CMP=8,-GINFLIGHT_MAX=1,-GEXT_TIMEBASE=1 -GXLEN=32,-GNUM_CMP=8,-GINFLIGHT_MAX=8,-GEXT_TIMEBASE=0 \
  -GXLEN=64,-GNUM_CMP=1,-GINFLIGHT_MAX=1,-GEXT_TIMEBASE=1 -GXLEN=64,-GNUM_CMP=1,-GINFLIGHT_MAX=8,-GEXT_TIMEBASE=0 \
  -GXLEN=64,-GNUM_CMP=8,-GINFLIGHT_MAX=1,-GEXT_TIMEBASE=0 -GXLEN=64,-GNUM_CMP=8,-GINFLIGHT_MAX=8,-GEXT_TIMEBASE=1
watch_ILLEGAL := -GXLEN=48 -GNUM_CMP=0 -GNUM_CMP=9 -GINFLIGHT_MAX=0 -GINFLIGHT_MAX=9 -GEXT_TIMEBASE=2
# the AXI4 checker: the default, both ends of every parameter, and two mixed corners
axi_check_TOP     := apron_axi_check
axi_check_CONFIGS := -GMAX_WRITES=4 \
  -GADDR_W=32,-GDATA_W=32,-GID_W=1,-GMAX_WRITES=1,-GMAX_READS=1 \
  -GADDR_W=64,-GDATA_W=128,-GID_W=8,-GMAX_WRITES=16,-GMAX_READS=16 \
  -GADDR_W=64,-GDATA_W=32,-GID_W=1,-GMAX_WRITES=16,-GMAX_READS=1 \
  -GADDR_W=32,-GDATA_W=128,-GID_W=8,-GMAX_WRITES=1,-GMAX_READS=16
axi_check_ILLEGAL := -GADDR_W=48 -GDATA_W=16 -GDATA_W=256 -GID_W=0 -GID_W=9 -GMAX_WRITES=0 \
  -GMAX_WRITES=17 -GMAX_READS=0 -GMAX_READS=17
# JTAG run control: the default and the corners of ADDR_W and NUM_TRIG
jtag_TOP     := apron_jtag
jtag_CONFIGS := -GADDR_W=32 -GADDR_W=64,-GNUM_TRIG=8 -GADDR_W=32,-GNUM_TRIG=1 \
  -GADDR_W=64,-GNUM_TRIG=1,-GIDCODE=1
jtag_ILLEGAL := -GADDR_W=48 -GNUM_TRIG=0 -GNUM_TRIG=9 -GIDCODE=2 -GIDCODE=255
# Blocks with two clock domains: the clocks, the ports of the first clock's domain (every other
# port but the clocks is the second's) and the synchronizer wrappers, the only cells allowed to
# join the domains. elab's crossing check keeps the wrappers as hierarchy, removes them, and
# fails if a flop or an output of one domain is in the fan-out cone of a flop or an input of
# the other, or if a flop is clocked by neither clock.
CDC_BLOCKS    := jtag
jtag_CLOCKS   := tck clk
jtag_PORTS_A  := tms tdi trst_n tdo tdo_en
jtag_WRAPPERS := apron_sync_bit apron_sync_handshake
cdc_script = hierarchy -check -top $($(1)_TOP); \
  setattr -mod -set keep_hierarchy 1 $(foreach wrapper,$($(1)_WRAPPERS),*$(wrapper)*); proc; flatten; opt_clean; \
  select -assert-min 1 $($(1)_TOP)/t:*$(lastword $($(1)_WRAPPERS))*; \
  delete $(foreach wrapper,$($(1)_WRAPPERS),$($(1)_TOP)/t:*$(wrapper)*); cd $($(1)_TOP); select -assert-none t:*dff* t:\$$dff %d; \
  select -set a_ffs w:$(firstword $($(1)_CLOCKS)) %co1:+[CLK] t:\$$dff %i; \
  select -set b_ffs w:$(lastword $($(1)_CLOCKS)) %co1:+[CLK] t:\$$dff %i; \
  select -assert-min 1 @a_ffs; select -assert-min 1 @b_ffs; select -assert-none t:\$$dff @a_ffs %d @b_ffs %d; \
  select -set a_ports $(foreach port,$($(1)_PORTS_A),w:$(port)); \
  select -set a_in @a_ports i:* %i; select -set a_out @a_ports o:* %i; \
  select -set b_in i:* @a_ports %d $(foreach clock,$($(1)_CLOCKS),w:$(clock) %d); select -set b_out o:* @a_ports %d; \
  select -set a_cone @a_ffs %co1 @a_in %u %co*:-\$$dff[Q]; select -set b_cone @b_ffs %co1 @b_in %u %co*:-\$$dff[Q]; \
  select -assert-none @a_cone @b_ffs %i; select -assert-none @b_cone @a_ffs %i; \
  select -assert-none @a_cone @b_out %i; select -assert-none @b_cone @a_out %i
# the lockstep comparator: the default and the corners of SKEW (0, 3), XLEN and AUX_W (1, 128)
lockstep_TOP     := apron_lockstep
lockstep_CONFIGS := -GSKEW=2 \
  -GXLEN=32,-GEPOCH_W=1,-GSKEW=0,-GAUX_W=1 -GXLEN=32,-GEPOCH_W=4,-GSKEW=3,-GAUX_W=128 \
  -GXLEN=64,-GEPOCH_W=4,-GSKEW=0,-GAUX_W=128 -GXLEN=64,-GEPOCH_W=1,-GSKEW=3,-GAUX_W=1
lockstep_ILLEGAL := -GXLEN=48 -GEPOCH_W=0 -GEPOCH_W=5 -GSKEW=4 -GAUX_W=0 -GAUX_W=129
block_files = $(shell grep -E '^rtl/.*\.v$$' rtl/$($(1)_TOP).f)

# Testbench tops that are not unit tests (those come from their .f files): top, then sources,
# separated by commas.
comma := ,
empty :=
space := $(empty) $(empty)
LINT_TBS := tb_top,$(subst $(space),$(comma),$(wildcard tests/tb/*.sv)) \
  tb_funnel,$(subst $(space),$(comma),$(FUNNEL_TB_SV)) tb_funnel_system,$(FUNNEL_DIR)/tb_funnel_system.sv \
  tb_watch,$(WATCH_DIR)/tb_watch.sv tb_watch_system,$(WATCH_DIR)/tb_watch_system.sv \
  tb_watch_strobes,$(WATCH_DIR)/tb_watch_strobes.sv \
  tb_axi_check,$(subst $(space),$(comma),$(AXI_CHECK_TB_SV)) \
  tb_jtag,$(subst $(space),$(comma),$(JTAG_TB_SV)) \
  tb_lockstep,$(LOCK_DIR)/tb_lockstep.sv \
  tb_lockstep_jtag,$(subst $(space),$(comma),$(LOCK_SYS_TB_SV))

# lint and elab are one target per configuration (lint-* and elab-*, and for lint one each for the
# unit benches, the other benches and the format check), so that `make -jN lint` runs N at once.
# $(call config_name,block,config): a target name's part for a configuration
config_name = $(1)-$(subst $(comma),_,$(subst =,_,$(subst -G,,$(2))))
LINT_TARGETS :=
define lint_config_rule
LINT_TARGETS += lint-$(call config_name,$(1),$(2))
lint-$(call config_name,$(1),$(2)):
	@set -e; params="$(subst $(comma),$(space),$(2))"; \
	echo "lint: $($(1)_TOP) $$$$params: verilator -Wall and slang, alone and with the bound checkers"; \
	$(VERILATOR) --lint-only -Wall -Irtl $(call block_files,$(1)) --top-module $($(1)_TOP) $$$$params; \
	$(SLANG) -q --timescale 1ns/1ps -Irtl --top $($(1)_TOP) $$$$params $(call block_files,$(1)); \
	$(VERILATOR) --lint-only --timing -Irtl -Isva $(RTL_FILES) $(SVA_FILES) --top-module $($(1)_TOP) $$$$params; \
	$(SLANG) -q --timescale 1ns/1ps -Irtl -Isva --top $($(1)_TOP) $$$$params $(RTL_FILES) $(SVA_FILES)
endef
$(foreach block,$(BLOCKS),$(foreach config,$($(block)_CONFIGS),$(eval $(call lint_config_rule,$(block),$(config)))))
LINT_TARGETS += lint-unit-benches lint-benches lint-format

.PHONY: lint $(LINT_TARGETS)
lint: $(LINT_TARGETS)
	@echo "lint: clean"

lint-unit-benches:
	@echo "lint: slang on every unit testbench"; \
	for cmdfile in $(UNIT_F); do \
	  srcs=$$(grep -E '^[^-+#].*\.s?v$$' $$cmdfile | tr '\n' ' '); \
	  top=$$(grep -oE -- '--top-module +[A-Za-z0-9_]+' $$cmdfile | awk '{print $$2}'); \
	  $(SLANG) -q --timescale 1ns/1ps -Irtl -Isva --top $$top $$srcs || { echo "slang failed on $$cmdfile"; exit 1; }; \
	done

lint-benches:
	@echo "lint: slang on every other testbench"; \
	for bench in $(LINT_TBS); do \
	  top=$${bench%%,*}; srcs="$${bench#*,}"; \
	  $(SLANG) -q --timescale 1ns/1ps -Irtl -Isva --top $$top $(RTL_FILES) $(SVA_FILES) $${srcs//,/ } \
	    || { echo "slang failed on $$top"; exit 1; }; \
	done

lint-format:
	@echo "lint: verible format check"; \
	for source in $(RTL_FILES) $(SVA_FILES) $(TB_FILES); do \
	  $(VERIBLE) --verify $$source > /dev/null 2>&1 \
	    || { echo "verible: $$source needs formatting (run make format)"; exit 1; }; \
	done

.PHONY: format
format:
	$(VERIBLE) --inplace $(RTL_FILES) $(SVA_FILES) $(TB_FILES)

# Yosys reads each block's whole design at each configuration and fails on a latch, a
# combinational loop, an undriven or a multiply driven net.
ELAB_TARGETS :=
# $(call elab_params,config): -GNAME=VALUE,... as chparam's -set NAME VALUE ...
elab_params = $(subst -G,-set ,$(subst =, ,$(subst $(comma), ,$(1))))
define elab_config_rule
ELAB_TARGETS += elab-$(call config_name,$(1),$(2))
elab-$(call config_name,$(1),$(2)):
	@mkdir -p $(LOGS)/elab; log=$(LOGS)/elab/$($(1)_TOP)_$$$$(echo '$(2)' | tr -c 'A-Za-z0-9\n' '_').log; \
	echo "elab: $($(1)_TOP) $(call elab_params,$(2))"; \
	TMPDIR=/tmp $(YOSYS) -q -l $$$$log -p "read_verilog -Irtl $(call block_files,$(1)); \
	  chparam $(call elab_params,$(2)) $($(1)_TOP); hierarchy -check -top $($(1)_TOP); proc; flatten; opt_clean; \
	  select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr t:\$$$$sr; check -assert; stat" \
	  || { echo "elab failed: see $$$$log"; exit 1; }
endef
define elab_illegal_rule
ELAB_TARGETS += elab-illegal-$(call config_name,$(1),$(2))
elab-illegal-$(call config_name,$(1),$(2)):
	@mkdir -p $(LOGS)/elab; log=$(LOGS)/elab/$($(1)_TOP)_illegal_$$$$(echo '$(2)' | tr -c 'A-Za-z0-9\n' '_').log; \
	echo "elab: $($(1)_TOP) $(call elab_params,$(2)) must fail"; \
	if TMPDIR=/tmp $(YOSYS) -q -l $$$$log -p "read_verilog -Irtl $(call block_files,$(1)); \
	    chparam $(call elab_params,$(2)) $($(1)_TOP); hierarchy -check -top $($(1)_TOP)" > /dev/null 2>&1; then \
	  echo "elab: the illegal configuration elaborated"; exit 1; \
	fi; \
	grep -q apron_illegal_parameter_combination $$$$log || { echo "elab: it failed for another reason: $$$$log"; exit 1; }
endef
define elab_cdc_rule
ELAB_TARGETS += elab-cdc-$(call config_name,$(1),$(2))
elab-cdc-$(call config_name,$(1),$(2)):
	@mkdir -p $(LOGS)/elab; log=$(LOGS)/elab/$($(1)_TOP)_cdc_$$$$(echo '$(2)' | tr -c 'A-Za-z0-9\n' '_').log; \
	echo "elab: $($(1)_TOP) $(call elab_params,$(2)): clock-domain crossings only through $($(1)_WRAPPERS)"; \
	TMPDIR=/tmp $(YOSYS) -q -l $$$$log -p "read_verilog -Irtl $(call block_files,$(1)); \
	  chparam $(call elab_params,$(2)) $($(1)_TOP); $(subst $$,$$$$,$(call cdc_script,$(1)))" \
	  || { echo "elab: a clock-domain crossing outside the wrappers, see $$$$log"; exit 1; }
endef
$(foreach block,$(BLOCKS),$(foreach config,$($(block)_CONFIGS),$(eval $(call elab_config_rule,$(block),$(config))))\
  $(foreach config,$($(block)_ILLEGAL),$(eval $(call elab_illegal_rule,$(block),$(config)))))
$(foreach block,$(CDC_BLOCKS),$(foreach config,$($(block)_CONFIGS),$(eval $(call elab_cdc_rule,$(block),$(config)))))

.PHONY: elab $(ELAB_TARGETS)
elab: $(ELAB_TARGETS)
	@echo "elab: clean"

clean:
	rm -rf $(BUILD)
