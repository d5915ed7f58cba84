# apron_funnel layout, default configuration: every parameter at its default value
# (NUM_SOURCES 4, TDATA_WIDTH 128, IN_DEPTH 4). Each input's FIFO is 4 x 129 = 516 bits,
# inside the flow's 4,096-bit memory limit.
#
# The largest legal funnel (NUM_SOURCES 8, TDATA_WIDTH 256, IN_DEPTH 32) is not laid out.
# Its eight input FIFOs are flops (as in the monitor: sky130's SRAM macros have typical
# Liberty only) of 32 x 257 = 8,224 bits each, 65,792 flops in all, about 32 times the
# default's 2,064: at sky130's 30 um^2 enable flop about 2.0 mm^2 before the 32-to-1 read
# multiplexers, five times the whole of the monitor's largest configuration, with about
# 2,500 signal pins. It would need SYNTH_MEMORY_MAX_BITS = 8224.
export DESIGN_NAME = apron_funnel
export DESIGN_NICKNAME = apron_funnel_default
export VERILOG_TOP_PARAMS =

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
