// apron_axi_check definitions: rule codes, channels, AXI4 encodings, widths, register offsets,
// fields and reset values. The values are those of doc/axi_check.rst.
`ifndef APRON_AXI_CHECK_DEFS_VH
`define APRON_AXI_CHECK_DEFS_VH

// Parameter limits
`define APRON_AXC_MAX_ID_W          8
`define APRON_AXC_MAX_TRACK         16

// Widths
`define APRON_AXC_RULE_W            49
`define APRON_AXC_RULE_IDX_W        6
`define APRON_AXC_CHAN_W            3
`define APRON_AXC_BEAT_W            9
`define APRON_AXC_AGE_W             16
`define APRON_AXC_TIMEOUT_W         16
`define APRON_AXC_COUNT_W           32
`define APRON_AXC_TRACK_W           5
`define APRON_AXC_PEND_W            8
`define APRON_AXC_QUIET_W           16
`define APRON_AXC_LANE_ADDR_W       8
`define APRON_AXC_BEAT_MAX          9'd511
`define APRON_AXC_AGE_MAX           16'hFFFF
// Quiet run of the sync wait with the response time-outs off (RESP_TIMEOUT 0)
`define APRON_AXC_QUIET_DEFAULT     16'd256

// Channels (capture CHANNEL field and the index x of the per-channel rules)
`define APRON_AXC_CH_AW             3'd0
`define APRON_AXC_CH_W              3'd1
`define APRON_AXC_CH_B              3'd2
`define APRON_AXC_CH_AR             3'd3
`define APRON_AXC_CH_R              3'd4
`define APRON_AXC_NUM_CH            5

// Rule codes: bit positions of the rule vector and the capture priority (lowest first)
`define APRON_AXC_R_RESET_VALID     0
`define APRON_AXC_R_VALID_DROP      5
`define APRON_AXC_R_PAYLOAD         10
`define APRON_AXC_R_READY_TIMEOUT   15
`define APRON_AXC_R_AW_ADDR         20
`define APRON_AXC_R_AR_ADDR         28
`define APRON_AXC_NUM_ADDR_RULES    8
`define APRON_AXC_R_W_LAST_LEAD     36
`define APRON_AXC_R_W_NO_BURST      37
`define APRON_AXC_R_W_LAST          38
`define APRON_AXC_R_W_STRB          39
`define APRON_AXC_R_B_NO_WRITE      40
`define APRON_AXC_R_B_EXOKAY        41
`define APRON_AXC_R_R_NO_READ       42
`define APRON_AXC_R_R_LAST          43
`define APRON_AXC_R_R_EXOKAY        44
`define APRON_AXC_R_W_OVERFLOW      45
`define APRON_AXC_R_R_OVERFLOW      46
`define APRON_AXC_R_W_RESP_TIMEOUT  47
`define APRON_AXC_R_R_RESP_TIMEOUT  48

// Address rules inside a direction's set (offsets from APRON_AXC_R_AW_ADDR / _AR_ADDR)
`define APRON_AXC_A_BURST_RESERVED  0
`define APRON_AXC_A_WRAP_LEN        1
`define APRON_AXC_A_WRAP_ALIGN      2
`define APRON_AXC_A_FIXED_LEN       3
`define APRON_AXC_A_SIZE_WIDE       4
`define APRON_AXC_A_CROSS_4K        5
`define APRON_AXC_A_EXCL            6
`define APRON_AXC_A_CACHE_RESERVED  7

