# Layout flow of apron_trace on OpenROAD-flow-scripts (sky130hd), included by the Makefile:
# make synth (synthesis and pre-layout timing of every flow/<config>/), make pnr (to a routed,
# extracted design with per-corner sign-off figures; -j2 lays out both at once), make gate
# (the default configuration's netlist in simulation, tests/gate/). Flow outputs go to
# $(BUILD)/flow/<config>/ (the flow's WORK_HOME), never into the tree.

FLOW_HOME    ?= /opt/orfs/flow
FLOW_CONFIGS := default largest
FLOW_WORK    := $(abspath $(BUILD))/flow
# The tree whose rtl/ is laid out; a snapshot outside the repository may be named instead.
FLOW_TREE    ?= $(CURDIR)
FLOW_TIMEOUT ?= 14400
PYTHON       ?= python3

# $(call flow_make,config): the flow's make for one configuration (abc needs a short TMPDIR).
# The flow's own make runs serially (-j1): under a parallel make it asks for
# 2_1_floorplan.sdc before the floorplan step that writes it. Each step is multi-threaded
# by NUM_CORES instead.
flow_make = TMPDIR=/tmp timeout $(FLOW_TIMEOUT) $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/flow/$(1)/config.mk WORK_HOME=$(FLOW_WORK)/$(1) APRON_ROOT=$(abspath $(FLOW_TREE)) \
  $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

.PHONY: synth pnr $(FLOW_CONFIGS:%=synth-%) $(FLOW_CONFIGS:%=pnr-%)

# Each step leaves <step>.status (PASS or FAIL) and <step>.log; the report fails on a FAIL.
synth: $(FLOW_CONFIGS:%=synth-%)
	@$(PYTHON) flow/report.py synth $(FLOW_WORK) $(FLOW_CONFIGS)

$(FLOW_CONFIGS:%=synth-%): synth-%:
	@mkdir -p $(FLOW_WORK)/$*; rm -f $(FLOW_WORK)/$*/synth.status
	@echo "synth $*: flow synthesis and pre-layout timing, log $(FLOW_WORK)/$*/synth.log"
	@if { $(call flow_make,$*) synth \
	      && $(call flow_make,$*) run RUN_SCRIPT=$(CURDIR)/flow/prelayout_sta.tcl RUN_LOG_NAME_STEM=prelayout_sta; \
	    } > $(FLOW_WORK)/$*/synth.log 2>&1; then echo PASS; else echo FAIL; fi > $(FLOW_WORK)/$*/synth.status

pnr: $(FLOW_CONFIGS:%=pnr-%)
	@$(PYTHON) flow/report.py pnr $(FLOW_WORK) $(FLOW_CONFIGS)

$(FLOW_CONFIGS:%=pnr-%): pnr-%:
	@mkdir -p $(FLOW_WORK)/$*; rm -f $(FLOW_WORK)/$*/pnr.status
	@echo "pnr $*: flow to the routed design and its final report, log $(FLOW_WORK)/$*/pnr.log"
	@if $(call flow_make,$*) finish > $(FLOW_WORK)/$*/pnr.log 2>&1; \
	then echo PASS; else echo FAIL; fi > $(FLOW_WORK)/$*/pnr.status

include tests/gate/gate.mk
