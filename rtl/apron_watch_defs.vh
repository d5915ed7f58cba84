// apron_watch definitions: comparator sources and modes, slot fields, register offsets, fields
// and reset values. The values are those of doc/watch.rst; the AXI codes come from apron_defs.vh.
`ifndef APRON_WATCH_DEFS_VH
`define APRON_WATCH_DEFS_VH

`define APRON_WATCH_MAX_CMP         8
`define APRON_WATCH_MAX_INFLIGHT    8
`define APRON_WATCH_SLOT_IDX_W      3
`define APRON_WATCH_STORED_W        4
`define APRON_WATCH_COUNT_W         32
`define APRON_WATCH_SINCE_W         16
`define APRON_WATCH_WINDOW_W        16

// Comparator sources (CMP_CFG.SRC)
`define APRON_WATCH_SRC_W           3
`define APRON_WATCH_SRC_FETCH_PC    3'd0
`define APRON_WATCH_SRC_ISSUE_PC    3'd1
`define APRON_WATCH_SRC_RETIRE_PC   3'd2
`define APRON_WATCH_SRC_REDIRECT    3'd3
`define APRON_WATCH_SRC_WB_DATA     3'd4
`define APRON_WATCH_SRC_WB_ANY      3'd5
`define APRON_WATCH_SRC_DMEM_WRITE  3'd6
`define APRON_WATCH_SRC_RESERVED    3'd7

// Comparator modes (CMP_CFG.MODE)
`define APRON_WATCH_MODE_W          2
`define APRON_WATCH_MODE_MASKED_EQ  2'd0
`define APRON_WATCH_MODE_IN_RANGE   2'd1
`define APRON_WATCH_MODE_OUT_RANGE  2'd2
`define APRON_WATCH_MODE_RESERVED   2'd3

// CMP_CFG fields
`define APRON_WATCH_CFG_SRC_LSB     0
`define APRON_WATCH_CFG_MODE_LSB    4
`define APRON_WATCH_CFG_RD_LSB      8
`define APRON_WATCH_CFG_RD_W        5
`define APRON_WATCH_CFG_MASK        32'h00001F37

// SLOT_CFG fields
`define APRON_WATCH_SLOT_AND_NEXT   0
`define APRON_WATCH_SLOT_SEQ_EN     1
`define APRON_WATCH_SLOT_OUT_EN     2
`define APRON_WATCH_SLOT_ARM_LSB    4
`define APRON_WATCH_SLOT_COUNT_LSB  16
`define APRON_WATCH_SLOT_CFG_MASK   32'hFFFF0077
`define APRON_WATCH_SLOT_CFG_RESET  32'h00000004
`define APRON_WATCH_SLOT_WINDOW_MASK 32'h0000FFFF

// Register offsets (byte addresses in the 4 KiB window)
`define APRON_WATCH_REG_ID           12'h000
`define APRON_WATCH_REG_VERSION      12'h004
`define APRON_WATCH_REG_PARAM        12'h008
`define APRON_WATCH_REG_CTRL         12'h010
`define APRON_WATCH_REG_CMP_ENABLE   12'h014
`define APRON_WATCH_REG_SLOT_ENABLE  12'h018
`define APRON_WATCH_REG_STATUS       12'h01C
`define APRON_WATCH_REG_IRQ_ENABLE   12'h020
`define APRON_WATCH_REG_IRQ_STATUS   12'h024
`define APRON_WATCH_REG_STICKY       12'h028
`define APRON_WATCH_REG_CAP_CYCLE_LO 12'h030
`define APRON_WATCH_REG_CAP_CYCLE_HI 12'h034
`define APRON_WATCH_REG_CAP_PC_LO    12'h038
`define APRON_WATCH_REG_CAP_PC_HI    12'h03C
`define APRON_WATCH_REG_CAP_INFO     12'h040
`define APRON_WATCH_REG_CYCLE_LO     12'h050
`define APRON_WATCH_REG_CYCLE_HI     12'h054

// Comparator blocks: 0x100 + 0x20 x i; the address splits into block [11:8], index [7:5]
// and word offset [4:2]. Word offsets inside a block:
`define APRON_WATCH_CMP_BLOCK_LSB    8
`define APRON_WATCH_CMP_INDEX_LSB    5
`define APRON_WATCH_CMP_OFF_LSB      2
`define APRON_WATCH_CMP_OFF_W        3
`define APRON_WATCH_CMP_BLOCK        4'h1
`define APRON_WATCH_CMP_OFF_CFG      3'd0
`define APRON_WATCH_CMP_OFF_A_LO     3'd1
`define APRON_WATCH_CMP_OFF_A_HI     3'd2
`define APRON_WATCH_CMP_OFF_B_LO     3'd3
`define APRON_WATCH_CMP_OFF_B_HI     3'd4
// Slot blocks: 0x200 + 0x10 x i; the address splits into block [11:7], index [6:4] and
// word offset [3:2]. Word offsets inside a block:
`define APRON_WATCH_SLOT_BLOCK_LSB   7
`define APRON_WATCH_SLOT_INDEX_LSB   4
`define APRON_WATCH_SLOT_OFF_LSB     2
`define APRON_WATCH_SLOT_OFF_W       2
`define APRON_WATCH_SLOT_BLOCK       5'h04
`define APRON_WATCH_SLOT_OFF_CFG     2'd0
`define APRON_WATCH_SLOT_OFF_WINDOW  2'd1
`define APRON_WATCH_SLOT_OFF_HITS    2'd2
`define APRON_WATCH_SLOT_OFF_STATE   2'd3

`define APRON_WATCH_ID_VALUE         32'h41505457
`define APRON_WATCH_VERSION_VALUE    32'h00010100

// CTRL (W1P), IRQ and STICKY bits
`define APRON_WATCH_CTRL_CLEAR_CAPTURE  0
`define APRON_WATCH_CTRL_CLEAR_COUNTERS 1
`define APRON_WATCH_IRQ_W               2
`define APRON_WATCH_IRQ_HIT             0
`define APRON_WATCH_IRQ_OVERFLOW        1
`define APRON_WATCH_STICKY_W            2
`define APRON_WATCH_STICKY_OVERFLOW     0
`define APRON_WATCH_STICKY_UNDERRUN     1

// STATUS fields
`define APRON_WATCH_STATUS_SYNCED       0
`define APRON_WATCH_STATUS_PAUSED       1
`define APRON_WATCH_STATUS_INFLIGHT_LSB 8
`define APRON_WATCH_STATUS_ARMED_LSB    16

// CAP_INFO fields
`define APRON_WATCH_INFO_MASK_LSB       0
`define APRON_WATCH_INFO_SLOT_LSB       8
`define APRON_WATCH_INFO_PC_VALID       11
`define APRON_WATCH_INFO_VALID          31

// SLOT_STATE fields
`define APRON_WATCH_STATE_SINCE_LSB     0
`define APRON_WATCH_STATE_ARMED         16

// PARAM word fields
`define APRON_WATCH_PARAM_XLEN64        0
`define APRON_WATCH_PARAM_NUM_CMP_LSB   1
`define APRON_WATCH_PARAM_INFLIGHT_LSB  5
`define APRON_WATCH_PARAM_EXT_TIMEBASE  9

`endif
