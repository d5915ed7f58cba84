// Bound checker of apron_watch_regs's per-slot HIT_COUNT counters at saturation, proved from any
// state by formal/apron_watch_regs_sat_fv.sv: one count per qualified hit, all ones held and
// never wrapped, CTRL.CLEAR_COUNTERS clears (a hit in the cycle of the clear reads 1), and a read
// of HIT_COUNT returns the counter (doc/watch.rst, "Slots", "Register map").
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_regs_sat_props_sva #(
    parameter integer NUM_CMP = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     reg_wr_en,
    input logic [`APRON_ADDR_W-1:0] reg_wr_addr,
    input logic [             31:0] reg_wr_data,
    input logic [              3:0] reg_wr_strb,
    input logic                     reg_rd_en,
    input logic [`APRON_ADDR_W-1:0] reg_rd_addr,
    input logic [             31:0] reg_rd_data,
    input logic                     reg_rd_err,
    input logic [      NUM_CMP-1:0] slot_qual_hit
);

  localparam integer CountW = `APRON_WATCH_COUNT_W;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [CountW-1:0] CountOne = CountW'(1);
  localparam logic [`APRON_ADDR_W-1:0] AddrCtrl = 12'h010;
  localparam logic [`APRON_ADDR_W-1:0] AddrSlotBase = 12'h200;
  localparam logic [`APRON_ADDR_W-1:0] AddrSlotStride = 12'h010;
  localparam logic [`APRON_ADDR_W-1:0] AddrHitCount = 12'h008;
  localparam integer CtrlClearCounters = 1;

  // CLEAR_COUNTERS: a register-bus write of CTRL with bit 1 set in byte 0 (addr[1:0] ignored).
  wire clear = reg_wr_en && {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00} == AddrCtrl &&
      reg_wr_strb[0] && reg_wr_data[CtrlClearCounters];
  wire [`APRON_ADDR_W-1:0] rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};

  logic prev_run;
  logic prev_clear;
  logic [NUM_CMP-1:0] prev_hit;
  always_ff @(posedge clk) begin
    prev_run   <= rst_n;
    prev_clear <= clear;
    prev_hit   <= slot_qual_hit;
  end

  for (genvar slot_index = 0; slot_index < NUM_CMP; slot_index++) begin : g_slot_sat
    // The counter register of the slot, by an upward reference into the bound unit.
    wire [CountW-1:0] count = apron_watch_regs.g_slot[slot_index].hit_count_reg;
    logic [CountW-1:0] prev_count;
    wire prev_event = prev_hit[slot_index];
    wire [CountW-1:0] expect_count = !prev_run ? '0 :
        prev_clear ? (prev_event ? CountOne : '0) :
        !prev_event ? prev_count : (prev_count == CountMax) ? CountMax : prev_count + CountOne;
    wire [`APRON_ADDR_W-1:0] hit_count_addr = AddrSlotBase +
        `APRON_ADDR_W'(slot_index) * AddrSlotStride + AddrHitCount;

    always_ff @(posedge clk) prev_count <= count;

    a_sat_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) count == expect_count)
    else
      $error("watch_regs: slot %0d HIT_COUNT %0h, expected %0h", slot_index, count, expect_count);

    a_sat_count_never_wraps :
    assert property (@(posedge clk) disable iff (!rst_n)
        prev_run && !prev_clear && prev_count == CountMax |-> count == CountMax)
    else $error("watch_regs: slot %0d HIT_COUNT left all ones without a clear", slot_index);

    a_sat_count_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_rd_en && rd_word == hit_count_addr |-> reg_rd_data == count && !reg_rd_err)
    else
      $error(
          "watch_regs: slot %0d HIT_COUNT read %0h, counter %0h", slot_index, reg_rd_data, count
      );
  end

endmodule

bind apron_watch_regs apron_watch_regs_sat_props_sva #(
    .NUM_CMP(NUM_CMP)
) u_watch_regs_sat_props_sva (.*);
