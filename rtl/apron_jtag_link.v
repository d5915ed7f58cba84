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

  // Echo samples a round discards: the two that its echo synchronizer took before the round
  // began. A synchronizer reset leaves nothing to discard, its reset value being low.
  localparam [1:0] STALE_ECHOES = 2'd2;
  localparam [1:0] NO_STALE_ECHO = 2'd0;

  reg        rq_tck_reg;
  reg        rq_tck_next;
  reg        low_tck_reg;
  reg        low_tck_next;
  reg  [1:0] stale_tck_reg;
  reg  [1:0] stale_tck_next;
  reg        lr_tck_reg;
  wire       round_tck;
  reg        rq_clk_reg;
  reg        rq_clk_next;
  reg        low_clk_reg;
  reg        low_clk_next;
  reg  [1:0] stale_clk_reg;
  reg  [1:0] stale_clk_next;
  reg        lr_clk_reg;
  wire       round_clk;
  wire       rq_tck_seen;
  wire       echo_tck;
  wire       rq_clk_seen;
  wire       echo_clk;

  // The tck side's request as seen on clk, and that view seen back on tck.
  apron_sync_bit u_rq_tck_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .bit_in (rq_tck_reg),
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
      .bit_in (rq_clk_reg),
      .bit_out(rq_clk_seen)
  );

  apron_sync_bit u_echo_clk_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .bit_in (rq_clk_seen),
      .bit_out(echo_clk)
  );

  // A side is in link reset from its own reset, its own round (waiting for a low echo, request,
  // or echo not yet low) and the other side's request as seen here.
  assign lr_tck = tck_rst || rq_tck_reg || low_tck_reg || echo_tck || rq_clk_seen;
  assign lr_clk = !rst_n || rq_clk_reg || low_clk_reg || echo_clk || rq_tck_seen;

  // ---------------------------------------------------------------- tck side
  // A link reset that begins out of the own reset (the other side's request, or a late echo)
  // starts a round too: only a round of its own shows this side that the other side has been
  // in link reset since this one began. With the echo still high, the request waits for a new
  // low sample of it, so that a late view of an earlier request is not taken as the answer.
  assign round_tck = lr_tck && !lr_tck_reg;

  always @* begin
    rq_tck_next    = rq_tck_reg;
    low_tck_next   = low_tck_reg;
    stale_tck_next = stale_tck_reg;
    if (round_tck) begin
      rq_tck_next    = !echo_tck;
      low_tck_next   = echo_tck;
      stale_tck_next = STALE_ECHOES;
    end else if (stale_tck_reg != NO_STALE_ECHO) begin
      stale_tck_next = stale_tck_reg - 2'd1;
    end else if (low_tck_reg && !echo_tck) begin
      rq_tck_next  = 1'b1;
      low_tck_next = 1'b0;
    end else if (rq_tck_reg && echo_tck) begin
      rq_tck_next = 1'b0;
    end
  end

  always @(posedge tck) begin
    if (tck_rst) begin
      rq_tck_reg    <= 1'b1;
      low_tck_reg   <= 1'b0;
      stale_tck_reg <= NO_STALE_ECHO;
      lr_tck_reg    <= 1'b1;
    end else begin
      rq_tck_reg    <= rq_tck_next;
      low_tck_reg   <= low_tck_next;
      stale_tck_reg <= stale_tck_next;
      lr_tck_reg    <= lr_tck;
    end
  end

  // ---------------------------------------------------------------- clk side
  assign round_clk = lr_clk && !lr_clk_reg;

  always @* begin
    rq_clk_next    = rq_clk_reg;
    low_clk_next   = low_clk_reg;
    stale_clk_next = stale_clk_reg;
    if (round_clk) begin
      rq_clk_next    = !echo_clk;
      low_clk_next   = echo_clk;
      stale_clk_next = STALE_ECHOES;
    end else if (stale_clk_reg != NO_STALE_ECHO) begin
      stale_clk_next = stale_clk_reg - 2'd1;
    end else if (low_clk_reg && !echo_clk) begin
      rq_clk_next  = 1'b1;
      low_clk_next = 1'b0;
    end else if (rq_clk_reg && echo_clk) begin
      rq_clk_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_clk_reg    <= 1'b1;
      low_clk_reg   <= 1'b0;
      stale_clk_reg <= NO_STALE_ECHO;
      lr_clk_reg    <= 1'b1;
    end else begin
      rq_clk_reg    <= rq_clk_next;
      low_clk_reg   <= low_clk_next;
      stale_clk_reg <= stale_clk_next;
      lr_clk_reg    <= lr_clk;
    end
  end

endmodule
