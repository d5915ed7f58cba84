// Test-plan cover points of apron_jtag_link (doc/testplan.rst), bound to the link and fed each
// side's round state from its apron_jtag_link_side: on each side, a round begun by the other
// side's request, one begun by a late echo, and a round begun with its echo high that waits for
// a new low echo sample before it raises its request. `make coverage` requires each by name.
module apron_jtag_link_cover (
    input wire       tck,
    input wire       tck_rst,
    input wire       clk,
    input wire       rst_n,
    input wire       low_tck_reg,
    input wire [1:0] stale_tck_reg,
    input wire       round_tck,
    input wire       echo_tck,
    input wire       rq_tck_seen,
    input wire       low_clk_reg,
    input wire [1:0] stale_clk_reg,
    input wire       round_clk,
    input wire       echo_clk,
    input wire       rq_clk_seen
);

  // Each side's registers are defined from its first own reset on.
  bit tck_was_reset = 1'b0;
  bit clk_was_reset = 1'b0;
  always @(posedge tck) if (tck_rst) tck_was_reset <= 1'b1;
  always @(posedge clk) if (!rst_n) clk_was_reset <= 1'b1;
  wire tck_on = tck_was_reset && !tck_rst;
  wire clk_on = clk_was_reset && rst_n;

  // ---------------------------------------------------------------- tck side
  // a link reset out of the own reset, begun by the clk side's request as seen on tck
  c_link_tck_round_by_request :
  cover property (@(posedge tck) tck_on && round_tck && rq_clk_seen);
  // begun by a late echo alone: the view of an earlier, short request coming back
  c_link_tck_round_by_late_echo :
  cover property (@(posedge tck) tck_on && round_tck && echo_tck && !rq_clk_seen);
  // a round that began with its echo high raises its request on a new low echo sample
  c_link_tck_round_waits_low_echo :
  cover property (@(posedge tck) tck_on && low_tck_reg && !echo_tck && stale_tck_reg == 2'd0);

  // ---------------------------------------------------------------- clk side
  c_link_clk_round_by_request :
  cover property (@(posedge clk) clk_on && round_clk && rq_tck_seen);
  c_link_clk_round_by_late_echo :
  cover property (@(posedge clk) clk_on && round_clk && echo_clk && !rq_tck_seen);
  c_link_clk_round_waits_low_echo :
  cover property (@(posedge clk) clk_on && low_clk_reg && !echo_clk && stale_clk_reg == 2'd0);

endmodule

bind apron_jtag_link apron_jtag_link_cover u_jtag_link_cover (
    .tck          (tck),
    .tck_rst      (tck_rst),
    .clk          (clk),
    .rst_n        (rst_n),
    .low_tck_reg  (u_tck_side.low_reg),
    .stale_tck_reg(u_tck_side.stale_reg),
    .round_tck    (u_tck_side.round),
    .echo_tck     (echo_tck),
    .rq_tck_seen  (rq_tck_seen),
    .low_clk_reg  (u_clk_side.low_reg),
    .stale_clk_reg(u_clk_side.stale_reg),
    .round_clk    (u_clk_side.round),
    .echo_clk     (echo_clk),
    .rq_clk_seen  (rq_clk_seen)
);
