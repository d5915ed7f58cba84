# Top-level testbench: one Verilator build per parameter set under $(BUILD)/tb/<config>/ and
# many runs of it (programs, fault injection, scenarios), each writing
# $(RESULTS)/tb/<config>/<test>.result and its log in $(LOGS)/tb/<config>/<test>.log.
# Included by the main Makefile after tests/cases/cases.mk.

TB_DIR      := tests/tb
TB_BUILD    := $(BUILD)/tb
TB_TIMEOUT  ?= 300
TB_SV       := $(TB_DIR)/tb_top.sv
# the arming probe, bound into tb_top; it reads the monitor's arming signals, so the gate-level
# benches, whose netlists have none, leave it out
TB_PROBE_SV := $(TB_DIR)/tb_arm_probe.sv
TB_C        := $(TB_DIR)/tb_dpi.c $(TB_DIR)/tb_scripts.c $(TB_DIR)/tb_inject.c tests/model/monitor_ref.c \
               tests/model/core_model.c
TB_H        := $(TB_DIR)/tb_scripts.h $(TB_DIR)/tb_inject.h tests/model/monitor_ref.h tests/model/core_model.h \
               tests/model/tap.h tests/model/core_decode.h
TB_CC       ?= gcc
TB_CFLAGS   := -std=c99 -O2 -Wall -Wextra -Itests/model -I$(TB_DIR)
# The testbench's sequence process becomes one large C++ function: unoptimised it compiles in
# a fraction of the time, and the runs are short. --build-jobs and --output-split serve the
# gate-level builds (tests/gate/gate.mk); a test build is one C++ file (TEST_BUILD_VFLAGS).
TB_VFLAGS   := --build-jobs 4 --output-split 3000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# Parameter sets: the defaults at each BYPASS, XLEN 64, the two corners, the defaults on the
# shared timebase, and the release's largest configuration (the layout's, with SB_SPARE 8); the
# others run SB_SPARE's default 2. TB_CONFIGS are the sets of the detection table. spare0 is the
# defaults at SB_SPARE 0, release 1.0's scoreboard up to the first overrun.
TB_CONFIGS           := default bypass1 bypass2 rv64 small large misc default_ext release_large
TB_PARAMS_default    :=
TB_PARAMS_bypass1    := -GBYPASS=1
TB_PARAMS_bypass2    := -GBYPASS=2
TB_PARAMS_rv64       := -GXLEN=64 -GTDATA_WIDTH=256
TB_PARAMS_small      := -GXLEN=32 -GSB_SIZE=1 -GFIFO_DEPTH=4
TB_PARAMS_large      := -GXLEN=64 -GSB_SIZE=8 -GFIFO_DEPTH=32 -GTDATA_WIDTH=256
TB_PARAMS_misc       := -GNREGS=16 -GSB_SIZE=4 -GEPOCH_W=3 -GREDIRECT_LAT=3 -GFIFO_DEPTH=8 -GTDATA_WIDTH=256
TB_PARAMS_default_ext := -GEXT_TIMEBASE=1
TB_PARAMS_release_large := -GXLEN=64 -GNREGS=32 -GSB_SIZE=8 -GEPOCH_W=4 -GBYPASS=2 -GREDIRECT_LAT=3 \
                           -GTDATA_WIDTH=256 -GFIFO_DEPTH=32 -GEXT_TIMEBASE=1 -GSB_SPARE=8
TB_PARAMS_spare0     := -GSB_SPARE=0
TB_BYPASS_default    := 0
TB_BYPASS_bypass1    := 1
TB_BYPASS_bypass2    := 2
TB_BYPASS_rv64       := 0
TB_BYPASS_small      := 0
TB_BYPASS_large      := 0
TB_BYPASS_default_ext := 0
TB_BYPASS_release_large := 2
TB_BYPASS_spare0     := 0

