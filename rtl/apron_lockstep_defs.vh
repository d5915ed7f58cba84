// apron_lockstep definitions: the side bundle layout (the captured-bundle words of the
// register map), group codes, register offsets, fields and reset values (doc/lockstep.rst).
`ifndef APRON_LOCKSTEP_DEFS_VH
`define APRON_LOCKSTEP_DEFS_VH

`define APRON_LS_MAX_XLEN            64
`define APRON_LS_MAX_EPOCH_W         4
`define APRON_LS_MAX_AUX_W           128
`define APRON_LS_MAX_SKEW            3

// One side's bundle: the fourteen captured-bundle words, word w at [32 w +: 32]; fields
// narrower than their words are zero-extended.
`define APRON_LS_BUNDLE_WORDS        14
`define APRON_LS_BUNDLE_W            448
// Word 0: the one-bit fields (reset in the delay line and capture stage), epochs and rd
`define APRON_LS_CTRL_W              10
`define APRON_LS_FETCH_VALID         0
`define APRON_LS_DECODE_FIRE         1
`define APRON_LS_EXEC_FIRE           2
`define APRON_LS_EXEC_KILL           3
`define APRON_LS_EXEC_REDIRECT       4
`define APRON_LS_WB_EN               5
`define APRON_LS_DMEM_VALID          6
`define APRON_LS_DMEM_WRITE          7
`define APRON_LS_PIPE_EMPTY          8
`define APRON_LS_AUX_VALID           9
`define APRON_LS_FETCH_EPOCH_LSB     16
`define APRON_LS_DECODE_EPOCH_LSB    20
`define APRON_LS_WB_RD_LSB           24
`define APRON_LS_WB_RD_W             5
// Words 1 to 13
`define APRON_LS_FETCH_PC_LSB        32
`define APRON_LS_DECODE_PC_LSB       96
`define APRON_LS_DECODE_INSTR_LSB    160
`define APRON_LS_EXEC_TARGET_LSB     192
`define APRON_LS_WB_DATA_LSB         256
`define APRON_LS_AUX_LSB             320

// Groups: bit g of the mismatch vector, GROUP_EN, STICKY and CAP_INFO
`define APRON_LS_GROUPS              7
`define APRON_LS_GROUP_W             3
`define APRON_LS_GROUP_FETCH         3'd0
`define APRON_LS_GROUP_ISSUE         3'd1
`define APRON_LS_GROUP_EXEC          3'd2
`define APRON_LS_GROUP_WB            3'd3
`define APRON_LS_GROUP_DMEM          3'd4
`define APRON_LS_GROUP_EMPTY         3'd5
`define APRON_LS_GROUP_AUX           3'd6
`define APRON_LS_GROUP_RESERVED      3'd7

// Arming states (STATUS.STATE)
`define APRON_LS_STATE_W             2
`define APRON_LS_STATE_OFF           2'd0
`define APRON_LS_STATE_WAIT          2'd1
`define APRON_LS_STATE_ARMED         2'd2

// Register offsets (byte addresses in the 4 KiB window)
`define APRON_LS_REG_ID              12'h000
`define APRON_LS_REG_VERSION         12'h004
`define APRON_LS_REG_PARAM           12'h008
`define APRON_LS_REG_MODE            12'h00C
`define APRON_LS_REG_CTRL            12'h010
`define APRON_LS_REG_GROUP_EN        12'h014
`define APRON_LS_REG_SELFTEST        12'h018
`define APRON_LS_REG_STATUS          12'h01C
`define APRON_LS_REG_IRQ_ENABLE      12'h020
`define APRON_LS_REG_IRQ_STATUS      12'h024
`define APRON_LS_REG_STICKY          12'h028
`define APRON_LS_REG_CAP_CYCLE_LO    12'h030
`define APRON_LS_REG_CAP_CYCLE_HI    12'h034
`define APRON_LS_REG_CAP_INFO        12'h038
`define APRON_LS_REG_CYCLE_LO        12'h040
`define APRON_LS_REG_CYCLE_HI        12'h044
// COUNT_g at 0x060 + 4 g; CAP_PRI_w at 0x100 + 4 w; CAP_SHD_w at 0x180 + 4 w
`define APRON_LS_REG_COUNT_BASE      12'h060
`define APRON_LS_REG_CAP_PRI_BASE    12'h100
`define APRON_LS_REG_CAP_SHD_BASE    12'h180

`define APRON_LS_ID_VALUE            32'h4150544C
`define APRON_LS_VERSION_VALUE       32'h00010000

// Register fields
`define APRON_LS_MODE_ST_ERR         0
`define APRON_LS_CTRL_ENABLE         0
`define APRON_LS_CTRL_CLEAR_CAPTURE  8
`define APRON_LS_CTRL_CLEAR_COUNTERS 9
`define APRON_LS_CTRL_CLEAR_ERR      10
`define APRON_LS_CTRL_SELFTEST_START 11
`define APRON_LS_GROUP_EN_RESET      7'h7F
`define APRON_LS_STATUS_STATE_LSB    0
`define APRON_LS_STATUS_ST_PENDING   4
`define APRON_LS_STATUS_ST_DONE      5
`define APRON_LS_STATUS_ST_PASS      6
`define APRON_LS_STATUS_LINE_FULL    7
`define APRON_LS_STATUS_ERR_LSB      8
`define APRON_LS_IRQ_W               2
`define APRON_LS_IRQ_MISMATCH        0
`define APRON_LS_IRQ_SELFTEST        1
`define APRON_LS_INFO_VALID          31

// PARAM word fields
`define APRON_LS_PARAM_XLEN64        0
`define APRON_LS_PARAM_SKEW_LSB      1
`define APRON_LS_PARAM_EPOCH_LSB     3
`define APRON_LS_PARAM_AUX_LSB       8

`endif
