# apron_lockstep top-level tests: one Verilator build per parameter set under $(BUILD)/lockstep/<config>/
# and several runs of it, each writing $(RESULTS)/lockstep/<config>_<test>.result and its log in
# $(LOGS)/lockstep/<config>_<test>.log. The longer random runs (lockstep-long) are outside
# `make test`. Included by the main Makefile after tests/cases/cases.mk.

LOCK_DIR      := tests/lockstep
LOCK_BUILD    := $(BUILD)/lockstep
LOCK_TIMEOUT  ?= 300
LOCK_RTL      := $(shell grep -E '^rtl/.*\.v$$' rtl/apron_lockstep.f 2>/dev/null)
LOCK_SVA      := $(sort $(wildcard sva/apron_lockstep*.sv sva/apron_axil_slave*_sva.sv))
LOCK_C        := $(LOCK_DIR)/lockstep_dpi.c tests/model/core_model.c
LOCK_H        := tests/model/core_model.h tests/model/tap.h tests/model/core_decode.h
LOCK_CC       ?= gcc
LOCK_CFLAGS   := -std=c99 -O2 -Wall -Wextra -Itests/model
LOCK_VFLAGS   := --build-jobs 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -I$(LOCK_DIR)

# Parameter sets: the corners SKEW 0 and 3, XLEN 32 and 64, AUX_W 1 and 128, EPOCH_W 1 and 4.
LOCK_CONFIGS         := x32_s0_a1 x64_s3_a128
LOCK_PARAMS_x32_s0_a1  := -GXLEN=32 -GEPOCH_W=1 -GSKEW=0 -GAUX_W=1
LOCK_PARAMS_x64_s3_a128 := -GXLEN=64 -GEPOCH_W=4 -GSKEW=3 -GAUX_W=128
LOCK_XLEN_x32_s0_a1    := 32
LOCK_XLEN_x64_s3_a128  := 64
# the default SKEW and AUX_W, for the long runs only
LOCK_PARAMS_x32_s2_a32 := -GXLEN=32 -GEPOCH_W=2 -GSKEW=2 -GAUX_W=32
LOCK_XLEN_x32_s2_a32   := 32

