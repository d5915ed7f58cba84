// Bound checker of apron_funnel_input's four 32-bit counters at saturation, proved from any
// state by formal/apron_funnel_input_sat_fv.sv: PASSED, DISCARDED, STALLED and MALFORMED each add
// one per event, hold at all ones and never wrap, and CLEAR_COUNTERS clears them (an event in the
// cycle of the clear reads 1) (doc/funnel.rst, "Register map", "Record-sequence check").
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_input_sat_props_sva #(
    parameter integer TDATA_WIDTH = 128
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_axis_tvalid,
    input logic                             s_axis_tready,
    input logic [          TDATA_WIDTH-1:0] s_axis_tdata,
    input logic                             s_axis_tlast,
    input logic                             enable,
    input logic                             counter_clear,
    input logic                             in_session,
    input logic [`APRON_FUNNEL_COUNT_W-1:0] passed_count,
    input logic [`APRON_FUNNEL_COUNT_W-1:0] discarded_count,
    input logic [`APRON_FUNNEL_COUNT_W-1:0] stall_count,
    input logic [`APRON_FUNNEL_COUNT_W-1:0] malformed_count
);

  localparam integer CountW = `APRON_FUNNEL_COUNT_W;
  localparam integer NumCounters = 4;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [CountW-1:0] CountOne = CountW'(1);

  // A record taken while enabled is malformed when its type is outside 1 .. 7, when it opens no
  // session with a START, or when it is an END without tlast; it counts once whatever its kind.
  wire [3:0] rec_type = s_axis_tdata[`APRON_HDR_TYPE_LSB+:4];
  wire taken = s_axis_tvalid && s_axis_tready;
  wire passed = taken && enable;
  wire malformed = passed && (rec_type < `APRON_REC_START || rec_type > `APRON_REC_END ||
      (!in_session && rec_type != `APRON_REC_START) ||
      (rec_type == `APRON_REC_END && !s_axis_tlast));
  wire [NumCounters-1:0] events = {
    malformed, s_axis_tvalid && !s_axis_tready, taken && !enable, passed
  };
  wire [NumCounters*CountW-1:0] counts = {
    malformed_count, stall_count, discarded_count, passed_count
  };

  logic prev_run;
  logic prev_clear;
  logic [NumCounters-1:0] prev_events;
  always_ff @(posedge clk) begin
    prev_run    <= rst_n;
    prev_clear  <= counter_clear;
    prev_events <= events;
  end

  for (genvar counter_index = 0; counter_index < NumCounters; counter_index++) begin : g_counter
    wire [CountW-1:0] count = counts[counter_index*CountW+:CountW];
    logic [CountW-1:0] prev_count;
    wire prev_event = prev_events[counter_index];
    wire [CountW-1:0] expect_count = !prev_run ? '0 :
        prev_clear ? (prev_event ? CountOne : '0) :
        !prev_event ? prev_count : (prev_count == CountMax) ? CountMax : prev_count + CountOne;

    always_ff @(posedge clk) prev_count <= count;

    // Counter 0 PASSED, 1 DISCARDED, 2 STALLED, 3 MALFORMED.
    a_sat_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) count == expect_count)
    else
      $error("funnel_input: counter %0d is %0h, expected %0h", counter_index, count, expect_count);

    a_sat_count_never_wraps :
    assert property (@(posedge clk) disable iff (!rst_n)
        prev_run && !prev_clear && prev_count == CountMax |-> count == CountMax)
    else $error("funnel_input: counter %0d left all ones without a clear", counter_index);
  end

endmodule

bind apron_funnel_input apron_funnel_input_sat_props_sva #(
    .TDATA_WIDTH(TDATA_WIDTH)
) u_funnel_input_sat_props_sva (.*);
