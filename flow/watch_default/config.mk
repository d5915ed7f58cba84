# apron_watch layout, default configuration: every parameter at its default value
# (XLEN 32, NUM_CMP 4, INFLIGHT_MAX 4, EXT_TIMEBASE 0). The unit infers no memory (its
# retire-PC queue is a shift register of 4 x 32 bits), so the flow's memory limit is kept.
export DESIGN_NAME = apron_watch
export DESIGN_NICKNAME = apron_watch_default
export VERILOG_TOP_PARAMS =

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Repair slew and capacitance 20% inside their limits: at the limits themselves the antenna
# diodes added after placement pushed one net over both.
export SLEW_MARGIN = 20
export CAP_MARGIN = 20
