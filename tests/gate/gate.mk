# Gate-level tests of the default configuration's synthesized netlist (the flow's synthesis
# output under $(FLOW_WORK)/default/, never committed), with the sky130 cell models:
#  - one top-level test of tests/tb, in Verilator with the functional zero-delay models;
#  - the reset test tb_gate_reset.sv in Icarus, every flop starting unknown, unit delays.
# Included by flow/flow.mk; `make gate` runs both and fails unless both pass.

GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST := $(FLOW_WORK)/default/results/sky130hd/apron_trace_default/base/1_2_yosys.v
GATE_CELLS   ?= $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
GATE_MODELS  := $(GATE_CELLS)/primitives.v $(GATE_CELLS)/sky130_fd_sc_hd.v
IVERILOG     ?= iverilog
VVP          ?= vvp
GATE_TIMEOUT ?= 1800

# The netlist has no parameters: tb_top's parameter overrides (all at their defaults here,
# no -G flag) are not found on it, hence -Wno-PINNOTFOUND. The START record's parameter word,
# which tb_top checks, would show a configuration mismatch. No bound checkers: the units'
# internals are gone after flattening. Verilator lets a sequential UDP's new value reach the
# next flop in the same clock edge, so primitives.v's primitives are replaced
# (-DNO_PRIMITIVES) by the equivalent modules of sky130_udp_verilator.v, whose flop updates
# with a nonblocking assignment; the cell models themselves are the PDK's.
GATE_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
               -Wno-PINNOTFOUND -Wno-lint -Wno-style -DFUNCTIONAL -DUNIT_DELAY= -DNO_PRIMITIVES \
               $(TB_VFLAGS)
GATE_VMODELS := $(GATE_CELLS)/primitives.v tests/gate/sky130_udp_verilator.v $(GATE_CELLS)/sky130_fd_sc_hd.v
# One top-level test: random fault injection on a random program, the three-stage core, a
# random tready pattern (violations, records, back-pressure and the register bus).
GATE_TB_ELF  := $(CASES_OUT)/rv32/random_1.elf
GATE_TB_ARGS := +test=program +detect +random_faults=20 +stages=3 +mem_lat=4 +seed=5 +tready=random

.PHONY: gate gate-tb gate-reset
gate: gate-tb gate-reset
	@pass=0; fail=0; for test in tb_random_1_s3 reset_x; do \
	  verdict=$$(cut -d' ' -f1 $(RESULTS)/gate/$$test.result 2>/dev/null); \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass+1)); else fail=$$((fail+1)); \
	    echo "FAILED: gate/$$test ($$(cat $(RESULTS)/gate/$$test.result 2>/dev/null || echo no result)) log: $(LOGS)/gate/$$test.log"; fi; \
	done; echo "gate: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

gate-tb: synth-default $(GATE_TB_ELF)
	@mkdir -p $(GATE_BUILD)/tb/obj $(RESULTS)/gate $(LOGS)/gate
	@log=$(LOGS)/gate/tb_random_1_s3.log; obj=$(GATE_BUILD)/tb/obj; lib=$(abspath $(GATE_BUILD))/tb/libtbmodel.a; \
	result=$(RESULTS)/gate/tb_random_1_s3.result; rm -f $$result $$obj/Vtb_top $$lib; \
	if [ "$$(cat $(FLOW_WORK)/default/synth.status 2>/dev/null)" != PASS ] || [ ! -s $(GATE_NETLIST) ]; then \
	  echo "no synthesized netlist: synthesis failed" > $$log; echo "FAIL no netlist" > $$result; \
	elif ! { for src in $(TB_C); do \
	           $(TB_CC) $(TB_CFLAGS) -c $$src -o $$obj/$$(basename $$src .c).o || exit 1; \
	         done; ar rcs $$lib $(addprefix $$obj/,$(notdir $(TB_C:.c=.o))) \
	         && $(VERILATOR) $(GATE_VFLAGS) --top-module tb_top -Mdir $$obj -o Vtb_top \
	              $(GATE_VMODELS) $(GATE_NETLIST) $(TB_SV) $$lib; \
	       } > $$log 2>&1; then \
	  echo "FAIL build error" > $$result; \
	elif timeout $(GATE_TIMEOUT) $$obj/Vtb_top +verilator+rand+reset+2 +verilator+seed+5 \
	       +elf=$(GATE_TB_ELF) $(GATE_TB_ARGS) >> $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	  echo PASS > $$result; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$result; \
	fi; echo "$$(cut -d' ' -f1 $$result) gate/tb_random_1_s3"

gate-reset: synth-default
	@mkdir -p $(GATE_BUILD)/reset $(RESULTS)/gate $(LOGS)/gate
	@log=$(LOGS)/gate/reset_x.log; sim=$(GATE_BUILD)/reset/tb_gate_reset.vvp; result=$(RESULTS)/gate/reset_x.result; \
	rm -f $$result $$sim; \
	if [ "$$(cat $(FLOW_WORK)/default/synth.status 2>/dev/null)" != PASS ] || [ ! -s $(GATE_NETLIST) ]; then \
	  echo "no synthesized netlist: synthesis failed" > $$log; echo "FAIL no netlist" > $$result; \
	elif ! $(IVERILOG) -g2012 -DFUNCTIONAL '-DUNIT_DELAY=#1' -s tb_gate_reset -o $$sim \
	       $(GATE_MODELS) $(GATE_NETLIST) tests/gate/tb_gate_reset.sv > $$log 2>&1; then \
	  echo "FAIL build error" > $$result; \
	elif timeout $(GATE_TIMEOUT) $(VVP) -n $$sim >> $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	  echo PASS > $$result; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$result; \
	fi; echo "$$(cut -d' ' -f1 $$result) gate/reset_x"
