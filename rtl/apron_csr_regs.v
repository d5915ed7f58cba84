// apron-trace register map: CTRL, MODE with its lock, interrupt enable and status, capture,
// sticky bits, class counters, 64-bit counters with snapshots, and the SLVERR decode. STATUS,
// CAP_CLASS and STICKY are built from the field positions of apron_defs.vh.
`include "apron_defs.vh"

module apron_csr_regs #(
    parameter integer        XLEN       = 32,
    parameter         [31:0] PARAM_WORD = 32'd0
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             reg_wr_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `APRON_ADDR_W-1:0] reg_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                     31:0] reg_wr_data,
    input  wire [                      3:0] reg_wr_strb,
    output wire                             reg_wr_err,
    input  wire                             reg_rd_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `APRON_ADDR_W-1:0] reg_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [                     31:0] reg_rd_data,
    output wire                             reg_rd_err,
    output wire                             ctrl_enable,
    output wire                             ctrl_clear_capture,
    output wire                             ctrl_clear_counters,
    output wire                             ctrl_clear_ts_step,
    output wire [   `APRON_NUM_CLASSES-1:0] mode_class_en,
    output wire                             mode_trace_killed,
    output wire                             mode_viol_records,
    output wire                             mode_freeze_en,
    output wire                             mode_trig_in_en,
    output wire [                      3:0] mode_packet_log2,
    output wire [                     15:0] mode_post_count,
    output wire [         `APRON_IRQ_W-1:0] irq_enable,
    output wire [         `APRON_IRQ_W-1:0] irq_clear,
    output wire [   `APRON_NUM_CLASSES-1:0] sticky_clear,
    output wire                             sticky_underrun_clear,
    input  wire [       `APRON_STATE_W-1:0] arm_state,
    input  wire                             raw_paused,
    input  wire                             untracked_mode,
    input  wire                             drops_pending,
    input  wire [                      5:0] fifo_level,
    input  wire [    `APRON_INFLIGHT_W-1:0] inflight_count,
    input  wire                             ts_step_err,
    input  wire                             cap_valid,
    input  wire [                     63:0] cap_cycle,
    input  wire [                 XLEN-1:0] cap_pc,
    input  wire [                     31:0] cap_instr,
    input  wire [   `APRON_NUM_CLASSES-1:0] cap_class,
    input  wire                             cap_underrun,
    input  wire [   `APRON_NUM_CLASSES-1:0] sticky_classes,
    input  wire                             sticky_underrun,
    input  wire [`APRON_NUM_CLASSES*32-1:0] class_counts,
    input  wire [         `APRON_IRQ_W-1:0] irq_status,
    input  wire [                     63:0] cycle_count,
    input  wire                             retire_inc,
    input  wire                             drop_inc,
    input  wire                             record_inc
);

  localparam integer COUNT_W = 32;
  // Every MODE bit is a field: CLASS_EN, the four flags, PACKET_LOG2 and POST_COUNT.
  localparam [31:0] MODE_WRITE_MASK = 32'hFFFF_FFFF;
  localparam [63:0] COUNTER_ONE = 64'd1;
  localparam [31:0] CTRL_RESET = `APRON_CTRL_RESET;
  localparam [11:0] REG_CLASS_COUNT1 = `APRON_REG_CLASS_COUNT0 + 12'h004;
  localparam [11:0] REG_CLASS_COUNT2 = `APRON_REG_CLASS_COUNT0 + 12'h008;
  localparam [11:0] REG_CLASS_COUNT3 = `APRON_REG_CLASS_COUNT0 + 12'h00C;
  localparam [11:0] REG_CLASS_COUNT4 = `APRON_REG_CLASS_COUNT0 + 12'h010;
  localparam [11:0] REG_CLASS_COUNT5 = `APRON_REG_CLASS_COUNT0 + 12'h014;
  localparam [11:0] REG_CLASS_COUNT6 = `APRON_REG_CLASS_COUNT0 + 12'h018;
  localparam [11:0] REG_CLASS_COUNT7 = `APRON_REG_CLASS_COUNT7;

  // ---------------------------------------------------------------- addresses
  // addr[1:0] is ignored: every register is a whole 32-bit word.
  wire [`APRON_ADDR_W-1:0] wr_word_addr;
  wire [`APRON_ADDR_W-1:0] rd_word_addr;

  assign wr_word_addr = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign rd_word_addr = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};

  // ---------------------------------------------------------------- state
  reg                    ctrl_enable_reg;
  reg                    ctrl_enable_next;
  reg [            31:0] mode_reg;
  reg [            31:0] mode_next;
  reg [`APRON_IRQ_W-1:0] irq_enable_reg;
  reg [`APRON_IRQ_W-1:0] irq_enable_next;
  reg [            63:0] retired_reg;
  reg [            63:0] retired_next;
  reg [            63:0] dropped_reg;
  reg [            63:0] dropped_next;
  reg [            63:0] records_reg;
  reg [            63:0] records_next;
  reg [            31:0] snap_cap_cycle_reg;
  reg [            31:0] snap_cap_cycle_next;
  reg [            31:0] snap_cap_pc_reg;
  reg [            31:0] snap_cap_pc_next;
  reg [            31:0] snap_cycle_reg;
  reg [            31:0] snap_cycle_next;
  reg [            31:0] snap_retired_reg;
  reg [            31:0] snap_retired_next;
  reg [            31:0] snap_dropped_reg;
  reg [            31:0] snap_dropped_next;
  reg [            31:0] snap_records_reg;
  reg [            31:0] snap_records_next;

  // ---------------------------------------------------------------- write decode
  // Only CTRL, IRQ_ENABLE, the two W1C registers and MODE (while disabled) take a write;
  // every other address, mapped read-only or unmapped, answers SLVERR with no side effect.
  reg                    wr_allowed;

  always @* begin
    case (wr_word_addr)
      `APRON_REG_CTRL:       wr_allowed = 1'b1;
      `APRON_REG_MODE:       wr_allowed = !ctrl_enable_reg;
      `APRON_REG_IRQ_ENABLE: wr_allowed = 1'b1;
      `APRON_REG_IRQ_STATUS: wr_allowed = 1'b1;
      `APRON_REG_STICKY:     wr_allowed = 1'b1;
      default:               wr_allowed = 1'b0;
    endcase
  end

  assign reg_wr_err = !wr_allowed;

  wire        wr_ok;
  wire [31:0] byte_mask;
  wire        wr_ctrl;
  wire        wr_mode;
  wire        wr_irq_enable;
  wire        wr_irq_status;
  wire        wr_sticky;

  assign wr_ok = reg_wr_en && wr_allowed;
  assign byte_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };
  assign wr_ctrl = wr_ok && (wr_word_addr == `APRON_REG_CTRL);
  assign wr_mode = wr_ok && (wr_word_addr == `APRON_REG_MODE);
  assign wr_irq_enable = wr_ok && (wr_word_addr == `APRON_REG_IRQ_ENABLE);
  assign wr_irq_status = wr_ok && (wr_word_addr == `APRON_REG_IRQ_STATUS);
  assign wr_sticky = wr_ok && (wr_word_addr == `APRON_REG_STICKY);

  // Strobes and clears act in the write cycle, so their effect is in force from the first
  // cycle BVALID is high, like a stored field. Their fields all sit in the two low bytes.
  localparam integer STROBE_BITS = `APRON_CLASSREG_UNDERRUN + 1;
  wire [STROBE_BITS-1:0] wr_bits;

  assign wr_bits = reg_wr_data[STROBE_BITS-1:0] & byte_mask[STROBE_BITS-1:0];

  assign ctrl_clear_capture = wr_ctrl && wr_bits[`APRON_CTRL_CLEAR_CAPTURE];
  assign ctrl_clear_counters = wr_ctrl && wr_bits[`APRON_CTRL_CLEAR_COUNTERS];
  assign ctrl_clear_ts_step = wr_ctrl && wr_bits[`APRON_CTRL_CLEAR_TS_STEP];
  assign irq_clear = {`APRON_IRQ_W{wr_irq_status}} & wr_bits[`APRON_IRQ_W-1:0];
  assign sticky_clear = {`APRON_NUM_CLASSES{wr_sticky}}
      & wr_bits[`APRON_CLASSREG_CLASS_LSB+:`APRON_NUM_CLASSES];
  assign sticky_underrun_clear = wr_sticky && wr_bits[`APRON_CLASSREG_UNDERRUN];

  always @* begin
    ctrl_enable_next = ctrl_enable_reg;
    mode_next        = mode_reg;
    irq_enable_next  = irq_enable_reg;
    if (wr_ctrl && reg_wr_strb[0]) begin
      ctrl_enable_next = reg_wr_data[`APRON_CTRL_ENABLE];
    end
    if (wr_mode) begin
      mode_next = (mode_reg & ~(byte_mask & MODE_WRITE_MASK))
                | (reg_wr_data & byte_mask & MODE_WRITE_MASK);
    end
    if (wr_irq_enable && reg_wr_strb[0]) begin
      irq_enable_next = reg_wr_data[`APRON_IRQ_W-1:0];
    end
  end

  assign ctrl_enable = ctrl_enable_reg;
  assign mode_class_en = mode_reg[`APRON_MODE_CLASS_EN_LSB+:`APRON_NUM_CLASSES];
  assign mode_trace_killed = mode_reg[`APRON_MODE_TRACE_KILLED];
  assign mode_viol_records = mode_reg[`APRON_MODE_VIOL_RECORDS];
  assign mode_freeze_en = mode_reg[`APRON_MODE_FREEZE_EN];
  assign mode_trig_in_en = mode_reg[`APRON_MODE_TRIG_IN_EN];
  assign mode_packet_log2 = mode_reg[`APRON_MODE_PACKET_LSB+:`APRON_MODE_PACKET_W];
  assign mode_post_count = mode_reg[`APRON_MODE_POST_LSB+:`APRON_MODE_POST_W];
  assign irq_enable = irq_enable_reg;

  // ---------------------------------------------------------------- 64-bit counters
  // An event in the same cycle as CLEAR_COUNTERS is kept, as for every clear in the block:
  // the counter restarts from the cleared value and still counts that event.
  always @* begin
    retired_next = ctrl_clear_counters ? 64'd0 : retired_reg;
    dropped_next = ctrl_clear_counters ? 64'd0 : dropped_reg;
    records_next = ctrl_clear_counters ? 64'd0 : records_reg;
    if (retire_inc) begin
      retired_next = retired_next + COUNTER_ONE;
    end
    if (drop_inc) begin
      dropped_next = dropped_next + COUNTER_ONE;
    end
    if (record_inc) begin
      records_next = records_next + COUNTER_ONE;
    end
  end

  // ---------------------------------------------------------------- snapshots
  // Reading a low half stores the live high half, so a following read of the high half
  // returns the value coherent with the low half already read.
  wire [31:0] cap_pc_lo;
  wire [31:0] cap_pc_hi;

  generate
    if (XLEN > 32) begin : g_pc_wide
      assign cap_pc_lo = cap_pc[31:0];
      assign cap_pc_hi = cap_pc[XLEN-1:32];
    end else begin : g_pc_narrow
      assign cap_pc_lo = cap_pc[31:0];
      assign cap_pc_hi = 32'd0;
    end
  endgenerate

  always @* begin
    snap_cap_cycle_next = snap_cap_cycle_reg;
    snap_cap_pc_next    = snap_cap_pc_reg;
    snap_cycle_next     = snap_cycle_reg;
    snap_retired_next   = snap_retired_reg;
    snap_dropped_next   = snap_dropped_reg;
    snap_records_next   = snap_records_reg;
    if (reg_rd_en) begin
      case (rd_word_addr)
        `APRON_REG_CAP_CYCLE_LO: snap_cap_cycle_next = cap_cycle[63:32];
        `APRON_REG_CAP_PC_LO:    snap_cap_pc_next = cap_pc_hi;
        `APRON_REG_CYCLE_LO:     snap_cycle_next = cycle_count[63:32];
        `APRON_REG_RETIRED_LO:   snap_retired_next = retired_reg[63:32];
        `APRON_REG_DROPPED_LO:   snap_dropped_next = dropped_reg[63:32];
        `APRON_REG_RECORDS_LO:   snap_records_next = records_reg[63:32];
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- read decode
  // Bits not named by a field read 0.
  reg [31:0] status_word;
  reg [31:0] cap_class_word;
  reg [31:0] sticky_word;

  always @* begin
    status_word = 32'd0;
    status_word[`APRON_STATUS_STATE_LSB+:`APRON_STATE_W] = arm_state;
    status_word[`APRON_STATUS_RAW_PAUSED] = raw_paused;
    status_word[`APRON_STATUS_UNTRACKED] = untracked_mode;
    status_word[`APRON_STATUS_OVERRUN] = sticky_classes[`APRON_CLASS_OVERRUN];
    status_word[`APRON_STATUS_OVERFLOW] = drops_pending;
    status_word[`APRON_STATUS_CAPTURE_VALID] = cap_valid;
    status_word[`APRON_STATUS_TS_STEP] = ts_step_err;
    status_word[`APRON_STATUS_LEVEL_LSB+:`APRON_STATUS_LEVEL_W] = fifo_level;
    status_word[`APRON_STATUS_INFLIGHT_LSB+:`APRON_INFLIGHT_W] = inflight_count;

    cap_class_word = 32'd0;
    cap_class_word[`APRON_CLASSREG_CLASS_LSB+:`APRON_NUM_CLASSES] = cap_class;
    cap_class_word[`APRON_CLASSREG_UNDERRUN] = cap_underrun;

    sticky_word = 32'd0;
    sticky_word[`APRON_CLASSREG_CLASS_LSB+:`APRON_NUM_CLASSES] = sticky_classes;
    sticky_word[`APRON_CLASSREG_UNDERRUN] = sticky_underrun;
  end

  reg rd_unmapped;

  always @* begin
    reg_rd_data = 32'd0;
    rd_unmapped = 1'b0;
    case (rd_word_addr)
      `APRON_REG_ID:           reg_rd_data = `APRON_ID_VALUE;
      `APRON_REG_VERSION:      reg_rd_data = `APRON_VERSION_VALUE;
      `APRON_REG_PARAM:        reg_rd_data = PARAM_WORD;
      // The W1P fields read 0.
      `APRON_REG_CTRL:         reg_rd_data = {31'd0, ctrl_enable_reg};
      `APRON_REG_MODE:         reg_rd_data = mode_reg;
      `APRON_REG_STATUS:       reg_rd_data = status_word;
      `APRON_REG_IRQ_ENABLE:   reg_rd_data = {{(32 - `APRON_IRQ_W) {1'b0}}, irq_enable_reg};
      `APRON_REG_IRQ_STATUS:   reg_rd_data = {{(32 - `APRON_IRQ_W) {1'b0}}, irq_status};
      `APRON_REG_CAP_CYCLE_LO: reg_rd_data = cap_cycle[31:0];
      `APRON_REG_CAP_CYCLE_HI: reg_rd_data = snap_cap_cycle_reg;
      `APRON_REG_CAP_PC_LO:    reg_rd_data = cap_pc_lo;
      `APRON_REG_CAP_PC_HI:    reg_rd_data = snap_cap_pc_reg;
      `APRON_REG_CAP_INSTR:    reg_rd_data = cap_instr;
      `APRON_REG_CAP_CLASS:    reg_rd_data = cap_class_word;
      `APRON_REG_STICKY:       reg_rd_data = sticky_word;
      `APRON_REG_CLASS_COUNT0: reg_rd_data = class_counts[0*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT1:        reg_rd_data = class_counts[1*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT2:        reg_rd_data = class_counts[2*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT3:        reg_rd_data = class_counts[3*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT4:        reg_rd_data = class_counts[4*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT5:        reg_rd_data = class_counts[5*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT6:        reg_rd_data = class_counts[6*COUNT_W+:COUNT_W];
      REG_CLASS_COUNT7:        reg_rd_data = class_counts[7*COUNT_W+:COUNT_W];
      `APRON_REG_CYCLE_LO:     reg_rd_data = cycle_count[31:0];
      `APRON_REG_CYCLE_HI:     reg_rd_data = snap_cycle_reg;
      `APRON_REG_RETIRED_LO:   reg_rd_data = retired_reg[31:0];
      `APRON_REG_RETIRED_HI:   reg_rd_data = snap_retired_reg;
      `APRON_REG_DROPPED_LO:   reg_rd_data = dropped_reg[31:0];
      `APRON_REG_DROPPED_HI:   reg_rd_data = snap_dropped_reg;
      `APRON_REG_RECORDS_LO:   reg_rd_data = records_reg[31:0];
      `APRON_REG_RECORDS_HI:   reg_rd_data = snap_records_reg;
      default:                 rd_unmapped = 1'b1;
    endcase
  end

  assign reg_rd_err = rd_unmapped;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg    <= CTRL_RESET[`APRON_CTRL_ENABLE];
      mode_reg           <= `APRON_MODE_RESET;
      irq_enable_reg     <= {`APRON_IRQ_W{1'b0}};
      retired_reg        <= 64'd0;
      dropped_reg        <= 64'd0;
      records_reg        <= 64'd0;
      snap_cap_cycle_reg <= 32'd0;
      snap_cap_pc_reg    <= 32'd0;
      snap_cycle_reg     <= 32'd0;
      snap_retired_reg   <= 32'd0;
      snap_dropped_reg   <= 32'd0;
      snap_records_reg   <= 32'd0;
    end else begin
      ctrl_enable_reg    <= ctrl_enable_next;
      mode_reg           <= mode_next;
      irq_enable_reg     <= irq_enable_next;
      retired_reg        <= retired_next;
      dropped_reg        <= dropped_next;
      records_reg        <= records_next;
      snap_cap_cycle_reg <= snap_cap_cycle_next;
      snap_cap_pc_reg    <= snap_cap_pc_next;
      snap_cycle_reg     <= snap_cycle_next;
      snap_retired_reg   <= snap_retired_next;
      snap_dropped_reg   <= snap_dropped_next;
      snap_records_reg   <= snap_records_next;
    end
  end

endmodule
