# apron_lockstep synthesis, default configuration: every parameter at its default value
# (XLEN 32, EPOCH_W 1, SKEW 2, AUX_W 32). The unit infers no memory (the delay line, capture
# stage and captured bundles are flops), so the flow's memory limit is kept.
export DESIGN_NAME = apron_lockstep
export DESIGN_NICKNAME = apron_lockstep_default
export VERILOG_TOP_PARAMS =

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
