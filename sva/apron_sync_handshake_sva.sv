// Bound checker of apron_sync_handshake: the four phases in order on each side and within the
// edge counts of "Handshake timing", both ends' reset states, the held word stable while busy
// and for two destination edges before a take, and the destination taking each word once,
// equal to the held word and, through any reset of either side, to the latest word a send
// loaded, announcing it with a one-cycle dst_valid.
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
    input wire             dst_ready,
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

  // ---------------------------------------------------------------- handshake timing
  // "Handshake timing", with the send at source edge e: the destination loads the word at its
  // third or fourth edge after e; the source lowers the request at its third or fourth edge
  // after the loading edge; the destination lowers the acknowledge at its third or fourth edge
  // after that; src_busy falls after the second or third source edge after that. After its
  // own reset the source is busy until the second source edge out of reset at the earliest.
  localparam bit [2:0] LoadEdgeFirst = 3'd3;
  localparam bit [2:0] LoadEdgeLast = 3'd4;
  localparam bit [2:0] RequestLowFirst = 3'd3;
  localparam bit [2:0] RequestLowLast = 3'd4;
  localparam bit [2:0] AckLowFirst = 3'd3;
  localparam bit [2:0] AckLowLast = 3'd4;
  localparam bit [2:0] BusyFallFirst = 3'd2;
  localparam bit [2:0] BusyFallLast = 3'd3;
  localparam bit [2:0] BusyAfterResetEdges = 3'd2;
  localparam bit [2:0] CountMax = 3'd7;

  function automatic bit [2:0] count_up(bit [2:0] count);
    return (count == CountMax) ? count : count + 3'd1;
  endfunction

  // Each phase begins with a change of one side's level, which the other side sees through a
  // synchronizer. Its counter, clocked by the seeing side, samples that level at each of its
  // edges as the synchronizer's first flop does and counts the consecutive edges, up to the
  // last one, that found it changed: the n-th of them is the n-th edge after the change, so
  // at an edge the counter reads n for the edge before and the edge itself is the (n + 1)-th.
  bit [2:0] req_high_edges = 3'd0;  // destination edges: the request raised by the send
  bit [2:0] req_low_edges = 3'd0;  // destination edges: the request lowered
  bit [2:0] ready_edges = 3'd0;  // destination edges with dst_ready high
  bit [2:0] ack_high_edges = 3'd0;  // source edges: the acknowledge raised by the load
  bit [2:0] ack_low_edges = 3'd0;  // source edges: the acknowledge lowered
  bit [2:0] src_out_edges = 3'd0;  // source edges out of reset since its last reset edge
  always @(posedge dst_clk) begin
    req_high_edges <= req_reg ? count_up(req_high_edges) : 3'd0;
    req_low_edges <= req_reg ? 3'd0 : count_up(req_low_edges);
    ready_edges <= dst_ready ? count_up(ready_edges) : 3'd0;
  end
  always @(posedge src_clk) begin
    ack_high_edges <= ack_reg ? count_up(ack_high_edges) : 3'd0;
    ack_low_edges  <= ack_reg ? 3'd0 : count_up(ack_low_edges);
    src_out_edges  <= src_rst_n ? count_up(src_out_edges) : 3'd0;
  end

  // The counts hold out of reset: the latest send found both sides out of reset, and neither
  // side has been reset since. Each side counts its own reset edges and samples, at its own
  // edges, the other side's count and the record of the latest send, so that each side's
  // view of a reset of the other arrives with its samples of the other side's levels.
  int unsigned src_resets = 0;
  int unsigned dst_resets = 0;
  bit sent_up = 1'b0;
  int unsigned sent_src_resets = 0;
  int unsigned sent_dst_resets = 0;
  int unsigned dst_resets_at_src = 0;
  int unsigned src_resets_at_dst = 0;
  bit sent_up_at_dst = 1'b0;
  int unsigned sent_src_resets_at_dst = 0;
  int unsigned sent_dst_resets_at_dst = 0;
  always @(posedge src_clk) begin
    if (!src_rst_n) src_resets <= src_resets + 1;
    dst_resets_at_src <= dst_resets;
    if (send_now && !src_off) begin
      sent_up <= dst_rst_n && dst_was_reset;
      sent_src_resets <= src_resets;
      sent_dst_resets <= dst_resets;
    end
  end
  always @(posedge dst_clk) begin
    if (!dst_rst_n) dst_resets <= dst_resets + 1;
    src_resets_at_dst <= src_resets;
    sent_up_at_dst <= sent_up;
    sent_src_resets_at_dst <= sent_src_resets;
    sent_dst_resets_at_dst <= sent_dst_resets;
  end
  wire src_timing_off = src_off || !sent_up || sent_src_resets != src_resets ||
      sent_dst_resets != dst_resets_at_src;
  wire dst_timing_off = dst_off || !sent_up_at_dst || sent_src_resets_at_dst != src_resets_at_dst ||
      sent_dst_resets_at_dst != dst_resets;

  // Phase 2: the take is the loading edge. It is late only if dst_ready was high at every
  // edge up to the fourth, for the take needs it.
  a_load_not_early :
  assert property (@(posedge dst_clk) disable iff (dst_timing_off) take_now |->
      req_high_edges >= LoadEdgeFirst - 3'd1)
  else
    $error(
        "sync_handshake: word loaded at destination edge %0d after the send", req_high_edges + 3'd1
    );

  a_load_in_time :
  assert property (@(posedge dst_clk) disable iff (dst_timing_off)
      req_high_edges == LoadEdgeLast - 3'd1 && ready_edges >= LoadEdgeLast - 3'd1 && dst_ready &&
      !ack_reg |-> take_now)
  else
    $error("sync_handshake: word not loaded by destination edge %0d after the send", LoadEdgeLast);

  // Phase 3: the request falls at the source edge after which it is low.
  a_request_low_not_early :
  assert property (@(posedge src_clk) disable iff (src_timing_off)
      req_reg && ack_high_edges < RequestLowFirst - 3'd1 |=> req_reg)
  else
    $error(
        "sync_handshake: request lowered before source edge %0d after the load", RequestLowFirst
    );

  a_request_low_in_time :
  assert property (@(posedge src_clk) disable iff (src_timing_off)
      req_reg && ack_high_edges == RequestLowLast - 3'd1 |=> !req_reg)
  else
    $error("sync_handshake: request not lowered by source edge %0d after the load", RequestLowLast);

  // Phase 4: the acknowledge falls at the destination edge after which it is low.
  a_ack_low_not_early :
  assert property (@(posedge dst_clk) disable iff (dst_timing_off)
      ack_reg && req_low_edges < AckLowFirst - 3'd1 |=> ack_reg)
  else
    $error(
        "sync_handshake: acknowledge lowered before destination edge %0d after the request fell",
        AckLowFirst
    );

  a_ack_low_in_time :
  assert property (@(posedge dst_clk) disable iff (dst_timing_off)
      ack_reg && req_low_edges == AckLowLast - 3'd1 |=> !ack_reg)
  else
    $error(
        "sync_handshake: acknowledge not lowered by destination edge %0d after the request fell",
        AckLowLast
    );

  // The return: src_busy, sampled after each source edge, still high after the first edge
  // after the acknowledge fell and, unless it fell and a new send raised the request again,
  // low after the third.
  a_busy_fall_not_early :
  assert property (@(posedge src_clk) disable iff (src_timing_off)
      ack_low_edges != 3'd0 && ack_low_edges < BusyFallFirst |-> src_busy)
  else
    $error(
        "sync_handshake: src_busy fell before source edge %0d after the acknowledge fell",
        BusyFallFirst
    );

  a_busy_fall_in_time :
  assert property (@(posedge src_clk) disable iff (src_timing_off) src_busy && !$past(
      send_now
  ) && ack_low_edges == BusyFallLast - 3'd1 |=> !src_busy)
  else
    $error(
        "sync_handshake: src_busy high after source edge %0d after the acknowledge fell",
        BusyFallLast
    );

  // Out of the source's own reset: busy after the reset edge and after the first edge out.
  a_busy_after_reset_edges :
  assert property (@(posedge src_clk) disable iff (src_off)
      src_out_edges < BusyAfterResetEdges |-> src_busy)
  else $error("sync_handshake: src_busy low after %0d source edges out of reset", src_out_edges);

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
