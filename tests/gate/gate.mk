# Gate-level tests of every laid-out configuration's synthesized netlist (the flow's synthesis
# output under $(FLOW_WORK)/<config>/, never committed), with the sky130 cell models: one
# top-level test in Verilator with the functional zero-delay models, and a reset test in Icarus,
# every flop starting unknown, unit delays. Included by flow/flow.mk; `make gate` synthesizes and
# runs them all, gate-<config> one configuration; GATE_SYNTH=0 takes the netlists as they are.

GATE_BUILD   := $(BUILD)/gate
GATE_CELLS   ?= $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
GATE_MODELS  := $(GATE_CELLS)/primitives.v $(GATE_CELLS)/sky130_fd_sc_hd.v
IVERILOG     ?= iverilog
VVP          ?= vvp
GATE_TIMEOUT ?= 1800
GATE_SYNTH   ?= 1
GATE_CC       = $(TB_CC)
GATE_CONFIGS := default largest funnel_default watch_default

# $(call gate_netlist,config): the flow's synthesized netlist of a configuration.
GATE_NICK_default        := apron_trace_default
GATE_NICK_largest        := apron_trace_largest
GATE_NICK_funnel_default := apron_funnel_default
GATE_NICK_watch_default  := apron_watch_default
gate_netlist = $(FLOW_WORK)/$(1)/results/sky130hd/$(GATE_NICK_$(1))/base/1_2_yosys.v

# The netlists have no parameters: a bench's parameter overrides on its instance are not found
# on them, hence -Wno-PINNOTFOUND; the bench's own parameters are set to the configuration's
# (tb_top checks the START record's parameter word, which shows any mismatch). No bound
# checkers: the units' internals are gone after flattening. Verilator lets a sequential UDP's
# new value reach the next flop in the same clock edge, so primitives.v's primitives are
# replaced (-DNO_PRIMITIVES) by the equivalent modules of sky130_udp_verilator.v, whose flop
# updates with a nonblocking assignment; the cell models themselves are the PDK's.
GATE_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
               -Wno-PINNOTFOUND -Wno-lint -Wno-style -DFUNCTIONAL -DUNIT_DELAY= -DNO_PRIMITIVES \
               $(TB_VFLAGS)
GATE_VMODELS := $(GATE_CELLS)/primitives.v tests/gate/sky130_udp_verilator.v $(GATE_CELLS)/sky130_fd_sc_hd.v

# ---- Verilator runs: configuration, bench top, bench sources, DPI C sources and flags, the
# bench's parameters, program and plusargs. The companions' lists are those of their own .mk
# files (included after this one, so read only in recipes).
GATE_VL_RUNS :=

# The monitor at its default parameters: random fault injection on a random program, the
# three-stage core, a random tready pattern (violations, records, back-pressure, register bus).
GATE_VL_RUNS += default_random_1_s3
GATE_CFG_default_random_1_s3    := default
GATE_BENCH_default_random_1_s3  := tb_top
GATE_SV_default_random_1_s3      = $(TB_SV)
GATE_C_default_random_1_s3       = $(TB_C)
GATE_CFLAGS_default_random_1_s3  = $(TB_CFLAGS)
GATE_PARAMS_default_random_1_s3 :=
GATE_ELF_default_random_1_s3    := $(CASES_OUT)/rv32/random_1.elf
GATE_ARGS_default_random_1_s3   := +test=program +detect +random_faults=20 +stages=3 +mem_lat=4 +seed=5 +tready=random

# The monitor at the largest parameters (flow/largest/config.mk, tb.mk's release_large set):
# tb.mk's release_large inject_calls_s3 (random faults and cross-triggers on the shared
# timebase) with long tready-low stretches, which fill the 33-entry FIFO and drop records.
GATE_VL_RUNS += largest_inject_calls_s3
GATE_CFG_largest_inject_calls_s3    := largest
GATE_BENCH_largest_inject_calls_s3  := tb_top
GATE_SV_largest_inject_calls_s3      = $(TB_SV)
GATE_C_largest_inject_calls_s3       = $(TB_C)
GATE_CFLAGS_largest_inject_calls_s3  = $(TB_CFLAGS)
GATE_PARAMS_largest_inject_calls_s3 := -GXLEN=64 -GNREGS=32 -GSB_SIZE=8 -GEPOCH_W=4 -GBYPASS=2 \
  -GREDIRECT_LAT=3 -GTDATA_WIDTH=256 -GFIFO_DEPTH=32 -GEXT_TIMEBASE=1 -GSB_SPARE=8
GATE_ELF_largest_inject_calls_s3    := $(CASES_OUT)/rv64/calls.elf
GATE_ARGS_largest_inject_calls_s3   := +test=program +detect +random_faults=10 +trig_rate=3 +stages=3 +mem_lat=3 +seed=7 \
  +tready=long

