# Layout flow of each block on OpenROAD-flow-scripts (sky130hd), included by the Makefile:
# make synth (synthesis and pre-layout timing of each flow/<config>/), make pnr (to a
# routed, extracted design with per-corner sign-off figures; -j2 lays out two
# configurations at once), make gate (every laid-out configuration's synthesized netlist in
# simulation, tests/gate/). One flow per configuration, its outputs in $(BUILD)/flow/<config>/ (the
# flow's WORK_HOME), never in the tree. synth-<config> and pnr-<config> run one
# configuration; FLOW_CONFIGS="..." names the ones that synth and pnr run and report (the
# laid-out ones by default); synth-report and pnr-report only read the reports of FLOW_CONFIGS.
# Each step starts from an empty flow folder and first writes <config>/source.txt: the commits of FLOW_TREE (RTL) and of this
# folder (flow/), hashes of every RTL, constraint and settings file it reads, and the
# configuration's variables as the flow saw them; it fails if a hashed file changed before
# it ended. The reports print the record against FLOW_TREE's RTL and this folder's flow/.
# A synth step stops, keeping the folder, where a pnr passed (make gate synthesizes unless
# GATE_SYNTH=0); a make that lays out synthesizes nothing else, since both share the folder.

FLOW_HOME    ?= /opt/orfs/flow
# The monitor (apron_trace) at its default and largest parameters, the trace funnel
# (apron_funnel) and the watch unit (apron_watch) at their defaults.
# The companions added after them are synthesized (make synth FLOW_CONFIGS=...) but not yet
# laid out, so they stay out of the default set.
FLOW_LAYOUT_CONFIGS := default largest funnel_default watch_default
FLOW_SYNTH_CONFIGS  := axi_check_largest jtag_default lockstep_default
FLOW_ALL_CONFIGS := $(FLOW_LAYOUT_CONFIGS) $(FLOW_SYNTH_CONFIGS)
FLOW_CONFIGS ?= $(FLOW_LAYOUT_CONFIGS)
ifneq ($(filter-out $(FLOW_ALL_CONFIGS),$(FLOW_CONFIGS)),)
  $(error unknown layout configuration(s) $(filter-out $(FLOW_ALL_CONFIGS),$(FLOW_CONFIGS)) in FLOW_CONFIGS)
endif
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

# $(call flow_source,config): a step's start: an empty flow folder, then the record of what the
# step reads (values.txt: the variables that flow/<config>/config.mk and flow/common.mk export,
# as the flow sees them, DESIGN_NAME and DESIGN_NICKNAME among them, by which the report finds
# its reports and top; source.txt from it). $(call flow_recheck,config): its end.
flow_names  = $(shell sed -n 's/^export \([A-Za-z0-9_]*\).*/\1/p' flow/$(1)/config.mk flow/common.mk)
flow_source = rm -rf $(addprefix $(FLOW_WORK)/$(1)/,results logs reports objects synth.status pnr.status \
                source.txt values.txt) && mkdir -p $(FLOW_WORK)/$(1) \
  && $(call flow_make,$(1)) print-APRON_ORIGINS $(addprefix print-,$(call flow_names,$(1))) > $(FLOW_WORK)/$(1)/values.txt \
  && $(PYTHON) flow/report.py source $(FLOW_WORK) $(abspath $(FLOW_TREE)) $(1)
flow_recheck = $(PYTHON) flow/report.py recheck $(FLOW_WORK) $(abspath $(FLOW_TREE)) $(1)

ifneq ($(filter pnr pnr-%,$(MAKECMDGOALS)),)
  ifneq ($(filter synth synth-%,$(MAKECMDGOALS))$(if $(filter 0,$(GATE_SYNTH)),,$(filter gate gate-%,$(MAKECMDGOALS))),)
    $(error make pnr and a synthesis (synth, or gate without GATE_SYNTH=0) share each flow folder: run them apart)
  endif
endif

.PHONY: synth pnr synth-report pnr-report $(FLOW_ALL_CONFIGS:%=synth-%) $(FLOW_ALL_CONFIGS:%=pnr-%)

# Each step leaves <step>.status (PASS or FAIL) and <step>.log; the report fails on a FAIL.
synth: $(FLOW_CONFIGS:%=synth-%)
	@$(PYTHON) flow/report.py synth $(FLOW_WORK) $(abspath $(FLOW_TREE)) $(FLOW_CONFIGS)

synth-report:
	@$(PYTHON) flow/report.py synth $(FLOW_WORK) $(abspath $(FLOW_TREE)) $(FLOW_CONFIGS)

$(FLOW_ALL_CONFIGS:%=synth-%): synth-%:
	@if [ "$$(cat $(FLOW_WORK)/$*/pnr.status 2>/dev/null)" = PASS ]; then \
	  echo "synth $*: $(FLOW_WORK)/$* holds a layout, kept (another BUILD, or make gate GATE_SYNTH=0)"; exit 1; fi
	@$(call flow_source,$*)
	@echo "synth $*: flow synthesis and pre-layout timing, log $(FLOW_WORK)/$*/synth.log"
	@if { $(call flow_make,$*) synth \
	      && $(call flow_make,$*) run RUN_SCRIPT=$(CURDIR)/flow/prelayout_sta.tcl RUN_LOG_NAME_STEM=prelayout_sta \
	      && $(call flow_recheck,$*); \
	    } > $(FLOW_WORK)/$*/synth.log 2>&1; then echo PASS; else echo FAIL; fi > $(FLOW_WORK)/$*/synth.status

pnr: $(FLOW_CONFIGS:%=pnr-%)
	@$(PYTHON) flow/report.py pnr $(FLOW_WORK) $(abspath $(FLOW_TREE)) $(FLOW_CONFIGS)

pnr-report:
	@$(PYTHON) flow/report.py pnr $(FLOW_WORK) $(abspath $(FLOW_TREE)) $(FLOW_CONFIGS)

$(FLOW_ALL_CONFIGS:%=pnr-%): pnr-%:
	@$(call flow_source,$*)
	@echo "pnr $*: flow to the routed design and its final report, log $(FLOW_WORK)/$*/pnr.log"
	@if { $(call flow_make,$*) finish && $(call flow_recheck,$*); } > $(FLOW_WORK)/$*/pnr.log 2>&1; \
	then echo PASS; else echo FAIL; fi > $(FLOW_WORK)/$*/pnr.status

include tests/gate/gate.mk
