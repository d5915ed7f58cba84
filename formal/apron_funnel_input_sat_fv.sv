// Formal harness of apron_funnel_input's four 32-bit counters at saturation (doc/funnel.rst,
// "Register map", "Record-sequence check"): from any state, PASSED, DISCARDED, STALLED and
// MALFORMED each add one per event, hold at all ones and never wrap, and CLEAR_COUNTERS clears
// them (an event in the cycle of the clear reads 1).
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_input_sat_fv #(
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_axis_tvalid,
    input wire [TDATA_WIDTH-1:0] s_axis_tdata,
    input wire                   s_axis_tlast,
    input wire                   enable,
    input wire                   counter_clear,
    input wire                   q_pop
);

  localparam integer COUNT_W = `APRON_FUNNEL_COUNT_W;
  localparam integer NUM_COUNTERS = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  wire                   s_axis_tready;
  wire                   q_valid;
  wire [TDATA_WIDTH-1:0] q_data;
  wire                   q_last;
  wire                   q_final;
  wire                   in_session;
  wire                   err_type;
  wire                   err_first;
  wire                   err_end_no_last;
  wire [    COUNT_W-1:0] passed_count;
  wire [    COUNT_W-1:0] discarded_count;
  wire [    COUNT_W-1:0] stall_count;
  wire [    COUNT_W-1:0] malformed_count;

  apron_funnel_input #(
      .TDATA_WIDTH(TDATA_WIDTH),
      .IN_DEPTH   (IN_DEPTH)
  ) u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .enable         (enable),
      .counter_clear  (counter_clear),
      .q_valid        (q_valid),
      .q_data         (q_data),
      .q_last         (q_last),
      .q_final        (q_final),
      .q_pop          (q_pop),
      .in_session     (in_session),
      .err_type       (err_type),
      .err_first      (err_first),
      .err_end_no_last(err_end_no_last),
      .passed_count   (passed_count),
      .discarded_count(discarded_count),
      .stall_count    (stall_count),
      .malformed_count(malformed_count)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset included (no stream protocol is needed for counting), and
  // nothing is assumed about the first cycle: the counters start anywhere, all ones included.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  // The events of this cycle as the specification defines them. A record taken while enabled
  // is malformed when its type is outside 1 .. 7, when it opens no session with a START, or
  // when it is an END without tlast; it counts once whatever its kind.
  wire [3:0] f_type = s_axis_tdata[`APRON_HDR_TYPE_LSB+:4];
  wire f_taken = s_axis_tvalid && s_axis_tready;
  wire f_passed = f_taken && enable;
  wire f_malformed = f_passed && (f_type < `APRON_REC_START || f_type > `APRON_REC_END ||
      (!in_session && f_type != `APRON_REC_START) || (f_type == `APRON_REC_END && !s_axis_tlast));
  wire [NUM_COUNTERS-1:0] f_events = {
    f_malformed, s_axis_tvalid && !s_axis_tready, f_taken && !enable, f_passed
  };
  wire [NUM_COUNTERS*COUNT_W-1:0] f_counts = {
    malformed_count, stall_count, discarded_count, passed_count
  };

  reg f_prev_run;
  reg f_prev_clear;
  reg [NUM_COUNTERS-1:0] f_prev_events;
  always @(posedge clk) begin
    f_prev_run    <= rst_n;
    f_prev_clear  <= counter_clear;
    f_prev_events <= f_events;
  end

  // ------------------------------------------------------------------ properties
  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < NUM_COUNTERS; counter_index = counter_index + 1
    ) begin : g_counter
      wire [COUNT_W-1:0] f_count = f_counts[counter_index*COUNT_W+:COUNT_W];
      reg [COUNT_W-1:0] f_prev_count;
      wire f_event = f_prev_events[counter_index];
      wire [COUNT_W-1:0] f_expect = !f_prev_run ? {COUNT_W{1'b0}} :
          f_prev_clear ? (f_event ? COUNT_ONE : {COUNT_W{1'b0}}) :
          !f_event ? f_prev_count : (f_prev_count == COUNT_MAX) ? COUNT_MAX :
          f_prev_count + COUNT_ONE;

      always @(posedge clk) f_prev_count <= f_count;

      always @(*) begin
        if (f_past_valid) begin
          a_count_exact : assert (f_count == f_expect);
          a_count_never_wraps :
          assert (!(f_prev_run && !f_prev_clear && f_prev_count == COUNT_MAX) ||
                  f_count == COUNT_MAX);
        end
      end

      always @(posedge clk) begin
        if (f_past_valid) begin
          c_count_held_at_max :
          cover (f_prev_run && !f_prev_clear && f_event && f_prev_count == COUNT_MAX);
          c_clear_at_max_with_event :
          cover (f_prev_run && f_prev_clear && f_event && f_prev_count == COUNT_MAX);
        end
      end
    end
  endgenerate

endmodule