// AXI4 encodings
`define APRON_AXC_BURST_FIXED       2'b00
`define APRON_AXC_BURST_INCR        2'b01
`define APRON_AXC_BURST_WRAP        2'b10
`define APRON_AXC_BURST_RESERVED    2'b11
`define APRON_AXC_RESP_EXOKAY       2'b01

// Register offsets (byte addresses in the 4 KiB window)
`define APRON_AXC_REG_ID            12'h000
`define APRON_AXC_REG_VERSION       12'h004
`define APRON_AXC_REG_PARAM         12'h008
`define APRON_AXC_REG_CTRL          12'h010
`define APRON_AXC_REG_STATUS        12'h014
`define APRON_AXC_REG_READY_TIMEOUT 12'h018
`define APRON_AXC_REG_RESP_TIMEOUT  12'h01C
`define APRON_AXC_REG_IRQ_ENABLE    12'h020
`define APRON_AXC_REG_IRQ_STATUS    12'h024
`define APRON_AXC_REG_RULE_EN_LO    12'h028
`define APRON_AXC_REG_RULE_EN_HI    12'h02C
`define APRON_AXC_REG_STICKY_LO     12'h030
`define APRON_AXC_REG_STICKY_HI     12'h034
`define APRON_AXC_REG_CAP_CYCLE_LO  12'h040
`define APRON_AXC_REG_CAP_CYCLE_HI  12'h044
`define APRON_AXC_REG_CAP_ADDR_LO   12'h048
`define APRON_AXC_REG_CAP_ADDR_HI   12'h04C
`define APRON_AXC_REG_CAP_INFO      12'h050
`define APRON_AXC_REG_CAP_BEAT      12'h054
`define APRON_AXC_REG_CAP_RULES_LO  12'h058
`define APRON_AXC_REG_CAP_RULES_HI  12'h05C
`define APRON_AXC_REG_CYCLE_LO      12'h060
`define APRON_AXC_REG_CYCLE_HI      12'h064
`define APRON_AXC_REG_W_COMPLETED   12'h080
`define APRON_AXC_REG_W_LAT_MAX     12'h084
`define APRON_AXC_REG_W_LAT_SUM_LO  12'h088
`define APRON_AXC_REG_W_LAT_SUM_HI  12'h08C
`define APRON_AXC_REG_W_HIGH_WATER  12'h090
`define APRON_AXC_REG_R_COMPLETED   12'h0A0
`define APRON_AXC_REG_R_LAT_MAX     12'h0A4
`define APRON_AXC_REG_R_LAT_SUM_LO  12'h0A8
`define APRON_AXC_REG_R_LAT_SUM_HI  12'h0AC
`define APRON_AXC_REG_R_HIGH_WATER  12'h0B0
// Rule counters: 0x100 + 4 x rule code; the address splits into block [11:8] and word [7:2]
`define APRON_AXC_COUNT_BLOCK       4'h1
`define APRON_AXC_COUNT_BLOCK_LSB   8
`define APRON_AXC_COUNT_WORD_LSB    2
`define APRON_AXC_COUNT_WORD_W      6

// Register values and fields
`define APRON_AXC_ID_VALUE          32'h41504143
`define APRON_AXC_VERSION_VALUE     32'h00010000
`define APRON_AXC_PARAM_ADDR64      0
`define APRON_AXC_PARAM_DATA_LSB    1
`define APRON_AXC_PARAM_ID_W_LSB    4
`define APRON_AXC_PARAM_WRITES_LSB  8
`define APRON_AXC_PARAM_READS_LSB   16
`define APRON_AXC_PARAM_RULES_LSB   24
`define APRON_AXC_CTRL_ENABLE       0
`define APRON_AXC_CTRL_CLEAR_CAP    1
`define APRON_AXC_CTRL_CLEAR_CNT    2
`define APRON_AXC_CTRL_CLEAR_STATS  3
`define APRON_AXC_CTRL_RESET        32'h00000001
`define APRON_AXC_STATUS_W_PAUSED   0
`define APRON_AXC_STATUS_R_PAUSED   1
`define APRON_AXC_STATUS_CAP_VALID  2
`define APRON_AXC_STATUS_PORT_RESET 3
`define APRON_AXC_STATUS_W_SYNC     4
`define APRON_AXC_STATUS_R_SYNC     5
`define APRON_AXC_STATUS_W_TRK_LSB  8
`define APRON_AXC_STATUS_R_TRK_LSB  16
`define APRON_AXC_IRQ_ERROR         0
`define APRON_AXC_RULE_EN_LO_RESET  32'hFFFFFFFF
`define APRON_AXC_RULE_EN_HI_RESET  32'h0001FFFF
`define APRON_AXC_INFO_RULE_LSB     0
`define APRON_AXC_INFO_CHAN_LSB     8
`define APRON_AXC_INFO_ID_LSB       16
`define APRON_AXC_INFO_VALID        31

`endif
