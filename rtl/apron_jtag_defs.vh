// apron_jtag definitions: TAP state codes, instruction codes, DR lengths and fields, command
// and status word fields, run-control states and causes. The values are those of doc/jtag.rst.
`ifndef APRON_JTAG_DEFS_VH
`define APRON_JTAG_DEFS_VH

`define APRON_JTAG_VERSION          8'h01
`define APRON_JTAG_MAX_TRIG         8

// TAP states, with the encoding of IEEE 1149.1
`define APRON_JTAG_STATE_W          4
`define APRON_JTAG_TLR              4'hF
`define APRON_JTAG_RTI              4'hC
`define APRON_JTAG_SELECT_DR        4'h7
`define APRON_JTAG_CAPTURE_DR       4'h6
`define APRON_JTAG_SHIFT_DR         4'h2
`define APRON_JTAG_EXIT1_DR         4'h1
`define APRON_JTAG_PAUSE_DR         4'h3
`define APRON_JTAG_EXIT2_DR         4'h0
`define APRON_JTAG_UPDATE_DR        4'h5
`define APRON_JTAG_SELECT_IR        4'h4
`define APRON_JTAG_CAPTURE_IR       4'hE
`define APRON_JTAG_SHIFT_IR         4'hA
`define APRON_JTAG_EXIT1_IR         4'h9
`define APRON_JTAG_PAUSE_IR         4'hB
`define APRON_JTAG_EXIT2_IR         4'h8
`define APRON_JTAG_UPDATE_IR        4'hD

// Instructions
`define APRON_JTAG_IR_W             5
`define APRON_JTAG_IR_CAPTURE       5'b00001
`define APRON_JTAG_IR_IDCODE        5'h01
`define APRON_JTAG_IR_CONTROL       5'h08
`define APRON_JTAG_IR_BUS           5'h09
`define APRON_JTAG_IR_RUNCTL        5'h0A
`define APRON_JTAG_IR_BYPASS        5'h1F

// DR lengths (the BUS DR is APRON_JTAG_BUS_HDR_W + ADDR_W)
`define APRON_JTAG_IDCODE_W         32
`define APRON_JTAG_CONTROL_W        32
`define APRON_JTAG_BUS_HDR_W        37
`define APRON_JTAG_RUNCTL_W         72

// CONTROL DR fields
`define APRON_JTAG_CTL_VERSION_LSB  0
`define APRON_JTAG_CTL_ADDR_W_LSB   8
`define APRON_JTAG_CTL_NUM_TRIG_LSB 16
`define APRON_JTAG_CTL_BUSY         20
`define APRON_JTAG_CTL_BUS_ERR      21
`define APRON_JTAG_CTL_LINK_RESET   22
`define APRON_JTAG_CTL_LINK_UP      23

// BUS DR fields
`define APRON_JTAG_BUS_DONE         0
`define APRON_JTAG_BUS_ERROR        1
`define APRON_JTAG_BUS_BUSY         2
`define APRON_JTAG_BUS_RESP_LSB     3
`define APRON_JTAG_BUS_DATA_LSB     5
`define APRON_JTAG_BUS_ADDR_LSB     37
`define APRON_JTAG_OP_W             2
`define APRON_JTAG_OP_NOP           2'b00
`define APRON_JTAG_OP_READ          2'b01
`define APRON_JTAG_OP_WRITE         2'b10

// RUNCTL DR fields: command bits on update, status bits on capture
`define APRON_JTAG_RC_HALT          0
`define APRON_JTAG_RC_RESUME        1
`define APRON_JTAG_RC_STEP          2
`define APRON_JTAG_RC_SET_MASK      3
`define APRON_JTAG_RC_CLEAR         4
`define APRON_JTAG_RC_HALTED        0
`define APRON_JTAG_RC_RUNNING       1
`define APRON_JTAG_RC_STEPPING      2
`define APRON_JTAG_RC_VALID         3
`define APRON_JTAG_RC_STATE_LSB     4
`define APRON_JTAG_RC_CAUSE_LSB     6
`define APRON_JTAG_RC_INDEX_LSB     9
`define APRON_JTAG_RC_MASK_LSB      16
`define APRON_JTAG_RC_STEPS_LSB     24
`define APRON_JTAG_RC_CYCLE_LSB     40

// Handshake words
`define APRON_JTAG_RSP_W            34
`define APRON_JTAG_CMD_W            29
`define APRON_JTAG_STS_W            66
`define APRON_JTAG_STEP_W           16
`define APRON_JTAG_CYCLE_W          32
`define APRON_JTAG_INDEX_W          3

// Command word: {STEP_COUNT[15:0], TRIG_MASK[7:0], CLEAR, SET_MASK, STEP, RESUME, HALT}
`define APRON_JTAG_CMD_HALT         0
`define APRON_JTAG_CMD_RESUME       1
`define APRON_JTAG_CMD_STEP         2
`define APRON_JTAG_CMD_SET_MASK     3
`define APRON_JTAG_CMD_CLEAR        4
`define APRON_JTAG_CMD_MASK_LSB     5
`define APRON_JTAG_CMD_COUNT_LSB    13

// Status word: {HALT_CYCLE[31:0], STEP_REMAINING[15:0], TRIG_MASK[7:0], TRIG_INDEX[2:0],
// CAUSE[2:0], STATE[1:0], stepping, halted}
`define APRON_JTAG_STS_HALTED       0
`define APRON_JTAG_STS_STEPPING     1
`define APRON_JTAG_STS_STATE_LSB    2
`define APRON_JTAG_STS_CAUSE_LSB    4
`define APRON_JTAG_STS_INDEX_LSB    7
`define APRON_JTAG_STS_MASK_LSB     10
`define APRON_JTAG_STS_STEPS_LSB    18
`define APRON_JTAG_STS_CYCLE_LSB    34

// Run-control states and halt causes
`define APRON_JTAG_RC_STATE_W       2
`define APRON_JTAG_RUN              2'd0
`define APRON_JTAG_HALT_WAIT        2'd1
`define APRON_JTAG_HALTED           2'd2
`define APRON_JTAG_RESUME_WAIT      2'd3
`define APRON_JTAG_CAUSE_W          3
`define APRON_JTAG_CAUSE_NONE       3'd0
`define APRON_JTAG_CAUSE_DEBUGGER   3'd1
`define APRON_JTAG_CAUSE_STEP       3'd2
`define APRON_JTAG_CAUSE_TRIGGER    3'd3
`define APRON_JTAG_CAUSE_CORE       3'd4

// AXI4-Lite
`define APRON_JTAG_AXPROT           3'b001
`define APRON_JTAG_WSTRB            4'hF

`endif
