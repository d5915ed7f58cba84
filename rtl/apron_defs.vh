// apron-trace shared definitions: class bits, kinds, states, record codes and register offsets.
// Every unit includes this file; the values are those of doc/spec.rst.
`ifndef APRON_DEFS_VH
`define APRON_DEFS_VH

// Violation class vector bit positions (eight bits, all used)
`define APRON_CLASS_W          8
`define APRON_NUM_CLASSES      8
`define APRON_CLASS_RAW        0
`define APRON_CLASS_STALE_REG  1
`define APRON_CLASS_STALE_MEM  2
`define APRON_CLASS_REDIRECT   3
`define APRON_CLASS_PCSEQ      4
`define APRON_CLASS_ORPHAN     5
`define APRON_CLASS_OVERRUN    6
`define APRON_CLASS_LOST_WB    7

// Decoded instruction kinds
`define APRON_KIND_W           3
`define APRON_KIND_OTHER       3'd0
`define APRON_KIND_LOAD        3'd1
`define APRON_KIND_STORE       3'd2
`define APRON_KIND_BRANCH      3'd3
`define APRON_KIND_JAL         3'd4
`define APRON_KIND_JALR        3'd5
`define APRON_KIND_SYSTEM      3'd6
`define APRON_KIND_UNKNOWN     3'd7

// RISC-V base opcodes (instr[6:0])
`define APRON_OPC_LUI          7'b0110111
`define APRON_OPC_AUIPC        7'b0010111
`define APRON_OPC_JAL          7'b1101111
`define APRON_OPC_JALR         7'b1100111
`define APRON_OPC_BRANCH       7'b1100011
`define APRON_OPC_LOAD         7'b0000011
`define APRON_OPC_STORE        7'b0100011
`define APRON_OPC_OP_IMM       7'b0010011
`define APRON_OPC_OP           7'b0110011
`define APRON_OPC_OP_IMM_32    7'b0011011
`define APRON_OPC_OP_32        7'b0111011
`define APRON_OPC_MISC_MEM     7'b0001111
`define APRON_OPC_SYSTEM       7'b1110011
`define APRON_INSTR_ECALL      32'h00000073
`define APRON_INSTR_EBREAK     32'h00100073

// Arming states (STATUS.STATE)
`define APRON_STATE_W          2
`define APRON_ST_OFF           2'd0
`define APRON_ST_WAIT_EMPTY    2'd1
`define APRON_ST_ARMED         2'd2
`define APRON_ST_FROZEN        2'd3

// End record reasons
`define APRON_END_DISABLE      4'd1
`define APRON_END_FREEZE       4'd2

// Record types and header fields
`define APRON_REC_START        4'd1
`define APRON_REC_RETIRE       4'd2
`define APRON_REC_KILLED       4'd3
`define APRON_REC_VIOLATION    4'd4
`define APRON_REC_EXTENSION    4'd5
`define APRON_REC_MARKER       4'd6
`define APRON_REC_END          4'd7
// Written only by the trace funnel, never by the monitor
`define APRON_REC_SOURCE       4'd8
`define APRON_HDR_TYPE_LSB     0
`define APRON_HDR_CLASS_LSB    4
`define APRON_HDR_UNDERRUN     12
`define APRON_HDR_WB           13
`define APRON_HDR_REDIRECT     14
`define APRON_HDR_UNTRACKED    15
`define APRON_HDR_DELTA_LSB    16
`define APRON_DELTA_W          16
`define APRON_DELTA_MAX        16'hFFFF
`define APRON_REC_INSTR_LSB    32
`define APRON_REC_PC_LSB       64

// Register x0: never a destination, never a dependence
`define APRON_REG_X0           5'd0

// Inflight counter width (saturating)
`define APRON_INFLIGHT_W       8

