// apron_sync_handshake: toggle request/acknowledge handshake carrying a WIDTH-bit word from
// the source clock domain to the destination one. The source holds the word in a register
// from the send until the acknowledge returns, so the destination loads it while stable; the
// source's reset keeps that word, so a request already crossing still carries what was sent.
module apron_sync_handshake #(
    parameter integer WIDTH = 8
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_send,
    input  wire [WIDTH-1:0] src_word,
    output wire             src_busy,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    input  wire             dst_ready,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_word
);

  // ---------------------------------------------------------------- source side
  reg              req_reg;
  reg              req_next;
  reg  [WIDTH-1:0] held_reg;
  reg  [WIDTH-1:0] held_next;
  wire             ack_sync;
  wire             send_now;
  reg              seen_reg;

  apron_sync_bit u_ack_sync (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .bit_in (seen_reg),
      .bit_out(ack_sync)
  );

  assign src_busy = req_reg != ack_sync;
  assign send_now = src_rst_n && src_send && !src_busy;

  always @* begin
    req_next  = req_reg;
    held_next = held_reg;
    if (send_now) begin
      req_next  = !req_reg;
      held_next = src_word;
    end
  end

  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      req_reg <= 1'b0;
    end else begin
      req_reg <= req_next;
    end
  end

  // The held word is data held until acknowledged, not control state, and has no reset: the
  // source's reset reaches the destination only through the link, some destination edges
  // later, and until then a toggle already past the destination's synchronizer still loads
  // this word. Only a send loads it, so every word that can be taken was sent.
  always @(posedge src_clk) begin
    held_reg <= held_next;
  end

  // ---------------------------------------------------------------- destination side
  reg              seen_next;
  reg  [WIDTH-1:0] word_reg;
  reg  [WIDTH-1:0] word_next;
  reg              valid_reg;
  reg              valid_next;
  wire             req_sync;
  wire             take_now;

  apron_sync_bit u_req_sync (
      .clk    (dst_clk),
      .rst_n  (dst_rst_n),
      .bit_in (req_reg),
      .bit_out(req_sync)
  );

  assign take_now = (req_sync != seen_reg) && dst_ready;

  // The held word is loaded only when its toggle has passed both synchronizer flops, at least
  // two destination edges after the source stopped changing it.
  always @* begin
    seen_next  = seen_reg;
    word_next  = word_reg;
    valid_next = take_now;
    if (take_now) begin
      seen_next = req_sync;
      word_next = held_reg;
    end
  end

  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      seen_reg  <= 1'b0;
      word_reg  <= {WIDTH{1'b0}};
      valid_reg <= 1'b0;
    end else begin
      seen_reg  <= seen_next;
      word_reg  <= word_next;
      valid_reg <= valid_next;
    end
  end

  assign dst_valid = valid_reg;
  assign dst_word  = word_reg;

endmodule