# The build always leaves a status file, so that every run can write its result.
$(TB_BUILD)/%/build.status: $(RTL_FILES) $(SVA_FILES) $(TB_SV) $(TB_PROBE_SV) $(TB_C) $(TB_H) $(TB_DIR)/tb.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; lib=$(abspath $(@D))/libtbmodel.a; rm -f $@ $(@D)/Vtb_top $(@D)/obj/Vtb_top $$lib; \
	if { for src in $(TB_C); do \
	       $(TB_CC) $(TB_CFLAGS) -c $$src -o $(@D)/obj/$$(basename $$src .c).o || exit 1; \
	     done; ar rcs $$lib $(addprefix $(@D)/obj/,$(notdir $(TB_C:.c=.o))); } > $$log 2>&1 \
	   && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(TB_VFLAGS) $(TB_PARAMS_$*) --top-module tb_top -Mdir $(@D)/obj -o Vtb_top \
	        $(RTL_FILES) $(SVA_FILES) $(TB_SV) $(TB_PROBE_SV) $$lib >> $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_top $(@D)/Vtb_top && rm -rf $(@D)/obj; then \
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
	@log=$(LOGS)/tb/$(1)/$(2).log; dat=$(RESULTS)/tb/$(1)/$(2).dat; rm -f $$$$dat; \
	if [ "$$$$(cat $(TB_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(TB_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(TB_TIMEOUT) $(TB_BUILD)/$(1)/Vtb_top +verilator+rand+reset+2 \
	       +verilator+seed+$(words $(TEST_RESULTS)) $(if $(3),+elf=$(3)) $(4) \
	       +verilator+coverage+file+$$$$dat > $$$$log 2>&1 \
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

# ---- one directed injection per fault kind (the 2-stage core has no overfill; its RAW fault is
# issuing behind a waiting load, run on each BYPASS build at the end of this file)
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
TB_FAULT_ELF_deep_overfill     := $(CASES_OUT)/rv32/store_fill.elf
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
$(eval $(call tb_test,default,freeze_s3,$(TB_ELF_BRANCHY),+test=freeze +stages=3 +mode=0008067F +irq_enable=7 +faults=wrong_target@100 \
  +frozen_faults=misdirected_wb@0+misdirected_fetch@0 +seed=51))
$(eval $(call tb_test,small,freeze_s2,$(CASES_OUT)/rv32/load_use.elf,+test=freeze +stages=2 +mode=0000047F +irq_enable=5 +faults=spurious_wb@80 \
  +frozen_faults=misdirected_wb@0+skip_retire@0 +seed=52))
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

# ---- lost writeback (class 7): the core model's fault on each pipeline, and by hand
$(foreach stages,2 3,$(eval $(call tb_test,default,lost_wb_s$(stages),$(TB_ELF_LOADS),\
  +test=program +detect +faults=lost_wb@60+lost_wb@150 +stages=$(stages) +mem_lat=3 +seed=8$(stages))))
$(eval $(call tb_test,bypass2,lost_wb_s3,$(TB_ELF_BRANCHY),+test=program +detect +faults=lost_wb@40 +stages=3 +mem_lat=4 +seed=84))
$(foreach config,default large misc,$(eval $(call tb_test,$(config),script_lost_wb,,+test=script +script=lost_wb +seed=85)))

# ---- the cross-trigger: alone, with a violation in its cycle, while FROZEN, disabled, while
# waiting for pipe_empty and in the arming cycle
TB_TRIG_SCRIPTS := trig_freeze trig_with_violation trig_frozen trig_disabled trig_wait_empty trig_arming
$(foreach script,$(TB_TRIG_SCRIPTS),$(eval $(call tb_test,default,script_$(script),,+test=script +script=$(script) +seed=86)))
$(foreach script,trig_freeze trig_with_violation,$(eval $(call tb_test,small,script_$(script),,+test=script +script=$(script) +seed=87)))
$(eval $(call tb_test,default,register_ops_trig_s3,$(CASES_OUT)/rv32/random_7.elf,\
  +test=program +register_ops +session_ops +random_faults=8 +trig_rate=8 +stages=3 +tready=random +seed=88))

# ---- FIFO capacity: FIFO_DEPTH + 1 entries plus the output register, room from the level
$(foreach config,default small large,$(eval $(call tb_test,$(config),script_stream_capacity,,+test=script +script=stream_capacity +seed=89)))

# ---- the shared timebase (EXT_TIMEBASE 1) at the default widths: an offset start, a 64-bit
# wrap-around, one bad step, faults captured on the shared axis, reset, random bad steps
$(eval $(call tb_program_sweep,default_ext,$(TB_ELF32_DIRECTED)))
$(eval $(call tb_test,default_ext,timebase_offset_s3,$(CASES_OUT)/rv32/branch_loops.elf,\
  +test=timebase +detect +faults=lost_wb@200 +ts_base=00000000FFFFFE00 +stages=3 +mem_lat=3 +seed=91))
$(eval $(call tb_test,default_ext,timebase_wrap_s2,$(CASES_OUT)/rv32/alu_ops.elf,\
  +test=timebase +clean +ts_base=FFFFFFFFFFFFFF00 +stages=2 +tready=random +seed=92))
$(eval $(call tb_test,default_ext,timebase_bad_step_s3,$(CASES_OUT)/rv32/branch_loops.elf,\
  +test=timebase +clean +ts_base=0000123400000000 +ts_step_at=400 +ts_step=7 +ts_clear_race +stages=3 +seed=93))
$(eval $(call tb_test,default_ext,timebase_stall_s2,$(CASES_OUT)/rv32/branch_loops.elf,\
  +test=timebase +clean +ts_step_at=300 +ts_step=0 +stages=2 +seed=94))
$(eval $(call tb_test,default_ext,reset_mid_s2,$(CASES_OUT)/rv32/branch_loops.elf,+test=reset_mid +clean +stages=2 +action_cycle=500 +seed=95))
$(foreach seed,15 16,$(eval $(call tb_test,default_ext,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined +ts_glitch_rate=10 +trig_rate=5)))
$(foreach script,stream_capacity sat_overflow trig_with_violation,$(eval $(call tb_test,default_ext,script_$(script),,+test=script +script=$(script) +seed=96)))

# ---- release_large: XLEN 64, eight slots, BYPASS 2, REDIRECT_LAT 3, 256-bit records, a
# 32-deep FIFO on the shared timebase
$(eval $(call tb_program_sweep,release_large,$(CASES_ELF64)))
$(foreach script,stream stream_capacity loaduse_mispredict store_branch_fill lost_wb trig_with_violation,\
  $(eval $(call tb_test,release_large,script_$(script),,+test=script +script=$(script) +seed=97)))
$(foreach seed,17 18,$(eval $(call tb_test,release_large,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined +ts_glitch_rate=5 +trig_rate=5)))
$(foreach stages,2 3,$(eval $(call tb_test,release_large,inject_calls_s$(stages),$(CASES_OUT)/rv64/calls.elf,\
  +test=program +detect +random_faults=10 +trig_rate=3 +stages=$(stages) +mem_lat=3 +seed=$(words $(TEST_RESULTS)))))
$(eval $(call tb_test,release_large,lost_wb_s3,$(CASES_OUT)/rv64/load_use.elf,+test=program +detect +faults=lost_wb@60 +stages=3 +mem_lat=2 +seed=98))
$(eval $(call tb_test,release_large,timebase_bad_step_s3,$(CASES_OUT)/rv64/branch_loops.elf,\
  +test=timebase +clean +ts_base=7FFFFFFFFFFFFF80 +ts_step_at=400 +ts_step=FFFFFFFFFFFFFFFF +ts_clear_race +stages=3 +seed=99))


# ---- detection at scale: on every parameter set of TB_CONFIGS and both pipelines, long runs (the
# program repeated) with fault sites drawn over the whole run, hard places among them; each run
# writes $(RESULTS)/tb/<config>/<test>.detect and tests/tb/detect_table.py sums them up in `make test`.
TB_SCALE_PLAN   := gap=10:50,hard=20
TB_SCALE_DONE   :=
TB_DETECT_FILES :=
tb_comma        := ,
tb_scale_xlen = $(if $(findstring -GXLEN=64,$(TB_PARAMS_$(1))),rv64,rv32)
# load waits up to SB_SIZE + 4 cycles on the three-stage core, so that its scoreboard fills
# (an overfill needs a full one) at every SB_SIZE; the two-stage core keeps short ones
tb_scale_sb = $(or $(patsubst -GSB_SIZE=%,%,$(filter -GSB_SIZE=%,$(TB_PARAMS_$(1)))),2)
tb_scale_lat = $(if $(filter 3,$(2)),$(word $(call tb_scale_sb,$(1)),5 6 7 8 9 10 11 12),$(3))
# $(call tb_scale,config,name,elf,plusargs,passes): passes chosen for about 11,000 cycles a run, so
# that the table holds at least as many fired faults as release 1.0's (15,570)
define tb_scale
TB_SCALE_DONE += $(2)
TB_DETECT_FILES += $(RESULTS)/tb/$(1)/$(2).detect
$(call tb_test,$(1),$(2),$(3),+test=program +inject=passes=$(5)$(tb_comma)$(TB_SCALE_PLAN) \
  +fault_table=$(RESULTS)/tb/$(1)/$(2).detect +seed=$(words 1000 $(TB_SCALE_DONE)) +max_cycles=1000000 $(4))
endef
$(foreach config,$(TB_CONFIGS),$(foreach stages,2 3,\
  $(eval $(call tb_scale,$(config),scale_random_s$(stages),\
    $(CASES_OUT)/$(call tb_scale_xlen,$(config))/random_$(call tb_pick,x $(TB_SCALE_DONE),1 2 3 4 5 6 7 8).elf,\
    +stages=$(stages) +mem_lat=$(call tb_scale_lat,$(config),$(stages),$(call tb_pick,x $(TB_SCALE_DONE),2 4 1 3)) \
    +tready=$(call tb_pick,x $(TB_SCALE_DONE),long random),18)) \
  $(eval $(call tb_scale,$(config),scale_calls_s$(stages),$(CASES_OUT)/$(call tb_scale_xlen,$(config))/calls.elf,\
    +stages=$(stages) +mem_lat=$(call tb_scale_lat,$(config),$(stages),3) +tready=long,3)) \
  $(eval $(call tb_scale,$(config),scale_wrong_path_s$(stages),$(CASES_OUT)/$(call tb_scale_xlen,$(config))/wrong_path.elf,\
    +stages=$(stages) +mem_lat=2 +tready=random,90))))
# stores and branches behind long load waits fill the three-stage core's scoreboard at any
# SB_SIZE, so that overfills (the spare slots, and the untracked mode after deep ones) occur on
# every parameter set
$(foreach config,$(TB_CONFIGS),$(eval $(call tb_scale,$(config),scale_store_fill_s3,\
  $(CASES_OUT)/$(call tb_scale_xlen,$(config))/store_fill.elf,+stages=3 +mem_lat=$(call tb_scale_lat,$(config),3,) \
  +tready=random,18)))
# the post-trigger freeze count: one longer than the run, one that ends in FROZEN near its end
$(eval $(call tb_scale,default,scale_freeze_count_s3,$(CASES_OUT)/rv32/random_3.elf,\
  +stages=3 +mem_lat=3 +mode=FFFF06FF +tready=random,16))
$(eval $(call tb_scale,small,scale_freeze_end_s2,$(CASES_OUT)/rv32/branch_loops.elf,\
  +stages=2 +mem_lat=2 +mode=196406FF +tready=long,4))

# The detection table over the runs above is a test of its own: it fails on a missing or
# unparsed detection file, an unexplained miss or a total below the target. `make test` prints
# the table; `make detect-table` builds it alone.
TB_DETECT_TABLE := $(RESULTS)/tb/detection_table.result
TEST_RESULTS += $(TB_DETECT_TABLE)
$(TB_DETECT_TABLE): $(TB_DETECT_FILES:.detect=.result) tests/tb/detect_table.py
	@mkdir -p $(@D) $(LOGS)/tb
	@if $(CASES_PYTHON) tests/tb/detect_table.py --results $(RESULTS) $(TB_DETECT_FILES) \
	     > $(LOGS)/tb/detection_table.log 2>&1; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL (see the detection table)" > $@; \
	fi; \
	echo "$$(cut -d' ' -f1 $@) tb/detection_table"

.PHONY: detect-table
detect-table: $(TB_DETECT_TABLE)
	@cat $(LOGS)/tb/detection_table.log

# ---- the post-trigger freeze at the largest POST_COUNT (65535): the trigger early in the
# program, FROZEN 65535 active cycles later, long after the core has halted
$(eval $(call tb_test,default,freeze_post_max_s3,$(TB_ELF_BRANCHY),+test=freeze +stages=3 +mode=FFFF067F \
  +irq_enable=7 +faults=wrong_target@100 +seed=53))
# ... and at POST_COUNT 1 on the two-stage core: one more active cycle after the trigger, then FROZEN
$(eval $(call tb_test,small,freeze_post_one_s2,$(CASES_OUT)/rv32/load_use.elf,+test=freeze +stages=2 +mode=0001047F \
  +irq_enable=5 +faults=spurious_wb@80 +frozen_faults=spurious_wb@0 +seed=54))
# EXTENSION records written while tready is low: a long idle tail after the program under long
# tready-low phases (three extensions)
$(eval $(call tb_test,default,extension_tready_long_s3,$(CASES_OUT)/rv32/alu_ops.elf,+test=program +clean +stages=3 \
  +tail=200000 +no_poll +tready=long +seed=66))
# RAW on the two-stage core at each BYPASS build: an instruction reading a waiting load's
# destination issues behind it, while the load is in flight and not completing
$(foreach config,default bypass1 bypass2,$(eval $(call tb_test,$(config),fault_raw_s2,$(TB_FAULT_ELF_raw),\
  +test=program +detect +faults=raw@60 +stages=2 +mem_lat=3 +seed=7)))

# ---- the spare slots: overruns into them with stale writes, orphan and lost writebacks and
# static targets on their entries, repeated overruns, their exhaustion into the untracked mode;
# checking while FROZEN (by hand, and faults of the core model armed once FROZEN, above)
TB_SPARE_SCRIPTS := spare_slots spare_exhaust frozen_checks frozen_capture
$(foreach script,$(TB_SPARE_SCRIPTS),$(eval $(call tb_test,default,script_$(script),,+test=script +script=$(script) +seed=3)))
$(foreach script,spare_slots spare_exhaust frozen_checks,$(eval $(call tb_test,small,script_$(script),,+test=script +script=$(script) +seed=5)))
$(foreach script,spare_slots spare_exhaust,$(eval $(call tb_test,large,script_$(script),,+test=script +script=$(script) +seed=9)))
$(eval $(call tb_test,misc,script_spare_slots,,+test=script +script=spare_slots +seed=6))
$(foreach script,spare_slots spare_exhaust frozen_checks,$(eval $(call tb_test,release_large,script_$(script),,+test=script +script=$(script) +seed=97)))
$(eval $(call tb_test,default_ext,script_frozen_capture,,+test=script +script=frozen_capture +seed=96))
$(eval $(call tb_test,default,fault_deep_overfill_s3,$(TB_FAULT_ELF_deep_overfill),\
  +test=program +detect +faults=deep_overfill@60 +stages=3 +mem_lat=3 +seed=7))
$(eval $(call tb_test,bypass2,fault_deep_overfill_s3,$(TB_FAULT_ELF_deep_overfill),\
  +test=program +detect +faults=deep_overfill@40 +stages=3 +mem_lat=4 +seed=11))
$(eval $(call tb_test,release_large,fault_deep_overfill_s3,$(CASES_OUT)/rv64/store_fill.elf,\
  +test=program +detect +faults=deep_overfill@40+lost_wb@41+misdirected_wb@41 +stages=3 +mem_lat=12 +seed=98))

# ---- SB_SPARE 0, release 1.0's scoreboard up to the first overrun (after it the gap, and OVERRUN
# on every issue beyond SB_SIZE): the directed programs, the overrun and freeze scripts, the
# overfills, random injection and fuzz
$(eval $(call tb_program_sweep,spare0,$(addprefix $(CASES_OUT)/rv32/,store_fill.elf wrong_path.elf mispredict_load_use.elf load_use.elf)))
$(foreach script,store_branch_fill spare_exhaust lost_wb frozen_checks trig_frozen,\
  $(eval $(call tb_test,spare0,script_$(script),,+test=script +script=$(script) +seed=3)))
$(foreach kind,sb_overfill deep_overfill,$(eval $(call tb_test,spare0,fault_$(kind)_s3,$(TB_FAULT_ELF_$(kind)),\
  +test=program +detect +faults=$(kind)@60 +stages=3 +mem_lat=3 +seed=7)))
$(eval $(call tb_test,spare0,freeze_s3,$(TB_ELF_BRANCHY),+test=freeze +stages=3 +mode=0008067F +irq_enable=7 +faults=wrong_target@100 \
  +frozen_faults=misdirected_wb@0 +seed=55))
$(foreach stages,2 3,$(eval $(call tb_test,spare0,inject_store_fill_s$(stages),$(CASES_OUT)/rv32/store_fill.elf,\
  +test=program +random_faults=20 +stages=$(stages) +mem_lat=6 +seed=$(words $(TEST_RESULTS)) +tready=random)))
$(foreach seed,19 20,$(eval $(call tb_test,spare0,fuzz_$(seed),,+test=script +script=fuzz +seed=$(seed) +register_ops +session_ops +reset_ops +bus_pipelined)))

# ---- the gap: tracking resumed behind it (a lost writeback and an orphan on entries stored behind
# it), the fallback on a second exhaustion, the gap at the head with a stale memory write; at every
# SB_SIZE and SB_SPARE of the sets, SB_SPARE 0 included (last, so that the seeds of the runs above
# stay)
$(foreach config,default small large misc release_large spare0,\
  $(eval $(call tb_test,$(config),script_spare_gap,,+test=script +script=spare_gap +seed=3)))

# ---- arming beside an old-epoch instruction (the first issue takes the fetch side's epoch)
# after a disable and enable, after a monitor reset and on a two-stage core; unknown
# instructions' register writes (accepted, stale on the wrong path, no lost writeback); last,
# so that the seeds of the runs above stay
TB_ARM_SCRIPTS := arm_reenable arm_reset arm_two_stage unknown_wb
$(foreach script,$(TB_ARM_SCRIPTS),$(eval $(call tb_test,default,script_$(script),,+test=script +script=$(script) +seed=31)))
$(foreach script,$(TB_ARM_SCRIPTS),$(eval $(call tb_test,misc,script_$(script),,+test=script +script=$(script) +seed=32)))
$(foreach script,arm_reenable unknown_wb,$(eval $(call tb_test,small,script_$(script),,+test=script +script=$(script) +seed=33)))

# ---- the arming probe: fault-free programs with CTRL.ENABLE written 0 and then 1 and monitor
# resets of 1 to 3 cycles at random points, half of them right after a taken redirect, while the
# core runs; around three in four of the resets the core's front end stalls as in a debug halt
# (+reset_stall=75: decode and fetch wait through the reset and until the pipe has drained, then
# resume at drawn offsets; in half the stalls one or two more old-epoch instructions queue behind
# the one in decode), so that the first issue after the reset often comes with no fetch
# captured since it, the specification's undecided path. tb_arm_probe.sv fails the run on any
# violation pulse, counts the arming events by their first issue and the undecided paths by
# their first evidence. At EPOCH_W 1 (REDIRECT_LAT 1), 3 and 4 (REDIRECT_LAT 3), each run arming
# at least 20 times with at least 5 undecided paths (release_large's three-stage core drains only
# at the end of its program, so it runs the two-stage one); last, so that the seeds of the runs
# above stay. The runs named _hold have the core model's decode hold an old-epoch instruction
# through the target fetch in half the redirect-pending cycles (+hold_stale=50), so that it
# issues at pipe_empty, the case the specification's arming rule is for; the others drop it at
# the target fetch.
TB_ARM_PROBE_ARGS := +test=program +arm_probe +arm_toggles=40 +arm_resets +reset_stall=75
TB_ARM_HOLD := 50
# $(call tb_arm_probe,config,xlen,program,passes,stages,mem_lat,hold percent or empty)
tb_arm_probe = $(call tb_test,$(1),arm_probe_$(3)_s$(5)$(if $(7),_hold),$(CASES_OUT)/$(2)/$(3).elf,$(TB_ARM_PROBE_ARGS) \
  +arm_probe_min=20 +arm_probe_undecided_min=5 +passes=$(4) +stages=$(5) +mem_lat=$(6) $(if $(7),+hold_stale=$(7)) \
  +seed=$(words $(TEST_RESULTS)) +tready=$(call tb_pick,x $(TEST_RESULTS),$(TB_TREADY)))
$(foreach stages,2 3,\
  $(eval $(call tb_arm_probe,default,rv32,branch_loops,2,$(stages),3,$(if $(filter 2,$(stages)),$(TB_ARM_HOLD)))) \
  $(eval $(call tb_arm_probe,default,rv32,random_2,12,$(stages),2,$(if $(filter 3,$(stages)),$(TB_ARM_HOLD)))) \
  $(eval $(call tb_arm_probe,misc,rv32,calls,1,$(stages),4,$(if $(filter 3,$(stages)),$(TB_ARM_HOLD)))))
$(eval $(call tb_arm_probe,release_large,rv64,random_6,12,2,3,$(TB_ARM_HOLD)))
$(eval $(call tb_arm_probe,release_large,rv64,calls,1,2,2))

# ---- make tb-arming-probe, outside make test (two builds of its own): the arming probe over every
# program on both pipelines at REDIRECT_LAT 1, 2 and 3 and EPOCH_W 1, 2, 3 and 4, each run arming
# at least once, with the totals of the probe's counts; each program of a set runs _hold (with
# +hold_stale) on one of its two pipelines, so half of the runs, and half of each pipeline's
TB_PARAMS_arm_lat2 := -GEPOCH_W=2 -GREDIRECT_LAT=2
TB_PARAMS_arm_ew4  := -GEPOCH_W=4 -GREDIRECT_LAT=1
TB_ARM_SAVED := $(TEST_RESULTS)
tb_arm_passes = $(if $(findstring random_,$(1)),12,2)
# $(call tb_arm_sweep,config,elf,stages): memory latency, tready and the hold drawn by the sweep's
# own count (the hold's cycle of four: the three-stage run of one program, the two-stage of the next)
TB_ARM_DONE :=
define tb_arm_sweep
TB_ARM_DONE += x
$(call tb_arm_sweep_run,$(1),$(2),$(3),$(filter-out 0,$(call tb_pick,x $(TB_ARM_DONE),0 $(TB_ARM_HOLD) $(TB_ARM_HOLD) 0)))
endef
# $(call tb_arm_sweep_run,config,elf,stages,hold percent or empty)
tb_arm_sweep_run = $(call tb_test,$(1),arm_sweep_$(basename $(notdir $(2)))_s$(3)$(if $(4),_hold),$(2),$(TB_ARM_PROBE_ARGS) \
  +arm_probe_min=1 +passes=$(call tb_arm_passes,$(2)) +stages=$(3) +mem_lat=$(call tb_pick,x $(TB_ARM_DONE),1 2 3 5 8) \
  $(if $(4),+hold_stale=$(4)) +seed=$(words $(TEST_RESULTS)) +tready=$(call tb_pick,x $(TB_ARM_DONE),$(TB_TREADY)))
$(foreach config,default arm_lat2 arm_ew4 misc,$(foreach elf,$(CASES_ELF32),$(foreach stages,2 3,\
  $(eval $(call tb_arm_sweep,$(config),$(elf),$(stages))))))
$(foreach elf,$(CASES_ELF64),$(foreach stages,2 3,$(eval $(call tb_arm_sweep,release_large,$(elf),$(stages)))))
TB_ARM_SWEEP := $(filter-out $(TB_ARM_SAVED),$(TEST_RESULTS))
TEST_RESULTS := $(TB_ARM_SAVED)

# $(call tb_arm_totals,label,results): the sum of the probe's counts over the runs' logs
tb_arm_totals = grep -h "^arm probe: \(arming\|old-epoch\|undecided\|resynchronised\)" $(subst $(RESULTS)/,$(LOGS)/,$(2:.result=.log)) | \
	  tr -c '0-9\n' ' ' | \
	  awk 'NF == 7 { a += $$1; r += $$2; d += $$3; f += $$5; i += $$6; x += $$7; } \
	  NF == 5 { o += $$1; od += $$2; v += $$3; s += $$4; u += $$5; } \
	  NF == 8 { p += $$1; po += $$2; e1 += $$3; e2 += $$4; e3 += $$5; e4 += $$6; e5 += $$7; e6 += $$8; } \
	  NF == 9 { ri += $$1; rk += $$2; rb += $$3; rf += $$4; rr += $$5; rn += $$6; mu += $$7; m3 += $$8; md += $$9; } \
	  END { printf "$(1): %d runs, arming events %d (%d after a monitor reset, %d near a redirect), first issues %d (%d in the arming cycle, %d of another epoch than the fetch side); old-epoch first issues %d (%d near a redirect); undecided paths %d (%d of an old epoch), first evidence: a fetch in the first issue'"'"'s cycle %d, a later fetch %d, a younger issue of another epoch %d, a kill %d, a right-path redirect %d, none %d; false violations %d in %d sessions (%d with an undecided path); resynchronised undecided paths: by an issue %d, by a kill %d (%d with an issue of another epoch behind it), then decided by a later fetch %d, a right-path redirect %d, none %d; two or more old-epoch first issues in a row: undecided paths %d (%d with three or more), decided paths %d\n", \
	    $(words $(2)), a, r, d, f, i, x, o, od, p, po, e1, e2, e3, e4, e5, e6, v, s, u, ri, rk, rb, rf, rr, rn, mu, m3, md }'
.PHONY: tb-arming-probe
tb-arming-probe: $(TB_ARM_SWEEP)
	@cat $(TB_ARM_SWEEP) | sort | uniq -c; \
	$(call tb_arm_totals,arming probe,$(TB_ARM_SWEEP)); \
	$(call tb_arm_totals,arming probe (_hold runs),$(filter %_hold.result,$(TB_ARM_SWEEP))); \
	! grep -qv PASS $(TB_ARM_SWEEP)

# ---- arming after a monitor reset with no fetch captured since (the undecided path): the
# stalled front end's old-epoch first issue after 0, 2 and 9 idle cycles, the path resynchronised
# by a younger issue of another epoch and by a kill, a right-path redirect as the first issue, a
# stale write after the path is decided, two and three old-epoch instructions waiting (judged
# wrong-path once resynchronised), a faulty core's right-path kill (its misjudgement until the
# next fetch), a first-issue branch whose target comes a cycle late, a taken branch after a
# resync, an old-epoch load waiting for memory, a store after a resync, a taken branch after a
# kill resync on three stages, and a second monitor reset while an old-epoch instruction is in
# flight; last, so that the seeds of the runs above stay
TB_UNDECIDED_SCRIPTS := arm_stall_0 arm_stall_2 arm_stall_9 arm_undecided_issue arm_undecided_kill \
                        arm_undecided_redirect arm_undecided_stale arm_undecided_two_old \
                        arm_undecided_three_old arm_undecided_bad_kill arm_undecided_late_target \
                        arm_undecided_resync_branch arm_undecided_load_wait_0 arm_undecided_load_wait_1 \
                        arm_undecided_resync_store arm_undecided_resync_branch3 arm_undecided_reset_twice
$(foreach script,$(TB_UNDECIDED_SCRIPTS),$(eval $(call tb_test,default,script_$(script),,+test=script +script=$(script) +seed=34)))
$(foreach script,$(TB_UNDECIDED_SCRIPTS),$(eval $(call tb_test,misc,script_$(script),,+test=script +script=$(script) +seed=35)))
$(foreach script,$(TB_UNDECIDED_SCRIPTS),$(eval $(call tb_test,small,script_$(script),,+test=script +script=$(script) +seed=36)))

# every top-level run of this file (the detection table over them: detect-table)
.PHONY: tb
tb: $(filter-out $(TB_DETECT_TABLE),$(filter $(RESULTS)/tb/%,$(TEST_RESULTS)))

