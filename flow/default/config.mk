# apron_trace layout, default configuration: every parameter at its default value, SB_SPARE 2
# included (FIFO of at most 17 x 129 bits, inside the flow's 4,096-bit memory limit).
export DESIGN_NAME = apron_trace
export DESIGN_NICKNAME = apron_trace_default
export VERILOG_TOP_PARAMS =

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
