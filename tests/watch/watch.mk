# apron_watch top-level tests: one Verilator build per parameter set under $(BUILD)/watch/<config>/
# and several runs of it, each writing $(RESULTS)/watch/<config>_<test>.result and its log in
# $(LOGS)/watch/<config>_<test>.log; and the system test (apron_watch's trig_out into the
# monitor's trig_in on one core model tap). Included by the main Makefile after tests/cases/cases.mk.

WATCH_DIR      := tests/watch
WATCH_BUILD    := $(BUILD)/watch
WATCH_TIMEOUT  ?= 300
WATCH_RTL      := $(shell grep -E '^rtl/.*\.v$$' rtl/apron_watch.f 2>/dev/null)
WATCH_SVA      := $(sort $(wildcard sva/apron_watch*_sva.sv sva/apron_axil_slave*_sva.sv))
WATCH_C        := $(WATCH_DIR)/watch_dpi.c $(WATCH_DIR)/watch_ref.c tests/model/core_model.c
WATCH_H        := $(WATCH_DIR)/watch_ref.h tests/model/core_model.h tests/model/tap.h tests/model/core_decode.h
WATCH_CC       ?= gcc
WATCH_CFLAGS   := -std=c99 -O2 -Wall -Wextra -Itests/model -I$(WATCH_DIR)
WATCH_VFLAGS   := --build-jobs 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

# Parameter sets: XLEN 32 and 64, NUM_CMP 1, 4 and 8, INFLIGHT_MAX 1 to 8, both timebases.
WATCH_CONFIGS          := x32_n4 x64_n8 x32_n1_im1 x64_n1_ext x32_n8_ext
WATCH_PARAMS_x32_n4    := -GXLEN=32 -GNUM_CMP=4 -GINFLIGHT_MAX=4 -GEXT_TIMEBASE=0
WATCH_PARAMS_x64_n8    := -GXLEN=64 -GNUM_CMP=8 -GINFLIGHT_MAX=8 -GEXT_TIMEBASE=0
WATCH_PARAMS_x32_n1_im1 := -GXLEN=32 -GNUM_CMP=1 -GINFLIGHT_MAX=1 -GEXT_TIMEBASE=0
WATCH_PARAMS_x64_n1_ext := -GXLEN=64 -GNUM_CMP=1 -GINFLIGHT_MAX=2 -GEXT_TIMEBASE=1
WATCH_PARAMS_x32_n8_ext := -GXLEN=32 -GNUM_CMP=8 -GINFLIGHT_MAX=3 -GEXT_TIMEBASE=1
WATCH_XLEN_x32_n4      := 32
WATCH_XLEN_x64_n8      := 64
WATCH_XLEN_x32_n1_im1  := 32
WATCH_XLEN_x64_n1_ext  := 64
WATCH_XLEN_x32_n8_ext  := 32

