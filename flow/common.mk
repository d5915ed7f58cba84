# Settings shared by every layout configuration on sky130hd, of every block; each
# <config>/config.mk sets DESIGN_NAME (the block's top: apron_trace, apron_funnel or
# apron_watch) and its parameters, then includes this file.
# APRON_ROOT is the tree whose rtl/ is laid out: the repository by default, or a snapshot.
APRON_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
APRON_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)

ifeq ($(strip $(DESIGN_NAME)),)
  $(error $(DESIGN_CONFIG) sets no DESIGN_NAME)
endif

export PLATFORM = sky130hd

# The block's own file list (rtl/<top>.f) names its sources; its include folder is rtl/.
export VERILOG_FILES := $(addprefix $(APRON_ROOT)/,$(shell grep -E '^rtl/.*\.v$$' $(APRON_ROOT)/rtl/$(DESIGN_NAME).f))
ifeq ($(strip $(VERILOG_FILES)),)
  $(error no sources listed in $(APRON_ROOT)/rtl/$(DESIGN_NAME).f)
endif
export VERILOG_INCLUDE_DIRS = $(APRON_ROOT)/rtl
# One constraint file per block (flow/<top>.sdc), shared by that block's configurations.
export SDC_FILE = $(APRON_FLOW_DIR)/$(DESIGN_NAME).sdc

# slang reads the Verilog-2005 sources like the lint; -noabc keeps yosys' coarse synthesis
# from mapping adders to ripple chains before the flow's own ABC and Kogge-Stone mapping.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Sign-off at the two extreme corners: setup at slow (ss, 100 C, 1.60 V), hold at fast
# (ff, -40 C, 1.95 V). The typical library stays the mapping library of synthesis.
SKY130_HD_LIB = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS = slow fast
export SLOW_LIB_FILES = $(SKY130_HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(SKY130_HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib

# Parasitics: the platform's rcx_patterns.rules is not one of sky130A's *.spef_extractor
# files (those give about half the capacitance); its coefficients match sky130A's
# nom.calibre rules to within 1% (median ratio 1.007), so the platform default is kept.

# Hold repair aims 0.15 ns above zero at the fast corner, so the routed design keeps
# positive hold slack after detailed-route parasitics replace the global-route estimate.
export HOLD_SLACK_MARGIN ?= 0.15
# Repair every violating end point, not only the worst few percent.
export TNS_END_PERCENT = 100

# The configuration's own variables and where the flow's value of each came from ("file"
# unless set on a make command line or from the environment), for the build's record of what
# it read (flow/flow.mk prints APRON_ORIGINS and each variable).
APRON_EMPTY :=
APRON_SPACE := $(APRON_EMPTY) $(APRON_EMPTY)
APRON_VARIABLES = $(shell sed -n 's/^export \([A-Za-z0-9_]*\).*/\1/p' $(DESIGN_CONFIG) $(APRON_FLOW_DIR)/common.mk)
APRON_ORIGINS = $(foreach name,$(APRON_VARIABLES),$(name):$(subst $(APRON_SPACE),_,$(origin $(name))))

# Per-corner setup and hold slack of the routed, extracted design (reports/.../6_signoff.rpt).
export POST_FINAL_REPORT_TCL = $(APRON_FLOW_DIR)/signoff_report.tcl
