// apron_jtag link reset: every link reset of a side, whatever began it, is a round in which
// that side raises its request and stays in link reset until it has seen the other side's view
// of the request (its echo) high in a sample taken since the round began, and then low again.
module apron_jtag_link (
    input  wire tck,
    input  wire tck_rst,
    input  wire clk,
    input  wire rst_n,
    output wire lr_tck,
    output wire lr_clk
);

  wire rq_tck;
  wire rq_clk;
  wire rq_tck_seen;
  wire echo_tck;
  wire rq_clk_seen;
  wire echo_clk;

  // The tck side's request as seen on clk, and that view seen back on tck.
  apron_sync_bit u_rq_tck_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .bit_in (rq_tck),
      .bit_out(rq_tck_seen)
  );

  apron_sync_bit u_echo_tck_sync (
      .clk    (tck),
      .rst_n  (!tck_rst),
      .bit_in (rq_tck_seen),
      .bit_out(echo_tck)
  );

  // The clk side's request as seen on tck, and that view seen back on clk.
  apron_sync_bit u_rq_clk_sync (
      .clk    (tck),
      .rst_n  (!tck_rst),
      .bit_in (rq_clk),
      .bit_out(rq_clk_seen)
  );

  apron_sync_bit u_echo_clk_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .bit_in (rq_clk_seen),
      .bit_out(echo_clk)
  );

  // Each side's round logic, in its own clock and reset: the rounds of "Resets" in the
  // specification are the same on both sides, only the crossings above join them.
  apron_jtag_link_side u_tck_side (
      .clk          (tck),
      .own_rst      (tck_rst),
      .echo         (echo_tck),
      .other_rq_seen(rq_clk_seen),
      .rq           (rq_tck),
      .lr           (lr_tck)
  );

  apron_jtag_link_side u_clk_side (
      .clk          (clk),
      .own_rst      (!rst_n),
      .echo         (echo_clk),
      .other_rq_seen(rq_tck_seen),
      .rq           (rq_clk),
      .lr           (lr_clk)
  );

endmodule

