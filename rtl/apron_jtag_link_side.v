// apron_jtag link, one side: its request, its wait for a low echo, the echo samples a round
// discards and its link reset, all in its own clock. The echo and the other side's request come
// in already synchronized; the request goes out to be synchronized to the other side.
module apron_jtag_link_side (
    input  wire clk,
    input  wire own_rst,
    input  wire echo,
    input  wire other_rq_seen,
    output wire rq,
    output wire lr
);

  // Echo samples a round discards: the two that its echo synchronizer took before the round
  // began. A synchronizer reset leaves nothing to discard, its reset value being low.
  localparam [1:0] STALE_ECHOES = 2'd2;
  localparam [1:0] NO_STALE_ECHO = 2'd0;

  reg        rq_reg;
  reg        rq_next;
  reg        low_reg;
  reg        low_next;
  reg  [1:0] stale_reg;
  reg  [1:0] stale_next;
  reg        lr_reg;
  wire       round;

  // The side is in link reset from its own reset, its own round (waiting for a low echo,
  // request, or echo not yet low) and the other side's request as seen here.
  assign lr = own_rst || rq_reg || low_reg || echo || other_rq_seen;
  assign rq = rq_reg;

  // A link reset that begins out of the own reset (the other side's request, or a late echo)
  // starts a round too: only a round of its own shows this side that the other side has been
  // in link reset since this one began. With the echo still high, the request waits for a new
  // low sample of it, so that a late view of an earlier request is not taken as the answer.
  assign round = lr && !lr_reg;

  always @* begin
    rq_next    = rq_reg;
    low_next   = low_reg;
    stale_next = stale_reg;
    if (round) begin
      rq_next    = !echo;
      low_next   = echo;
      stale_next = STALE_ECHOES;
    end else if (stale_reg != NO_STALE_ECHO) begin
      stale_next = stale_reg - 2'd1;
    end else if (low_reg && !echo) begin
      rq_next  = 1'b1;
      low_next = 1'b0;
    end else if (rq_reg && echo) begin
      rq_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (own_rst) begin
      rq_reg    <= 1'b1;
      low_reg   <= 1'b0;
      stale_reg <= NO_STALE_ECHO;
      lr_reg    <= 1'b1;
    end else begin
      rq_reg    <= rq_next;
      low_reg   <= low_next;
      stale_reg <= stale_next;
      lr_reg    <= lr;
    end
  end

endmodule
