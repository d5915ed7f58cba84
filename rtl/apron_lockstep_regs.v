// apron_lockstep register map behind the AXI4-Lite slave's register bus: arming, line-full,
// the self-test, sticky bits, counters, first-divergence capture, interrupt, the error pair
// and the registered outputs, with the SLVERR decode.
`include "apron_defs.vh"
`include "apron_lockstep_defs.vh"

module apron_lockstep_regs #(
    parameter integer XLEN    = 32,
    parameter integer EPOCH_W = 1,
    parameter integer SKEW    = 2,
    parameter integer AUX_W   = 32
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          reg_wr_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `APRON_ADDR_W-1:0] reg_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  31:0] reg_wr_data,
    input  wire [                   3:0] reg_wr_strb,
    output wire                          reg_wr_err,
    input  wire                          reg_rd_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `APRON_ADDR_W-1:0] reg_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [                  31:0] reg_rd_data,
    output wire                          reg_rd_err,
    input  wire [`APRON_LS_BUNDLE_W-1:0] pri_cap,
    input  wire [`APRON_LS_BUNDLE_W-1:0] shd_cap,
    input  wire [  `APRON_LS_GROUPS-1:0] mismatch,
    output wire [  `APRON_LS_GROUPS-1:0] group_en,
    output wire                          active,
    output wire                          inject_valid,
    output wire [ `APRON_LS_GROUP_W-1:0] inject_group,
    output wire [  `APRON_LS_GROUPS-1:0] mismatch_pulse,
    output wire [                   1:0] lockstep_err,
    output wire                          irq,
    output wire                          trigger
);

  localparam integer GROUPS = `APRON_LS_GROUPS;
  localparam integer GROUP_W = `APRON_LS_GROUP_W;
  localparam integer STATE_W = `APRON_LS_STATE_W;
  localparam integer IRQ_W = `APRON_LS_IRQ_W;
  localparam integer BUNDLE_W = `APRON_LS_BUNDLE_W;
  localparam integer WORDS = `APRON_LS_BUNDLE_WORDS;
  localparam integer COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_SAT = {COUNT_W{1'b1}};
  localparam [63:0] TIME_ONE = 64'd1;
  localparam [STATE_W-1:0] STATE_OFF = `APRON_LS_STATE_OFF;
  localparam [STATE_W-1:0] STATE_WAIT = `APRON_LS_STATE_WAIT;
  localparam [STATE_W-1:0] STATE_ARMED = `APRON_LS_STATE_ARMED;
  localparam [GROUP_W-1:0] GROUP_RESERVED = `APRON_LS_GROUP_RESERVED;
  localparam [GROUPS-1:0] GROUP_EN_RESET = `APRON_LS_GROUP_EN_RESET;
  // Line-full: the capture registers hold pins driven after reset from SKEW + 1 cycles on.
  localparam integer LINE_W = 3;
  localparam integer LINE_FULL_INT = SKEW + 1;
  localparam [LINE_W-1:0] LINE_FULL_COUNT = LINE_FULL_INT[LINE_W-1:0];
  localparam [LINE_W-1:0] LINE_ONE = {{(LINE_W - 1) {1'b0}}, 1'b1};
  // The parameter word of PARAM; bits not named are zero.
  localparam [31:0] PARAM_XLEN64 = (XLEN == 64) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_SKEW = SKEW;
  localparam [31:0] PARAM_EPOCH = EPOCH_W - 1;
  localparam [31:0] PARAM_AUX = AUX_W - 1;
  localparam [31:0] PARAM_WORD = (PARAM_XLEN64 << `APRON_LS_PARAM_XLEN64)
                               | (PARAM_SKEW << `APRON_LS_PARAM_SKEW_LSB)
                               | (PARAM_EPOCH << `APRON_LS_PARAM_EPOCH_LSB)
                               | (PARAM_AUX << `APRON_LS_PARAM_AUX_LSB);

  // The bundle bits that carry a field at these parameters; the capture keeps only those, so
  // the zero padding of narrow fields costs no register.
  localparam [BUNDLE_W-1:0] BIT_ONE = {{(BUNDLE_W - 1) {1'b0}}, 1'b1};
  localparam [BUNDLE_W-1:0] CTRL_BITS = (BIT_ONE << `APRON_LS_CTRL_W) - BIT_ONE;
  localparam [BUNDLE_W-1:0] EPOCH_BITS = (BIT_ONE << EPOCH_W) - BIT_ONE;
  localparam [BUNDLE_W-1:0] RD_BITS = (BIT_ONE << `APRON_LS_WB_RD_W) - BIT_ONE;
  localparam [BUNDLE_W-1:0] XLEN_BITS = (BIT_ONE << XLEN) - BIT_ONE;
  localparam [BUNDLE_W-1:0] INSTR_BITS = (BIT_ONE << 32) - BIT_ONE;
  localparam [BUNDLE_W-1:0] AUX_BITS = (BIT_ONE << AUX_W) - BIT_ONE;
  localparam [BUNDLE_W-1:0] USED_MASK = CTRL_BITS
                                      | (EPOCH_BITS << `APRON_LS_FETCH_EPOCH_LSB)
                                      | (EPOCH_BITS << `APRON_LS_DECODE_EPOCH_LSB)
                                      | (RD_BITS << `APRON_LS_WB_RD_LSB)
                                      | (XLEN_BITS << `APRON_LS_FETCH_PC_LSB)
                                      | (XLEN_BITS << `APRON_LS_DECODE_PC_LSB)
                                      | (INSTR_BITS << `APRON_LS_DECODE_INSTR_LSB)
                                      | (XLEN_BITS << `APRON_LS_EXEC_TARGET_LSB)
                                      | (XLEN_BITS << `APRON_LS_WB_DATA_LSB)
                                      | (AUX_BITS << `APRON_LS_AUX_LSB);

  // ---------------------------------------------------------------- addresses
  // addr[1:0] is ignored: every register is a whole 32-bit word.
  wire [`APRON_ADDR_W-1:0] wr_word_addr;
  wire [`APRON_ADDR_W-1:0] rd_word_addr;

  assign wr_word_addr = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign rd_word_addr = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};

  // ---------------------------------------------------------------- state
  reg                 mode_st_err_reg;
  reg                 mode_st_err_next;
  reg                 enable_reg;
  reg                 enable_next;
  reg  [  GROUPS-1:0] group_en_reg;
  reg  [  GROUPS-1:0] group_en_next;
  reg  [ GROUP_W-1:0] st_select_reg;
  reg  [ GROUP_W-1:0] st_select_next;
  reg  [   IRQ_W-1:0] irq_enable_reg;
  reg  [   IRQ_W-1:0] irq_enable_next;
  reg  [   IRQ_W-1:0] irq_status_reg;
  reg  [   IRQ_W-1:0] irq_status_next;
  reg  [  GROUPS-1:0] sticky_reg;
  reg  [  GROUPS-1:0] sticky_next;
  reg  [ STATE_W-1:0] state_reg;
  reg  [ STATE_W-1:0] state_next;
  reg  [  LINE_W-1:0] line_count_reg;
  reg  [  LINE_W-1:0] line_count_next;
  reg  [        63:0] time_reg;
  wire [        63:0] time_next;
  reg                 st_pending_reg;
  reg                 st_pending_next;
  reg                 st_judge_reg;
  wire                st_judge_next;
  reg  [ GROUP_W-1:0] st_group_reg;
  reg  [ GROUP_W-1:0] st_group_next;
  reg                 st_done_reg;
  reg                 st_done_next;
  reg                 st_pass_reg;
  reg                 st_pass_next;
  reg                 cap_valid_reg;
  reg                 cap_valid_next;
  reg  [  GROUPS-1:0] cap_vector_reg;
  reg  [  GROUPS-1:0] cap_vector_next;
  reg  [        63:0] cap_time_reg;
  reg  [        63:0] cap_time_next;
  reg  [BUNDLE_W-1:0] cap_pri_reg;
  reg  [BUNDLE_W-1:0] cap_pri_next;
  reg  [BUNDLE_W-1:0] cap_shd_reg;
  reg  [BUNDLE_W-1:0] cap_shd_next;
  reg  [        31:0] snap_cap_time_reg;
  reg  [        31:0] snap_cap_time_next;
  reg  [        31:0] snap_time_reg;
  reg  [        31:0] snap_time_next;
  reg  [  GROUPS-1:0] mismatch_pulse_reg;
  reg                 trigger_reg;
  reg                 irq_reg;
  wire                irq_next;
  // The error pair: two registers, each with its own next-state logic, so that a stuck
  // output or a fault of either path reads 00 or 11.
  reg                 err_reg;
  reg                 err_next;
  reg                 err_n_reg;
  reg                 err_n_next;

  // ---------------------------------------------------------------- write decode
  wire                wr_ok;
  wire [        31:0] byte_mask;
  // Only the named fields are read from the masked data; the other bits are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        31:0] wr_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ GROUP_W-1:0] st_select_written;
  reg                 wr_allowed;

  assign byte_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };
  assign wr_bits = reg_wr_data & byte_mask;
  // SELFTEST as it would be after the byte strobes: GROUP 7 is refused.
  assign st_select_written = (st_select_reg & ~byte_mask[GROUP_W-1:0])
                           | (reg_wr_data[GROUP_W-1:0] & byte_mask[GROUP_W-1:0]);

  // MODE and GROUP_EN are locked while enabled (as ENABLE is before the write); every
  // read-only or unmapped address answers SLVERR with no side effect.
  always @* begin
    case (wr_word_addr)
      `APRON_LS_REG_MODE:       wr_allowed = !enable_reg;
      `APRON_LS_REG_CTRL:       wr_allowed = 1'b1;
      `APRON_LS_REG_GROUP_EN:   wr_allowed = !enable_reg;
      `APRON_LS_REG_SELFTEST:   wr_allowed = (st_select_written != GROUP_RESERVED);
      `APRON_LS_REG_IRQ_ENABLE: wr_allowed = 1'b1;
      `APRON_LS_REG_IRQ_STATUS: wr_allowed = 1'b1;
      `APRON_LS_REG_STICKY:     wr_allowed = 1'b1;
      default:                  wr_allowed = 1'b0;
    endcase
  end

  assign reg_wr_err = !wr_allowed;
  assign wr_ok = reg_wr_en && wr_allowed;

  wire wr_mode;
  wire wr_ctrl;
  wire wr_group_en;
  wire wr_selftest;
  wire wr_irq_enable;
  wire wr_irq_status;
  wire wr_sticky;

  assign wr_mode       = wr_ok && (wr_word_addr == `APRON_LS_REG_MODE);
  assign wr_ctrl       = wr_ok && (wr_word_addr == `APRON_LS_REG_CTRL);
  assign wr_group_en   = wr_ok && (wr_word_addr == `APRON_LS_REG_GROUP_EN);
  assign wr_selftest   = wr_ok && (wr_word_addr == `APRON_LS_REG_SELFTEST);
  assign wr_irq_enable = wr_ok && (wr_word_addr == `APRON_LS_REG_IRQ_ENABLE);
  assign wr_irq_status = wr_ok && (wr_word_addr == `APRON_LS_REG_IRQ_STATUS);
  assign wr_sticky     = wr_ok && (wr_word_addr == `APRON_LS_REG_STICKY);

  // W1P pulses act in the write cycle.
  wire clear_capture;
  wire clear_counters;
  wire clear_err;
  wire st_start_write;

  assign clear_capture  = wr_ctrl && wr_bits[`APRON_LS_CTRL_CLEAR_CAPTURE];
  assign clear_counters = wr_ctrl && wr_bits[`APRON_LS_CTRL_CLEAR_COUNTERS];
  assign clear_err      = wr_ctrl && wr_bits[`APRON_LS_CTRL_CLEAR_ERR];
  assign st_start_write = wr_ctrl && wr_bits[`APRON_LS_CTRL_SELFTEST_START];

  always @* begin
    mode_st_err_next = mode_st_err_reg;
    enable_next      = enable_reg;
    group_en_next    = group_en_reg;
    st_select_next   = st_select_reg;
    irq_enable_next  = irq_enable_reg;
    if (wr_mode && reg_wr_strb[0]) begin
      mode_st_err_next = reg_wr_data[`APRON_LS_MODE_ST_ERR];
    end
    if (wr_ctrl && reg_wr_strb[0]) begin
      enable_next = reg_wr_data[`APRON_LS_CTRL_ENABLE];
    end
    if (wr_group_en) begin
      group_en_next = (group_en_reg & ~byte_mask[GROUPS-1:0])
                    | (reg_wr_data[GROUPS-1:0] & byte_mask[GROUPS-1:0]);
    end
    if (wr_selftest) begin
      st_select_next = st_select_written;
    end
    if (wr_irq_enable) begin
      irq_enable_next = (irq_enable_reg & ~byte_mask[IRQ_W-1:0])
                      | (reg_wr_data[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
    end
  end

  // ---------------------------------------------------------------- time and line-full
  wire line_full;

  assign time_next = time_reg + TIME_ONE;
  assign line_full = (line_count_reg == LINE_FULL_COUNT);

  always @* begin
    line_count_next = line_count_reg;
    if (!line_full) begin
      line_count_next = line_count_reg + LINE_ONE;
    end
  end

  // ---------------------------------------------------------------- arming
  wire both_empty;
  wire arming;

  assign both_empty = pri_cap[`APRON_LS_PIPE_EMPTY] && shd_cap[`APRON_LS_PIPE_EMPTY];
  assign arming = (state_reg == STATE_WAIT) && enable_reg && line_full && both_empty;
  // An ARMED cycle is compared even in the cycle after ENABLE was cleared.
  assign active = (state_reg == STATE_ARMED) || arming;

  always @* begin
    state_next = state_reg;
    if (!enable_reg) begin
      state_next = STATE_OFF;
    end else begin
      case (state_reg)
        STATE_OFF:   state_next = STATE_WAIT;
        STATE_WAIT:  state_next = arming ? STATE_ARMED : STATE_WAIT;
        STATE_ARMED: state_next = STATE_ARMED;
        default:     state_next = STATE_OFF;
      endcase
    end
  end

  // ---------------------------------------------------------------- self-test
  // A start while one is pending or being judged is ignored. The injection is the first
  // active capture cycle after the start; the next cycle judges that cycle's pulse.
  wire                 st_busy;
  wire                 st_start;
  wire                 inject;
  wire    [GROUPS-1:0] inject_bits;
  wire                 st_verdict;
  integer              pulse_group;

  assign st_busy = st_pending_reg || st_judge_reg;
  assign st_start = st_start_write && !st_busy;
  assign inject = st_pending_reg && active;
  assign inject_valid = inject;
  assign inject_group = st_group_reg;
  assign st_judge_next = inject;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < GROUPS; bit_index = bit_index + 1) begin : g_inject_bits
      assign inject_bits[bit_index] = inject && (st_group_reg == bit_index);
    end
  endgenerate

  reg st_pulse_bit;

  always @* begin
    st_pulse_bit = 1'b0;
    for (pulse_group = 0; pulse_group < GROUPS; pulse_group = pulse_group + 1) begin
      if (st_group_reg == pulse_group[GROUP_W-1:0]) begin
        st_pulse_bit = mismatch_pulse_reg[pulse_group];
      end
    end
  end

  assign st_verdict = st_pulse_bit;

  always @* begin
    st_pending_next = st_pending_reg;
    st_group_next   = st_group_reg;
    st_done_next    = st_done_reg;
    st_pass_next    = st_pass_reg;
    if (st_start) begin
      st_pending_next = 1'b1;
      st_group_next   = st_select_reg;
      st_done_next    = 1'b0;
      st_pass_next    = 1'b0;
    end else if (inject) begin
      st_pending_next = 1'b0;
    end
    if (st_judge_reg) begin
      st_done_next = 1'b1;
      st_pass_next = st_verdict;
    end
  end

  // ---------------------------------------------------------------- errors
  wire [GROUPS-1:0] core_err;
  wire              any_core_err;
  wire              st_mismatch;
  wire              err_set;
  wire              take;

  assign core_err = mismatch & ~inject_bits;
  assign any_core_err = |core_err;
  assign st_mismatch = |(mismatch & inject_bits);
  assign err_set = any_core_err || (mode_st_err_reg && st_mismatch);
  // The first core error while nothing is held; a clear in the same cycle wins.
  assign take = any_core_err && !cap_valid_reg && !clear_capture;

  // An error in the cycle of the clear wins.
  always @* begin
    err_next   = err_set || (err_reg && !clear_err);
    err_n_next = !err_set && (err_n_reg || clear_err);
  end

  wire [GROUPS-1:0] clear_sticky;
  wire [ IRQ_W-1:0] clear_irq;
  wire [ IRQ_W-1:0] irq_events;

  assign clear_sticky = {GROUPS{wr_sticky}} & wr_bits[GROUPS-1:0];
  assign clear_irq = {IRQ_W{wr_irq_status}} & wr_bits[IRQ_W-1:0];
  assign irq_events = {st_judge_reg, any_core_err};

  // An event in the cycle of its clear keeps the bit set.
  always @* begin
    sticky_next     = (sticky_reg & ~clear_sticky) | core_err;
    irq_status_next = (irq_status_reg & ~clear_irq) | irq_events;
  end

  assign irq_next = |(irq_status_reg & irq_enable_reg);

  // ---------------------------------------------------------------- capture
  always @* begin
    cap_valid_next  = cap_valid_reg;
    cap_vector_next = cap_vector_reg;
    cap_time_next   = cap_time_reg;
    cap_pri_next    = cap_pri_reg;
    cap_shd_next    = cap_shd_reg;
    if (clear_capture) begin
      cap_valid_next  = 1'b0;
      cap_vector_next = {GROUPS{1'b0}};
      cap_time_next   = 64'd0;
      cap_pri_next    = {BUNDLE_W{1'b0}};
      cap_shd_next    = {BUNDLE_W{1'b0}};
    end else if (take) begin
      cap_valid_next  = 1'b1;
      cap_vector_next = core_err;
      cap_time_next   = time_reg;
      cap_pri_next    = pri_cap & USED_MASK;
      cap_shd_next    = shd_cap & USED_MASK;
    end
  end

  // ---------------------------------------------------------------- counters
  reg     [GROUPS*COUNT_W-1:0] count_reg;
  reg     [GROUPS*COUNT_W-1:0] count_next;
  reg     [       COUNT_W-1:0] count_value;
  integer                      count_group;

  // A core error in the cycle of the clear counts 1.
  always @* begin
    count_value = COUNT_ZERO;
    for (count_group = 0; count_group < GROUPS; count_group = count_group + 1) begin
      count_value = clear_counters ? COUNT_ZERO : count_reg[count_group*COUNT_W+:COUNT_W];
      if (core_err[count_group] && (count_value != COUNT_SAT)) begin
        count_value = count_value + COUNT_ONE;
      end
      count_next[count_group*COUNT_W+:COUNT_W] = count_value;
    end
  end

  // ---------------------------------------------------------------- snapshots
  // Reading a LO half stores the live high half, so the HI read returns the value coherent
  // with the low half already read.
  always @* begin
    snap_cap_time_next = snap_cap_time_reg;
    snap_time_next     = snap_time_reg;
    if (reg_rd_en && (rd_word_addr == `APRON_LS_REG_CAP_CYCLE_LO)) begin
      snap_cap_time_next = cap_time_reg[63:32];
    end
    if (reg_rd_en && (rd_word_addr == `APRON_LS_REG_CYCLE_LO)) begin
      snap_time_next = time_reg[63:32];
    end
  end

  // ---------------------------------------------------------------- read decode
  // Word w of a captured bundle, w < 14; counter g, g < 7.
  localparam [`APRON_ADDR_W-1:0] COUNT_BASE = `APRON_LS_REG_COUNT_BASE;
  localparam integer COUNT_SPAN = 4 * GROUPS;
  localparam integer WORDS_SPAN = 4 * WORDS;
  localparam [`APRON_ADDR_W-1:0] COUNT_END = COUNT_BASE + COUNT_SPAN[`APRON_ADDR_W-1:0];
  localparam [`APRON_ADDR_W-1:0] PRI_BASE = `APRON_LS_REG_CAP_PRI_BASE;
  localparam [`APRON_ADDR_W-1:0] PRI_END = PRI_BASE + WORDS_SPAN[`APRON_ADDR_W-1:0];
  localparam [`APRON_ADDR_W-1:0] SHD_BASE = `APRON_LS_REG_CAP_SHD_BASE;
  localparam [`APRON_ADDR_W-1:0] SHD_END = SHD_BASE + WORDS_SPAN[`APRON_ADDR_W-1:0];

  wire                        rd_in_count;
  wire                        rd_in_pri;
  wire                        rd_in_shd;
  // Offsets of word addresses: their two low bits are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`APRON_ADDR_W-1:0] rd_count_offset;
  wire    [`APRON_ADDR_W-1:0] rd_pri_offset;
  wire    [`APRON_ADDR_W-1:0] rd_shd_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [             31:0] rd_count_value;
  reg     [             31:0] rd_pri_value;
  reg     [             31:0] rd_shd_value;
  integer                     rd_group;
  integer                     word;

  assign rd_in_count = (rd_word_addr >= COUNT_BASE) && (rd_word_addr < COUNT_END);
  assign rd_in_pri = (rd_word_addr >= PRI_BASE) && (rd_word_addr < PRI_END);
  assign rd_in_shd = (rd_word_addr >= SHD_BASE) && (rd_word_addr < SHD_END);
  assign rd_count_offset = rd_word_addr - COUNT_BASE;
  assign rd_pri_offset = rd_word_addr - PRI_BASE;
  assign rd_shd_offset = rd_word_addr - SHD_BASE;

  always @* begin
    rd_count_value = 32'd0;
    for (rd_group = 0; rd_group < GROUPS; rd_group = rd_group + 1) begin
      if (rd_count_offset[`APRON_ADDR_W-1:2] == rd_group[`APRON_ADDR_W-3:0]) begin
        rd_count_value = count_reg[rd_group*COUNT_W+:COUNT_W];
      end
    end
    rd_pri_value = 32'd0;
    rd_shd_value = 32'd0;
    for (word = 0; word < WORDS; word = word + 1) begin
      if (rd_pri_offset[`APRON_ADDR_W-1:2] == word[`APRON_ADDR_W-3:0]) begin
        rd_pri_value = cap_pri_reg[word*32+:32];
      end
      if (rd_shd_offset[`APRON_ADDR_W-1:2] == word[`APRON_ADDR_W-3:0]) begin
        rd_shd_value = cap_shd_reg[word*32+:32];
      end
    end
  end

  reg [31:0] status_word;
  reg [31:0] cap_info_word;

  // Bits not named by a field read 0.
  always @* begin
    status_word = 32'd0;
    status_word[`APRON_LS_STATUS_STATE_LSB+:STATE_W] = state_reg;
    status_word[`APRON_LS_STATUS_ST_PENDING] = st_busy;
    status_word[`APRON_LS_STATUS_ST_DONE] = st_done_reg;
    status_word[`APRON_LS_STATUS_ST_PASS] = st_pass_reg;
    status_word[`APRON_LS_STATUS_LINE_FULL] = line_full;
    status_word[`APRON_LS_STATUS_ERR_LSB+:2] = {err_reg, err_n_reg};

    cap_info_word = 32'd0;
    cap_info_word[GROUPS-1:0] = cap_vector_reg;
    cap_info_word[`APRON_LS_INFO_VALID] = cap_valid_reg;
  end

  reg rd_unmapped;

  always @* begin
    reg_rd_data = 32'd0;
    rd_unmapped = 1'b0;
    case (rd_word_addr)
      `APRON_LS_REG_ID:           reg_rd_data = `APRON_LS_ID_VALUE;
      `APRON_LS_REG_VERSION:      reg_rd_data = `APRON_LS_VERSION_VALUE;
      `APRON_LS_REG_PARAM:        reg_rd_data = PARAM_WORD;
      `APRON_LS_REG_MODE:         reg_rd_data = {31'd0, mode_st_err_reg};
      // The W1P bits read 0.
      `APRON_LS_REG_CTRL:         reg_rd_data = {31'd0, enable_reg};
      `APRON_LS_REG_GROUP_EN:     reg_rd_data = {{(32 - GROUPS) {1'b0}}, group_en_reg};
      `APRON_LS_REG_SELFTEST:     reg_rd_data = {{(32 - GROUP_W) {1'b0}}, st_select_reg};
      `APRON_LS_REG_STATUS:       reg_rd_data = status_word;
      `APRON_LS_REG_IRQ_ENABLE:   reg_rd_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      `APRON_LS_REG_IRQ_STATUS:   reg_rd_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `APRON_LS_REG_STICKY:       reg_rd_data = {{(32 - GROUPS) {1'b0}}, sticky_reg};
      `APRON_LS_REG_CAP_CYCLE_LO: reg_rd_data = cap_time_reg[31:0];
      `APRON_LS_REG_CAP_CYCLE_HI: reg_rd_data = snap_cap_time_reg;
      `APRON_LS_REG_CAP_INFO:     reg_rd_data = cap_info_word;
      `APRON_LS_REG_CYCLE_LO:     reg_rd_data = time_reg[31:0];
      `APRON_LS_REG_CYCLE_HI:     reg_rd_data = snap_time_reg;
      default: begin
        if (rd_in_count) begin
          reg_rd_data = rd_count_value;
        end else if (rd_in_pri) begin
          reg_rd_data = rd_pri_value;
        end else if (rd_in_shd) begin
          reg_rd_data = rd_shd_value;
        end else begin
          rd_unmapped = 1'b1;
        end
      end
    endcase
  end

  assign reg_rd_err     = rd_unmapped;

  // ---------------------------------------------------------------- outputs
  assign group_en       = group_en_reg;
  assign mismatch_pulse = mismatch_pulse_reg;
  assign lockstep_err   = {err_reg, err_n_reg};
  assign irq            = irq_reg;
  assign trigger        = trigger_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_st_err_reg    <= 1'b0;
      enable_reg         <= 1'b1;
      group_en_reg       <= GROUP_EN_RESET;
      st_select_reg      <= {GROUP_W{1'b0}};
      irq_enable_reg     <= {IRQ_W{1'b0}};
      irq_status_reg     <= {IRQ_W{1'b0}};
      sticky_reg         <= {GROUPS{1'b0}};
      state_reg          <= STATE_OFF;
      line_count_reg     <= {LINE_W{1'b0}};
      time_reg           <= 64'd0;
      st_pending_reg     <= 1'b0;
      st_judge_reg       <= 1'b0;
      st_group_reg       <= {GROUP_W{1'b0}};
      st_done_reg        <= 1'b0;
      st_pass_reg        <= 1'b0;
      cap_valid_reg      <= 1'b0;
      cap_vector_reg     <= {GROUPS{1'b0}};
      cap_time_reg       <= 64'd0;
      cap_pri_reg        <= {BUNDLE_W{1'b0}};
      cap_shd_reg        <= {BUNDLE_W{1'b0}};
      snap_cap_time_reg  <= 32'd0;
      snap_time_reg      <= 32'd0;
      count_reg          <= {(GROUPS * COUNT_W) {1'b0}};
      mismatch_pulse_reg <= {GROUPS{1'b0}};
      trigger_reg        <= 1'b0;
      irq_reg            <= 1'b0;
    end else begin
      mode_st_err_reg    <= mode_st_err_next;
      enable_reg         <= enable_next;
      group_en_reg       <= group_en_next;
      st_select_reg      <= st_select_next;
      irq_enable_reg     <= irq_enable_next;
      irq_status_reg     <= irq_status_next;
      sticky_reg         <= sticky_next;
      state_reg          <= state_next;
      line_count_reg     <= line_count_next;
      time_reg           <= time_next;
      st_pending_reg     <= st_pending_next;
      st_judge_reg       <= st_judge_next;
      st_group_reg       <= st_group_next;
      st_done_reg        <= st_done_next;
      st_pass_reg        <= st_pass_next;
      cap_valid_reg      <= cap_valid_next;
      cap_vector_reg     <= cap_vector_next;
      cap_time_reg       <= cap_time_next;
      cap_pri_reg        <= cap_pri_next;
      cap_shd_reg        <= cap_shd_next;
      snap_cap_time_reg  <= snap_cap_time_next;
      snap_time_reg      <= snap_time_next;
      count_reg          <= count_next;
      mismatch_pulse_reg <= mismatch;
      trigger_reg        <= take;
      irq_reg            <= irq_next;
    end
  end

  // The two halves of the error pair reset and load in separate processes.
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 1'b0;
    end else begin
      err_reg <= err_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_n_reg <= 1'b1;
    end else begin
      err_n_reg <= err_n_next;
    end
  end

endmodule
