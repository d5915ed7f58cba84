# apron_axi_check, largest configuration: every parameter at its largest legal value
# (ADDR_W 64, DATA_W 128, ID_W 8, MAX_WRITES 16, MAX_READS 16). Synthesis and pre-layout
# timing only for now. The tracked writes and reads are flops (collapsing queues read and
# shifted in parallel), so the flow infers no memory and its memory limit is kept.
export DESIGN_NAME = apron_axi_check
export DESIGN_NICKNAME = apron_axi_check_largest
export VERILOG_TOP_PARAMS = ADDR_W 64 DATA_W 128 ID_W 8 MAX_WRITES 16 MAX_READS 16

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.50
# Repair slew and capacitance 20% inside their limits, as on the other blocks.
export SLEW_MARGIN = 20
export CAP_MARGIN = 20
