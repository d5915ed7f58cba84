// Bound checker for apron_funnel_timebase: all ones while rst_n is low, 0 in the first cycle
// out of reset, then one more every cycle.
module apron_funnel_timebase_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] ts_value
);

  a_reset_value :
  assert property (@(posedge clk) !rst_n |-> ts_value == 64'hFFFF_FFFF_FFFF_FFFF)
  else $error("funnel_timebase: ts_value %h with rst_n low", ts_value);

  // the step of one holds across the reset's end too: all ones, then 0
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_step :
  assert property (@(posedge clk) rst_n && reset_seen |-> ts_value == $past(ts_value) + 64'd1)
  else $error("funnel_timebase: ts_value %0d after %0d", ts_value, $past(ts_value));

endmodule

bind apron_funnel_timebase apron_funnel_timebase_sva u_funnel_timebase_sva (.*);
