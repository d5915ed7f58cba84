# Top-level testbench: one Verilator build per parameter set under $(BUILD)/tb/<config>/ and
# many runs of it (programs, fault injection, scenarios), each writing
# $(RESULTS)/tb/<config>/<test>.result and its log in $(LOGS)/tb/<config>/<test>.log.
# Included by the main Makefile after tests/cases/cases.mk.

TB_DIR      := tests/tb
TB_BUILD    := $(BUILD)/tb
TB_TIMEOUT  ?= 300
TB_SV       := $(TB_DIR)/tb_top.sv
TB_C        := $(TB_DIR)/tb_dpi.c $(TB_DIR)/tb_scripts.c tests/model/monitor_ref.c tests/model/core_model.c
TB_H        := $(TB_DIR)/tb_scripts.h tests/model/monitor_ref.h tests/model/core_model.h \
               tests/model/tap.h tests/model/core_decode.h
TB_CC       ?= gcc
TB_CFLAGS   := -std=c99 -O2 -Wall -Wextra -Itests/model -I$(TB_DIR)
# The testbench's sequence process becomes one large C++ function: unoptimised it compiles in
# a fraction of the time, and the runs are short.
TB_VFLAGS   := --build-jobs 4 --output-split 3000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# Parameter sets: the defaults at each BYPASS, XLEN 64, and the two corners.
TB_CONFIGS           := default bypass1 bypass2 rv64 small large misc
TB_PARAMS_default    :=
TB_PARAMS_bypass1    := -GBYPASS=1
TB_PARAMS_bypass2    := -GBYPASS=2
TB_PARAMS_rv64       := -GXLEN=64 -GTDATA_WIDTH=256
TB_PARAMS_small      := -GXLEN=32 -GSB_SIZE=1 -GFIFO_DEPTH=4
TB_PARAMS_large      := -GXLEN=64 -GSB_SIZE=8 -GFIFO_DEPTH=32 -GTDATA_WIDTH=256
TB_PARAMS_misc       := -GNREGS=16 -GSB_SIZE=4 -GEPOCH_W=3 -GREDIRECT_LAT=3 -GFIFO_DEPTH=8 -GTDATA_WIDTH=256
TB_BYPASS_default    := 0
TB_BYPASS_bypass1    := 1
TB_BYPASS_bypass2    := 2
TB_BYPASS_rv64       := 0
TB_BYPASS_small      := 0
TB_BYPASS_large      := 0

