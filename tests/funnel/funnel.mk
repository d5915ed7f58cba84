# apron_funnel top-level tests: one Verilator build per parameter set under
# $(BUILD)/funnel/<config>/ and several runs of it, each writing
# $(RESULTS)/funnel/<config>_<test>.result and its log in $(LOGS)/funnel/<config>_<test>.log;
# and the system tests (monitors with EXT_TIMEBASE = 1 on one funnel, driven by the core model,
# one with a reset of the funnel alone).
# Included by the main Makefile after tests/cases/cases.mk.

FUNNEL_DIR      := tests/funnel
FUNNEL_BUILD    := $(BUILD)/funnel
FUNNEL_TIMEOUT  ?= 300
FUNNEL_RTL      := $(shell grep -E '^rtl/.*\.v$$' rtl/apron_funnel.f 2>/dev/null)
FUNNEL_SVA      := $(sort $(wildcard sva/apron_funnel*_sva.sv sva/apron_axis_master*_sva.sv \
                     sva/apron_axil_slave*_sva.sv))
FUNNEL_TB_SV    := $(FUNNEL_DIR)/funnel_ref_pkg.sv $(FUNNEL_DIR)/tb_funnel.sv
# Unoptimised, a build takes a fifth of the CPU time of -O1 and each run a few seconds more.
FUNNEL_VFLAGS   := --build-jobs 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# Parameter sets: NUM_SOURCES 1, 3, 4 and 8 at both widths, IN_DEPTH from 2 to 32.
FUNNEL_CONFIGS         := n1_w128 n3_w128 n4_w128 n8_w128 n1_w256 n3_w256 n8_w256
FUNNEL_PARAMS_n1_w128  := -GNUM_SOURCES=1 -GTDATA_WIDTH=128 -GIN_DEPTH=4
FUNNEL_PARAMS_n3_w128  := -GNUM_SOURCES=3 -GTDATA_WIDTH=128 -GIN_DEPTH=2
FUNNEL_PARAMS_n4_w128  := -GNUM_SOURCES=4 -GTDATA_WIDTH=128 -GIN_DEPTH=4
FUNNEL_PARAMS_n8_w128  := -GNUM_SOURCES=8 -GTDATA_WIDTH=128 -GIN_DEPTH=3
FUNNEL_PARAMS_n1_w256  := -GNUM_SOURCES=1 -GTDATA_WIDTH=256 -GIN_DEPTH=32
FUNNEL_PARAMS_n3_w256  := -GNUM_SOURCES=3 -GTDATA_WIDTH=256 -GIN_DEPTH=5
FUNNEL_PARAMS_n8_w256  := -GNUM_SOURCES=8 -GTDATA_WIDTH=256 -GIN_DEPTH=32

# The build always leaves a status file, so that every run can write its result.
$(FUNNEL_BUILD)/%/build.status: $(FUNNEL_RTL) $(FUNNEL_SVA) $(FUNNEL_TB_SV) $(FUNNEL_DIR)/funnel.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; rm -f $@ $(@D)/Vtb_funnel; \
	if $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(FUNNEL_VFLAGS) $(FUNNEL_PARAMS_$*) --top-module tb_funnel \
	     -Mdir $(@D)/obj -o Vtb_funnel $(FUNNEL_RTL) $(FUNNEL_SVA) $(FUNNEL_TB_SV) > $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_funnel $(@D)/Vtb_funnel && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "funnel build $*: $$(cat $@)"

