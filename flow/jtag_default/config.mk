# apron_jtag synthesis, default configuration: every parameter at its default value (ADDR_W
# 32, NUM_TRIG 4, IDCODE 32'h10A70001). Two clocks, clk and tck, both constrained in
# flow/apron_jtag.sdc. The block infers no memory, so the flow's memory limit is kept.
export DESIGN_NAME = apron_jtag
export DESIGN_NICKNAME = apron_jtag_default
export VERILOG_TOP_PARAMS =

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
