// apron_axi_check register map behind the AXI4-Lite slave's register bus: control, time-outs and
// rule enables with their write lock, sticky bits, rule counters, first-error capture, statistics,
// the cycle counter, error_pulse, trigger, irq and SLVERR decode.
`include "apron_defs.vh"
`include "apron_axi_check_defs.vh"

module apron_axi_check_regs #(
    parameter integer ADDR_W     = 32,
    parameter integer DATA_W     = 64,
    parameter integer ID_W       = 4,
    parameter integer MAX_WRITES = 4,
    parameter integer MAX_READS  = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            reg_wr_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `APRON_ADDR_W-1:0] reg_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                    31:0] reg_wr_data,
    input  wire [                     3:0] reg_wr_strb,
    output wire                            reg_wr_err,
    input  wire                            reg_rd_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `APRON_ADDR_W-1:0] reg_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [                    31:0] reg_rd_data,
    output wire                            reg_rd_err,
    input  wire [   `APRON_AXC_RULE_W-1:0] rules,
    input  wire                            overflow_on_aw,
    input  wire                            cap_aresetn,
    input  wire [                ID_W-1:0] aw_id,
    input  wire [              ADDR_W-1:0] aw_addr,
    input  wire [                ID_W-1:0] w_id,
    input  wire [              ADDR_W-1:0] w_addr,
    input  wire [   `APRON_AXC_BEAT_W-1:0] w_beat,
    input  wire [                ID_W-1:0] b_id,
    input  wire [              ADDR_W-1:0] b_addr,
    input  wire [                ID_W-1:0] ar_id,
    input  wire [              ADDR_W-1:0] ar_addr,
    input  wire [                ID_W-1:0] r_id,
    input  wire [              ADDR_W-1:0] r_addr,
    input  wire [   `APRON_AXC_BEAT_W-1:0] r_beat,
    input  wire [                ID_W-1:0] wto_id,
    input  wire [              ADDR_W-1:0] wto_addr,
    input  wire [                ID_W-1:0] rto_id,
    input  wire [              ADDR_W-1:0] rto_addr,
    input  wire                            w_paused,
    input  wire                            r_paused,
    input  wire                            w_sync_wait,
    input  wire                            r_sync_wait,
    input  wire [  `APRON_AXC_TRACK_W-1:0] w_tracked,
    input  wire [  `APRON_AXC_TRACK_W-1:0] r_tracked,
    input  wire [                    31:0] w_completed,
    input  wire [                    63:0] w_lat_sum,
    input  wire [    `APRON_AXC_AGE_W-1:0] w_lat_max,
    input  wire [  `APRON_AXC_TRACK_W-1:0] w_high_water,
    input  wire [                    31:0] r_completed,
    input  wire [                    63:0] r_lat_sum,
    input  wire [    `APRON_AXC_AGE_W-1:0] r_lat_max,
    input  wire [  `APRON_AXC_TRACK_W-1:0] r_high_water,
    output wire [`APRON_AXC_TIMEOUT_W-1:0] ready_timeout,
    output wire [`APRON_AXC_TIMEOUT_W-1:0] resp_timeout,
    output wire                            clear_stats,
    output wire                            error_pulse,
    output wire                            trigger,
    output wire                            irq
);

  localparam integer RULE_W = `APRON_AXC_RULE_W;
  localparam integer RULE_HI_W = RULE_W - 32;
  localparam integer RULE_IDX_W = `APRON_AXC_RULE_IDX_W;
  localparam integer CHAN_W = `APRON_AXC_CHAN_W;
  localparam integer BEAT_W = `APRON_AXC_BEAT_W;
  localparam integer TO_W = `APRON_AXC_TIMEOUT_W;
  localparam integer AGE_W = `APRON_AXC_AGE_W;
  localparam integer CW = `APRON_AXC_TRACK_W;
  localparam integer COUNT_W = `APRON_AXC_COUNT_W;
  localparam integer WORD_W = `APRON_AXC_COUNT_WORD_W;
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_SAT = {COUNT_W{1'b1}};
  localparam [63:0] TIME_ONE = 64'd1;
  localparam [31:0] RULE_EN_LO_RESET = `APRON_AXC_RULE_EN_LO_RESET;
  localparam [31:0] RULE_EN_HI_RESET = `APRON_AXC_RULE_EN_HI_RESET;
  localparam [63:0] RULE_EN_RESET_WORDS = {RULE_EN_HI_RESET, RULE_EN_LO_RESET};
  localparam [RULE_W-1:0] RULE_EN_RESET = RULE_EN_RESET_WORDS[RULE_W-1:0];
  localparam [31:0] CTRL_RESET = `APRON_AXC_CTRL_RESET;
  localparam [WORD_W:0] RULE_COUNT_WIDE = RULE_W[WORD_W:0];
  // The parameter word of PARAM; bits not named are zero.
  localparam [31:0] PARAM_ADDR64 = (ADDR_W == 64) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_DATA = (DATA_W == 128) ? 32'd2 : (DATA_W == 64) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_ID_W = ID_W;
  localparam [31:0] PARAM_WRITES = MAX_WRITES;
  localparam [31:0] PARAM_READS = MAX_READS;
  localparam [31:0] PARAM_RULES = RULE_W;
  localparam [31:0] PARAM_WORD = (PARAM_ADDR64 << `APRON_AXC_PARAM_ADDR64)
                               | (PARAM_DATA << `APRON_AXC_PARAM_DATA_LSB)
                               | (PARAM_ID_W << `APRON_AXC_PARAM_ID_W_LSB)
                               | (PARAM_WRITES << `APRON_AXC_PARAM_WRITES_LSB)
                               | (PARAM_READS << `APRON_AXC_PARAM_READS_LSB)
                               | (PARAM_RULES << `APRON_AXC_PARAM_RULES_LSB);
  // Info sources of the capture.
  localparam [2:0] SRC_AW = 3'd0;
  localparam [2:0] SRC_W = 3'd1;
  localparam [2:0] SRC_B = 3'd2;
  localparam [2:0] SRC_AR = 3'd3;
  localparam [2:0] SRC_R = 3'd4;
  localparam [2:0] SRC_WTO = 3'd5;
  localparam [2:0] SRC_RTO = 3'd6;

  // ---------------------------------------------------------------- addresses
  wire [`APRON_ADDR_W-1:0] wr_word_addr;
  wire [`APRON_ADDR_W-1:0] rd_word_addr;
  wire [             31:0] byte_mask;
  wire                     rd_in_counts;
  wire [       WORD_W-1:0] rd_count_index;

  assign wr_word_addr = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign rd_word_addr = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign byte_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };
  assign rd_count_index = reg_rd_addr[`APRON_AXC_COUNT_WORD_LSB+:WORD_W];
  assign rd_in_counts = (reg_rd_addr[`APRON_ADDR_W-1:`APRON_AXC_COUNT_BLOCK_LSB]
                         == `APRON_AXC_COUNT_BLOCK)
                     && ({1'b0, rd_count_index} < RULE_COUNT_WIDE);

  // ---------------------------------------------------------------- state
  reg                  enable_reg;
  reg                  enable_next;
  reg [      TO_W-1:0] ready_timeout_reg;
  reg [      TO_W-1:0] ready_timeout_next;
  reg [      TO_W-1:0] resp_timeout_reg;
  reg [      TO_W-1:0] resp_timeout_next;
  reg                  irq_enable_reg;
  reg                  irq_enable_next;
  reg                  irq_status_reg;
  reg                  irq_status_next;
  reg [    RULE_W-1:0] rule_en_reg;
  reg [    RULE_W-1:0] rule_en_next;
  reg [    RULE_W-1:0] sticky_reg;
  reg [    RULE_W-1:0] sticky_next;
  reg                  error_pulse_reg;
  reg                  trigger_reg;
  reg                  irq_reg;
  reg [          63:0] cycle_reg;
  reg                  cap_valid_reg;
  reg                  cap_valid_next;
  reg [          63:0] cap_cycle_reg;
  reg [          63:0] cap_cycle_next;
  reg [    ADDR_W-1:0] cap_addr_reg;
  reg [    ADDR_W-1:0] cap_addr_next;
  reg [RULE_IDX_W-1:0] cap_rule_reg;
  reg [RULE_IDX_W-1:0] cap_rule_next;
  reg [    CHAN_W-1:0] cap_chan_reg;
  reg [    CHAN_W-1:0] cap_chan_next;
  reg [      ID_W-1:0] cap_id_reg;
  reg [      ID_W-1:0] cap_id_next;
  reg [    BEAT_W-1:0] cap_beat_reg;
  reg [    BEAT_W-1:0] cap_beat_next;
  reg [    RULE_W-1:0] cap_rules_reg;
  reg [    RULE_W-1:0] cap_rules_next;
  reg [          31:0] snap_cap_cycle_reg;
  reg [          31:0] snap_cap_cycle_next;
  reg [          31:0] snap_cap_addr_reg;
  reg [          31:0] snap_cap_addr_next;
  reg [          31:0] snap_cycle_reg;
  reg [          31:0] snap_cycle_next;
  reg [          31:0] snap_w_sum_reg;
  reg [          31:0] snap_w_sum_next;
  reg [          31:0] snap_r_sum_reg;
  reg [          31:0] snap_r_sum_next;

  // ---------------------------------------------------------------- write decode
  // CTRL, IRQ_ENABLE and the W1C registers always take a write; the configuration registers
  // only while checking is disabled. Every other address answers SLVERR, no side effect.
  reg                  wr_allowed;

  always @* begin
    case (wr_word_addr)
      `APRON_AXC_REG_CTRL:          wr_allowed = 1'b1;
      `APRON_AXC_REG_IRQ_ENABLE:    wr_allowed = 1'b1;
      `APRON_AXC_REG_IRQ_STATUS:    wr_allowed = 1'b1;
      `APRON_AXC_REG_STICKY_LO:     wr_allowed = 1'b1;
      `APRON_AXC_REG_STICKY_HI:     wr_allowed = 1'b1;
      `APRON_AXC_REG_READY_TIMEOUT: wr_allowed = !enable_reg;
      `APRON_AXC_REG_RESP_TIMEOUT:  wr_allowed = !enable_reg;
      `APRON_AXC_REG_RULE_EN_LO:    wr_allowed = !enable_reg;
      `APRON_AXC_REG_RULE_EN_HI:    wr_allowed = !enable_reg;
      default:                      wr_allowed = 1'b0;
    endcase
  end

  wire        wr_ok;
  wire [31:0] wr_bits;

  assign reg_wr_err = !wr_allowed;
  assign wr_ok      = reg_wr_en && wr_allowed;
  assign wr_bits    = reg_wr_data & byte_mask;

  wire wr_ctrl;
  wire clear_capture;
  wire clear_counters;
  wire irq_clear;
  wire [RULE_W-1:0] sticky_clear;

  assign wr_ctrl = wr_ok && (wr_word_addr == `APRON_AXC_REG_CTRL);
  // Strobes and clears act in the write cycle.
  assign clear_capture = wr_ctrl && wr_bits[`APRON_AXC_CTRL_CLEAR_CAP];
  assign clear_counters = wr_ctrl && wr_bits[`APRON_AXC_CTRL_CLEAR_CNT];
  assign clear_stats = wr_ctrl && wr_bits[`APRON_AXC_CTRL_CLEAR_STATS];
  assign irq_clear = wr_ok && (wr_word_addr == `APRON_AXC_REG_IRQ_STATUS)
                  && wr_bits[`APRON_AXC_IRQ_ERROR];
  assign sticky_clear = {
    (wr_ok && (wr_word_addr == `APRON_AXC_REG_STICKY_HI)) ? wr_bits[RULE_HI_W-1:0]
                                                         : {RULE_HI_W{1'b0}},
    (wr_ok && (wr_word_addr == `APRON_AXC_REG_STICKY_LO)) ? wr_bits : 32'd0
  };

  always @* begin
    enable_next        = enable_reg;
    ready_timeout_next = ready_timeout_reg;
    resp_timeout_next  = resp_timeout_reg;
    irq_enable_next    = irq_enable_reg;
    rule_en_next       = rule_en_reg;
    if (wr_ctrl && reg_wr_strb[0]) begin
      enable_next = reg_wr_data[`APRON_AXC_CTRL_ENABLE];
    end
    if (wr_ok && (wr_word_addr == `APRON_AXC_REG_READY_TIMEOUT)) begin
      ready_timeout_next = (ready_timeout_reg & ~byte_mask[TO_W-1:0]) | wr_bits[TO_W-1:0];
    end
    if (wr_ok && (wr_word_addr == `APRON_AXC_REG_RESP_TIMEOUT)) begin
      resp_timeout_next = (resp_timeout_reg & ~byte_mask[TO_W-1:0]) | wr_bits[TO_W-1:0];
    end
    if (wr_ok && (wr_word_addr == `APRON_AXC_REG_IRQ_ENABLE) && reg_wr_strb[0]) begin
      irq_enable_next = reg_wr_data[`APRON_AXC_IRQ_ERROR];
    end
    if (wr_ok && (wr_word_addr == `APRON_AXC_REG_RULE_EN_LO)) begin
      rule_en_next[31:0] = (rule_en_reg[31:0] & ~byte_mask) | wr_bits;
    end
    if (wr_ok && (wr_word_addr == `APRON_AXC_REG_RULE_EN_HI)) begin
      rule_en_next[RULE_W-1:32] = (rule_en_reg[RULE_W-1:32] & ~byte_mask[RULE_HI_W-1:0])
                                | wr_bits[RULE_HI_W-1:0];
    end
  end

  assign ready_timeout = ready_timeout_reg;
  assign resp_timeout  = resp_timeout_reg;

  // ---------------------------------------------------------------- reporting
  wire [RULE_W-1:0] enabled_errors;
  wire              any_error;
  wire              capture_now;

  assign enabled_errors = rules & rule_en_reg & {RULE_W{enable_reg}};
  assign any_error      = (enabled_errors != {RULE_W{1'b0}});
  assign capture_now    = any_error && !cap_valid_reg && !clear_capture;

  // The lowest code is captured; its info source follows from the code.
  reg     [RULE_IDX_W-1:0] low_rule;
  reg     [           2:0] low_src;
  integer                  rule;

  always @* begin
    low_rule = {RULE_IDX_W{1'b0}};
    low_src  = SRC_AW;
    for (rule = RULE_W - 1; rule >= 0; rule = rule - 1) begin
      if (enabled_errors[rule]) begin
        low_rule = rule[RULE_IDX_W-1:0];
        if (rule < `APRON_AXC_R_AW_ADDR) begin
          // The per-channel rules: code = base + channel.
          case (rule % `APRON_AXC_NUM_CH)
            0:       low_src = SRC_AW;
            1:       low_src = SRC_W;
            2:       low_src = SRC_B;
            3:       low_src = SRC_AR;
            default: low_src = SRC_R;
          endcase
        end else if (rule < `APRON_AXC_R_AR_ADDR) begin
          low_src = SRC_AW;
        end else if (rule < `APRON_AXC_R_W_LAST_LEAD) begin
          low_src = SRC_AR;
        end else if (rule == `APRON_AXC_R_W_LAST_LEAD) begin
          low_src = SRC_AW;
        end else if (rule < `APRON_AXC_R_B_NO_WRITE) begin
          low_src = SRC_W;
        end else if (rule < `APRON_AXC_R_R_NO_READ) begin
          low_src = SRC_B;
        end else if (rule < `APRON_AXC_R_W_OVERFLOW) begin
          low_src = SRC_R;
        end else if (rule == `APRON_AXC_R_W_OVERFLOW) begin
          low_src = overflow_on_aw ? SRC_AW : SRC_W;
        end else if (rule == `APRON_AXC_R_R_OVERFLOW) begin
          low_src = SRC_AR;
        end else if (rule == `APRON_AXC_R_W_RESP_TIMEOUT) begin
          low_src = SRC_WTO;
        end else begin
          low_src = SRC_RTO;
        end
      end
    end
  end

  reg [CHAN_W-1:0] src_chan;
  reg [  ID_W-1:0] src_id;
  reg [ADDR_W-1:0] src_addr;
  reg [BEAT_W-1:0] src_beat;

  always @* begin
    src_beat = {BEAT_W{1'b0}};
    case (low_src)
      SRC_AW: begin
        src_chan = `APRON_AXC_CH_AW;
        src_id   = aw_id;
        src_addr = aw_addr;
      end
      SRC_W: begin
        src_chan = `APRON_AXC_CH_W;
        src_id   = w_id;
        src_addr = w_addr;
        src_beat = w_beat;
      end
      SRC_B: begin
        src_chan = `APRON_AXC_CH_B;
        src_id   = b_id;
        src_addr = b_addr;
      end
      SRC_AR: begin
        src_chan = `APRON_AXC_CH_AR;
        src_id   = ar_id;
        src_addr = ar_addr;
      end
      SRC_R: begin
        src_chan = `APRON_AXC_CH_R;
        src_id   = r_id;
        src_addr = r_addr;
        src_beat = r_beat;
      end
      SRC_WTO: begin
        src_chan = `APRON_AXC_CH_B;
        src_id   = wto_id;
        src_addr = wto_addr;
      end
      default: begin
        src_chan = `APRON_AXC_CH_R;
        src_id   = rto_id;
        src_addr = rto_addr;
      end
    endcase
  end

  // The capture holds until CLEAR_CAPTURE, which zeroes it and wins over an error in its own
  // cycle. Every sticky and interrupt bit wins over its own clear.
  always @* begin
    cap_valid_next = cap_valid_reg;
    cap_cycle_next = cap_cycle_reg;
    cap_addr_next  = cap_addr_reg;
    cap_rule_next  = cap_rule_reg;
    cap_chan_next  = cap_chan_reg;
    cap_id_next    = cap_id_reg;
    cap_beat_next  = cap_beat_reg;
    cap_rules_next = cap_rules_reg;
    if (clear_capture) begin
      cap_valid_next = 1'b0;
      cap_cycle_next = 64'd0;
      cap_addr_next  = {ADDR_W{1'b0}};
      cap_rule_next  = {RULE_IDX_W{1'b0}};
      cap_chan_next  = {CHAN_W{1'b0}};
      cap_id_next    = {ID_W{1'b0}};
      cap_beat_next  = {BEAT_W{1'b0}};
      cap_rules_next = {RULE_W{1'b0}};
    end else if (capture_now) begin
      cap_valid_next = 1'b1;
      cap_cycle_next = cycle_reg;
      cap_addr_next  = src_addr;
      cap_rule_next  = low_rule;
      cap_chan_next  = src_chan;
      cap_id_next    = src_id;
      cap_beat_next  = src_beat;
      cap_rules_next = enabled_errors;
    end
    sticky_next     = (sticky_reg & ~sticky_clear) | enabled_errors;
    irq_status_next = (irq_status_reg && !irq_clear) || any_error;
  end

  // ---------------------------------------------------------------- rule counters
  wire [RULE_W*COUNT_W-1:0] rule_counts;

  genvar index;
  generate
    for (index = 0; index < RULE_W; index = index + 1) begin : g_count
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] count_next;

      // An error in the cycle of CLEAR_COUNTERS is counted after the clear.
      always @* begin
        count_next = clear_counters ? {COUNT_W{1'b0}} : count_reg;
        if (enabled_errors[index] && (count_next != COUNT_SAT)) begin
          count_next = count_next + COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else begin
          count_reg <= count_next;
        end
      end

      assign rule_counts[index*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

  // ---------------------------------------------------------------- snapshots
  // Reading a low half stores the live high half, so a following read of the high half
  // returns the value coherent with the low half already read.
  wire [31:0] cap_addr_hi;

  generate
    if (ADDR_W == 64) begin : g_addr_wide
      assign cap_addr_hi = cap_addr_reg[ADDR_W-1:32];
    end else begin : g_addr_narrow
      assign cap_addr_hi = 32'd0;
    end
  endgenerate

  always @* begin
    snap_cap_cycle_next = snap_cap_cycle_reg;
    snap_cap_addr_next  = snap_cap_addr_reg;
    snap_cycle_next     = snap_cycle_reg;
    snap_w_sum_next     = snap_w_sum_reg;
    snap_r_sum_next     = snap_r_sum_reg;
    if (reg_rd_en) begin
      case (rd_word_addr)
        `APRON_AXC_REG_CAP_CYCLE_LO: snap_cap_cycle_next = cap_cycle_reg[63:32];
        `APRON_AXC_REG_CAP_ADDR_LO:  snap_cap_addr_next = cap_addr_hi;
        `APRON_AXC_REG_CYCLE_LO:     snap_cycle_next = cycle_reg[63:32];
        `APRON_AXC_REG_W_LAT_SUM_LO: snap_w_sum_next = w_lat_sum[63:32];
        `APRON_AXC_REG_R_LAT_SUM_LO: snap_r_sum_next = r_lat_sum[63:32];
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- read decode
  // Bits not named by a field read 0.
  reg     [31:0] status_word;
  reg     [31:0] cap_info_word;
  reg     [31:0] count_word;
  reg            rd_unmapped;
  integer        word;

  always @* begin
    status_word = 32'd0;
    status_word[`APRON_AXC_STATUS_W_PAUSED] = w_paused;
    status_word[`APRON_AXC_STATUS_R_PAUSED] = r_paused;
    status_word[`APRON_AXC_STATUS_CAP_VALID] = cap_valid_reg;
    status_word[`APRON_AXC_STATUS_PORT_RESET] = !cap_aresetn;
    status_word[`APRON_AXC_STATUS_W_SYNC] = w_sync_wait;
    status_word[`APRON_AXC_STATUS_R_SYNC] = r_sync_wait;
    status_word[`APRON_AXC_STATUS_W_TRK_LSB+:CW] = w_tracked;
    status_word[`APRON_AXC_STATUS_R_TRK_LSB+:CW] = r_tracked;

    cap_info_word = 32'd0;
    cap_info_word[`APRON_AXC_INFO_RULE_LSB+:RULE_IDX_W] = cap_rule_reg;
    cap_info_word[`APRON_AXC_INFO_CHAN_LSB+:CHAN_W] = cap_chan_reg;
    cap_info_word[`APRON_AXC_INFO_ID_LSB+:ID_W] = cap_id_reg;
    cap_info_word[`APRON_AXC_INFO_VALID] = cap_valid_reg;

    count_word = 32'd0;
    for (word = 0; word < RULE_W; word = word + 1) begin
      if (rd_count_index == word[WORD_W-1:0]) begin
        count_word = rule_counts[word*COUNT_W+:COUNT_W];
      end
    end
  end

  always @* begin
    reg_rd_data = 32'd0;
    rd_unmapped = 1'b0;
    case (rd_word_addr)
      `APRON_AXC_REG_ID: reg_rd_data = `APRON_AXC_ID_VALUE;
      `APRON_AXC_REG_VERSION: reg_rd_data = `APRON_AXC_VERSION_VALUE;
      `APRON_AXC_REG_PARAM: reg_rd_data = PARAM_WORD;
      `APRON_AXC_REG_CTRL: reg_rd_data = {31'd0, enable_reg};
      `APRON_AXC_REG_STATUS: reg_rd_data = status_word;
      `APRON_AXC_REG_READY_TIMEOUT: reg_rd_data = {{(32 - TO_W) {1'b0}}, ready_timeout_reg};
      `APRON_AXC_REG_RESP_TIMEOUT: reg_rd_data = {{(32 - TO_W) {1'b0}}, resp_timeout_reg};
      `APRON_AXC_REG_IRQ_ENABLE: reg_rd_data = {31'd0, irq_enable_reg};
      `APRON_AXC_REG_IRQ_STATUS: reg_rd_data = {31'd0, irq_status_reg};
      `APRON_AXC_REG_RULE_EN_LO: reg_rd_data = rule_en_reg[31:0];
      `APRON_AXC_REG_RULE_EN_HI: reg_rd_data = {{(64 - RULE_W) {1'b0}}, rule_en_reg[RULE_W-1:32]};
      `APRON_AXC_REG_STICKY_LO: reg_rd_data = sticky_reg[31:0];
      `APRON_AXC_REG_STICKY_HI: reg_rd_data = {{(64 - RULE_W) {1'b0}}, sticky_reg[RULE_W-1:32]};
      `APRON_AXC_REG_CAP_CYCLE_LO: reg_rd_data = cap_cycle_reg[31:0];
      `APRON_AXC_REG_CAP_CYCLE_HI: reg_rd_data = snap_cap_cycle_reg;
      `APRON_AXC_REG_CAP_ADDR_LO: reg_rd_data = cap_addr_reg[31:0];
      `APRON_AXC_REG_CAP_ADDR_HI: reg_rd_data = snap_cap_addr_reg;
      `APRON_AXC_REG_CAP_INFO: reg_rd_data = cap_info_word;
      `APRON_AXC_REG_CAP_BEAT: reg_rd_data = {{(32 - BEAT_W) {1'b0}}, cap_beat_reg};
      `APRON_AXC_REG_CAP_RULES_LO: reg_rd_data = cap_rules_reg[31:0];
      `APRON_AXC_REG_CAP_RULES_HI:
      reg_rd_data = {{(64 - RULE_W) {1'b0}}, cap_rules_reg[RULE_W-1:32]};
      `APRON_AXC_REG_CYCLE_LO: reg_rd_data = cycle_reg[31:0];
      `APRON_AXC_REG_CYCLE_HI: reg_rd_data = snap_cycle_reg;
      `APRON_AXC_REG_W_COMPLETED: reg_rd_data = w_completed;
      `APRON_AXC_REG_W_LAT_MAX: reg_rd_data = {{(32 - AGE_W) {1'b0}}, w_lat_max};
      `APRON_AXC_REG_W_LAT_SUM_LO: reg_rd_data = w_lat_sum[31:0];
      `APRON_AXC_REG_W_LAT_SUM_HI: reg_rd_data = snap_w_sum_reg;
      `APRON_AXC_REG_W_HIGH_WATER: reg_rd_data = {{(32 - CW) {1'b0}}, w_high_water};
      `APRON_AXC_REG_R_COMPLETED: reg_rd_data = r_completed;
      `APRON_AXC_REG_R_LAT_MAX: reg_rd_data = {{(32 - AGE_W) {1'b0}}, r_lat_max};
      `APRON_AXC_REG_R_LAT_SUM_LO: reg_rd_data = r_lat_sum[31:0];
      `APRON_AXC_REG_R_LAT_SUM_HI: reg_rd_data = snap_r_sum_reg;
      `APRON_AXC_REG_R_HIGH_WATER: reg_rd_data = {{(32 - CW) {1'b0}}, r_high_water};
      default: begin
        if (rd_in_counts) begin
          reg_rd_data = count_word;
        end else begin
          rd_unmapped = 1'b1;
        end
      end
    endcase
  end

  assign reg_rd_err  = rd_unmapped;
  assign error_pulse = error_pulse_reg;
  assign trigger     = trigger_reg;
  assign irq         = irq_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg         <= CTRL_RESET[`APRON_AXC_CTRL_ENABLE];
      ready_timeout_reg  <= {TO_W{1'b0}};
      resp_timeout_reg   <= {TO_W{1'b0}};
      irq_enable_reg     <= 1'b0;
      irq_status_reg     <= 1'b0;
      rule_en_reg        <= RULE_EN_RESET;
      sticky_reg         <= {RULE_W{1'b0}};
      error_pulse_reg    <= 1'b0;
      trigger_reg        <= 1'b0;
      irq_reg            <= 1'b0;
      cycle_reg          <= 64'd0;
      cap_valid_reg      <= 1'b0;
      cap_cycle_reg      <= 64'd0;
      cap_addr_reg       <= {ADDR_W{1'b0}};
      cap_rule_reg       <= {RULE_IDX_W{1'b0}};
      cap_chan_reg       <= {CHAN_W{1'b0}};
      cap_id_reg         <= {ID_W{1'b0}};
      cap_beat_reg       <= {BEAT_W{1'b0}};
      cap_rules_reg      <= {RULE_W{1'b0}};
      snap_cap_cycle_reg <= 32'd0;
      snap_cap_addr_reg  <= 32'd0;
      snap_cycle_reg     <= 32'd0;
      snap_w_sum_reg     <= 32'd0;
      snap_r_sum_reg     <= 32'd0;
    end else begin
      enable_reg         <= enable_next;
      ready_timeout_reg  <= ready_timeout_next;
      resp_timeout_reg   <= resp_timeout_next;
      irq_enable_reg     <= irq_enable_next;
      irq_status_reg     <= irq_status_next;
      rule_en_reg        <= rule_en_next;
      sticky_reg         <= sticky_next;
      error_pulse_reg    <= any_error;
      trigger_reg        <= capture_now;
      irq_reg            <= irq_status_reg && irq_enable_reg;
      cycle_reg          <= cycle_reg + TIME_ONE;
      cap_valid_reg      <= cap_valid_next;
      cap_cycle_reg      <= cap_cycle_next;
      cap_addr_reg       <= cap_addr_next;
      cap_rule_reg       <= cap_rule_next;
      cap_chan_reg       <= cap_chan_next;
      cap_id_reg         <= cap_id_next;
      cap_beat_reg       <= cap_beat_next;
      cap_rules_reg      <= cap_rules_next;
      snap_cap_cycle_reg <= snap_cap_cycle_next;
      snap_cap_addr_reg  <= snap_cap_addr_next;
      snap_cycle_reg     <= snap_cycle_next;
      snap_w_sum_reg     <= snap_w_sum_next;
      snap_r_sum_reg     <= snap_r_sum_next;
    end
  end

endmodule