# The funnel at its defaults (funnel.mk's n4_w128): n4_w128_races, random sessions on four
# inputs against the reference, malformed records, paired bus accesses, HOLD and enable changes,
# stalled SOURCE beats and tready bursts.
GATE_VL_RUNS += funnel_default_races
GATE_CFG_funnel_default_races    := funnel_default
GATE_BENCH_funnel_default_races  := tb_funnel
GATE_SV_funnel_default_races      = $(FUNNEL_TB_SV)
GATE_C_funnel_default_races      :=
GATE_CFLAGS_funnel_default_races :=
GATE_PARAMS_funnel_default_races := -GNUM_SOURCES=4 -GTDATA_WIDTH=128 -GIN_DEPTH=4
GATE_ELF_funnel_default_races    :=
GATE_ARGS_funnel_default_races   := +test=random +seed=96 +cycles=30000 +tready=3 +src_stall=2 +pair_ops \
  +hold_ops +hold_wide +enable_ops +malformed=20 +long_sessions

# The watch unit at its defaults (watch.mk's x32_n4): x32_n4_reset_ops_s3, a program on the
# three-stage core, random configurations and bus bad input, resets in operation, every
# trigger, interrupt and response against the C reference.
GATE_VL_RUNS += watch_default_reset_ops_s3
GATE_CFG_watch_default_reset_ops_s3    := watch_default
GATE_BENCH_watch_default_reset_ops_s3  := tb_watch
GATE_SV_watch_default_reset_ops_s3      = $(WATCH_DIR)/tb_watch.sv
GATE_C_watch_default_reset_ops_s3       = $(WATCH_C)
GATE_CFLAGS_watch_default_reset_ops_s3  = $(WATCH_CFLAGS)
GATE_PARAMS_watch_default_reset_ops_s3 := -GXLEN=32 -GNUM_CMP=4 -GINFLIGHT_MAX=4 -GEXT_TIMEBASE=0
GATE_ELF_watch_default_reset_ops_s3    := $(CASES_OUT)/rv32/calls.elf
GATE_ARGS_watch_default_reset_ops_s3   := +stages=3 +mem_lat=2 +passes=6 +seed=11 +reset_rate=150 \
  +op_rate=5 +ts_base=00000000FFFFF800

# ---- Icarus reset runs from X: configuration, bench top and file, the bench's parameters.
GATE_IV_RUNS := default_reset_x largest_reset_x funnel_default_reset_x watch_default_reset_x
GATE_CFG_default_reset_x           := default
GATE_BENCH_default_reset_x         := tb_gate_reset
GATE_PARAMS_default_reset_x        :=
GATE_CFG_largest_reset_x           := largest
GATE_BENCH_largest_reset_x         := tb_gate_reset
GATE_PARAMS_largest_reset_x        := -Ptb_gate_reset.XLEN=64 -Ptb_gate_reset.EPOCH_W=4 -Ptb_gate_reset.TDATA_WIDTH=256
GATE_CFG_funnel_default_reset_x    := funnel_default
GATE_BENCH_funnel_default_reset_x  := tb_gate_reset_funnel
GATE_PARAMS_funnel_default_reset_x := -Ptb_gate_reset_funnel.NUM_SOURCES=4 -Ptb_gate_reset_funnel.TDATA_WIDTH=128
GATE_CFG_watch_default_reset_x     := watch_default
GATE_BENCH_watch_default_reset_x   := tb_gate_reset_watch
GATE_PARAMS_watch_default_reset_x  := -Ptb_gate_reset_watch.XLEN=32 -Ptb_gate_reset_watch.NUM_CMP=4

GATE_RUNS := $(GATE_VL_RUNS) $(GATE_IV_RUNS)

# $(call gate_summary,runs): one line per failed run, then the totals; fails unless all pass.
gate_summary = pass=0; fail=0; for run in $(1); do \
	  verdict=$$(cut -d' ' -f1 $(RESULTS)/gate/$$run.result 2>/dev/null); \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass+1)); else fail=$$((fail+1)); \
	    echo "FAILED: gate/$$run ($$(cat $(RESULTS)/gate/$$run.result 2>/dev/null || echo no result)) log: $(LOGS)/gate/$$run.log"; fi; \
	done; echo "gate: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# $(call gate_no_netlist,config): true when the configuration has no synthesized netlist: neither
# make synth nor make pnr (whose flow synthesizes first) passed on it.
gate_no_netlist = { [ "$$(cat $(FLOW_WORK)/$(1)/synth.status 2>/dev/null)" != PASS ] \
  && [ "$$(cat $(FLOW_WORK)/$(1)/pnr.status 2>/dev/null)" != PASS ]; } || [ ! -s $(call gate_netlist,$(1)) ]

