// apron_funnel definitions: the MALFORMED type, SOURCE record fields, register offsets,
// fields and reset values. The values are those of doc/funnel.rst; the monitor's record types
// and the shared AXI definitions come from apron_defs.vh.
`ifndef APRON_FUNNEL_DEFS_VH
`define APRON_FUNNEL_DEFS_VH

`define APRON_FUNNEL_MAX_SOURCES     8
`define APRON_FUNNEL_TID_W           3
`define APRON_FUNNEL_COUNT_W         32
`define APRON_FUNNEL_HOLD_W          16
`define APRON_FUNNEL_IDLE_W          16

// Record type field width (the types are the monitor's APRON_REC_*) and SOURCE record fields
`define APRON_FUNNEL_TYPE_W          4
// Written only by the funnel: an input record that the check marked malformed
`define APRON_FUNNEL_REC_MALFORMED   4'd15
`define APRON_FUNNEL_SRC_INDEX_LSB   4
`define APRON_FUNNEL_SRC_CLOSE       8
`define APRON_FUNNEL_SRC_TIME_LSB    64

// Register offsets (byte addresses in the 4 KiB window)
`define APRON_FUNNEL_REG_ID          12'h000
`define APRON_FUNNEL_REG_VERSION     12'h004
`define APRON_FUNNEL_REG_PARAM       12'h008
`define APRON_FUNNEL_REG_CTRL        12'h010
`define APRON_FUNNEL_REG_HOLD        12'h014
`define APRON_FUNNEL_REG_STATUS      12'h018
`define APRON_FUNNEL_REG_RUN_IDLE    12'h01C
`define APRON_FUNNEL_REG_IRQ_ENABLE  12'h020
`define APRON_FUNNEL_REG_IRQ_STATUS  12'h024
`define APRON_FUNNEL_REG_ERR_STICKY  12'h028
`define APRON_FUNNEL_REG_TIME_LO     12'h030
`define APRON_FUNNEL_REG_TIME_HI     12'h034
// Per-input block: base + 16 x input, then the four counters
`define APRON_FUNNEL_REG_INPUT_BASE  12'h100
`define APRON_FUNNEL_INPUT_STRIDE_LOG2 4
`define APRON_FUNNEL_INPUT_PASSED    2'd0
`define APRON_FUNNEL_INPUT_DISCARDED 2'd1
`define APRON_FUNNEL_INPUT_STALLED   2'd2
`define APRON_FUNNEL_INPUT_MALFORMED 2'd3

`define APRON_FUNNEL_ID_VALUE        32'h4150464E
`define APRON_FUNNEL_VERSION_VALUE   32'h00010100
`define APRON_FUNNEL_HOLD_RESET      16'd16
`define APRON_FUNNEL_RUN_IDLE_RESET  16'd256

// PARAM word fields
`define APRON_FUNNEL_PARAM_SOURCES_LSB   0
`define APRON_FUNNEL_PARAM_TDATA256      4
`define APRON_FUNNEL_PARAM_DEPTH_LSB     8

// Register fields
`define APRON_FUNNEL_CTRL_CLEAR_COUNTERS 8
`define APRON_FUNNEL_STATUS_SOURCE_LSB   0
`define APRON_FUNNEL_STATUS_RUN_OPEN     3
`define APRON_FUNNEL_STATUS_SESSION_LSB  8
`define APRON_FUNNEL_STATUS_QUEUED_LSB   16
`define APRON_FUNNEL_STICKY_TYPE_LSB     0
`define APRON_FUNNEL_STICKY_FIRST_LSB    8
`define APRON_FUNNEL_STICKY_END_LSB      16
`define APRON_FUNNEL_IRQ_MALFORMED       0

`endif
