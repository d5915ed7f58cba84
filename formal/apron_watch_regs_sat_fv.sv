// Formal harness of apron_watch_regs's per-slot HIT_COUNT counters at saturation (doc/watch.rst,
// "Slots", "Register map"): from any state, each 32-bit counter adds one per qualified hit of its
// slot, holds at all ones and never wraps, CTRL.CLEAR_COUNTERS clears it (a hit in the cycle of
// the clear reads 1), and a read of HIT_COUNT returns it.
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_regs_sat_fv #(
    parameter integer XLEN    = 32,
    parameter integer NUM_CMP = 2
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

  localparam integer COUNT_W = `APRON_WATCH_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  // Register addresses of the specification's register map.
  localparam [`APRON_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam [`APRON_ADDR_W-1:0] ADDR_SLOT_BASE = 12'h200;
  localparam [`APRON_ADDR_W-1:0] ADDR_SLOT_STRIDE = 12'h010;
  localparam [`APRON_ADDR_W-1:0] ADDR_HIT_COUNT = 12'h008;
  localparam integer CTRL_CLEAR_COUNTERS = 1;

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
      .EXT_TIMEBASE(0)
  ) u_regs (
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
  // Every input is free, the register bus and reset included, and nothing is assumed about the
  // first cycle: every counter starts anywhere, all ones included.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  // CLEAR_COUNTERS: a register-bus write of CTRL with bit 1 set in byte 0 (addr[1:0] ignored).
  wire f_clear = reg_wr_en && {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00} == ADDR_CTRL &&
      reg_wr_strb[0] && reg_wr_data[CTRL_CLEAR_COUNTERS];
  wire [`APRON_ADDR_W-1:0] f_rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};

  reg f_prev_run;
  reg f_prev_clear;
  reg [NUM_CMP-1:0] f_prev_hit;
  always @(posedge clk) begin
    f_prev_run   <= rst_n;
    f_prev_clear <= f_clear;
    f_prev_hit   <= slot_qual_hit;
  end

  // ------------------------------------------------------------------ properties
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NUM_CMP; slot_index = slot_index + 1) begin : g_slot
      // The counter register (read_slang resolves the hierarchical reference).
      wire [COUNT_W-1:0] f_count = u_regs.g_slot[slot_index].hit_count_reg;
      reg [COUNT_W-1:0] f_prev_count;
      wire f_event = f_prev_hit[slot_index];
      wire [COUNT_W-1:0] f_expect = !f_prev_run ? {COUNT_W{1'b0}} :
          f_prev_clear ? (f_event ? COUNT_ONE : {COUNT_W{1'b0}}) :
          !f_event ? f_prev_count : (f_prev_count == COUNT_MAX) ? COUNT_MAX :
          f_prev_count + COUNT_ONE;
      wire [`APRON_ADDR_W-1:0] f_hit_count_addr = ADDR_SLOT_BASE +
          slot_index[`APRON_ADDR_W-1:0] * ADDR_SLOT_STRIDE + ADDR_HIT_COUNT;

      always @(posedge clk) f_prev_count <= f_count;

      always @(*) begin
        if (f_past_valid) begin
          a_count_exact : assert (f_count == f_expect);
          a_count_never_wraps :
          assert (!(f_prev_run && !f_prev_clear && f_prev_count == COUNT_MAX) ||
                  f_count == COUNT_MAX);
          a_count_read :
          assert (!(reg_rd_en && f_rd_word == f_hit_count_addr) ||
                  (reg_rd_data == f_count && !reg_rd_err));
        end
      end

      always @(posedge clk) begin
        if (f_past_valid) begin
          c_count_held_at_max :
          cover (f_prev_run && !f_prev_clear && f_event && f_prev_count == COUNT_MAX);
          c_clear_at_max_with_hit :
          cover (f_prev_run && f_prev_clear && f_event && f_prev_count == COUNT_MAX);
          c_read_at_max :
          cover (reg_rd_en && f_rd_word == f_hit_count_addr && f_count == COUNT_MAX);
        end
      end
    end
  endgenerate

endmodule