# The build always leaves a status file, so that every run can write its result.
$(LOCK_BUILD)/%/build.status: $(LOCK_RTL) $(LOCK_SVA) $(LOCK_DIR)/tb_lockstep.sv $(LOCK_DIR)/lockstep_ref.svh \
                              $(LOCK_C) $(LOCK_H) $(LOCK_DIR)/lockstep.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/liblockstep.a; rm -f $@ $(@D)/Vtb_lockstep $$lib; \
	if { for src in $(LOCK_C); do \
	       $(LOCK_CC) $(LOCK_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(LOCK_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(LOCK_VFLAGS) $(LOCK_PARAMS_$*) --top-module tb_lockstep -Mdir $(@D)/obj \
	        -o Vtb_lockstep $(LOCK_RTL) $(LOCK_SVA) $(LOCK_DIR)/tb_lockstep.sv $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_lockstep $(@D)/Vtb_lockstep && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "lockstep build $*: $$(cat $@)"

# $(call lock_test,config,name,elf,plusargs,list): list is TEST_RESULTS or LOCK_LONG_RESULTS
lock_test = $(call lock_test_rule,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5)))
define lock_test_rule
$(5) += $(RESULTS)/lockstep/$(1)_$(2).result
$(RESULTS)/lockstep/$(1)_$(2).result: $(LOCK_BUILD)/$(1)/build.status $(3)
	@mkdir -p $$(@D) $(LOGS)/lockstep
	@log=$(LOGS)/lockstep/$(1)_$(2).log; \
	if [ "$$$$(cat $(LOCK_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(LOCK_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(LOCK_TIMEOUT) $(LOCK_BUILD)/$(1)/Vtb_lockstep +verilator+rand+reset+2 +verilator+coverage+file+$$(@:.result=.dat) \
	       +verilator+seed+$(words $($(5))) +elf=$(3) $(4) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) lockstep/$(1)_$(2)"
endef

# ---- per parameter set: every SLVERR case with random faults and self-tests; random faults in
# either side at random cycles and groups; a clean run with don't-care payloads; resets in operation
define lock_config_tests
$(eval $(call lock_test,$(1),directed,$(CASES_OUT)/rv$(LOCK_XLEN_$(1))/calls.elf,\
  +directed +seed=$(2)1 +stages=3 +runs=6 +fault_rate=30 +st_rate=20 +min_faults=1 +min_st_pass=1 +min_st_fail=1 +min_st_ignored=1,TEST_RESULTS))
$(eval $(call lock_test,$(1),faults,$(CASES_OUT)/rv$(LOCK_XLEN_$(1))/branch_loops.elf,\
  +seed=$(2)2 +stages=2 +runs=30 +fault_rate=60 +st_rate=15 +cfg_rate=5 +min_faults=5 +min_st_pass=1 +min_st_fail=1,TEST_RESULTS))
$(eval $(call lock_test,$(1),clean,$(CASES_OUT)/rv$(LOCK_XLEN_$(1))/calls.elf,\
  +clean +seed=$(2)3 +stages=3 +runs=25 +st_rate=10 +st_force_rate=0 +cfg_rate=2,TEST_RESULTS))
$(eval $(call lock_test,$(1),reset_ops,$(CASES_OUT)/rv$(LOCK_XLEN_$(1))/mem_ops.elf,\
  +seed=$(2)4 +stages=2 +runs=200 +fault_rate=40 +reset_rate=400 +op_rate=15 +bad_rate=25 +ready_rate=50 +min_resets=3,TEST_RESULTS))
$(eval $(call lock_test,$(1),races,$(CASES_OUT)/rv$(LOCK_XLEN_$(1))/calls.elf,\
  +seed=$(2)5 +stages=3 +runs=4 +fault_rate=2500 +op_rate=60 +bad_rate=5 +st_rate=10 +clear_rate=70 +dump_rate=10 +ready_rate=100 \
  +min_races=3,TEST_RESULTS))
endef
$(eval $(call lock_config_tests,x32_s0_a1,1))
$(eval $(call lock_config_tests,x64_s3_a128,2))

.PHONY: lockstep
lockstep: $(filter $(RESULTS)/lockstep/%,$(TEST_RESULTS))

# ---- system test: the comparator's trigger on trig_in[1..3] of apron_jtag, its registers behind the
# JTAG AXI4-Lite master, the JTAG tests' bit-banged debugger and halt responder. One build (SKEW 3,
# clk/4 TCK at the fastest), runs writing $(RESULTS)/lockstep/system_<name>.result.
LOCK_SYS_BUILD  := $(LOCK_BUILD)/system
LOCK_SYS_RTL    := $(sort $(LOCK_RTL) $(shell grep -E '^rtl/.*\.v$$' rtl/apron_jtag.f 2>/dev/null))
LOCK_SYS_SVA    := $(sort $(LOCK_SVA) $(wildcard sva/apron_jtag*.sv sva/apron_sync_handshake*_sva.sv))
LOCK_SYS_TB_SV  := $(JTAG_DIR)/jtag_tb_pkg.sv $(JTAG_DIR)/jtag_ref_pkg.sv $(JTAG_DIR)/jtag_tb_if.sv \
                   $(JTAG_DIR)/jtag_tb_driver.sv $(JTAG_DIR)/jtag_tb_core.sv $(LOCK_DIR)/tb_lockstep_jtag.sv
LOCK_SYS_VFLAGS := --build-jobs 4 --timescale 1ps/1ps -Wno-ZERODLY -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
                   -I$(LOCK_DIR) -GXLEN=32 -GEPOCH_W=1 -GSKEW=3 -GAUX_W=32 -GNUM_TRIG=4

$(LOCK_SYS_BUILD)/build.status: $(LOCK_SYS_RTL) $(LOCK_SYS_SVA) $(LOCK_SYS_TB_SV) $(LOCK_DIR)/lockstep_ref.svh \
                                $(LOCK_C) $(LOCK_H) $(LOCK_DIR)/lockstep.mk $(VLRT) $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/liblockstep.a; rm -f $@ $(@D)/Vtb_lockstep_jtag $$lib; \
	if { for src in $(LOCK_C); do \
	       $(LOCK_CC) $(LOCK_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(LOCK_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(LOCK_SYS_VFLAGS) --top-module tb_lockstep_jtag -Mdir $(@D)/obj \
	        -o Vtb_lockstep_jtag $(LOCK_SYS_RTL) $(LOCK_SYS_SVA) $(LOCK_SYS_TB_SV) $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_lockstep_jtag $(@D)/Vtb_lockstep_jtag && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "lockstep build system: $$(cat $@)"

# $(call lock_sys_test,name,program,plusargs)
define lock_sys_test
TEST_RESULTS += $(RESULTS)/lockstep/system_$(1).result
LOCK_SYS_RESULTS += $(RESULTS)/lockstep/system_$(1).result
$(RESULTS)/lockstep/system_$(1).result: $(LOCK_SYS_BUILD)/build.status $(CASES_OUT)/rv32/$(2).elf
	@mkdir -p $$(@D) $(LOGS)/lockstep
	@log=$(LOGS)/lockstep/system_$(1).log; \
	if [ "$$$$(cat $(LOCK_SYS_BUILD)/build.status)" != PASS ]; then \
	  cp $(LOCK_SYS_BUILD)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(LOCK_TIMEOUT) $(LOCK_SYS_BUILD)/Vtb_lockstep_jtag +verilator+rand+reset+2 \
	       +verilator+coverage+file+$$(@:.result=.dat) +verilator+seed+$(words $(LOCK_SYS_RESULTS)) \
	       +elf=$(CASES_OUT)/rv32/$(2).elf $(3) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) lockstep/system_$(1)"
endef
LOCK_SYS_RESULTS :=
# TCK half periods in ps (clk is 25 ns): 25000 is TCK = clk/4
$(eval $(call lock_sys_test,faults_fast,calls,+seed=31 +faults=3 +trig_index=3 +tck_half_max=30000 +halt_lat=4))
$(eval $(call lock_sys_test,faults_mixed,branch_loops,+seed=32 +faults=3 +trig_index=1 +halt_lat=12))
$(eval $(call lock_sys_test,clean,calls,+clean +seed=33 +clean_cycles=30000))

.PHONY: lockstep-system
lockstep-system: $(LOCK_SYS_RESULTS)

# ---- longer random runs, outside `make test`: more programs, runs and resets on both builds
LOCK_LONG_RESULTS :=
$(foreach config,$(LOCK_CONFIGS) x32_s2_a32,$(foreach prog,random_3 random_5 wrong_path store_fill,\
  $(eval $(call lock_test,$(config),long_$(prog),$(CASES_OUT)/rv$(LOCK_XLEN_$(config))/$(prog).elf,\
    +seed=9$(words $(LOCK_LONG_RESULTS)) +stages=3 +runs=400 +fault_rate=50 +reset_rate=30 +st_rate=15 +cfg_rate=4 \
    +max_cycles=5000000 +min_faults=20,LOCK_LONG_RESULTS))))

.PHONY: lockstep-long
lockstep-long: $(LOCK_LONG_RESULTS)
	@fail=0; for result in $(LOCK_LONG_RESULTS); do \
	  [ "$$(cut -d' ' -f1 $$result)" = PASS ] || { echo "FAILED: $$result"; fail=1; }; \
	done; echo "lockstep-long: $(words $(LOCK_LONG_RESULTS)) runs"; [ $$fail -eq 0 ]
