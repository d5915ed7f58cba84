// Bound checker of apron_jtag_link_side, one side of the link: its link reset as its terms, and
// each link reset a round (the request raised at its start or once a new echo sample is low,
// cleared only by a new echo sample high). The guarantee across the two sides is checked on
// apron_jtag_link.
module apron_jtag_link_side_sva (
    input wire       clk,
    input wire       own_rst,
    input wire       echo,
    input wire       other_rq_seen,
    input wire       lr,
    input wire       rq_reg,
    input wire       low_reg,
    input wire [1:0] stale_reg,
    input wire       round
);

  // Echo samples a round begun out of the own reset discards, as the specification states.
  localparam bit [1:0] StaleEchoes = 2'd2;

  // The side's registers are defined from its first reset on; before it nothing is checked.
  bit was_reset = 1'b0;
  always @(posedge clk) if (own_rst) was_reset <= 1'b1;
  wire side_off = own_rst || !was_reset;

  // The side's link reset at its previous edge.
  bit  in_lr = 1'b1;
  always @(posedge clk) in_lr <= lr;

  a_link_reset_terms :
  assert property (@(posedge clk) disable iff (!was_reset)
      lr == (own_rst || rq_reg || low_reg || echo || other_rq_seen))
  else $error("jtag_link: %m: lr %b is not its own reset, round or the other request", lr);

  a_reset_sets_request :
  assert property (@(posedge clk) own_rst |=> rq_reg && !low_reg && stale_reg == 2'd0 && in_lr)
  else $error("jtag_link: %m: request not set, or a round state left, after an own reset");

  // A link reset that begins out of the own reset begins a round at its first edge: the
  // request at once if the echo is low, else once a new sample of it is low.
  wire lr_begins = lr && !in_lr;
  wire fresh = stale_reg == 2'd0;

  a_round_at_first_edge :
  assert property (@(posedge clk) disable iff (side_off) lr_begins |-> round)
  else $error("jtag_link: %m: link reset begun without a round");

  a_round_starts :
  assert property (@(posedge clk) disable iff (side_off) lr_begins |=> rq_reg == !$past(
      echo
  ) && low_reg == $past(
      echo
  ) && stale_reg == StaleEchoes)
  else
    $error("jtag_link: %m: round not started as its echo asks, or without two echoes to discard");

  a_request_rises_only_on_round :
  assert property (@(posedge clk) disable iff (side_off)
      !lr_begins && !(low_reg && !echo && fresh) |=> !$rose(
      rq_reg
  ))
  else $error("jtag_link: %m: request raised outside a reset, a round's start or a low echo");

  a_low_held :
  assert property (@(posedge clk) disable iff (side_off)
      low_reg && !(!echo && fresh) |=> low_reg && !rq_reg)
  else $error("jtag_link: %m: round left its wait for a low echo without one");

  a_low_ends_in_request :
  assert property (@(posedge clk) disable iff (side_off)
      low_reg && !echo && fresh |=> !low_reg && rq_reg)
  else $error("jtag_link: %m: request not raised after a new low echo");

  // The request falls only at an edge that sees the echo high with no stale sample left.
  a_request_held :
  assert property (@(posedge clk) disable iff (side_off) rq_reg && !(echo && fresh) |=> rq_reg)
  else $error("jtag_link: %m: request lowered without a new echo");

  a_request_cleared_by_echo :
  assert property (@(posedge clk) disable iff (side_off)
      rq_reg && echo && fresh && !lr_begins |=> !rq_reg)
  else $error("jtag_link: %m: request kept high after a new echo");

endmodule

bind apron_jtag_link_side apron_jtag_link_side_sva u_jtag_link_side_sva (.*);
