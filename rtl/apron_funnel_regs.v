// Trace funnel register map: CTRL enable mask and counter clear, HOLD, RUN_IDLE, status, interrupt,
// error sticky bits, the shared time with its snapshot, per-input counters and SLVERR decode.
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_regs #(
    parameter integer        NUM_SOURCES = 4,
    parameter         [31:0] PARAM_WORD  = 32'd0
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         reg_wr_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    `APRON_ADDR_W-1:0] reg_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                 31:0] reg_wr_data,
    input  wire [                                  3:0] reg_wr_strb,
    output wire                                         reg_wr_err,
    input  wire                                         reg_rd_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    `APRON_ADDR_W-1:0] reg_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [                                 31:0] reg_rd_data,
    output wire                                         reg_rd_err,
    output wire [                      NUM_SOURCES-1:0] ctrl_enable,
    output wire                                         ctrl_clear_counters,
    output wire [             `APRON_FUNNEL_HOLD_W-1:0] hold,
    output wire [             `APRON_FUNNEL_IDLE_W-1:0] run_idle,
    input  wire [NUM_SOURCES*`APRON_FUNNEL_COUNT_W-1:0] passed_counts,
    input  wire [NUM_SOURCES*`APRON_FUNNEL_COUNT_W-1:0] discarded_counts,
    input  wire [NUM_SOURCES*`APRON_FUNNEL_COUNT_W-1:0] stall_counts,
    input  wire [NUM_SOURCES*`APRON_FUNNEL_COUNT_W-1:0] malformed_counts,
    input  wire [                      NUM_SOURCES-1:0] err_type,
    input  wire [                      NUM_SOURCES-1:0] err_first,
    input  wire [                      NUM_SOURCES-1:0] err_end_no_last,
    input  wire [                      NUM_SOURCES-1:0] in_session,
    input  wire [                      NUM_SOURCES-1:0] queued,
    input  wire                                         run_open,
    input  wire [              `APRON_FUNNEL_TID_W-1:0] run_source,
    input  wire [                                 63:0] ts_value,
    output wire                                         irq
);

  localparam integer COUNT_W = `APRON_FUNNEL_COUNT_W;
  localparam integer HOLD_W = `APRON_FUNNEL_HOLD_W;
  localparam integer MAX_SOURCES = `APRON_FUNNEL_MAX_SOURCES;
  localparam integer PAD_W = MAX_SOURCES - NUM_SOURCES;
  localparam integer STRIDE_LOG2 = `APRON_FUNNEL_INPUT_STRIDE_LOG2;
  localparam integer ALL_ONES = (1 << NUM_SOURCES) - 1;
  localparam [NUM_SOURCES-1:0] ENABLE_RESET = ALL_ONES[NUM_SOURCES-1:0];
  localparam [HOLD_W-1:0] HOLD_RESET = `APRON_FUNNEL_HOLD_RESET;
  localparam integer IDLE_W = `APRON_FUNNEL_IDLE_W;
  localparam [IDLE_W-1:0] RUN_IDLE_RESET = `APRON_FUNNEL_RUN_IDLE_RESET;
  localparam [`APRON_ADDR_W-1:0] INPUT_BASE = `APRON_FUNNEL_REG_INPUT_BASE;
  // The per-input block spans 16 bytes per input from INPUT_BASE.
  localparam integer INPUT_SPAN = NUM_SOURCES << STRIDE_LOG2;
  localparam [`APRON_ADDR_W-1:0] INPUT_END = INPUT_BASE + INPUT_SPAN[`APRON_ADDR_W-1:0];

  // ---------------------------------------------------------------- addresses
  // addr[1:0] is ignored: every register is a whole 32-bit word.
  wire [`APRON_ADDR_W-1:0] wr_word_addr;
  wire [`APRON_ADDR_W-1:0] rd_word_addr;

  assign wr_word_addr = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign rd_word_addr = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};

  // ---------------------------------------------------------------- state
  reg  [NUM_SOURCES-1:0] enable_reg;
  reg  [NUM_SOURCES-1:0] enable_next;
  reg  [     HOLD_W-1:0] hold_reg;
  reg  [     HOLD_W-1:0] hold_next;
  reg  [     IDLE_W-1:0] run_idle_reg;
  reg  [     IDLE_W-1:0] run_idle_next;
  reg                    irq_enable_reg;
  reg                    irq_enable_next;
  reg                    irq_status_reg;
  reg                    irq_status_next;
  reg  [NUM_SOURCES-1:0] sticky_type_reg;
  reg  [NUM_SOURCES-1:0] sticky_type_next;
  reg  [NUM_SOURCES-1:0] sticky_first_reg;
  reg  [NUM_SOURCES-1:0] sticky_first_next;
  reg  [NUM_SOURCES-1:0] sticky_end_reg;
  reg  [NUM_SOURCES-1:0] sticky_end_next;
  reg  [           31:0] snap_time_reg;
  reg  [           31:0] snap_time_next;
  reg                    irq_reg;
  wire                   irq_next;

  // ---------------------------------------------------------------- write decode
  // CTRL, HOLD, RUN_IDLE, IRQ_ENABLE and the two W1C registers take a write; every other address,
  // mapped read-only or unmapped, answers SLVERR with no side effect.
  reg                    wr_allowed;

  always @* begin
    case (wr_word_addr)
      `APRON_FUNNEL_REG_CTRL:       wr_allowed = 1'b1;
      `APRON_FUNNEL_REG_HOLD:       wr_allowed = 1'b1;
      `APRON_FUNNEL_REG_RUN_IDLE:   wr_allowed = 1'b1;
      `APRON_FUNNEL_REG_IRQ_ENABLE: wr_allowed = 1'b1;
      `APRON_FUNNEL_REG_IRQ_STATUS: wr_allowed = 1'b1;
      `APRON_FUNNEL_REG_ERR_STICKY: wr_allowed = 1'b1;
      default:                      wr_allowed = 1'b0;
    endcase
  end

  assign reg_wr_err = !wr_allowed;

  wire        wr_ok;
  wire [31:0] byte_mask;
  // Only the W1P and W1C fields are read from the masked data; the other bits are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] wr_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        wr_ctrl;
  wire        wr_hold;
  wire        wr_run_idle;
  wire        wr_irq_enable;
  wire        wr_irq_status;
  wire        wr_sticky;

  assign wr_ok = reg_wr_en && wr_allowed;
  assign byte_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };
  assign wr_bits = reg_wr_data & byte_mask;
  assign wr_ctrl = wr_ok && (wr_word_addr == `APRON_FUNNEL_REG_CTRL);
  assign wr_hold = wr_ok && (wr_word_addr == `APRON_FUNNEL_REG_HOLD);
  assign wr_run_idle = wr_ok && (wr_word_addr == `APRON_FUNNEL_REG_RUN_IDLE);
  assign wr_irq_enable = wr_ok && (wr_word_addr == `APRON_FUNNEL_REG_IRQ_ENABLE);
  assign wr_irq_status = wr_ok && (wr_word_addr == `APRON_FUNNEL_REG_IRQ_STATUS);
  assign wr_sticky = wr_ok && (wr_word_addr == `APRON_FUNNEL_REG_ERR_STICKY);

  // Strobes and clears act in the write cycle, so their effect is in force from the first
  // cycle BVALID is high, like a stored field.
  wire [NUM_SOURCES-1:0] clear_type;
  wire [NUM_SOURCES-1:0] clear_first;
  wire [NUM_SOURCES-1:0] clear_end;
  wire                   clear_irq;

  assign ctrl_clear_counters = wr_ctrl && wr_bits[`APRON_FUNNEL_CTRL_CLEAR_COUNTERS];
  assign clear_type = {NUM_SOURCES{wr_sticky}}
                    & wr_bits[`APRON_FUNNEL_STICKY_TYPE_LSB+:NUM_SOURCES];
  assign clear_first = {NUM_SOURCES{wr_sticky}}
                     & wr_bits[`APRON_FUNNEL_STICKY_FIRST_LSB+:NUM_SOURCES];
  assign clear_end = {NUM_SOURCES{wr_sticky}} & wr_bits[`APRON_FUNNEL_STICKY_END_LSB+:NUM_SOURCES];
  assign clear_irq = wr_irq_status && wr_bits[`APRON_FUNNEL_IRQ_MALFORMED];

  wire any_malformed;

  assign any_malformed = |{err_type, err_first, err_end_no_last};

  always @* begin
    enable_next = enable_reg;
    hold_next = hold_reg;
    run_idle_next = run_idle_reg;
    irq_enable_next = irq_enable_reg;
    if (wr_ctrl) begin
      enable_next = (enable_reg & ~byte_mask[NUM_SOURCES-1:0])
                  | (reg_wr_data[NUM_SOURCES-1:0] & byte_mask[NUM_SOURCES-1:0]);
    end
    if (wr_hold) begin
      hold_next = (hold_reg & ~byte_mask[HOLD_W-1:0])
                | (reg_wr_data[HOLD_W-1:0] & byte_mask[HOLD_W-1:0]);
    end
    if (wr_run_idle) begin
      run_idle_next = (run_idle_reg & ~byte_mask[IDLE_W-1:0])
                    | (reg_wr_data[IDLE_W-1:0] & byte_mask[IDLE_W-1:0]);
    end
    if (wr_irq_enable && reg_wr_strb[0]) begin
      irq_enable_next = reg_wr_data[`APRON_FUNNEL_IRQ_MALFORMED];
    end
  end

  // An event in the cycle of its clear keeps the bit set.
  always @* begin
    sticky_type_next  = (sticky_type_reg & ~clear_type) | err_type;
    sticky_first_next = (sticky_first_reg & ~clear_first) | err_first;
    sticky_end_next   = (sticky_end_reg & ~clear_end) | err_end_no_last;
    irq_status_next   = (irq_status_reg && !clear_irq) || any_malformed;
  end

  assign irq_next = irq_status_reg && irq_enable_reg;
  assign irq = irq_reg;
  assign ctrl_enable = enable_reg;
  assign hold = hold_reg;
  assign run_idle = run_idle_reg;

  // ---------------------------------------------------------------- time snapshot
  // Reading TIME_LO stores the live high half, so a following read of TIME_HI returns the
  // value coherent with the low half already read.
  always @* begin
    snap_time_next = snap_time_reg;
    if (reg_rd_en && (rd_word_addr == `APRON_FUNNEL_REG_TIME_LO)) begin
      snap_time_next = ts_value[63:32];
    end
  end

  // ---------------------------------------------------------------- read decode
  wire [MAX_SOURCES-1:0] enable_word;
  wire [MAX_SOURCES-1:0] session_word;
  wire [MAX_SOURCES-1:0] queued_word;
  wire [MAX_SOURCES-1:0] sticky_type_word;
  wire [MAX_SOURCES-1:0] sticky_first_word;
  wire [MAX_SOURCES-1:0] sticky_end_word;

  generate
    if (PAD_W > 0) begin : g_pad
      assign enable_word       = {{PAD_W{1'b0}}, enable_reg};
      assign session_word      = {{PAD_W{1'b0}}, in_session};
      assign queued_word       = {{PAD_W{1'b0}}, queued};
      assign sticky_type_word  = {{PAD_W{1'b0}}, sticky_type_reg};
      assign sticky_first_word = {{PAD_W{1'b0}}, sticky_first_reg};
      assign sticky_end_word   = {{PAD_W{1'b0}}, sticky_end_reg};
    end else begin : g_no_pad
      assign enable_word       = enable_reg;
      assign session_word      = in_session;
      assign queued_word       = queued;
      assign sticky_type_word  = sticky_type_reg;
      assign sticky_first_word = sticky_first_reg;
      assign sticky_end_word   = sticky_end_reg;
    end
  endgenerate

  reg [31:0] status_word;
  reg [31:0] sticky_word;

  // Bits not named by a field read 0.
  always @* begin
    status_word = 32'd0;
    status_word[`APRON_FUNNEL_STATUS_SOURCE_LSB+:`APRON_FUNNEL_TID_W] = run_source;
    status_word[`APRON_FUNNEL_STATUS_RUN_OPEN] = run_open;
    status_word[`APRON_FUNNEL_STATUS_SESSION_LSB+:MAX_SOURCES] = session_word;
    status_word[`APRON_FUNNEL_STATUS_QUEUED_LSB+:MAX_SOURCES] = queued_word;

    sticky_word = 32'd0;
    sticky_word[`APRON_FUNNEL_STICKY_TYPE_LSB+:MAX_SOURCES] = sticky_type_word;
    sticky_word[`APRON_FUNNEL_STICKY_FIRST_LSB+:MAX_SOURCES] = sticky_first_word;
    sticky_word[`APRON_FUNNEL_STICKY_END_LSB+:MAX_SOURCES] = sticky_end_word;
  end

  // Per-input block: the input index and the counter within it come from the address.
  wire                                    rd_in_inputs;
  // The offset of a word address: its two low bits are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            `APRON_ADDR_W-1:0] rd_input_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [`APRON_ADDR_W-1-STRIDE_LOG2:0] rd_input_index;
  wire    [                          1:0] rd_input_counter;
  reg     [                  COUNT_W-1:0] rd_input_value;
  integer                                 source;

  assign rd_in_inputs = (rd_word_addr >= INPUT_BASE) && (rd_word_addr < INPUT_END);
  assign rd_input_offset = rd_word_addr - INPUT_BASE;
  assign rd_input_index = rd_input_offset[`APRON_ADDR_W-1:STRIDE_LOG2];
  assign rd_input_counter = rd_input_offset[STRIDE_LOG2-1:2];

  always @* begin
    rd_input_value = {COUNT_W{1'b0}};
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      if (rd_input_index == source[`APRON_ADDR_W-1-STRIDE_LOG2:0]) begin
        case (rd_input_counter)
          `APRON_FUNNEL_INPUT_PASSED: rd_input_value = passed_counts[source*COUNT_W+:COUNT_W];
          `APRON_FUNNEL_INPUT_DISCARDED: rd_input_value = discarded_counts[source*COUNT_W+:COUNT_W];
          `APRON_FUNNEL_INPUT_STALLED: rd_input_value = stall_counts[source*COUNT_W+:COUNT_W];
          default: rd_input_value = malformed_counts[source*COUNT_W+:COUNT_W];
        endcase
      end
    end
  end

  reg rd_unmapped;

  always @* begin
    reg_rd_data = 32'd0;
    rd_unmapped = 1'b0;
    case (rd_word_addr)
      `APRON_FUNNEL_REG_ID:         reg_rd_data = `APRON_FUNNEL_ID_VALUE;
      `APRON_FUNNEL_REG_VERSION:    reg_rd_data = `APRON_FUNNEL_VERSION_VALUE;
      `APRON_FUNNEL_REG_PARAM:      reg_rd_data = PARAM_WORD;
      // CLEAR_COUNTERS is W1P and reads 0.
      `APRON_FUNNEL_REG_CTRL:       reg_rd_data = {24'd0, enable_word};
      `APRON_FUNNEL_REG_HOLD:       reg_rd_data = {{(32 - HOLD_W) {1'b0}}, hold_reg};
      `APRON_FUNNEL_REG_STATUS:     reg_rd_data = status_word;
      `APRON_FUNNEL_REG_RUN_IDLE:   reg_rd_data = {{(32 - IDLE_W) {1'b0}}, run_idle_reg};
      `APRON_FUNNEL_REG_IRQ_ENABLE: reg_rd_data = {31'd0, irq_enable_reg};
      `APRON_FUNNEL_REG_IRQ_STATUS: reg_rd_data = {31'd0, irq_status_reg};
      `APRON_FUNNEL_REG_ERR_STICKY: reg_rd_data = sticky_word;
      `APRON_FUNNEL_REG_TIME_LO:    reg_rd_data = ts_value[31:0];
      `APRON_FUNNEL_REG_TIME_HI:    reg_rd_data = snap_time_reg;
      default: begin
        if (rd_in_inputs) begin
          reg_rd_data = rd_input_value;
        end else begin
          rd_unmapped = 1'b1;
        end
      end
    endcase
  end

  assign reg_rd_err = rd_unmapped;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= ENABLE_RESET;
      hold_reg         <= HOLD_RESET;
      run_idle_reg     <= RUN_IDLE_RESET;
      irq_enable_reg   <= 1'b0;
      irq_status_reg   <= 1'b0;
      sticky_type_reg  <= {NUM_SOURCES{1'b0}};
      sticky_first_reg <= {NUM_SOURCES{1'b0}};
      sticky_end_reg   <= {NUM_SOURCES{1'b0}};
      snap_time_reg    <= 32'd0;
      irq_reg          <= 1'b0;
    end else begin
      enable_reg       <= enable_next;
      hold_reg         <= hold_next;
      run_idle_reg     <= run_idle_next;
      irq_enable_reg   <= irq_enable_next;
      irq_status_reg   <= irq_status_next;
      sticky_type_reg  <= sticky_type_next;
      sticky_first_reg <= sticky_first_next;
      sticky_end_reg   <= sticky_end_next;
      snap_time_reg    <= snap_time_next;
      irq_reg          <= irq_next;
    end
  end

endmodule
