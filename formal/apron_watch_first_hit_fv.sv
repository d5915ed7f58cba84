// Formal harness of the first-hit capture in apron_watch_regs (doc/watch.rst, "Trigger slots",
// "Register map"): free register bus, candidates and time, a shadow model of the capture from
// the document, and immediate assertions for sby: the first hit while none is held is taken,
// held until CTRL.CLEAR_CAPTURE zeroes it, not taken in the clear's cycle, and read back by the
// capture registers. Lemmas for k-induction (FV_LEMMAS) read the unit's state.
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_first_hit_fv #(
    parameter integer XLEN         = 32,
    parameter integer NUM_CMP      = 2,
    parameter integer EXT_TIMEBASE = 0
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    reg_wr_en,
    input wire [               `APRON_ADDR_W-1:0] reg_wr_addr,
    input wire [                            31:0] reg_wr_data,
    input wire [                             3:0] reg_wr_strb,
    input wire                                    reg_rd_en,
    input wire [               `APRON_ADDR_W-1:0] reg_rd_addr,
    input wire                                    synced,
    input wire                                    paused,
    input wire [           `APRON_INFLIGHT_W-1:0] inflight_count,
    input wire                                    overflow_event,
    input wire                                    underrun_event,
    input wire [                     NUM_CMP-1:0] slot_qual_hit,
    input wire                                    cand_valid,
    input wire [                     NUM_CMP-1:0] cand_mask,
    input wire [     `APRON_WATCH_SLOT_IDX_W-1:0] cand_slot,
    input wire [                        XLEN-1:0] cand_pc,
    input wire                                    cand_pc_valid,
    input wire [NUM_CMP*`APRON_WATCH_SINCE_W-1:0] hits_since_enable,
    input wire [                     NUM_CMP-1:0] slot_armed,
    input wire [                            63:0] cap_ts_value
);

  localparam integer IDX_W = `APRON_WATCH_SLOT_IDX_W;
  localparam integer MAX_CMP = `APRON_WATCH_MAX_CMP;

  wire                                     reg_wr_err;
  wire [                             31:0] reg_rd_data;
  wire                                     reg_rd_err;
  wire [                      NUM_CMP-1:0] cmp_enable;
  wire [                   NUM_CMP*32-1:0] cmp_cfg;
  wire [                 NUM_CMP*XLEN-1:0] cmp_a;
  wire [                 NUM_CMP*XLEN-1:0] cmp_b;
  wire [                      NUM_CMP-1:0] slot_enable;
  wire [                   NUM_CMP*32-1:0] slot_cfg;
  wire [NUM_CMP*`APRON_WATCH_WINDOW_W-1:0] slot_window;
  wire                                     irq;

  apron_watch_regs #(
      .XLEN        (XLEN),
      .NUM_CMP     (NUM_CMP),
      .INFLIGHT_MAX(4),
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) u_watch_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_wr_en        (reg_wr_en),
      .reg_wr_addr      (reg_wr_addr),
      .reg_wr_data      (reg_wr_data),
      .reg_wr_strb      (reg_wr_strb),
      .reg_wr_err       (reg_wr_err),
      .reg_rd_en        (reg_rd_en),
      .reg_rd_addr      (reg_rd_addr),
      .reg_rd_data      (reg_rd_data),
      .reg_rd_err       (reg_rd_err),
      .cmp_enable       (cmp_enable),
      .cmp_cfg          (cmp_cfg),
      .cmp_a            (cmp_a),
      .cmp_b            (cmp_b),
      .slot_enable      (slot_enable),
      .slot_cfg         (slot_cfg),
      .slot_window      (slot_window),
      .synced           (synced),
      .paused           (paused),
      .inflight_count   (inflight_count),
      .overflow_event   (overflow_event),
      .underrun_event   (underrun_event),
      .slot_qual_hit    (slot_qual_hit),
      .cand_valid       (cand_valid),
      .cand_mask        (cand_mask),
      .cand_slot        (cand_slot),
      .cand_pc          (cand_pc),
      .cand_pc_valid    (cand_pc_valid),
      .hits_since_enable(hits_since_enable),
      .slot_armed       (slot_armed),
      .cap_ts_value     (cap_ts_value),
      .irq              (irq)
  );

  // ------------------------------------------------------------------ environment
  // The run starts in reset; reset in operation, the register bus and the candidates are free,
  // except that a candidate's event pc is zero when it is not valid (apron_watch_cmp gives an
  // event pc of zero whenever its valid bit is 0, and apron_watch_slots passes both through).
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) begin
    if (!f_past_valid) assume (!rst_n);
    if (cand_valid && !cand_pc_valid) assume (cand_pc == {XLEN{1'b0}});
  end

  // ------------------------------------------------------------------ shadow model
  wire [`APRON_ADDR_W-1:0] f_wr_word = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire [`APRON_ADDR_W-1:0] f_rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};
  // CTRL is W1P and always writable: CLEAR_CAPTURE pulses when its byte is strobed.
  wire f_clear = reg_wr_en && f_wr_word == `APRON_WATCH_REG_CTRL && reg_wr_strb[0] &&
      reg_wr_data[`APRON_WATCH_CTRL_CLEAR_CAPTURE];
  wire f_take = cand_valid && !f_clear;

  // The time of this cycle: the own cycle counter (0 in the first cycle after reset) or the
  // sampled shared time.
  reg [63:0] f_cycles;
  wire [63:0] f_time = (EXT_TIMEBASE != 0) ? cap_ts_value : f_cycles;

  reg f_valid;
  reg [63:0] f_cycle;
  reg [XLEN-1:0] f_pc;
  reg f_pc_valid;
  reg [NUM_CMP-1:0] f_mask;
  reg [IDX_W-1:0] f_slot;
  // The high halves stored by a read of the low half, for the HI reads.
  reg [31:0] f_cycle_snap;
  reg [31:0] f_pc_snap;
  // For the covers only: a clear in a cycle with a hit, and captures since reset.
  reg f_clear_with_hit;
  reg [1:0] f_captures;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_cycles <= 64'd0;
    end else begin
      f_cycles <= f_cycles + 64'd1;
    end
    if (!rst_n || f_clear) begin
      f_valid    <= 1'b0;
      f_cycle    <= 64'd0;
      f_pc       <= {XLEN{1'b0}};
      f_pc_valid <= 1'b0;
      f_mask     <= {NUM_CMP{1'b0}};
      f_slot     <= {IDX_W{1'b0}};
    end else if (f_take && !f_valid) begin
      f_valid    <= 1'b1;
      f_cycle    <= f_time;
      f_pc       <= cand_pc_valid ? cand_pc : {XLEN{1'b0}};
      f_pc_valid <= cand_pc_valid;
      f_mask     <= cand_mask;
      f_slot     <= cand_slot;
    end
    if (!rst_n) begin
      f_cycle_snap <= 32'd0;
      f_pc_snap    <= 32'd0;
    end else if (reg_rd_en && f_rd_word == `APRON_WATCH_REG_CAP_CYCLE_LO) begin
      f_cycle_snap <= f_cycle[63:32];
    end else if (reg_rd_en && f_rd_word == `APRON_WATCH_REG_CAP_PC_LO) begin
      f_pc_snap <= (XLEN > 32) ? f_pc[XLEN-1:XLEN-32] : 32'd0;
    end
    if (!rst_n) begin
      f_clear_with_hit <= 1'b0;
      f_captures       <= 2'd0;
    end else begin
      if (f_clear && cand_valid) f_clear_with_hit <= 1'b1;
      if (f_take && !f_valid && f_captures != 2'd3) f_captures <= f_captures + 2'd1;
    end
  end

  reg [31:0] f_info;
  always @(*) begin
    f_info = 32'd0;
    f_info[`APRON_WATCH_INFO_MASK_LSB+:MAX_CMP] = {{(MAX_CMP - NUM_CMP) {1'b0}}, f_mask};
    f_info[`APRON_WATCH_INFO_SLOT_LSB+:IDX_W] = f_slot;
    f_info[`APRON_WATCH_INFO_PC_VALID] = f_pc_valid;
    f_info[`APRON_WATCH_INFO_VALID] = f_valid;
  end

  // ------------------------------------------------------------------ properties
  // Reads are answered in their own cycle, outside reset cycles.
  always @(*) begin
    if (f_past_valid && rst_n) begin
      if (f_rd_word == `APRON_WATCH_REG_CAP_INFO) begin
        a_cap_info_read : assert (!reg_rd_err && reg_rd_data == f_info);
      end
      if (f_rd_word == `APRON_WATCH_REG_CAP_PC_LO) begin
        a_cap_pc_lo_read : assert (!reg_rd_err && reg_rd_data == f_pc[31:0]);
      end
      if (f_rd_word == `APRON_WATCH_REG_CAP_PC_HI) begin
        a_cap_pc_hi_read : assert (!reg_rd_err && reg_rd_data == f_pc_snap);
      end
      if (f_rd_word == `APRON_WATCH_REG_CAP_CYCLE_LO) begin
        a_cap_cycle_lo_read : assert (!reg_rd_err && reg_rd_data == f_cycle[31:0]);
      end
      if (f_rd_word == `APRON_WATCH_REG_CAP_CYCLE_HI) begin
        a_cap_cycle_hi_read : assert (!reg_rd_err && reg_rd_data == f_cycle_snap);
      end
    end
  end

  // Lemmas for k-induction, where abc pdr takes too long on the 64-bit time through the ports:
  // the capture, snapshot and time registers hold the model's values (hierarchical references,
  // read by read_slang). They are proved with the rest, so they assume nothing.
`ifdef FV_LEMMAS
  always @(*) begin
    if (f_past_valid) begin
      a_lemma_valid : assert (u_watch_regs.cap_valid_reg == f_valid);
      a_lemma_cycle : assert (u_watch_regs.cap_cycle_reg == f_cycle);
      a_lemma_pc : assert (u_watch_regs.cap_pc_reg == f_pc);
      a_lemma_pc_valid : assert (u_watch_regs.cap_pc_valid_reg == f_pc_valid);
      a_lemma_mask : assert (u_watch_regs.cap_mask_reg == f_mask);
      a_lemma_slot : assert (u_watch_regs.cap_slot_reg == f_slot);
      a_lemma_cycle_snap : assert (u_watch_regs.snap_cap_cycle_reg == f_cycle_snap);
      a_lemma_pc_snap : assert (u_watch_regs.snap_cap_pc_reg == f_pc_snap);
    end
  end

  generate
    if (EXT_TIMEBASE == 0) begin : g_own_lemma
      always @(*) begin
        if (f_past_valid) begin
          a_lemma_cycles : assert (u_watch_regs.g_own.cycle_count_reg == f_cycles);
        end
      end
    end
  endgenerate
`endif

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_capture_read : cover (f_valid && f_rd_word == `APRON_WATCH_REG_CAP_INFO && f_mask != 0);
      c_hit_in_clear_cycle : cover (f_clear_with_hit && !f_valid);
      c_second_capture : cover (f_captures == 2'd2 && f_valid);
      c_held_past_hit : cover (f_valid && cand_valid && !f_clear);
    end
  end

endmodule
