# Settings shared by every layout configuration of apron_trace on sky130hd; each
# <config>/config.mk includes this file after setting its parameters.
# APRON_ROOT is the tree whose rtl/ is laid out: the repository by default, or a snapshot.
APRON_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM    = sky130hd
export DESIGN_NAME = apron_trace

# The design's own file list names the sources; its include folder is rtl/.
export VERILOG_FILES = $(addprefix $(APRON_ROOT)/,$(shell grep -E '^rtl/.*\.v$$' $(APRON_ROOT)/rtl/apron_trace.f))
export VERILOG_INCLUDE_DIRS = $(APRON_ROOT)/rtl
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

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

# Per-corner setup and hold slack of the routed, extracted design (reports/.../6_signoff.rpt).
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))../signoff_report.tcl)
