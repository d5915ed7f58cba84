// Bound checker of apron_watch_regs' first-hit capture, proved unbounded by
// formal/apron_watch_first_hit_fv.sv: the first hit while no capture is held is taken, held
// until CTRL.CLEAR_CAPTURE zeroes it, not taken in the cycle of the clear, and CAP_INFO, CAP_PC
// and CAP_CYCLE with their snapshot halves read it (doc/watch.rst, "Trigger slots").
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_first_hit_props_sva #(
    parameter integer XLEN         = 32,
    parameter integer NUM_CMP      = 4,
    parameter integer EXT_TIMEBASE = 0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               reg_wr_en,
    input logic [          `APRON_ADDR_W-1:0] reg_wr_addr,
    input logic [                       31:0] reg_wr_data,
    input logic [                        3:0] reg_wr_strb,
    input logic                               reg_rd_en,
    input logic [          `APRON_ADDR_W-1:0] reg_rd_addr,
    input logic [                       31:0] reg_rd_data,
    input logic                               reg_rd_err,
    input logic                               cand_valid,
    input logic [                NUM_CMP-1:0] cand_mask,
    input logic [`APRON_WATCH_SLOT_IDX_W-1:0] cand_slot,
    input logic [                   XLEN-1:0] cand_pc,
    input logic                               cand_pc_valid,
    input logic [                       63:0] cap_ts_value
);

  localparam int IdxW = `APRON_WATCH_SLOT_IDX_W;

  wire [`APRON_ADDR_W-1:0] wr_word = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire [`APRON_ADDR_W-1:0] rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};
  // CTRL is W1P and always writable: CLEAR_CAPTURE pulses when its byte is strobed.
  wire clear = reg_wr_en && wr_word == `APRON_WATCH_REG_CTRL && reg_wr_strb[0] &&
      reg_wr_data[`APRON_WATCH_CTRL_CLEAR_CAPTURE];

  // The capture as the document defines it; valid once a reset has been seen.
  bit model_valid = 1'b0;
  logic [63:0] cycles;
  logic [63:0] time_now;
  logic captured;
  logic [63:0] cap_cycle;
  logic [XLEN-1:0] cap_pc;
  logic cap_pc_valid;
  logic [NUM_CMP-1:0] cap_mask;
  logic [IdxW-1:0] cap_slot;
  logic [31:0] cycle_snap;
  logic [31:0] pc_snap;
  logic [31:0] info_word;
  logic [XLEN+31:0] pc_wide;

  always_comb begin
    time_now = (EXT_TIMEBASE != 0) ? cap_ts_value : cycles;
    info_word = '0;
    info_word[`APRON_WATCH_INFO_MASK_LSB+:NUM_CMP] = cap_mask;
    info_word[`APRON_WATCH_INFO_SLOT_LSB+:IdxW] = cap_slot;
    info_word[`APRON_WATCH_INFO_PC_VALID] = cap_pc_valid;
    info_word[`APRON_WATCH_INFO_VALID] = captured;
    pc_wide = {32'd0, cap_pc};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= 1'b1;
      cycles <= '0;
      cycle_snap <= '0;
      pc_snap <= '0;
    end else begin
      cycles <= cycles + 64'd1;
      if (reg_rd_en && rd_word == `APRON_WATCH_REG_CAP_CYCLE_LO) cycle_snap <= cap_cycle[63:32];
      if (reg_rd_en && rd_word == `APRON_WATCH_REG_CAP_PC_LO) pc_snap <= pc_wide[63:32];
    end
    if (!rst_n || clear) begin
      captured <= 1'b0;
      cap_cycle <= '0;
      cap_pc <= '0;
      cap_pc_valid <= 1'b0;
      cap_mask <= '0;
      cap_slot <= '0;
    end else if (cand_valid && !captured) begin
      captured <= 1'b1;
      cap_cycle <= time_now;
      cap_pc <= cand_pc_valid ? cand_pc : '0;
      cap_pc_valid <= cand_pc_valid;
      cap_mask <= cand_mask;
      cap_slot <= cand_slot;
    end
  end

  // The interface the proof takes as given: an event pc that is not valid is zero.
  a_props_cand_pc_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && !cand_pc_valid |-> cand_pc == '0)
  else $error("watch capture: candidate pc %h without PC_VALID", cand_pc);

  a_props_cap_info_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && rd_word == `APRON_WATCH_REG_CAP_INFO |-> !reg_rd_err && reg_rd_data == info_word)
  else $error("watch capture: CAP_INFO %h, expected %h", reg_rd_data, info_word);

  a_props_cap_pc_lo_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && rd_word == `APRON_WATCH_REG_CAP_PC_LO |->
      !reg_rd_err && reg_rd_data == pc_wide[31:0])
  else $error("watch capture: CAP_PC_LO %h, expected %h", reg_rd_data, pc_wide[31:0]);

  a_props_cap_pc_hi_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && rd_word == `APRON_WATCH_REG_CAP_PC_HI |-> !reg_rd_err && reg_rd_data == pc_snap)
  else $error("watch capture: CAP_PC_HI %h, expected %h", reg_rd_data, pc_snap);

  a_props_cap_cycle_lo_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && rd_word == `APRON_WATCH_REG_CAP_CYCLE_LO |->
      !reg_rd_err && reg_rd_data == cap_cycle[31:0])
  else $error("watch capture: CAP_CYCLE_LO %h, expected %h", reg_rd_data, cap_cycle[31:0]);

  a_props_cap_cycle_hi_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && rd_word == `APRON_WATCH_REG_CAP_CYCLE_HI |->
      !reg_rd_err && reg_rd_data == cycle_snap)
  else $error("watch capture: CAP_CYCLE_HI %h, expected %h", reg_rd_data, cycle_snap);

endmodule

bind apron_watch_regs apron_watch_first_hit_props_sva #(
    .XLEN        (XLEN),
    .NUM_CMP     (NUM_CMP),
    .EXT_TIMEBASE(EXT_TIMEBASE)
) u_watch_first_hit_props_sva (.*);
