// Bound checker of apron_sync_handshake: the four phases in order on each side, both ends'
// reset states, the held word stable while busy and for two destination edges before a take,
// and the destination taking each word once, equal to the held word and, through any reset of
// either side, to the latest word a send loaded, announcing it with a one-cycle dst_valid.
module apron_sync_handshake_sva #(
    parameter integer WIDTH = 8
) (
    input wire             src_clk,
    input wire             src_rst_n,
    input wire             src_busy,
    input wire             send_now,
    input wire [WIDTH-1:0] src_word,
    input wire             req_reg,
    input wire             ack_sync,
    input wire [WIDTH-1:0] held_reg,
    input wire             dst_clk,
    input wire             dst_rst_n,
    input wire             take_now,
    input wire             ack_reg,
    input wire             req_sync,
    input wire             dst_valid,
    input wire [WIDTH-1:0] dst_word
);

  // Each side's registers are defined from its first reset on; before it nothing is checked.
  bit src_was_reset = 1'b0;
  bit dst_was_reset = 1'b0;
  always @(posedge src_clk) if (!src_rst_n) src_was_reset <= 1'b1;
  always @(posedge dst_clk) if (!dst_rst_n) dst_was_reset <= 1'b1;
  wire src_off = !src_rst_n || !src_was_reset;
  wire dst_off = !dst_rst_n || !dst_was_reset;

  // ---------------------------------------------------------------- source phases
  a_busy_is_request_or_ack :
  assert property (@(posedge src_clk) disable iff (src_off) src_busy == (req_reg || ack_sync))
  else
    $error(
        "sync_handshake: src_busy %b with request %b, acknowledge %b", src_busy, req_reg, ack_sync
    );

  a_no_send_while_busy :
  assert property (@(posedge src_clk) disable iff (src_off) send_now |-> !src_busy)
  else $error("sync_handshake: send accepted while busy");

  a_request_rises_only_on_send :
  assert property (@(posedge src_clk) disable iff (src_off) !send_now |=> !$rose(req_reg))
  else $error("sync_handshake: request raised without a send");

  // The request falls only once its acknowledge is seen, or by the source's reset.
  a_request_held_until_ack :
  assert property (@(posedge src_clk) disable iff (src_off) req_reg && !ack_sync |=> req_reg)
  else $error("sync_handshake: request lowered before its acknowledge");

  a_request_low_after_ack :
  assert property (@(posedge src_clk) disable iff (src_off) req_reg && ack_sync |=> !req_reg)
  else $error("sync_handshake: request kept high after its acknowledge");

  // After its reset the source waits for the acknowledge seen low, never the reset value.
  a_source_busy_out_of_reset :
  assert property (@(posedge src_clk) disable iff (!src_was_reset) !src_rst_n |=>
      src_busy && !req_reg)
  else $error("sync_handshake: source not busy, or request high, after its reset");

  a_held_word_stable :
  assert property (@(posedge src_clk) disable iff (src_off) src_busy |=> $stable(held_reg))
  else $error("sync_handshake: held word changed while busy");

  // ---------------------------------------------------------------- destination phases
  a_take_on_request_with_ack_low :
  assert property (@(posedge dst_clk) disable iff (dst_off) take_now |-> req_sync && !ack_reg)
  else $error("sync_handshake: take without a request, or with the acknowledge high");

  a_ack_rises_only_on_take :
  assert property (@(posedge dst_clk) disable iff (dst_off) !take_now |=> !$rose(ack_reg))
  else $error("sync_handshake: acknowledge raised without a take");

  a_ack_held_until_request_low :
  assert property (@(posedge dst_clk) disable iff (dst_off) ack_reg && req_sync |=> ack_reg)
  else $error("sync_handshake: acknowledge lowered while the request is high");

  a_ack_low_after_request_low :
  assert property (@(posedge dst_clk) disable iff (dst_off) ack_reg && !req_sync |=> !ack_reg)
  else $error("sync_handshake: acknowledge kept high after the request fell");

  // A destination leaving reset takes nothing until it has seen the request low.
  a_ack_high_out_of_reset :
  assert property (@(posedge dst_clk) disable iff (!dst_was_reset) !dst_rst_n |=> ack_reg)
  else $error("sync_handshake: acknowledge low after a destination reset");

  // ---------------------------------------------------------------- the words
  a_taken_word_is_held :
  assert property (@(posedge dst_clk) disable iff (dst_off || !src_was_reset) take_now |=> dst_word == $past(
      held_reg
  ))
  else $error("sync_handshake: taken word differs from the held word");

  // The checker's own account of the sends, which no reset of the design clears: how many
  // words a send has loaded, the latest of them, and the number of the latest word taken.
  int unsigned loads = 0;
  bit [WIDTH-1:0] loaded_word = '0;
  int unsigned taken_load = 0;
  always @(posedge src_clk) begin
    if (send_now) begin
      loads <= loads + 1;
      loaded_word <= src_word;
    end
  end
  always @(posedge dst_clk) if (dst_rst_n && take_now) taken_load <= loads;

  // The load count at the last two destination edges: a take loads a word that no send has
  // changed since two destination edges before it, which the word path's timing bound needs.
  int unsigned loads_seen[2] = '{0, 0};
  always @(posedge dst_clk) loads_seen <= '{loads, loads_seen[0]};

  a_held_word_settled_before_take :
  assert property (@(posedge dst_clk) disable iff (dst_off || !src_was_reset) take_now |->
      loads_seen[1] == loads)
  else $error("sync_handshake: held word loaded less than two destination edges before a take");

  // A word taken was loaded by a send, is the latest one, and was not taken before: a reset
  // of either side drops a word in flight or lets it through as sent, never a reset value.
  a_taken_word_was_loaded :
  assert property (@(posedge dst_clk) disable iff (dst_off || !src_was_reset) take_now |->
      loads != 0 && loads != taken_load)
  else $error("sync_handshake: a word taken that no send loaded, or taken twice");

  a_taken_word_is_sent :
  assert property (@(posedge dst_clk) disable iff (dst_off || !src_was_reset) take_now |=>
      dst_word == $past(
      loaded_word
  ))
  else $error("sync_handshake: taken word %h is not the word last sent", dst_word);

  // The take of the previous edge, none across a reset edge, as dst_valid must show it.
  bit take_before = 1'b0;
  always @(posedge dst_clk) take_before <= dst_rst_n && take_now;

  a_valid_one_cycle_per_take :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_valid == take_before)
  else $error("sync_handshake: dst_valid %b without its take", dst_valid);

  a_word_stable_between_takes :
  assert property (@(posedge dst_clk) disable iff (dst_off) !take_now |=> $stable(dst_word))
  else $error("sync_handshake: dst_word changed without a take");

endmodule

bind apron_sync_handshake apron_sync_handshake_sva #(.WIDTH(WIDTH)) u_sync_handshake_sva (.*);