# $(call funnel_test,config,name,plusargs)
funnel_test = $(call funnel_test_rule,$(strip $(1)),$(strip $(2)),$(strip $(3)))
define funnel_test_rule
TEST_RESULTS += $(RESULTS)/funnel/$(1)_$(2).result
$(RESULTS)/funnel/$(1)_$(2).result: $(FUNNEL_BUILD)/$(1)/build.status
	@mkdir -p $$(@D) $(LOGS)/funnel
	@log=$(LOGS)/funnel/$(1)_$(2).log; \
	if [ "$$$$(cat $(FUNNEL_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(FUNNEL_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(FUNNEL_TIMEOUT) $(FUNNEL_BUILD)/$(1)/Vtb_funnel +verilator+rand+reset+2 +verilator+coverage+file+$$(@:.result=.dat) \
	       +verilator+seed+$(words $(TEST_RESULTS)) $(3) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) funnel/$(1)_$(2)"
endef

# ---- per parameter set: random sessions with gaps and random tready; with enable and HOLD
# changes; with malformed records; with resets in operation; bus bad input
define funnel_config_tests
$(eval $(call funnel_test,$(1),random,+test=random +seed=$(2)1 +cycles=20000 +tready=1))
$(eval $(call funnel_test,$(1),enable_hold,+test=random +seed=$(2)2 +cycles=20000 +enable_ops +hold_ops))
$(eval $(call funnel_test,$(1),malformed,+test=random +seed=$(2)3 +cycles=15000 +malformed=40 +hold_ops))
$(eval $(call funnel_test,$(1),reset,+test=random +seed=$(2)4 +cycles=20000 +reset_ops +enable_ops +malformed=10))
$(eval $(call funnel_test,$(1),bus_bad,+test=bus_bad +seed=$(2)5 +enable_ops +hold_ops +malformed=20))
endef
$(eval $(call funnel_config_tests,n1_w128,1))
$(eval $(call funnel_config_tests,n3_w128,2))
$(eval $(call funnel_config_tests,n4_w128,3))
$(eval $(call funnel_config_tests,n8_w128,4))
$(eval $(call funnel_config_tests,n1_w256,5))
$(eval $(call funnel_config_tests,n3_w256,6))
$(eval $(call funnel_config_tests,n8_w256,7))

# ---- directed corners of the run framing, the record check and the MALFORMED rewrite,
# disables, HOLD, register races, the idle close (RUN_IDLE 0, 1, 5, 256 and 65535, a record
# racing it) and resets against a handshake, each with the beats it expects (tb_funnel.sv,
# "directed tests"); run_count saturation; random runs with a write and a read in one cycle, tready low
# on SOURCE beats and HOLD values and strobes across 16 bits
$(eval $(call funnel_test,n1_w128,directed,+test=directed +seed=91))
$(eval $(call funnel_test,n3_w128,directed,+test=directed +seed=92))
$(eval $(call funnel_test,n4_w128,directed,+test=directed +seed=93))
$(eval $(call funnel_test,n8_w256,directed,+test=directed +seed=94))
$(eval $(call funnel_test,n4_w128,long_run,+test=long_run +seed=95))
$(eval $(call funnel_test,n4_w128,races,+test=random +seed=96 +cycles=30000 +tready=3 +src_stall=2 \
  +pair_ops +hold_ops +hold_wide +enable_ops +malformed=20 +long_sessions))
$(eval $(call funnel_test,n8_w128,races,+test=random +seed=97 +cycles=30000 +tready=3 +src_stall=1 \
  +pair_ops +hold_ops +hold_wide +enable_ops +reset_ops +malformed=20))

# ---- measured figures (printed as FIGURE lines in the logs)
$(eval $(call funnel_test,n4_w128,measure_one,+test=measure_one +seed=81 +cycles=20000 +long_sessions +no_reads))
$(eval $(call funnel_test,n3_w128,measure_one,+test=measure_one +seed=80 +cycles=20000 +long_sessions +no_reads))
$(eval $(call funnel_test,n8_w128,measure_one,+test=measure_one +seed=82 +cycles=20000 +long_sessions +no_reads))
$(eval $(call funnel_test,n4_w128,measure_all,+test=measure_all +seed=83 +cycles=20000 +long_sessions +no_reads))
$(eval $(call funnel_test,n8_w128,measure_all,+test=measure_all +seed=84 +cycles=20000 +long_sessions +no_reads))
# the same with short sessions and packets: tlast ends runs before HOLD
$(eval $(call funnel_test,n8_w128,measure_all_packets,+test=measure_all +seed=86 +cycles=20000 +no_reads))
$(eval $(call funnel_test,n3_w256,measure_all,+test=measure_all +seed=85 +cycles=20000 +long_sessions +no_reads))


# ---- system test: three monitors (EXT_TIMEBASE = 1) on one funnel, each driven by the core
# model (tests/model/core_model.c, used as a library) running its own program
FUNNEL_SYS_RTL  := $(sort $(shell grep -hE '^rtl/.*\.v$$' rtl/apron_trace.f rtl/apron_funnel.f 2>/dev/null))
FUNNEL_SYS_C    := $(FUNNEL_DIR)/sys_dpi.c tests/model/core_model.c
FUNNEL_CC       ?= gcc
FUNNEL_CFLAGS   := -std=c99 -O2 -Wall -Wextra -Itests/model
FUNNEL_SYS_DIR  := $(FUNNEL_BUILD)/system
FUNNEL_SYS_ELFS := $(CASES_OUT)/rv32/branch_loops.elf $(CASES_OUT)/rv32/calls.elf $(CASES_OUT)/rv32/load_use.elf

$(FUNNEL_SYS_DIR)/build.status: $(FUNNEL_SYS_RTL) $(SVA_FILES) $(FUNNEL_DIR)/tb_funnel_system.sv \
                                $(FUNNEL_SYS_C) tests/model/core_model.h tests/model/tap.h $(FUNNEL_DIR)/funnel.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/libsys.a; rm -f $@ $(@D)/Vtb_funnel_system $$lib; \
	if { for src in $(FUNNEL_SYS_C); do \
	       $(FUNNEL_CC) $(FUNNEL_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(FUNNEL_SYS_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(FUNNEL_VFLAGS) --top-module tb_funnel_system -Mdir $(@D)/obj \
	        -o Vtb_funnel_system $(FUNNEL_SYS_RTL) $(SVA_FILES) $(FUNNEL_DIR)/tb_funnel_system.sv $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_funnel_system $(@D)/Vtb_funnel_system && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "funnel system build: $$(cat $@)"

# $(call funnel_sys_test,name,elf0 elf1 elf2,plusargs)
define funnel_sys_test
TEST_RESULTS += $(RESULTS)/funnel/system_$(1).result
$(RESULTS)/funnel/system_$(1).result: $(FUNNEL_SYS_DIR)/build.status $(2)
	@mkdir -p $$(@D) $(LOGS)/funnel
	@log=$(LOGS)/funnel/system_$(1).log; \
	if [ "$$$$(cat $(FUNNEL_SYS_DIR)/build.status)" != PASS ]; then \
	  cp $(FUNNEL_SYS_DIR)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(FUNNEL_TIMEOUT) $(FUNNEL_SYS_DIR)/Vtb_funnel_system +verilator+rand+reset+2 +verilator+coverage+file+$$(@:.result=.dat) \
	       +verilator+seed+$(words $(TEST_RESULTS)) +elf0=$(word 1,$(2)) +elf1=$(word 2,$(2)) \
	       +elf2=$(word 3,$(2)) $(3) > $$$$log 2>&1 && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) funnel/system_$(1)"
endef
$(eval $(call funnel_sys_test,three_cores,$(FUNNEL_SYS_ELFS),+seed=1 +tready=1000))
$(eval $(call funnel_sys_test,three_cores_backpressure,$(CASES_OUT)/rv32/calls.elf $(CASES_OUT)/rv32/load_use.elf $(CASES_OUT)/rv32/branch_loops.elf,+seed=2 +tready=500))
# the funnel reset alone once while the monitors run: the shared time jumps
$(eval $(call funnel_sys_test,three_cores_funnel_reset,$(FUNNEL_SYS_ELFS),+seed=3 +tready=1000 +funnel_reset=1000 +funnel_reset_len=4))

# ---- a monitor reset alone while its record waits for tready: the record is withdrawn without
# a handshake, the monitor starts again with START; on two inputs while the others have records
# queued, m_axis_tready low until the drain; then withdrawals in the cycle tready rises after a
# pop and in the cycle a disable raises it (tb_funnel.sv, directed_monitor_reset)
$(eval $(call funnel_test,n4_w128,monitor_reset,+test=monitor_reset +seed=98))
$(eval $(call funnel_test,n8_w128,monitor_reset,+test=monitor_reset +seed=99))

# ---- targets: every funnel test, and the two figures the README quotes
.PHONY: funnel funnel-figures
funnel: $(filter $(RESULTS)/funnel/%,$(TEST_RESULTS))

# The two figures the README quotes, from the measurement logs.
funnel-figures: $(filter %_measure_one.result %_measure_all.result %_measure_all_packets.result,$(TEST_RESULTS))
	@grep -h "^FIGURE" $(LOGS)/funnel/*measure_*.log
