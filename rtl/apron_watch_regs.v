// apron_watch register map behind the AXI4-Lite slave's register bus: comparator and slot
// configuration with its write locks, enables, status, first-hit capture, HIT_COUNT counters,
// sticky and interrupt bits, the time (own counter or sampled shared time) and SLVERR decode.
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_regs #(
    parameter integer XLEN         = 32,
    parameter integer NUM_CMP      = 4,
    parameter integer INFLIGHT_MAX = 4,
    parameter integer EXT_TIMEBASE = 0
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     reg_wr_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `APRON_ADDR_W-1:0] reg_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                             31:0] reg_wr_data,
    input  wire [                              3:0] reg_wr_strb,
    output wire                                     reg_wr_err,
    input  wire                                     reg_rd_en,
    // addr[1:0] selects a byte inside a word and is ignored by a word-wide register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `APRON_ADDR_W-1:0] reg_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [                             31:0] reg_rd_data,
    output wire                                     reg_rd_err,
    output wire [                      NUM_CMP-1:0] cmp_enable,
    output wire [                   NUM_CMP*32-1:0] cmp_cfg,
    output wire [                 NUM_CMP*XLEN-1:0] cmp_a,
    output wire [                 NUM_CMP*XLEN-1:0] cmp_b,
    output wire [                      NUM_CMP-1:0] slot_enable,
    output wire [                   NUM_CMP*32-1:0] slot_cfg,
    output wire [NUM_CMP*`APRON_WATCH_WINDOW_W-1:0] slot_window,
    input  wire                                     synced,
    input  wire                                     paused,
    input  wire [            `APRON_INFLIGHT_W-1:0] inflight_count,
    input  wire                                     overflow_event,
    input  wire                                     underrun_event,
    input  wire [                      NUM_CMP-1:0] slot_qual_hit,
    input  wire                                     cand_valid,
    input  wire [                      NUM_CMP-1:0] cand_mask,
    input  wire [      `APRON_WATCH_SLOT_IDX_W-1:0] cand_slot,
    input  wire [                         XLEN-1:0] cand_pc,
    input  wire                                     cand_pc_valid,
    input  wire [ NUM_CMP*`APRON_WATCH_SINCE_W-1:0] hits_since_enable,
    input  wire [                      NUM_CMP-1:0] slot_armed,
    // The sampled shared time is read only with EXT_TIMEBASE = 1; with 0 the unit counts its
    // own cycles and the port is left unused by design.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                             63:0] cap_ts_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                     irq
);

  localparam integer MAX_CMP = `APRON_WATCH_MAX_CMP;
  localparam integer PAD_W = MAX_CMP - NUM_CMP;
  localparam integer IDX_W = `APRON_WATCH_SLOT_IDX_W;
  localparam integer COUNT_W = `APRON_WATCH_COUNT_W;
  localparam integer SINCE_W = `APRON_WATCH_SINCE_W;
  localparam integer WINDOW_W = `APRON_WATCH_WINDOW_W;
  localparam integer IRQ_W = `APRON_WATCH_IRQ_W;
  localparam integer STICKY_W = `APRON_WATCH_STICKY_W;
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_SAT = {COUNT_W{1'b1}};
  localparam [63:0] TIME_ONE = 64'd1;
  localparam [31:0] CMP_CFG_MASK = `APRON_WATCH_CFG_MASK;
  localparam [31:0] SLOT_CFG_MASK = `APRON_WATCH_SLOT_CFG_MASK;
  localparam [31:0] SLOT_CFG_RESET = `APRON_WATCH_SLOT_CFG_RESET;
  localparam [31:0] WINDOW_MASK = `APRON_WATCH_SLOT_WINDOW_MASK;
  localparam [IDX_W:0] NUM_CMP_WIDE = NUM_CMP[IDX_W:0];
  // The parameter word of PARAM; bits not named are zero.
  localparam [31:0] PARAM_XLEN64 = (XLEN == 64) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_NUM_CMP = NUM_CMP;
  localparam [31:0] PARAM_INFLIGHT = INFLIGHT_MAX;
  localparam [31:0] PARAM_EXT_TB = (EXT_TIMEBASE != 0) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_WORD = (PARAM_XLEN64 << `APRON_WATCH_PARAM_XLEN64)
                               | (PARAM_NUM_CMP << `APRON_WATCH_PARAM_NUM_CMP_LSB)
                               | (PARAM_INFLIGHT << `APRON_WATCH_PARAM_INFLIGHT_LSB)
                               | (PARAM_EXT_TB << `APRON_WATCH_PARAM_EXT_TIMEBASE);
  // Address fields of the comparator and slot blocks.
  localparam integer CMP_BLOCK_LSB = `APRON_WATCH_CMP_BLOCK_LSB;
  localparam integer CMP_INDEX_LSB = `APRON_WATCH_CMP_INDEX_LSB;
  localparam integer CMP_OFF_LSB = `APRON_WATCH_CMP_OFF_LSB;
  localparam integer CMP_OFF_W = `APRON_WATCH_CMP_OFF_W;
  localparam integer SLOT_BLOCK_LSB = `APRON_WATCH_SLOT_BLOCK_LSB;
  localparam integer SLOT_INDEX_LSB = `APRON_WATCH_SLOT_INDEX_LSB;
  localparam integer SLOT_OFF_LSB = `APRON_WATCH_SLOT_OFF_LSB;
  localparam integer SLOT_OFF_W = `APRON_WATCH_SLOT_OFF_W;

  // ---------------------------------------------------------------- addresses
  // addr[1:0] is ignored: every register is a whole 32-bit word. Comparator i answers at
  // 0x100 + 0x20 x i and slot i at 0x200 + 0x10 x i; the index and the word inside the
  // block come straight from the address bits.
  wire [`APRON_ADDR_W-1:0] wr_word_addr;
  wire [`APRON_ADDR_W-1:0] rd_word_addr;
  wire                     wr_in_cmp;
  wire [        IDX_W-1:0] wr_cmp_index;
  wire [    CMP_OFF_W-1:0] wr_cmp_offset;
  wire                     wr_in_slot;
  wire [        IDX_W-1:0] wr_slot_index;
  wire [   SLOT_OFF_W-1:0] wr_slot_offset;
  wire                     rd_in_cmp;
  wire [        IDX_W-1:0] rd_cmp_index;
  wire [    CMP_OFF_W-1:0] rd_cmp_offset;
  wire                     rd_in_slot;
  wire [        IDX_W-1:0] rd_slot_index;
  wire [   SLOT_OFF_W-1:0] rd_slot_offset;

  assign wr_word_addr = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign rd_word_addr = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};
  assign wr_cmp_index = reg_wr_addr[CMP_INDEX_LSB+:IDX_W];
  assign wr_cmp_offset = reg_wr_addr[CMP_OFF_LSB+:CMP_OFF_W];
  assign wr_in_cmp      = (reg_wr_addr[`APRON_ADDR_W-1:CMP_BLOCK_LSB] == `APRON_WATCH_CMP_BLOCK)
                       && ({1'b0, wr_cmp_index} < NUM_CMP_WIDE);
  assign wr_slot_index = reg_wr_addr[SLOT_INDEX_LSB+:IDX_W];
  assign wr_slot_offset = reg_wr_addr[SLOT_OFF_LSB+:SLOT_OFF_W];
  assign wr_in_slot     = (reg_wr_addr[`APRON_ADDR_W-1:SLOT_BLOCK_LSB] == `APRON_WATCH_SLOT_BLOCK)
                       && ({1'b0, wr_slot_index} < NUM_CMP_WIDE);
  assign rd_cmp_index = reg_rd_addr[CMP_INDEX_LSB+:IDX_W];
  assign rd_cmp_offset = reg_rd_addr[CMP_OFF_LSB+:CMP_OFF_W];
  assign rd_in_cmp      = (reg_rd_addr[`APRON_ADDR_W-1:CMP_BLOCK_LSB] == `APRON_WATCH_CMP_BLOCK)
                       && ({1'b0, rd_cmp_index} < NUM_CMP_WIDE);
  assign rd_slot_index = reg_rd_addr[SLOT_INDEX_LSB+:IDX_W];
  assign rd_slot_offset = reg_rd_addr[SLOT_OFF_LSB+:SLOT_OFF_W];
  assign rd_in_slot     = (reg_rd_addr[`APRON_ADDR_W-1:SLOT_BLOCK_LSB] == `APRON_WATCH_SLOT_BLOCK)
                       && ({1'b0, rd_slot_index} < NUM_CMP_WIDE);

  wire [31:0] byte_mask;

  assign byte_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };

  // ---------------------------------------------------------------- global state
  reg  [ NUM_CMP-1:0] cmp_enable_reg;
  reg  [ NUM_CMP-1:0] cmp_enable_next;
  reg  [ NUM_CMP-1:0] slot_enable_reg;
  reg  [ NUM_CMP-1:0] slot_enable_next;
  reg  [   IRQ_W-1:0] irq_enable_reg;
  reg  [   IRQ_W-1:0] irq_enable_next;
  reg  [   IRQ_W-1:0] irq_status_reg;
  reg  [   IRQ_W-1:0] irq_status_next;
  reg  [STICKY_W-1:0] sticky_reg;
  reg  [STICKY_W-1:0] sticky_next;
  reg                 irq_reg;
  wire                irq_next;
  reg                 cap_valid_reg;
  reg                 cap_valid_next;
  reg  [        63:0] cap_cycle_reg;
  reg  [        63:0] cap_cycle_next;
  reg  [    XLEN-1:0] cap_pc_reg;
  reg  [    XLEN-1:0] cap_pc_next;
  reg                 cap_pc_valid_reg;
  reg                 cap_pc_valid_next;
  reg  [ NUM_CMP-1:0] cap_mask_reg;
  reg  [ NUM_CMP-1:0] cap_mask_next;
  reg  [   IDX_W-1:0] cap_slot_reg;
  reg  [   IDX_W-1:0] cap_slot_next;
  reg  [        31:0] snap_cap_cycle_reg;
  reg  [        31:0] snap_cap_cycle_next;
  reg  [        31:0] snap_cap_pc_reg;
  reg  [        31:0] snap_cap_pc_next;
  reg  [        31:0] snap_cycle_reg;
  reg  [        31:0] snap_cycle_next;

  // ---------------------------------------------------------------- write decode
  // The global registers CTRL, the enables, IRQ_ENABLE and the two W1C registers take a
  // write; a comparator or slot register takes one while its enable bit is 0 and the
  // configuration it would hold is legal. Every other address answers SLVERR, no side effect.
  reg                 wr_global_allowed;
  wire [ NUM_CMP-1:0] cmp_wr_allowed;
  wire [ NUM_CMP-1:0] slot_wr_allowed;

  always @* begin
    case (wr_word_addr)
      `APRON_WATCH_REG_CTRL:        wr_global_allowed = 1'b1;
      `APRON_WATCH_REG_CMP_ENABLE:  wr_global_allowed = 1'b1;
      `APRON_WATCH_REG_SLOT_ENABLE: wr_global_allowed = 1'b1;
      `APRON_WATCH_REG_IRQ_ENABLE:  wr_global_allowed = 1'b1;
      `APRON_WATCH_REG_IRQ_STATUS:  wr_global_allowed = 1'b1;
      `APRON_WATCH_REG_STICKY:      wr_global_allowed = 1'b1;
      default:                      wr_global_allowed = 1'b0;
    endcase
  end

  wire wr_allowed;
  wire wr_ok;

  assign wr_allowed = wr_global_allowed || (|cmp_wr_allowed) || (|slot_wr_allowed);
  assign reg_wr_err = !wr_allowed;
  assign wr_ok      = reg_wr_en && wr_allowed;

  wire wr_ctrl;
  wire wr_cmp_enable;
  wire wr_slot_enable;
  wire wr_irq_enable;
  wire wr_irq_status;
  wire wr_sticky;

  assign wr_ctrl        = wr_ok && (wr_word_addr == `APRON_WATCH_REG_CTRL);
  assign wr_cmp_enable  = wr_ok && (wr_word_addr == `APRON_WATCH_REG_CMP_ENABLE);
  assign wr_slot_enable = wr_ok && (wr_word_addr == `APRON_WATCH_REG_SLOT_ENABLE);
  assign wr_irq_enable  = wr_ok && (wr_word_addr == `APRON_WATCH_REG_IRQ_ENABLE);
  assign wr_irq_status  = wr_ok && (wr_word_addr == `APRON_WATCH_REG_IRQ_STATUS);
  assign wr_sticky      = wr_ok && (wr_word_addr == `APRON_WATCH_REG_STICKY);

  // Strobes and clears act in the write cycle, so their effect is in force from the first
  // cycle BVALID is high, like a stored field. Their fields are the two low bits.
  localparam integer STROBE_BITS = 2;
  wire [STROBE_BITS-1:0] wr_bits;
  wire                   clear_capture;
  wire                   clear_counters;
  wire [      IRQ_W-1:0] irq_clear;
  wire [   STICKY_W-1:0] sticky_clear;

  assign wr_bits        = reg_wr_data[STROBE_BITS-1:0] & byte_mask[STROBE_BITS-1:0];
  assign clear_capture  = wr_ctrl && wr_bits[`APRON_WATCH_CTRL_CLEAR_CAPTURE];
  assign clear_counters = wr_ctrl && wr_bits[`APRON_WATCH_CTRL_CLEAR_COUNTERS];
  assign irq_clear      = {IRQ_W{wr_irq_status}} & wr_bits[IRQ_W-1:0];
  assign sticky_clear   = {STICKY_W{wr_sticky}} & wr_bits[STICKY_W-1:0];

  always @* begin
    cmp_enable_next  = cmp_enable_reg;
    slot_enable_next = slot_enable_reg;
    irq_enable_next  = irq_enable_reg;
    if (wr_cmp_enable && reg_wr_strb[0]) begin
      cmp_enable_next = reg_wr_data[NUM_CMP-1:0];
    end
    if (wr_slot_enable && reg_wr_strb[0]) begin
      slot_enable_next = reg_wr_data[NUM_CMP-1:0];
    end
    if (wr_irq_enable && reg_wr_strb[0]) begin
      irq_enable_next = reg_wr_data[IRQ_W-1:0];
    end
  end

  // ---------------------------------------------------------------- comparator registers
  wire [NUM_CMP*32-1:0] cmp_rd_words;
  wire [   NUM_CMP-1:0] cmp_rd_mapped;

  genvar index;
  generate
    for (index = 0; index < NUM_CMP; index = index + 1) begin : g_cmp
      reg  [31:0] cfg_reg;
      reg  [31:0] cfg_next;
      reg  [31:0] a_lo_reg;
      reg  [31:0] a_lo_next;
      reg  [31:0] b_lo_reg;
      reg  [31:0] b_lo_next;
      wire [31:0] a_hi_word;
      wire [31:0] b_hi_word;
      wire        wr_here;
      wire        rd_here;
      wire [31:0] cfg_written;
      wire        cfg_legal;
      wire        offset_mapped;
      reg  [31:0] rd_word;

      assign wr_here = wr_in_cmp && (wr_cmp_index == index[IDX_W-1:0]);
      assign rd_here = rd_in_cmp && (rd_cmp_index == index[IDX_W-1:0]);
      // The configuration as it would be after the byte strobes decides its legality.
      assign cfg_written = ((cfg_reg & ~byte_mask) | (reg_wr_data & byte_mask)) & CMP_CFG_MASK;
      assign cfg_legal = (cfg_written[`APRON_WATCH_CFG_SRC_LSB+:`APRON_WATCH_SRC_W]
                          != `APRON_WATCH_SRC_RESERVED)
                      && (cfg_written[`APRON_WATCH_CFG_MODE_LSB+:`APRON_WATCH_MODE_W]
                          != `APRON_WATCH_MODE_RESERVED);
      assign offset_mapped = (wr_cmp_offset == `APRON_WATCH_CMP_OFF_CFG) ? cfg_legal
                           : (wr_cmp_offset == `APRON_WATCH_CMP_OFF_A_LO)
                          || (wr_cmp_offset == `APRON_WATCH_CMP_OFF_B_LO)
                          || ((XLEN == 64) && ((wr_cmp_offset == `APRON_WATCH_CMP_OFF_A_HI)
                                           || (wr_cmp_offset == `APRON_WATCH_CMP_OFF_B_HI)));
      assign cmp_wr_allowed[index] = wr_here && !cmp_enable_reg[index] && offset_mapped;

      always @* begin
        cfg_next  = cfg_reg;
        a_lo_next = a_lo_reg;
        b_lo_next = b_lo_reg;
        if (wr_ok && wr_here) begin
          case (wr_cmp_offset)
            `APRON_WATCH_CMP_OFF_CFG: cfg_next = cfg_written;
            `APRON_WATCH_CMP_OFF_A_LO:
            a_lo_next = (a_lo_reg & ~byte_mask) | (reg_wr_data & byte_mask);
            `APRON_WATCH_CMP_OFF_B_LO:
            b_lo_next = (b_lo_reg & ~byte_mask) | (reg_wr_data & byte_mask);
            default: begin
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          cfg_reg  <= 32'd0;
          a_lo_reg <= 32'd0;
          b_lo_reg <= 32'd0;
        end else begin
          cfg_reg  <= cfg_next;
          a_lo_reg <= a_lo_next;
          b_lo_reg <= b_lo_next;
        end
      end

      if (XLEN == 64) begin : g_wide
        reg [31:0] a_hi_reg;
        reg [31:0] a_hi_next;
        reg [31:0] b_hi_reg;
        reg [31:0] b_hi_next;

        always @* begin
          a_hi_next = a_hi_reg;
          b_hi_next = b_hi_reg;
          if (wr_ok && wr_here && (wr_cmp_offset == `APRON_WATCH_CMP_OFF_A_HI)) begin
            a_hi_next = (a_hi_reg & ~byte_mask) | (reg_wr_data & byte_mask);
          end
          if (wr_ok && wr_here && (wr_cmp_offset == `APRON_WATCH_CMP_OFF_B_HI)) begin
            b_hi_next = (b_hi_reg & ~byte_mask) | (reg_wr_data & byte_mask);
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            a_hi_reg <= 32'd0;
            b_hi_reg <= 32'd0;
          end else begin
            a_hi_reg <= a_hi_next;
            b_hi_reg <= b_hi_next;
          end
        end

        assign a_hi_word = a_hi_reg;
        assign b_hi_word = b_hi_reg;
        assign cmp_a[index*XLEN+:XLEN] = {a_hi_reg, a_lo_reg};
        assign cmp_b[index*XLEN+:XLEN] = {b_hi_reg, b_lo_reg};
      end else begin : g_narrow
        assign a_hi_word = 32'd0;
        assign b_hi_word = 32'd0;
        assign cmp_a[index*XLEN+:XLEN] = a_lo_reg;
        assign cmp_b[index*XLEN+:XLEN] = b_lo_reg;
      end

      // The HI halves are mapped at XLEN 64 only.
      always @* begin
        rd_word = 32'd0;
        case (rd_cmp_offset)
          `APRON_WATCH_CMP_OFF_CFG:  rd_word = cfg_reg;
          `APRON_WATCH_CMP_OFF_A_LO: rd_word = a_lo_reg;
          `APRON_WATCH_CMP_OFF_A_HI: rd_word = a_hi_word;
          `APRON_WATCH_CMP_OFF_B_LO: rd_word = b_lo_reg;
          `APRON_WATCH_CMP_OFF_B_HI: rd_word = b_hi_word;
          default: begin
          end
        endcase
      end

      assign cmp_rd_words[index*32+:32] = rd_word;
      assign cmp_rd_mapped[index] = rd_here
          && ((rd_cmp_offset == `APRON_WATCH_CMP_OFF_CFG)
           || (rd_cmp_offset == `APRON_WATCH_CMP_OFF_A_LO)
           || (rd_cmp_offset == `APRON_WATCH_CMP_OFF_B_LO)
           || ((XLEN == 64) && ((rd_cmp_offset == `APRON_WATCH_CMP_OFF_A_HI)
                            || (rd_cmp_offset == `APRON_WATCH_CMP_OFF_B_HI))));
      assign cmp_cfg[index*32+:32] = cfg_reg;
    end
  endgenerate

  // ---------------------------------------------------------------- slot registers
  wire [NUM_CMP*32-1:0] slot_rd_words;
  wire [   NUM_CMP-1:0] slot_rd_mapped;

  generate
    for (index = 0; index < NUM_CMP; index = index + 1) begin : g_slot
      reg  [       31:0] cfg_reg;
      reg  [       31:0] cfg_next;
      reg  [       31:0] window_reg;
      reg  [       31:0] window_next;
      reg  [COUNT_W-1:0] hit_count_reg;
      reg  [COUNT_W-1:0] hit_count_next;
      wire               wr_here;
      wire               rd_here;
      wire [       31:0] cfg_written;
      wire               cfg_legal;
      wire               offset_mapped;
      reg  [       31:0] rd_word;
      reg  [       31:0] state_word;

      assign wr_here = wr_in_slot && (wr_slot_index == index[IDX_W-1:0]);
      assign rd_here = rd_in_slot && (rd_slot_index == index[IDX_W-1:0]);
      assign cfg_written = ((cfg_reg & ~byte_mask) | (reg_wr_data & byte_mask)) & SLOT_CFG_MASK;
      assign cfg_legal = {1'b0, cfg_written[`APRON_WATCH_SLOT_ARM_LSB+:IDX_W]} < NUM_CMP_WIDE;
      // HIT_COUNT and SLOT_STATE are read-only.
      assign offset_mapped = (wr_slot_offset == `APRON_WATCH_SLOT_OFF_CFG) ? cfg_legal
                           : (wr_slot_offset == `APRON_WATCH_SLOT_OFF_WINDOW);
      assign slot_wr_allowed[index] = wr_here && !slot_enable_reg[index] && offset_mapped;

      always @* begin
        cfg_next    = cfg_reg;
        window_next = window_reg;
        if (wr_ok && wr_here && (wr_slot_offset == `APRON_WATCH_SLOT_OFF_CFG)) begin
          cfg_next = cfg_written;
        end
        if (wr_ok && wr_here && (wr_slot_offset == `APRON_WATCH_SLOT_OFF_WINDOW)) begin
          window_next = ((window_reg & ~byte_mask) | (reg_wr_data & byte_mask)) & WINDOW_MASK;
        end
      end

      // A qualified hit in the cycle of CLEAR_COUNTERS is counted after the clear.
      always @* begin
        hit_count_next = clear_counters ? {COUNT_W{1'b0}} : hit_count_reg;
        if (slot_qual_hit[index] && (hit_count_next != COUNT_SAT)) begin
          hit_count_next = hit_count_next + COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          cfg_reg       <= SLOT_CFG_RESET;
          window_reg    <= 32'd0;
          hit_count_reg <= {COUNT_W{1'b0}};
        end else begin
          cfg_reg       <= cfg_next;
          window_reg    <= window_next;
          hit_count_reg <= hit_count_next;
        end
      end

      // Bits not named by a field read 0.
      always @* begin
        state_word = 32'd0;
        state_word[`APRON_WATCH_STATE_SINCE_LSB+:SINCE_W] =
            hits_since_enable[index*SINCE_W+:SINCE_W];
        state_word[`APRON_WATCH_STATE_ARMED] = slot_armed[index];
      end

      always @* begin
        rd_word = 32'd0;
        case (rd_slot_offset)
          `APRON_WATCH_SLOT_OFF_CFG:    rd_word = cfg_reg;
          `APRON_WATCH_SLOT_OFF_WINDOW: rd_word = window_reg;
          `APRON_WATCH_SLOT_OFF_HITS:   rd_word = hit_count_reg;
          `APRON_WATCH_SLOT_OFF_STATE:  rd_word = state_word;
          default: begin
          end
        endcase
      end

      assign slot_rd_words[index*32+:32] = rd_word;
      assign slot_rd_mapped[index] = rd_here;
      assign slot_cfg[index*32+:32] = cfg_reg;
      assign slot_window[index*WINDOW_W+:WINDOW_W] = window_reg[WINDOW_W-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------- time
  wire [63:0] time_now;

  generate
    if (EXT_TIMEBASE != 0) begin : g_shared
      // The capture stage's sample of the shared time: the time at which the core drove the
      // pins judged in this cycle.
      assign time_now = cap_ts_value;
    end else begin : g_own
      reg [63:0] cycle_count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          cycle_count_reg <= 64'd0;
        end else begin
          cycle_count_reg <= cycle_count_reg + TIME_ONE;
        end
      end

      assign time_now = cycle_count_reg;
    end
  endgenerate

  // ---------------------------------------------------------------- capture, sticky and irq
  // The first hit while no capture is held is captured; CLEAR_CAPTURE zeroes the capture and
  // wins over a hit in its own cycle. Every sticky and interrupt bit wins over its own clear.
  always @* begin
    cap_valid_next    = cap_valid_reg;
    cap_cycle_next    = cap_cycle_reg;
    cap_pc_next       = cap_pc_reg;
    cap_pc_valid_next = cap_pc_valid_reg;
    cap_mask_next     = cap_mask_reg;
    cap_slot_next     = cap_slot_reg;
    if (clear_capture) begin
      cap_valid_next    = 1'b0;
      cap_cycle_next    = 64'd0;
      cap_pc_next       = {XLEN{1'b0}};
      cap_pc_valid_next = 1'b0;
      cap_mask_next     = {NUM_CMP{1'b0}};
      cap_slot_next     = {IDX_W{1'b0}};
    end else if (cand_valid && !cap_valid_reg) begin
      cap_valid_next    = 1'b1;
      cap_cycle_next    = time_now;
      cap_pc_next       = cand_pc;
      cap_pc_valid_next = cand_pc_valid;
      cap_mask_next     = cand_mask;
      cap_slot_next     = cand_slot;
    end
  end

  wire [IRQ_W-1:0] irq_event;
  wire [STICKY_W-1:0] sticky_event;

  assign irq_event[`APRON_WATCH_IRQ_HIT]            = cand_valid;
  assign irq_event[`APRON_WATCH_IRQ_OVERFLOW]       = overflow_event;
  assign sticky_event[`APRON_WATCH_STICKY_OVERFLOW] = overflow_event;
  assign sticky_event[`APRON_WATCH_STICKY_UNDERRUN] = underrun_event;

  always @* begin
    irq_status_next = (irq_status_reg & ~irq_clear) | irq_event;
    sticky_next     = (sticky_reg & ~sticky_clear) | sticky_event;
  end

  assign irq_next = |(irq_status_reg & irq_enable_reg);
  assign irq      = irq_reg;

  // ---------------------------------------------------------------- snapshots
  // Reading a low half stores the live high half, so a following read of the high half
  // returns the value coherent with the low half already read.
  wire [31:0] cap_pc_hi;

  generate
    if (XLEN == 64) begin : g_pc_wide
      assign cap_pc_hi = cap_pc_reg[XLEN-1:32];
    end else begin : g_pc_narrow
      assign cap_pc_hi = 32'd0;
    end
  endgenerate

  always @* begin
    snap_cap_cycle_next = snap_cap_cycle_reg;
    snap_cap_pc_next    = snap_cap_pc_reg;
    snap_cycle_next     = snap_cycle_reg;
    if (reg_rd_en) begin
      case (rd_word_addr)
        `APRON_WATCH_REG_CAP_CYCLE_LO: snap_cap_cycle_next = cap_cycle_reg[63:32];
        `APRON_WATCH_REG_CAP_PC_LO:    snap_cap_pc_next = cap_pc_hi;
        `APRON_WATCH_REG_CYCLE_LO:     snap_cycle_next = time_now[63:32];
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- read decode
  // Bits not named by a field read 0.
  wire [MAX_CMP-1:0] cmp_enable_word;
  wire [MAX_CMP-1:0] slot_enable_word;
  wire [MAX_CMP-1:0] armed_word;
  wire [MAX_CMP-1:0] cap_mask_word;

  generate
    if (PAD_W > 0) begin : g_pad
      assign cmp_enable_word  = {{PAD_W{1'b0}}, cmp_enable_reg};
      assign slot_enable_word = {{PAD_W{1'b0}}, slot_enable_reg};
      assign armed_word       = {{PAD_W{1'b0}}, slot_armed};
      assign cap_mask_word    = {{PAD_W{1'b0}}, cap_mask_reg};
    end else begin : g_no_pad
      assign cmp_enable_word  = cmp_enable_reg;
      assign slot_enable_word = slot_enable_reg;
      assign armed_word       = slot_armed;
      assign cap_mask_word    = cap_mask_reg;
    end
  endgenerate

  reg [31:0] status_word;
  reg [31:0] cap_info_word;

  always @* begin
    status_word = 32'd0;
    status_word[`APRON_WATCH_STATUS_SYNCED] = synced;
    status_word[`APRON_WATCH_STATUS_PAUSED] = paused;
    status_word[`APRON_WATCH_STATUS_INFLIGHT_LSB+:`APRON_INFLIGHT_W] = inflight_count;
    status_word[`APRON_WATCH_STATUS_ARMED_LSB+:MAX_CMP] = armed_word;

    cap_info_word = 32'd0;
    cap_info_word[`APRON_WATCH_INFO_MASK_LSB+:MAX_CMP] = cap_mask_word;
    cap_info_word[`APRON_WATCH_INFO_SLOT_LSB+:IDX_W] = cap_slot_reg;
    cap_info_word[`APRON_WATCH_INFO_PC_VALID] = cap_pc_valid_reg;
    cap_info_word[`APRON_WATCH_INFO_VALID] = cap_valid_reg;
  end

  // The block registers: at most one comparator and one slot match the read address.
  reg     [31:0] block_rd_data;
  reg            block_rd_mapped;
  integer        block;

  always @* begin
    block_rd_data   = 32'd0;
    block_rd_mapped = 1'b0;
    for (block = 0; block < NUM_CMP; block = block + 1) begin
      if (cmp_rd_mapped[block]) begin
        block_rd_data   = cmp_rd_words[block*32+:32];
        block_rd_mapped = 1'b1;
      end
      if (slot_rd_mapped[block]) begin
        block_rd_data   = slot_rd_words[block*32+:32];
        block_rd_mapped = 1'b1;
      end
    end
  end

  wire [31:0] cap_pc_lo;

  assign cap_pc_lo = cap_pc_reg[31:0];

  reg rd_unmapped;

  always @* begin
    reg_rd_data = 32'd0;
    rd_unmapped = 1'b0;
    case (rd_word_addr)
      `APRON_WATCH_REG_ID:           reg_rd_data = `APRON_WATCH_ID_VALUE;
      `APRON_WATCH_REG_VERSION:      reg_rd_data = `APRON_WATCH_VERSION_VALUE;
      `APRON_WATCH_REG_PARAM:        reg_rd_data = PARAM_WORD;
      // CTRL holds only W1P fields and reads 0.
      `APRON_WATCH_REG_CTRL:         reg_rd_data = 32'd0;
      `APRON_WATCH_REG_CMP_ENABLE:   reg_rd_data = {24'd0, cmp_enable_word};
      `APRON_WATCH_REG_SLOT_ENABLE:  reg_rd_data = {24'd0, slot_enable_word};
      `APRON_WATCH_REG_STATUS:       reg_rd_data = status_word;
      `APRON_WATCH_REG_IRQ_ENABLE:   reg_rd_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      `APRON_WATCH_REG_IRQ_STATUS:   reg_rd_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `APRON_WATCH_REG_STICKY:       reg_rd_data = {{(32 - STICKY_W) {1'b0}}, sticky_reg};
      `APRON_WATCH_REG_CAP_CYCLE_LO: reg_rd_data = cap_cycle_reg[31:0];
      `APRON_WATCH_REG_CAP_CYCLE_HI: reg_rd_data = snap_cap_cycle_reg;
      `APRON_WATCH_REG_CAP_PC_LO:    reg_rd_data = cap_pc_lo;
      `APRON_WATCH_REG_CAP_PC_HI:    reg_rd_data = snap_cap_pc_reg;
      `APRON_WATCH_REG_CAP_INFO:     reg_rd_data = cap_info_word;
      `APRON_WATCH_REG_CYCLE_LO:     reg_rd_data = time_now[31:0];
      `APRON_WATCH_REG_CYCLE_HI:     reg_rd_data = snap_cycle_reg;
      default: begin
        if (block_rd_mapped) begin
          reg_rd_data = block_rd_data;
        end else begin
          rd_unmapped = 1'b1;
        end
      end
    endcase
  end

  assign reg_rd_err  = rd_unmapped;
  assign cmp_enable  = cmp_enable_reg;
  assign slot_enable = slot_enable_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_enable_reg     <= {NUM_CMP{1'b0}};
      slot_enable_reg    <= {NUM_CMP{1'b0}};
      irq_enable_reg     <= {IRQ_W{1'b0}};
      irq_status_reg     <= {IRQ_W{1'b0}};
      sticky_reg         <= {STICKY_W{1'b0}};
      irq_reg            <= 1'b0;
      cap_valid_reg      <= 1'b0;
      cap_cycle_reg      <= 64'd0;
      cap_pc_reg         <= {XLEN{1'b0}};
      cap_pc_valid_reg   <= 1'b0;
      cap_mask_reg       <= {NUM_CMP{1'b0}};
      cap_slot_reg       <= {IDX_W{1'b0}};
      snap_cap_cycle_reg <= 32'd0;
      snap_cap_pc_reg    <= 32'd0;
      snap_cycle_reg     <= 32'd0;
    end else begin
      cmp_enable_reg     <= cmp_enable_next;
      slot_enable_reg    <= slot_enable_next;
      irq_enable_reg     <= irq_enable_next;
      irq_status_reg     <= irq_status_next;
      sticky_reg         <= sticky_next;
      irq_reg            <= irq_next;
      cap_valid_reg      <= cap_valid_next;
      cap_cycle_reg      <= cap_cycle_next;
      cap_pc_reg         <= cap_pc_next;
      cap_pc_valid_reg   <= cap_pc_valid_next;
      cap_mask_reg       <= cap_mask_next;
      cap_slot_reg       <= cap_slot_next;
      snap_cap_cycle_reg <= snap_cap_cycle_next;
      snap_cap_pc_reg    <= snap_cap_pc_next;
      snap_cycle_reg     <= snap_cycle_next;
    end
  end

endmodule
