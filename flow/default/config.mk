# apron_trace layout, default configuration: every parameter at its default value, SB_SPARE 2
# included (FIFO of at most 17 x 129 bits, inside the flow's 4,096-bit memory limit).
export DESIGN_NAME = apron_trace
export DESIGN_NICKNAME = apron_trace_default
export VERILOG_TOP_PARAMS =

include $(dir $(DESIGN_CONFIG))../common.mk

# At 40% the last met4 power strap ended 0.9 um from the die's right edge, and the met3 pads
# of its via stacks left spacing violations against the edge pins that detailed route did
# not clear; at 39% it ends 9.6 um from the edge.
export CORE_UTILIZATION ?= 39
export PLACE_DENSITY ?= 0.60
