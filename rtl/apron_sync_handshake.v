// apron_sync_handshake: four-phase (return-to-zero) request/acknowledge handshake carrying a
// WIDTH-bit word from the source clock domain to the destination one. Only a rising request
// asks for a take, so a source reset, which lowers the request, never reads as a new word;
// the source holds the word from the send until the acknowledge, so it is loaded stable.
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

  // Both synchronizers reset to "high": an end leaving reset acts on the other end's present
  // level only once a real sample of it has replaced the reset value, never on that value.
  localparam [0:0] ACK_SYNC_RESET = 1'b1;
  localparam [0:0] REQ_SYNC_RESET = 1'b1;
  // The destination leaves reset as if it had taken the request it sees: it waits for the
  // request to fall before it takes again, so no request of before the reset is taken twice.
  localparam [0:0] ACK_RESET = 1'b1;

  // ---------------------------------------------------------------- source side
  reg              req_reg;
  reg              req_next;
  reg  [WIDTH-1:0] held_reg;
  reg  [WIDTH-1:0] held_next;
  wire             ack_sync;
  wire             send_now;
  reg              ack_reg;

  apron_sync_bit #(
      .RESET_VALUE(ACK_SYNC_RESET)
  ) u_ack_sync (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .bit_in (ack_reg),
      .bit_out(ack_sync)
  );

  // Busy until the acknowledge of the last request has been seen low again: a new request
  // raised earlier would merge with the old one at the destination.
  assign src_busy = req_reg || ack_sync;
  assign send_now = src_rst_n && src_send && !src_busy;

  always @* begin
    req_next  = req_reg;
    held_next = held_reg;
    if (send_now) begin
      req_next  = 1'b1;
      held_next = src_word;
    end else if (req_reg && ack_sync) begin
      req_next = 1'b0;
    end
  end

  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      req_reg <= 1'b0;
    end else begin
      req_reg <= req_next;
    end
  end

  // The held word is data held until acknowledged, not control state, and has no reset: a
  // request sampled before a source reset may still be taken while that reset lasts, and it
  // must load the word that was sent. Only a send loads it, so every word taken was sent.
  always @(posedge src_clk) begin
    held_reg <= held_next;
  end

  // ---------------------------------------------------------------- destination side
  reg              ack_next;
  reg  [WIDTH-1:0] word_reg;
  reg  [WIDTH-1:0] word_next;
  reg              valid_reg;
  reg              valid_next;
  wire             req_sync;
  wire             take_now;

  apron_sync_bit #(
      .RESET_VALUE(REQ_SYNC_RESET)
  ) u_req_sync (
      .clk    (dst_clk),
      .rst_n  (dst_rst_n),
      .bit_in (req_reg),
      .bit_out(req_sync)
  );

  // The held word is loaded only when its request has passed both synchronizer flops, at
  // least two destination edges after the send that loaded it.
  assign take_now = dst_rst_n && req_sync && !ack_reg && dst_ready;

  always @* begin
    ack_next   = ack_reg;
    word_next  = word_reg;
    valid_next = take_now;
    if (take_now) begin
      ack_next  = 1'b1;
      word_next = held_reg;
    end else if (!req_sync) begin
      ack_next = 1'b0;
    end
  end

  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      ack_reg   <= ACK_RESET;
      word_reg  <= {WIDTH{1'b0}};
      valid_reg <= 1'b0;
    end else begin
      ack_reg   <= ack_next;
      word_reg  <= word_next;
      valid_reg <= valid_next;
    end
  end

  assign dst_valid = valid_reg;
  assign dst_word  = word_reg;

endmodule