# The build always leaves a status file, so that every run can write its result.
$(TB_BUILD)/%/build.status: $(RTL_FILES) $(SVA_FILES) $(TB_SV) $(TB_C) $(TB_H) $(TB_DIR)/tb.mk
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/libtbmodel.a; rm -f $@ $(@D)/Vtb_top $(@D)/obj/Vtb_top $$lib; \
	if { for src in $(TB_C); do \
	       $(TB_CC) $(TB_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(TB_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(TB_VFLAGS) $(TB_PARAMS_$*) --top-module tb_top -Mdir $(@D)/obj -o Vtb_top \
	        $(RTL_FILES) $(SVA_FILES) $(TB_SV) $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_top $(@D)/Vtb_top; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "tb build $*: $$(cat $@)"

# $(call tb_test,config,name,elf or empty,plusargs)
tb_test = $(call tb_test_rule,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)))
define tb_test_rule
TEST_RESULTS += $(RESULTS)/tb/$(1)/$(2).result
$(RESULTS)/tb/$(1)/$(2).result: $(TB_BUILD)/$(1)/build.status $(3)
	@mkdir -p $$(@D) $(LOGS)/tb/$(1)
	@log=$(LOGS)/tb/$(1)/$(2).log; \
	if [ "$$$$(cat $(TB_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(TB_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(TB_TIMEOUT) $(TB_BUILD)/$(1)/Vtb_top +verilator+rand+reset+2 \
	       +verilator+seed+$(words $(TEST_RESULTS)) $(if $(3),+elf=$(3)) $(4) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) tb/$(1)/$(2)"
endef

TB_TREADY := high random burst high long high
# $(call tb_pick,words,list): the list entry at the position of the word count, repeating
TB_ROUNDS := $(foreach tens,0 1 2 3 4 5 6 7 8 9,$(foreach ones,0 1 2 3 4 5 6 7 8 9,$(tens)$(ones)))
tb_pick = $(word $(words $(1)),$(foreach round,$(TB_ROUNDS),$(2)))

# ---- every program, both core models, each BYPASS build, no injection: exact and clean
define tb_program_sweep
$(foreach elf,$(2),$(foreach stages,2 3,$(eval $(call tb_test,$(1),$(basename $(notdir $(elf)))_s$(stages),$(elf),\
  +test=program +clean +stages=$(stages) +mem_lat=$(call tb_pick,$(elf) $(stages) $(TEST_RESULTS),1 2 3 5 8) \
  +seed=$(words $(TEST_RESULTS)) +tready=$(call tb_pick,x $(TEST_RESULTS),$(TB_TREADY))))))
endef

$(eval $(call tb_program_sweep,default,$(CASES_ELF32)))
$(eval $(call tb_program_sweep,bypass1,$(CASES_ELF32)))
$(eval $(call tb_program_sweep,bypass2,$(CASES_ELF32)))
$(eval $(call tb_program_sweep,rv64,$(CASES_ELF64)))

# the corners on the directed programs of their XLEN
TB_ELF32_DIRECTED := $(CASES_DIRECTED_ELF32)
TB_ELF64_DIRECTED := $(CASES_DIRECTED_ELF64)
$(eval $(call tb_program_sweep,small,$(TB_ELF32_DIRECTED)))
$(eval $(call tb_program_sweep,large,$(TB_ELF64_DIRECTED)))

# NREGS 16, four slots, wide epochs, the longest redirect window, a 256-bit record at XLEN 32
$(eval $(call tb_program_sweep,misc,$(TB_ELF32_DIRECTED)))
$(foreach stages,2 3,$(eval $(call tb_test,misc,inject_branch_loops_s$(stages),$(CASES_OUT)/rv32/branch_loops.elf,\
  +test=program +detect +random_faults=10 +stages=$(stages) +mem_lat=3 +seed=$(words $(TEST_RESULTS)))))

# ---- one directed injection per fault kind (the 2-stage core has no RAW stall or overfill)
TB_ELF_BRANCHY := $(CASES_OUT)/rv32/mispredict_load_use.elf
TB_ELF_LOADS   := $(CASES_OUT)/rv32/load_use.elf
TB_ELF_WRONG   := $(CASES_OUT)/rv32/wrong_path.elf
TB_FAULT_ELF_raw               := $(TB_ELF_LOADS)
TB_FAULT_ELF_stale_reg         := $(TB_ELF_WRONG)
TB_FAULT_ELF_stale_mem         := $(TB_ELF_WRONG)
TB_FAULT_ELF_late_fetch        := $(TB_ELF_BRANCHY)
TB_FAULT_ELF_misdirected_fetch := $(TB_ELF_BRANCHY)
TB_FAULT_ELF_skip_retire       := $(TB_ELF_LOADS)
TB_FAULT_ELF_wrong_target      := $(TB_ELF_BRANCHY)
TB_FAULT_ELF_spurious_wb       := $(TB_ELF_LOADS)
TB_FAULT_ELF_misdirected_wb    := $(TB_ELF_LOADS)
TB_FAULT_ELF_sb_overfill       := $(CASES_OUT)/rv32/store_fill.elf
TB_FAULT_ELF_dup_retire        := $(TB_ELF_LOADS)
TB_FAULTS_3 := raw stale_reg stale_mem late_fetch misdirected_fetch skip_retire wrong_target \
               spurious_wb misdirected_wb sb_overfill dup_retire
TB_FAULTS_2 := stale_reg stale_mem late_fetch misdirected_fetch skip_retire wrong_target \
               spurious_wb misdirected_wb dup_retire
$(foreach stages,2 3,$(foreach kind,$(TB_FAULTS_$(stages)),$(eval $(call tb_test,default,fault_$(kind)_s$(stages),\
  $(TB_FAULT_ELF_$(kind)),+test=program +detect +faults=$(kind)@60 +stages=$(stages) +mem_lat=3 +seed=7))))
$(foreach kind,raw sb_overfill stale_mem late_fetch dup_retire,$(eval $(call tb_test,bypass2,fault_$(kind)_s3,\
  $(TB_FAULT_ELF_$(kind)),+test=program +detect +faults=$(kind)@40 +stages=3 +mem_lat=4 +seed=11)))
$(foreach cycle,40 90 150,$(eval $(call tb_test,bypass1,fault_raw_at$(cycle)_s3,$(TB_ELF_LOADS),\
  +test=program +detect +faults=raw@$(cycle) +stages=3 +mem_lat=1 +seed=1$(cycle))))

# ---- random injection on fixed seeds: detection rate against the ground truth (>= 98%)
TB_RANDOM_ELF32 := $(wordlist 1,4,$(CASES_RANDOM_ELF32))
$(foreach elf,$(TB_RANDOM_ELF32),$(foreach stages,2 3,$(eval $(call tb_test,default,inject_$(basename $(notdir $(elf)))_s$(stages),\
  $(elf),+test=program +detect +random_faults=20 +stages=$(stages) +mem_lat=4 +seed=$(words $(TEST_RESULTS)) +tready=random))))
$(foreach stages,2 3,$(eval $(call tb_test,bypass1,inject_branch_loops_s$(stages),$(CASES_OUT)/rv32/branch_loops.elf,\
  +test=program +detect +random_faults=10 +stages=$(stages) +mem_lat=2 +seed=$(words $(TEST_RESULTS)))))
$(foreach stages,2 3,$(eval $(call tb_test,rv64,inject_calls_s$(stages),$(CASES_OUT)/rv64/calls.elf,\
  +test=program +detect +random_faults=10 +stages=$(stages) +mem_lat=3 +seed=$(words $(TEST_RESULTS)))))

# ---- directed corner scenarios on hand-written tap sequences
TB_SCRIPTS := loaduse_mispredict store_branch_fill x0_outstanding sat_overflow sat_after_drop stream extension
$(foreach script,$(TB_SCRIPTS),$(eval $(call tb_test,default,script_$(script),,+test=script +script=$(script) +seed=3)))
$(foreach script,store_branch_fill sat_overflow stream,$(eval $(call tb_test,small,script_$(script),,+test=script +script=$(script) +seed=5)))
$(foreach script,loaduse_mispredict store_branch_fill stream,$(eval $(call tb_test,large,script_$(script),,+test=script +script=$(script) +seed=9)))

# ---- bus bad input, disable and enable, monitor reset, freeze, MODE variants
$(eval $(call tb_test,default,bus_bad_s3,$(CASES_OUT)/rv32/alu_ops.elf,+test=bus_bad +clean +stages=3 +seed=21))
$(eval $(call tb_test,rv64,bus_bad_s2,$(CASES_OUT)/rv64/alu_ops.elf,+test=bus_bad +clean +stages=2 +seed=22))
$(foreach stages,2 3,$(eval $(call tb_test,default,disable_enable_s$(stages),$(CASES_OUT)/rv32/branch_loops.elf,\
  +test=disable_enable +clean +stages=$(stages) +action_cycle=400 +seed=3$(stages))))
$(eval $(call tb_test,default,reset_mid_s2,$(CASES_OUT)/rv32/branch_loops.elf,+test=reset_mid +clean +stages=2 +action_cycle=500 +seed=41))
$(eval $(call tb_test,bypass1,reset_mid_s3,$(CASES_OUT)/rv32/calls.elf,+test=reset_mid +clean +stages=3 +action_cycle=300 +seed=42))
$(eval $(call tb_test,default,freeze_s3,$(TB_ELF_BRANCHY),+test=freeze +stages=3 +mode=0008067F +irq_enable=7 +faults=wrong_target@100 +seed=51))
$(eval $(call tb_test,small,freeze_s2,$(CASES_OUT)/rv32/load_use.elf,+test=freeze +stages=2 +mode=0000047F +irq_enable=5 +faults=spurious_wb@80 +seed=52))
$(eval $(call tb_test,default,mode_killed_packets_s3,$(CASES_OUT)/rv32/wrong_path.elf,+test=program +clean +stages=3 +mode=0000337F +tready=random +seed=61))
$(eval $(call tb_test,default,mode_no_viol_records_s2,$(TB_ELF_BRANCHY),+test=program +detect +stages=2 +mode=0000007B +faults=misdirected_fetch@90+skip_retire@400 +seed=62))
$(eval $(call tb_test,default,extension_after_program_s3,$(CASES_OUT)/rv32/alu_ops.elf,+test=program +clean +stages=3 +tail=70000 +no_poll +seed=63))
$(foreach stages,2 3,$(eval $(call tb_test,default,register_ops_s$(stages),$(CASES_OUT)/rv32/random_5.elf,\
  +test=program +register_ops +bus_pipelined +random_faults=8 +stages=$(stages) +tready=random +seed=7$(stages))))
$(eval $(call tb_test,large,register_ops_s3,$(CASES_OUT)/rv64/random_6.elf,\
  +test=program +register_ops +random_faults=8 +stages=3 +tready=long +seed=77))
$(eval $(call tb_test,default,disable_at_arming,,+test=disable_at_arming +seed=65))
$(foreach seed,1 2 3 4,$(eval $(call tb_test,default,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined)))
$(foreach seed,5 6,$(eval $(call tb_test,misc,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined)))
$(foreach seed,7 8,$(eval $(call tb_test,large,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined)))
$(foreach seed,9 10,$(eval $(call tb_test,small,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined)))
$(foreach seed,11 12,$(eval $(call tb_test,bypass1,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +bus_pipelined)))
$(foreach seed,13 14,$(eval $(call tb_test,bypass2,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +bus_pipelined)))
$(eval $(call tb_test,default,burst_lossless_s2,$(CASES_OUT)/rv32/alu_ops.elf,+test=program +clean +stages=2 +tready=burst +mem_lat=1 +seed=64))

.PHONY: tb
tb: $(filter $(RESULTS)/tb/%,$(TEST_RESULTS))
