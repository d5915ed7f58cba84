# apron_trace layout, largest configuration: every parameter at its largest legal value.
export DESIGN_NAME = apron_trace
export DESIGN_NICKNAME = apron_trace_largest
export VERILOG_TOP_PARAMS = XLEN 64 NREGS 32 SB_SIZE 8 EPOCH_W 4 BYPASS 2 REDIRECT_LAT 3 \
                            TDATA_WIDTH 256 FIFO_DEPTH 32 EXT_TIMEBASE 1 SB_SPARE 8

include $(dir $(DESIGN_CONFIG))../common.mk

# The trace FIFO is flops by design (sky130's SRAM macros have typical Liberty only, read
# after the falling edge and break the slew limit). At this configuration it holds
# FIFO_DEPTH + 1 = 33 entries of 256 data bits plus tlast: 33 x 257 = 8,481 bits, over the
# flow's default 4,096-bit limit, so the limit is raised to exactly that size.
export SYNTH_MEMORY_MAX_BITS = 8481

# At 40% utilisation and 0.60 density the detailed route stalled with met3 spacing
# violations left; the block has about 900 pins and twice the default's cells, so it is
# given more area and spread placement.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.50
# The flow repairs no electrical rule after detailed route; repairing slew and capacitance
# 20% inside their limits before it leaves room for the routed wires (as on the watch unit).
export SLEW_MARGIN = 20
export CAP_MARGIN = 20
