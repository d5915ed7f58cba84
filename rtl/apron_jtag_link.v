// apron_jtag link reset: each side's reset is stretched into a request that stays until the
// other side's view of it comes back, and every handshake end is held in reset while either
// side's request is seen, so both ends of every handshake leave reset agreeing.
module apron_jtag_link (
    input  wire tck,
    input  wire tck_rst,
    input  wire clk,
    input  wire rst_n,
    output wire lr_tck,
    output wire lr_clk
);

  reg  rq_tck_reg;
  reg  rq_tck_next;
  reg  rq_clk_reg;
  reg  rq_clk_next;
  wire rq_tck_seen;
  wire echo_tck;
  wire rq_clk_seen;
  wire echo_clk;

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

  always @* begin
    rq_tck_next = rq_tck_reg;
    if (echo_tck) begin
      rq_tck_next = 1'b0;
    end
  end

  always @(posedge tck) begin
    if (tck_rst) begin
      rq_tck_reg <= 1'b1;
    end else begin
      rq_tck_reg <= rq_tck_next;
    end
  end

  always @* begin
    rq_clk_next = rq_clk_reg;
    if (echo_clk) begin
      rq_clk_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_clk_reg <= 1'b1;
    end else begin
      rq_clk_reg <= rq_clk_next;
    end
  end

  // A side stays in link reset until its own echo has fallen, so the other side has left
  // its link reset first and holds nothing stale.
  assign lr_tck = tck_rst || rq_tck_reg || echo_tck || rq_clk_seen;
  assign lr_clk = !rst_n || rq_clk_reg || echo_clk || rq_tck_seen;

endmodule
