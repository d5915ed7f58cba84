// Bound checker of apron_jtag_link: the guarantee the handshakes rely on, that a side leaves its
// link reset only after the other side has had an edge in link reset since this one began. Each
// side's rounds are checked on apron_jtag_link_side.
module apron_jtag_link_sva (
    input wire tck,
    input wire tck_rst,
    input wire clk,
    input wire rst_n,
    input wire lr_tck,
    input wire lr_clk
);

  // Each side's registers are defined from its first reset on; before it nothing is checked.
  bit tck_was_reset = 1'b0;
  bit clk_was_reset = 1'b0;
  always @(posedge tck) if (tck_rst) tck_was_reset <= 1'b1;
  always @(posedge clk) if (!rst_n) clk_was_reset <= 1'b1;

  // Each side's link reset at its previous edge.
  bit tck_in_lr = 1'b1;
  bit clk_in_lr = 1'b1;
  always @(posedge tck) tck_in_lr <= lr_tck;
  always @(posedge clk) clk_in_lr <= lr_clk;

  // ---------------------------------------------------------------- the guarantee
  // Each side counts its edges in link reset; the other side notes the count at the first edge
  // of its own link reset and at each of its edges. A side leaves after edge L when lr is low
  // at edge L + 1 with the previous edge in link reset: the count noted at L must have moved
  // since the first edge. Counting starts once both sides have been reset.
  wire both_reset = tck_was_reset && clk_was_reset;
  int unsigned tck_lr_edges = 0;
  int unsigned clk_lr_edges = 0;
  always @(posedge tck) if (both_reset && lr_tck) tck_lr_edges <= tck_lr_edges + 1;
  always @(posedge clk) if (both_reset && lr_clk) clk_lr_edges <= clk_lr_edges + 1;

  int unsigned clk_edges_at_tck_start = 0;
  int unsigned clk_edges_at_tck_edge = 0;
  always @(posedge tck) begin
    if (lr_tck && !tck_in_lr) clk_edges_at_tck_start <= clk_lr_edges;
    clk_edges_at_tck_edge <= clk_lr_edges;
  end

  int unsigned tck_edges_at_clk_start = 0;
  int unsigned tck_edges_at_clk_edge = 0;
  always @(posedge clk) begin
    if (lr_clk && !clk_in_lr) tck_edges_at_clk_start <= tck_lr_edges;
    tck_edges_at_clk_edge <= tck_lr_edges;
  end

  // A side in link reset since before both were reset is judged from then on.
  bit tck_judged = 1'b0;
  bit clk_judged = 1'b0;
  always @(posedge tck) if (both_reset && lr_tck && !tck_in_lr) tck_judged <= 1'b1;
  always @(posedge clk) if (both_reset && lr_clk && !clk_in_lr) clk_judged <= 1'b1;

  a_tck_leaves_after_clk_link_reset :
  assert property (@(posedge tck) disable iff (!tck_judged) tck_in_lr && !lr_tck |->
      clk_edges_at_tck_edge != clk_edges_at_tck_start)
  else $error("jtag_link: tck side left its link reset with no clk edge in link reset since");

  a_clk_leaves_after_tck_link_reset :
  assert property (@(posedge clk) disable iff (!clk_judged) clk_in_lr && !lr_clk |->
      tck_edges_at_clk_edge != tck_edges_at_clk_start)
  else $error("jtag_link: clk side left its link reset with no tck edge in link reset since");

endmodule

bind apron_jtag_link apron_jtag_link_sva u_jtag_link_sva (.*);