# The build always leaves a status file, so that every run can write its result.
$(WATCH_BUILD)/%/build.status: $(WATCH_RTL) $(WATCH_SVA) $(WATCH_DIR)/tb_watch.sv $(WATCH_C) $(WATCH_H) \
                               $(WATCH_DIR)/watch.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/libwatch.a; rm -f $@ $(@D)/Vtb_watch $$lib; \
	if { for src in $(WATCH_C); do \
	       $(WATCH_CC) $(WATCH_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(WATCH_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(WATCH_VFLAGS) $(WATCH_PARAMS_$*) --top-module tb_watch -Mdir $(@D)/obj \
	        -o Vtb_watch $(WATCH_RTL) $(WATCH_SVA) $(WATCH_DIR)/tb_watch.sv $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_watch $(@D)/Vtb_watch && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "watch build $*: $$(cat $@)"

# $(call watch_test,config,name,elf or empty,plusargs)
watch_test = $(call watch_test_rule,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)))
define watch_test_rule
TEST_RESULTS += $(RESULTS)/watch/$(1)_$(2).result
$(RESULTS)/watch/$(1)_$(2).result: $(WATCH_BUILD)/$(1)/build.status $(3)
	@mkdir -p $$(@D) $(LOGS)/watch
	@log=$(LOGS)/watch/$(1)_$(2).log; \
	if [ "$$$$(cat $(WATCH_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(WATCH_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(WATCH_TIMEOUT) $(WATCH_BUILD)/$(1)/Vtb_watch +verilator+rand+reset+2 +verilator+coverage+file+$$(@:.result=.dat) \
	       +verilator+seed+$(words $(TEST_RESULTS)) $(if $(3),+elf=$(3)) $(4) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) watch/$(1)_$(2)"
endef

WATCH_PROGS := branch_loops calls load_use wrong_path store_fill random_3
WATCH_SEED_branch_loops := 11
WATCH_SEED_calls        := 23
WATCH_SEED_load_use     := 37
WATCH_SEED_wrong_path   := 41
WATCH_SEED_store_fill   := 59
WATCH_SEED_random_3     := 67

# ---- per parameter set: programs on both pipelines with random configurations; resets in
# operation; bus bad input; bad tap input; slow bus responses
# The shared time starts below 2^32 and crosses it during each run (EXT_TIMEBASE 1 only).
WATCH_TS_BASE := +ts_base=00000000FFFFF800

define watch_config_tests
$(foreach prog,$(WATCH_PROGS),$(foreach stages,2 3,\
  $(eval $(call watch_test,$(1),$(prog)_s$(stages),$(CASES_OUT)/rv$(WATCH_XLEN_$(1))/$(prog).elf,\
    +stages=$(stages) +mem_lat=$(stages) +passes=8 +seed=$(2)$(stages)$(WATCH_SEED_$(prog)) +op_rate=4 $(WATCH_TS_BASE)))))
$(eval $(call watch_test,$(1),reset_ops_s3,$(CASES_OUT)/rv$(WATCH_XLEN_$(1))/calls.elf,\
  +stages=3 +mem_lat=2 +passes=6 +seed=$(2)1 +reset_rate=150 +op_rate=5 $(WATCH_TS_BASE)))
$(eval $(call watch_test,$(1),reset_ops_s2,$(CASES_OUT)/rv$(WATCH_XLEN_$(1))/branch_loops.elf,\
  +stages=2 +mem_lat=1 +passes=6 +seed=$(2)2 +reset_rate=150 +op_rate=5 $(WATCH_TS_BASE)))
$(eval $(call watch_test,$(1),bus_bad_s3,$(CASES_OUT)/rv$(WATCH_XLEN_$(1))/random_5.elf,\
  +stages=3 +mem_lat=3 +passes=3 +seed=$(2)3 +bad_rate=60 +op_rate=8 +directed_bad $(WATCH_TS_BASE)))
$(eval $(call watch_test,$(1),tap_noise_s3,$(CASES_OUT)/rv$(WATCH_XLEN_$(1))/load_use.elf,\
  +stages=3 +mem_lat=4 +passes=4 +seed=$(2)4 +noise_rate=40 +op_rate=4 +faults=dup_retire@300+spurious_wb@900 $(WATCH_TS_BASE)))
$(eval $(call watch_test,$(1),slow_bus_s2,$(CASES_OUT)/rv$(WATCH_XLEN_$(1))/mem_ops.elf,\
  +stages=2 +mem_lat=2 +passes=8 +seed=$(2)5 +ready_rate=40 +op_rate=10 +bad_rate=30 $(WATCH_TS_BASE)))
endef
$(eval $(call watch_config_tests,x32_n4,1))
$(eval $(call watch_config_tests,x64_n8,2))
$(eval $(call watch_config_tests,x32_n1_im1,3))
$(eval $(call watch_config_tests,x64_n1_ext,4))
$(eval $(call watch_config_tests,x32_n8_ext,5))

# ---- directed corners with the tap and the bus driven by the test (tb_watch.sv, "directed
# tests"): range edges with AND pairs, sequence windows, COUNT, enable races, the queue's
# overflow and paused mode, first-hit capture, clears racing events, SLVERR through aliases,
# writes and reads in one cycle; COUNT and window 65535; random runs with paired accesses
$(eval $(call watch_test,x32_n4,directed,,+test=directed +seed=71))
$(eval $(call watch_test,x64_n8,directed,,+test=directed +seed=72))
$(eval $(call watch_test,x32_n1_im1,directed,,+test=directed +seed=73))
$(eval $(call watch_test,x32_n8_ext,directed,,+test=directed +seed=74))
$(eval $(call watch_test,x32_n4,long,,+test=long +seed=75))
$(eval $(call watch_test,x32_n4,pairs_s3,$(CASES_OUT)/rv32/calls.elf,\
  +stages=3 +mem_lat=3 +passes=6 +seed=76 +op_rate=12 +pair_rate=40 +bad_rate=20 $(WATCH_TS_BASE)))
$(eval $(call watch_test,x64_n8,pairs_s2,$(CASES_OUT)/rv64/branch_loops.elf,\
  +stages=2 +mem_lat=2 +passes=6 +seed=77 +op_rate=12 +pair_rate=40 +noise_rate=20 $(WATCH_TS_BASE)))

# ---- system test: trig_out into the monitor's trig_in, both on one core model tap; the freeze
# (FROZEN and the END record, reason freeze) at the cycle predicted from the watch's first hit
WATCH_SYS_DIR   := $(WATCH_BUILD)/system
WATCH_SYS_RTL   := $(sort $(shell grep -hE '^rtl/.*\.v$$' rtl/apron_trace.f rtl/apron_watch.f 2>/dev/null))
WATCH_SYS_SVA   := $(SVA_FILES)
WATCH_SYS_C     := $(WATCH_C)

$(WATCH_SYS_DIR)/build.status: $(WATCH_SYS_RTL) $(WATCH_SYS_SVA) $(WATCH_DIR)/tb_watch_system.sv $(WATCH_C) \
                               $(WATCH_H) $(WATCH_DIR)/watch.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/libwatchsys.a; rm -f $@ $(@D)/Vtb_watch_system $$lib; \
	if { for src in $(WATCH_SYS_C); do \
	       $(WATCH_CC) $(WATCH_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(WATCH_SYS_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(WATCH_VFLAGS) --top-module tb_watch_system -Mdir $(@D)/obj \
	        -o Vtb_watch_system $(WATCH_SYS_RTL) $(WATCH_SYS_SVA) $(WATCH_DIR)/tb_watch_system.sv $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_watch_system $(@D)/Vtb_watch_system && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "watch system build: $$(cat $@)"

# $(call watch_sys_test,name,elf,plusargs)
define watch_sys_test
TEST_RESULTS += $(RESULTS)/watch/system_$(1).result
$(RESULTS)/watch/system_$(1).result: $(WATCH_SYS_DIR)/build.status $(2)
	@mkdir -p $$(@D) $(LOGS)/watch
	@log=$(LOGS)/watch/system_$(1).log; \
	if [ "$$$$(cat $(WATCH_SYS_DIR)/build.status)" != PASS ]; then \
	  cp $(WATCH_SYS_DIR)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(WATCH_TIMEOUT) $(WATCH_SYS_DIR)/Vtb_watch_system +verilator+rand+reset+2 +verilator+coverage+file+$$(@:.result=.dat) \
	       +verilator+seed+$(words $(TEST_RESULTS)) +elf=$(2) $(3) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) watch/system_$(1)"
endef
$(foreach stages,2 3,$(foreach prog,branch_loops calls,$(foreach post,0 5 40,\
  $(eval $(call watch_sys_test,$(prog)_s$(stages)_post$(post),$(CASES_OUT)/rv32/$(prog).elf,\
    +stages=$(stages) +post_count=$(post) +seed=$(stages)$(post))))))

.PHONY: watch
watch: $(filter $(RESULTS)/watch/%,$(TEST_RESULTS))

# ---- byte strobes on the comparator value registers (tb_watch_strobes.sv): every half of A and
# B byte by byte and under random strobes, refused while enabled or unmapped, a reset in
# operation; its own bench with the tap idle, one build per parameter set
WATCH_STROBES_BUILD := $(BUILD)/watch_strobes
WATCH_STROBES_PARAMS_x64_n2 := -GXLEN=64 -GNUM_CMP=2 -GINFLIGHT_MAX=2 -GEXT_TIMEBASE=0
WATCH_STROBES_PARAMS_x32_n3 := -GXLEN=32 -GNUM_CMP=3 -GINFLIGHT_MAX=1 -GEXT_TIMEBASE=1

$(WATCH_STROBES_BUILD)/%/build.status: $(WATCH_RTL) $(WATCH_SVA) $(WATCH_DIR)/tb_watch_strobes.sv \
                                       $(WATCH_DIR)/watch.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; rm -f $@ $(@D)/Vtb_watch_strobes; \
	if $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(WATCH_VFLAGS) $(WATCH_STROBES_PARAMS_$*) \
	     --top-module tb_watch_strobes -Mdir $(@D)/obj -o Vtb_watch_strobes $(WATCH_RTL) $(WATCH_SVA) \
	     $(WATCH_DIR)/tb_watch_strobes.sv > $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_watch_strobes $(@D)/Vtb_watch_strobes && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "watch strobes build $*: $$(cat $@)"

# $(call watch_strobes_test,config,seed)
define watch_strobes_test
TEST_RESULTS += $(RESULTS)/watch/strobes_$(1).result
watch: $(RESULTS)/watch/strobes_$(1).result
$(RESULTS)/watch/strobes_$(1).result: $(WATCH_STROBES_BUILD)/$(1)/build.status
	@mkdir -p $$(@D) $(LOGS)/watch
	@log=$(LOGS)/watch/strobes_$(1).log; \
	if [ "$$$$(cat $(WATCH_STROBES_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(WATCH_STROBES_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(WATCH_TIMEOUT) $(WATCH_STROBES_BUILD)/$(1)/Vtb_watch_strobes +verilator+rand+reset+2 \
	       +verilator+coverage+file+$$(@:.result=.dat) +verilator+seed+$(2) +seed=$(2) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) watch/strobes_$(1)"
endef
$(eval $(call watch_strobes_test,x64_n2,81))
$(eval $(call watch_strobes_test,x32_n3,82))

# ---- two writes outstanding (tb_watch.sv, dir_two_writes): the second write's AW and W taken
# while the first write's response waits for BREADY, AW and W together and W before AW, each
# performed once that response is taken; then requests taken with the previous response
# (dir_with_responses: AW and W in the cycle of a B handshake, a read waiting during an R
# handshake); the ready and valid timing of every cycle
$(eval $(call watch_test,x32_n4,two_writes,,+test=two_writes +seed=83))
$(eval $(call watch_test,x64_n8,two_writes,,+test=two_writes +seed=84))
watch: $(RESULTS)/watch/x32_n4_two_writes.result $(RESULTS)/watch/x64_n8_two_writes.result
