// Bound checker of apron_jtag_link: each side's link reset as its terms, each link reset a
// round (the request raised at its start or once a new echo sample is low, cleared only by a
// new echo sample high), and the guarantee the handshakes rely on: a side leaves its link
// reset only after the other side has had an edge in link reset since this one began.
module apron_jtag_link_sva (
    input wire       tck,
    input wire       tck_rst,
    input wire       clk,
    input wire       rst_n,
    input wire       lr_tck,
    input wire       lr_clk,
    input wire       rq_tck_reg,
    input wire       low_tck_reg,
    input wire [1:0] stale_tck_reg,
    input wire       round_tck,
    input wire       echo_tck,
    input wire       rq_tck_seen,
    input wire       rq_clk_reg,
    input wire       low_clk_reg,
    input wire [1:0] stale_clk_reg,
    input wire       round_clk,
    input wire       echo_clk,
    input wire       rq_clk_seen
);

  // Echo samples a round begun out of the own reset discards, as the specification states.
  localparam bit [1:0] StaleEchoes = 2'd2;

  // Each side's registers are defined from its first reset on; before it nothing is checked.
  bit tck_was_reset = 1'b0;
  bit clk_was_reset = 1'b0;
  always @(posedge tck) if (tck_rst) tck_was_reset <= 1'b1;
  always @(posedge clk) if (!rst_n) clk_was_reset <= 1'b1;
  wire tck_off = tck_rst || !tck_was_reset;
  wire clk_off = !rst_n || !clk_was_reset;

  // Each side's link reset at its previous edge.
  bit  tck_in_lr = 1'b1;
  bit  clk_in_lr = 1'b1;
  always @(posedge tck) tck_in_lr <= lr_tck;
  always @(posedge clk) clk_in_lr <= lr_clk;

  // ---------------------------------------------------------------- tck side
  a_tck_link_reset_terms :
  assert property (@(posedge tck) disable iff (!tck_was_reset)
      lr_tck == (tck_rst || rq_tck_reg || low_tck_reg || echo_tck || rq_clk_seen))
  else $error("jtag_link: lr_tck %b is not its own reset, round or the clk request", lr_tck);

  a_tck_reset_sets_request :
  assert property (@(posedge tck) tck_rst |=>
      rq_tck_reg && !low_tck_reg && stale_tck_reg == 2'd0 && tck_in_lr)
  else $error("jtag_link: tck request not set, or a round state left, after a tck reset");

  // A link reset that begins out of the own reset begins a round at its first edge: the
  // request at once if the echo is low, else once a new sample of it is low.
  wire tck_lr_begins = lr_tck && !tck_in_lr;
  wire tck_fresh = stale_tck_reg == 2'd0;

  a_tck_round_at_first_edge :
  assert property (@(posedge tck) disable iff (tck_off) tck_lr_begins |-> round_tck)
  else $error("jtag_link: tck link reset begun without a round");

  a_tck_round_starts :
  assert property (@(posedge tck) disable iff (tck_off) tck_lr_begins |=> rq_tck_reg == !$past(
      echo_tck
  ) && low_tck_reg == $past(
      echo_tck
  ) && stale_tck_reg == StaleEchoes)
  else
    $error("jtag_link: tck round not started as its echo asks, or without two echoes to discard");

  a_tck_request_rises_only_on_round :
  assert property (@(posedge tck) disable iff (tck_off)
      !tck_lr_begins && !(low_tck_reg && !echo_tck && tck_fresh) |=> !$rose(
      rq_tck_reg
  ))
  else $error("jtag_link: tck request raised outside a reset, a round's start or a low echo");

  a_tck_low_held :
  assert property (@(posedge tck) disable iff (tck_off)
      low_tck_reg && !(!echo_tck && tck_fresh) |=> low_tck_reg && !rq_tck_reg)
  else $error("jtag_link: tck round left its wait for a low echo without one");

  a_tck_low_ends_in_request :
  assert property (@(posedge tck) disable iff (tck_off)
      low_tck_reg && !echo_tck && tck_fresh |=> !low_tck_reg && rq_tck_reg)
  else $error("jtag_link: tck request not raised after a new low echo");

  // The request falls only at an edge that sees the echo high with no stale sample left.
  a_tck_request_held :
  assert property (@(posedge tck) disable iff (tck_off)
      rq_tck_reg && !(echo_tck && tck_fresh) |=> rq_tck_reg)
  else $error("jtag_link: tck request lowered without a new echo");

  a_tck_request_cleared_by_echo :
  assert property (@(posedge tck) disable iff (tck_off)
      rq_tck_reg && echo_tck && tck_fresh && !tck_lr_begins |=> !rq_tck_reg)
  else $error("jtag_link: tck request kept high after a new echo");

  // ---------------------------------------------------------------- clk side
  a_clk_link_reset_terms :
  assert property (@(posedge clk) disable iff (!clk_was_reset)
      lr_clk == (!rst_n || rq_clk_reg || low_clk_reg || echo_clk || rq_tck_seen))
  else $error("jtag_link: lr_clk %b is not its own reset, round or the tck request", lr_clk);

  a_clk_reset_sets_request :
  assert property (@(posedge clk) !rst_n |=>
      rq_clk_reg && !low_clk_reg && stale_clk_reg == 2'd0 && clk_in_lr)
  else $error("jtag_link: clk request not set, or a round state left, after a clk reset");

  // A link reset that begins out of the own reset begins a round at its first edge: the
  // request at once if the echo is low, else once a new sample of it is low.
  wire clk_lr_begins = lr_clk && !clk_in_lr;
  wire clk_fresh = stale_clk_reg == 2'd0;

  a_clk_round_at_first_edge :
  assert property (@(posedge clk) disable iff (clk_off) clk_lr_begins |-> round_clk)
  else $error("jtag_link: clk link reset begun without a round");

  a_clk_round_starts :
  assert property (@(posedge clk) disable iff (clk_off) clk_lr_begins |=> rq_clk_reg == !$past(
      echo_clk
  ) && low_clk_reg == $past(
      echo_clk
  ) && stale_clk_reg == StaleEchoes)
  else
    $error("jtag_link: clk round not started as its echo asks, or without two echoes to discard");

  a_clk_request_rises_only_on_round :
  assert property (@(posedge clk) disable iff (clk_off)
      !clk_lr_begins && !(low_clk_reg && !echo_clk && clk_fresh) |=> !$rose(
      rq_clk_reg
  ))
  else $error("jtag_link: clk request raised outside a reset, a round's start or a low echo");

  a_clk_low_held :
  assert property (@(posedge clk) disable iff (clk_off)
      low_clk_reg && !(!echo_clk && clk_fresh) |=> low_clk_reg && !rq_clk_reg)
  else $error("jtag_link: clk round left its wait for a low echo without one");

  a_clk_low_ends_in_request :
  assert property (@(posedge clk) disable iff (clk_off)
      low_clk_reg && !echo_clk && clk_fresh |=> !low_clk_reg && rq_clk_reg)
  else $error("jtag_link: clk request not raised after a new low echo");

  // The request falls only at an edge that sees the echo high with no stale sample left.
  a_clk_request_held :
  assert property (@(posedge clk) disable iff (clk_off)
      rq_clk_reg && !(echo_clk && clk_fresh) |=> rq_clk_reg)
  else $error("jtag_link: clk request lowered without a new echo");

  a_clk_request_cleared_by_echo :
  assert property (@(posedge clk) disable iff (clk_off)
      rq_clk_reg && echo_clk && clk_fresh && !clk_lr_begins |=> !rq_clk_reg)
  else $error("jtag_link: clk request kept high after a new echo");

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