// Register offsets (byte addresses in the 4 KiB window)
`define APRON_ADDR_W           12
`define APRON_REG_ID           12'h000
`define APRON_REG_VERSION      12'h004
`define APRON_REG_PARAM        12'h008
`define APRON_REG_CTRL         12'h010
`define APRON_REG_MODE         12'h014
`define APRON_REG_STATUS       12'h018
`define APRON_REG_IRQ_ENABLE   12'h020
`define APRON_REG_IRQ_STATUS   12'h024
`define APRON_REG_CAP_CYCLE_LO 12'h030
`define APRON_REG_CAP_CYCLE_HI 12'h034
`define APRON_REG_CAP_PC_LO    12'h038
`define APRON_REG_CAP_PC_HI    12'h03C
`define APRON_REG_CAP_INSTR    12'h040
`define APRON_REG_CAP_CLASS    12'h044
`define APRON_REG_STICKY       12'h050
`define APRON_REG_CLASS_COUNT0 12'h060
`define APRON_REG_CLASS_COUNT7 12'h07C
`define APRON_REG_CYCLE_LO     12'h080
`define APRON_REG_CYCLE_HI     12'h084
`define APRON_REG_RETIRED_LO   12'h088
`define APRON_REG_RETIRED_HI   12'h08C
`define APRON_REG_DROPPED_LO   12'h090
`define APRON_REG_DROPPED_HI   12'h094
`define APRON_REG_RECORDS_LO   12'h098
`define APRON_REG_RECORDS_HI   12'h09C

`define APRON_ID_VALUE         32'h41505254
`define APRON_VERSION_VALUE    32'h00010100
`define APRON_CTRL_RESET       32'h00000001
`define APRON_MODE_RESET       32'h000002FF

// Register fields
`define APRON_CTRL_ENABLE          0
`define APRON_CTRL_CLEAR_CAPTURE   1
`define APRON_CTRL_CLEAR_COUNTERS  2
`define APRON_CTRL_CLEAR_TS_STEP   3
`define APRON_MODE_CLASS_EN_LSB    0
`define APRON_MODE_TRACE_KILLED    8
`define APRON_MODE_VIOL_RECORDS    9
`define APRON_MODE_FREEZE_EN       10
`define APRON_MODE_TRIG_IN_EN      11
`define APRON_MODE_PACKET_LSB      12
`define APRON_MODE_PACKET_W        4
`define APRON_MODE_POST_LSB        16
`define APRON_MODE_POST_W          16
`define APRON_IRQ_W                4
`define APRON_IRQ_VIOLATION        0
`define APRON_IRQ_OVERFLOW         1
`define APRON_IRQ_FROZEN           2
`define APRON_IRQ_TRIG_IN          3

// STATUS fields
`define APRON_STATUS_STATE_LSB     0
`define APRON_STATUS_RAW_PAUSED    2
`define APRON_STATUS_OVERRUN       3
`define APRON_STATUS_OVERFLOW      4
`define APRON_STATUS_CAPTURE_VALID 5
`define APRON_STATUS_TS_STEP       6
`define APRON_STATUS_UNTRACKED     7
`define APRON_STATUS_LEVEL_LSB     8
`define APRON_STATUS_LEVEL_W       6
`define APRON_STATUS_INFLIGHT_LSB  16

// CAP_CLASS and STICKY share one layout: the class vector, then the UNDERRUN sub-code
`define APRON_CLASSREG_CLASS_LSB   0
`define APRON_CLASSREG_UNDERRUN    8
`define APRON_STICKY_UNDERRUN      `APRON_CLASSREG_UNDERRUN

// PARAM word fields
`define APRON_PARAM_XLEN64         0
`define APRON_PARAM_NREGS16        1
`define APRON_PARAM_SB_SIZE_LSB    2
`define APRON_PARAM_SB_SIZE_W      4
`define APRON_PARAM_EPOCH_W_LSB    6
`define APRON_PARAM_EPOCH_W_W      3
`define APRON_PARAM_BYPASS_LSB     9
`define APRON_PARAM_BYPASS_W       2
`define APRON_PARAM_LAT_LSB        11
`define APRON_PARAM_LAT_W          2
`define APRON_PARAM_TDATA256       13
`define APRON_PARAM_DEPTH_LSB      14
`define APRON_PARAM_DEPTH_W        6
`define APRON_PARAM_EXT_TIMEBASE   20
`define APRON_PARAM_SB_SPARE_LSB   21
`define APRON_PARAM_SB_SPARE_W     4

// AXI responses
`define APRON_RESP_OKAY        2'b00
`define APRON_RESP_SLVERR      2'b10

`endif