.PHONY: gate $(GATE_CONFIGS:%=gate-%) $(GATE_RUNS:%=gate-run-%)
gate: $(GATE_RUNS:%=gate-run-%)
	@$(call gate_summary,$(GATE_RUNS))

$(foreach config,$(GATE_CONFIGS),\
  $(eval gate-$(config): $(foreach run,$(GATE_RUNS),$(if $(filter $(config),$(GATE_CFG_$(run))),gate-run-$(run)))))
$(GATE_CONFIGS:%=gate-%):
	@$(call gate_summary,$(foreach run,$(GATE_RUNS),$(if $(filter $(@:gate-%=%),$(GATE_CFG_$(run))),$(run))))

# Each run depends on its configuration's synthesis (unless GATE_SYNTH=0) and its program.
$(foreach run,$(GATE_RUNS),$(eval gate-run-$(run): $(if $(filter 1,$(GATE_SYNTH)),synth-$(GATE_CFG_$(run))) $(GATE_ELF_$(run))))

# A run that cannot be built or whose netlist is missing fails; the build has the run's time-out.
# A Verilator build keeps its executable alone (VPRUNE): some 200 MB of objects a netlist.
$(GATE_VL_RUNS:%=gate-run-%): gate-run-%:
	@mkdir -p $(GATE_BUILD)/$*/obj $(RESULTS)/gate $(LOGS)/gate
	@log=$(LOGS)/gate/$*.log; obj=$(GATE_BUILD)/$*/obj; lib=$(abspath $(GATE_BUILD))/$*/libgate.a; \
	result=$(RESULTS)/gate/$*.result; rm -f $$result $$obj/Vtb $$lib; start=$$SECONDS; built=$$SECONDS; \
	if $(call gate_no_netlist,$(GATE_CFG_$*)); then \
	  echo "no synthesized netlist of $(GATE_CFG_$*): synthesis failed or not run" > $$log; echo "FAIL no netlist" > $$result; \
	elif ! ( $(if $(GATE_C_$*),for src in $(GATE_C_$*); do \
	           $(GATE_CC) $(GATE_CFLAGS_$*) -c $$src -o $$obj/$$(basename $$src .c).o || exit 1; \
	         done; ar rcs $$lib $(addprefix $$obj/,$(notdir $(GATE_C_$*:.c=.o))) &&) \
	         timeout $(GATE_TIMEOUT) $(VERILATOR) $(GATE_VFLAGS) $(GATE_PARAMS_$*) --top-module $(GATE_BENCH_$*) \
	           -Mdir $$obj -o Vtb $(GATE_VMODELS) $(call gate_netlist,$(GATE_CFG_$*)) $(GATE_SV_$*) \
	           $(if $(GATE_C_$*),$$lib) \
	       ) > $$log 2>&1; then \
	  echo "FAIL build error" > $$result; \
	elif $(call VPRUNE,$$obj); built=$$SECONDS; timeout $(GATE_TIMEOUT) $$obj/Vtb +verilator+rand+reset+2 +verilator+seed+5 \
	       $(if $(GATE_ELF_$*),+elf=$(GATE_ELF_$*)) $(GATE_ARGS_$*) >> $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	  echo PASS > $$result; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$result; \
	fi; echo "$$(cut -d' ' -f1 $$result) gate/$* (build $$((built - start)) s, run $$((SECONDS - built)) s)"

$(GATE_IV_RUNS:%=gate-run-%): gate-run-%:
	@mkdir -p $(GATE_BUILD)/$* $(RESULTS)/gate $(LOGS)/gate
	@log=$(LOGS)/gate/$*.log; sim=$(GATE_BUILD)/$*/$(GATE_BENCH_$*).vvp; result=$(RESULTS)/gate/$*.result; \
	rm -f $$result $$sim; start=$$SECONDS; built=$$SECONDS; \
	if $(call gate_no_netlist,$(GATE_CFG_$*)); then \
	  echo "no synthesized netlist of $(GATE_CFG_$*): synthesis failed or not run" > $$log; echo "FAIL no netlist" > $$result; \
	elif ! timeout $(GATE_TIMEOUT) $(IVERILOG) -g2012 -Itests/gate -DFUNCTIONAL '-DUNIT_DELAY=#1' $(GATE_PARAMS_$*) \
	       -s $(GATE_BENCH_$*) -o $$sim $(GATE_MODELS) $(call gate_netlist,$(GATE_CFG_$*)) \
	       tests/gate/$(GATE_BENCH_$*).sv > $$log 2>&1; then \
	  echo "FAIL build error" > $$result; \
	elif built=$$SECONDS; timeout $(GATE_TIMEOUT) $(VVP) -n $$sim >> $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	  echo PASS > $$result; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$result; \
	fi; echo "$$(cut -d' ' -f1 $$result) gate/$* (build $$((built - start)) s, run $$((SECONDS - built)) s)"
