// Formal harness of apron_sync_handshake between two unrelated free clocks (apron_jtag
// specification, "Clock-domain crossings", "Handshake timing" and "Resets"): the ports only,
// free resets held to the link's guarantee (or the link itself), every synchronizer free to
// settle late. Words taken were sent, once each and in order; out of reset, the edge counts.
module apron_sync_handshake_fv #(
    parameter integer WIDTH = 4
) (
    input wire             src_clk,
    input wire             dst_clk,
    input wire             src_own_rst,
    input wire             dst_own_rst,
    input wire             src_send,
    input wire [WIDTH-1:0] src_word,
    input wire             dst_ready
);

  // "Handshake timing", from the send: the destination loads the word at its third or fourth
  // edge after it; the source lowers the request at its third or fourth edge after the load;
  // the destination lowers the acknowledge at its third or fourth edge after that; src_busy
  // falls after the second or third source edge after that. Out of its own reset the source
  // is busy up to its second edge at the earliest.
  localparam [2:0] LoadEdgeFirst = 3'd3;
  localparam [2:0] LoadEdgeLast = 3'd4;
  localparam [2:0] RequestLowFirst = 3'd3;
  localparam [2:0] RequestLowLast = 3'd4;
  localparam [2:0] AckLowFirst = 3'd3;
  localparam [2:0] AckLowLast = 3'd4;
  localparam [2:0] BusyFallFirst = 3'd2;
  localparam [2:0] BusyFallLast = 3'd3;
  localparam [2:0] BusyAfterResetEdges = 3'd2;
  localparam [2:0] CountMax = 3'd7;

  // Each clock and own reset one solver step earlier, for the edges and resets' changes.
  reg f_src_clk_before;
  reg f_dst_clk_before;
  reg f_src_rst_before;
  reg f_dst_rst_before;
  always @($global_clock) begin
    f_src_clk_before <= src_clk;
    f_dst_clk_before <= dst_clk;
    f_src_rst_before <= src_own_rst;
    f_dst_rst_before <= dst_own_rst;
  end
  wire f_src_rise = src_clk && !f_src_clk_before;
  wire f_dst_rise = dst_clk && !f_dst_clk_before;

  // ------------------------------------------------------------------ the link
  // The handshake relies on one property of the link ("Clock-domain crossings", "Resets"):
  // while either end is in reset, the other end's reset begins before the first end leaves
  // its own. By default the two handshake resets are free inputs held to that guarantee;
  // with FV_LINK they come from the link of "Resets", and the guarantee is checked instead:
  // from the link unit itself with FV_LINK_RTL (the handshake carries tck to clk, or clk to
  // tck with FV_CLK_TO_TCK).
  wire src_link_rst;
  wire dst_link_rst;

`ifdef FV_LINK_RTL
  // The link unit between the two own resets: the tck side's is the tck-domain reset, the clk
  // side's is rst_n low.
  wire tck_clk;
  wire tck_own_rst;
  wire tck_link_rst;
  wire clk_clk;
  wire clk_own_rst;
  wire clk_link_rst;
`ifdef FV_CLK_TO_TCK
  assign tck_clk = dst_clk;
  assign tck_own_rst = dst_own_rst;
  assign clk_clk = src_clk;
  assign clk_own_rst = src_own_rst;
  assign src_link_rst = clk_link_rst;
  assign dst_link_rst = tck_link_rst;
`else
  assign tck_clk = src_clk;
  assign tck_own_rst = src_own_rst;
  assign clk_clk = dst_clk;
  assign clk_own_rst = dst_own_rst;
  assign src_link_rst = tck_link_rst;
  assign dst_link_rst = clk_link_rst;
`endif

  apron_jtag_link u_link (
      .tck    (tck_clk),
      .tck_rst(tck_own_rst),
      .clk    (clk_clk),
      .rst_n  (!clk_own_rst),
      .lr_tck (tck_link_rst),
      .lr_clk (clk_link_rst)
  );

`else
  assign src_link_rst = src_own_rst;
  assign dst_link_rst = dst_own_rst;
`endif

  // A reset begins at its first edge. The guarantee, as the link of "Resets" gives it: an end
  // leaves reset only with the other end in reset, or reset at an edge since the first end's
  // first reset edge.
  reg f_src_rst_applied = 1'b0;
  reg f_dst_rst_applied = 1'b0;
  always @(posedge src_clk) f_src_rst_applied <= src_link_rst;
  always @(posedge dst_clk) f_dst_rst_applied <= dst_link_rst;

  reg  f_src_link_rst_before = 1'b1;
  reg  f_dst_link_rst_before = 1'b1;
  wire f_src_in_reset = src_link_rst && f_src_rst_applied;
  wire f_dst_in_reset = dst_link_rst && f_dst_rst_applied;
  wire f_src_reset_edge = f_src_rise && f_src_link_rst_before;
  wire f_dst_reset_edge = f_dst_rise && f_dst_link_rst_before;
  reg  f_dst_edge_in_src_rst = 1'b0;
  reg  f_src_edge_in_dst_rst = 1'b0;
  wire f_dst_edge_in_src_rst_now = f_dst_edge_in_src_rst || f_dst_reset_edge;
  wire f_src_edge_in_dst_rst_now = f_src_edge_in_dst_rst || f_src_reset_edge;
  always @($global_clock) begin
    f_src_link_rst_before <= src_link_rst;
    f_dst_link_rst_before <= dst_link_rst;
    f_dst_edge_in_src_rst <= f_src_in_reset && f_dst_edge_in_src_rst_now;
    f_src_edge_in_dst_rst <= f_dst_in_reset && f_src_edge_in_dst_rst_now;
  end
  wire f_src_leaves_covered =
      !(f_src_link_rst_before && !src_link_rst) || f_dst_edge_in_src_rst_now || f_dst_in_reset;
  wire f_dst_leaves_covered =
      !(f_dst_link_rst_before && !dst_link_rst) || f_src_edge_in_dst_rst_now || f_src_in_reset;

  // ------------------------------------------------------------------ the handshake
  wire src_busy;
  wire dst_valid;
  wire [WIDTH-1:0] dst_word;

  apron_sync_handshake #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(!src_link_rst),
      .src_send (src_send),
      .src_word (src_word),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst_n(!dst_link_rst),
      .dst_ready(dst_ready),
      .dst_valid(dst_valid),
      .dst_word (dst_word)
  );

  // ------------------------------------------------------------------ environment
  // Power-up: each own reset is held until its clock has had an edge in it; then both are
  // free, as are the clocks, the sender and dst_ready. A reset is synchronous to its domain
  // ("Resets"), so it changes only with a rising edge of its own clock.

  reg f_src_started = 1'b0;
  reg f_dst_started = 1'b0;
  always @(posedge src_clk) if (src_own_rst) f_src_started <= 1'b1;
  always @(posedge dst_clk) if (dst_own_rst) f_dst_started <= 1'b1;

  always @(*) begin
    if (!f_src_started) assume (src_own_rst);
    if (!f_dst_started) assume (dst_own_rst);
    if (f_src_started && !f_src_rise) assume (src_own_rst == f_src_rst_before);
    if (f_dst_started && !f_dst_rise) assume (dst_own_rst == f_dst_rst_before);
`ifndef FV_LINK
    assume (f_src_leaves_covered);
    assume (f_dst_leaves_covered);
`endif
  end

  // Tagged words: the first accepted send of word A and a later one of word B are followed;
  // no other accepted send carries A or B. Word V is any word, followed to see if it was sent.
  (* anyconst *) reg [WIDTH-1:0] f_word_a;
  (* anyconst *) reg [WIDTH-1:0] f_word_b;
  (* anyconst *) reg [WIDTH-1:0] f_word_v;

  reg f_a_sent = 1'b0;
  reg f_b_sent = 1'b0;
  reg f_v_sent = 1'b0;
  // Both sides were out of link reset at A's send.
  reg f_a_sent_up = 1'b0;

  // A send the source accepts: at a source edge out of link reset with no word held.
  wire f_accept = src_send && !src_busy && !src_link_rst;

  always @(*) begin
    assume (f_word_a != f_word_b);
    if (f_accept && src_word == f_word_a) assume (!f_a_sent);
    if (f_accept && src_word == f_word_b) assume (f_a_sent && !f_b_sent);
  end

  always @(posedge src_clk) begin
    if (f_accept && src_word == f_word_a) begin
      f_a_sent    <= 1'b1;
      f_a_sent_up <= !dst_link_rst;
    end
    if (f_accept && src_word == f_word_b) f_b_sent <= 1'b1;
    if (f_accept && src_word == f_word_v) f_v_sent <= 1'b1;
  end

  // ------------------------------------------------------------------ what the destination shows
  // Before its first reset edge the destination's registers are undefined: nothing shown.
  wire f_shown = f_dst_started && dst_valid;
  wire f_a_shown = f_shown && dst_word == f_word_a;
  wire f_b_shown = f_shown && dst_word == f_word_b;
  reg f_a_taken = 1'b0;
  reg f_b_taken = 1'b0;
  wire f_a_loaded = f_a_sent && (f_a_shown || f_a_taken);

  // Destination edges after A's send up to its loading edge (the one after which A shows),
  // and whether dst_ready was low at a counted edge.
  reg [2:0] f_a_dst_edges = 3'd0;
  reg f_a_ready_gap = 1'b0;
  // The request and acknowledge falls are inside the handshake, so the fall of src_busy is
  // bounded through the earliest and the latest edge each phase may take: source edges after
  // the load, destination edges after the earliest (latest) request fall, and source edges
  // after the earliest (latest) acknowledge fall.
  reg [2:0] f_a_src_edges = 3'd0;
  reg [2:0] f_early_dst_edges = 3'd0;
  reg [2:0] f_late_dst_edges = 3'd0;
  reg [2:0] f_early_src_edges = 3'd0;
  reg [2:0] f_late_src_edges = 3'd0;
  wire f_early_req_low = f_a_src_edges >= RequestLowFirst;
  wire f_late_req_low = f_a_src_edges >= RequestLowLast;
  wire f_early_ack_low = f_early_dst_edges >= AckLowFirst;
  wire f_late_ack_low = f_late_dst_edges >= AckLowLast;

  always @(posedge dst_clk) begin
    if (f_a_shown) f_a_taken <= 1'b1;
    if (f_b_shown) f_b_taken <= 1'b1;
    if (f_a_sent && !f_a_loaded) begin
      if (f_a_dst_edges != CountMax) f_a_dst_edges <= f_a_dst_edges + 3'd1;
      if (!dst_ready) f_a_ready_gap <= 1'b1;
    end
    if (f_early_req_low && f_early_dst_edges != CountMax)
      f_early_dst_edges <= f_early_dst_edges + 3'd1;
    if (f_late_req_low && f_late_dst_edges != CountMax) f_late_dst_edges <= f_late_dst_edges + 3'd1;
  end

  always @(posedge src_clk) begin
    if (f_a_loaded && f_a_src_edges != CountMax) f_a_src_edges <= f_a_src_edges + 3'd1;
    if (f_early_ack_low && f_early_src_edges != CountMax)
      f_early_src_edges <= f_early_src_edges + 3'd1;
    if (f_late_ack_low && f_late_src_edges != CountMax) f_late_src_edges <= f_late_src_edges + 3'd1;
  end

  // Source edges out of link reset since its last reset edge.
  reg [2:0] f_src_out_edges = 3'd0;
  always @(posedge src_clk) begin
    if (src_link_rst) f_src_out_edges <= 3'd0;
    else if (f_src_out_edges != CountMax) f_src_out_edges <= f_src_out_edges + 3'd1;
  end

  // A link reset on either side at any time since A's send, and src_busy low since its load.
  reg  f_a_reset_reg = 1'b0;
  reg  f_a_acked_reg = 1'b0;
  wire f_a_reset = f_a_reset_reg || (f_a_sent && (src_link_rst || dst_link_rst));
  wire f_a_acked = f_a_acked_reg || (f_a_loaded && !src_busy);
  always @($global_clock) begin
    f_a_reset_reg <= f_a_reset;
    f_a_acked_reg <= f_a_acked;
  end
  wire f_a_clean = f_a_sent_up && !f_a_reset;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_dst_started) begin
      // Every word shown is one an accepted send loaded, none twice, and in send order.
      a_word_was_sent : assert (!f_shown || dst_word != f_word_v || f_v_sent);
      a_taken_once : assert (!(f_a_shown && f_a_taken));
      a_in_order : assert (!(f_a_shown && f_b_taken));
    end
`ifdef FV_LINK
    a_link_src_leaves_covered : assert (f_src_leaves_covered);
    a_link_dst_leaves_covered : assert (f_dst_leaves_covered);
`endif
    if (f_src_started && !src_link_rst) begin
      a_busy_after_reset : assert (f_src_out_edges >= BusyAfterResetEdges || src_busy);
    end
    if (f_dst_started) begin
      if (f_a_clean) begin
        // Out of reset: loaded at the third or fourth destination edge after the send ...
        a_load_not_early : assert (!f_a_shown || f_a_taken || f_a_dst_edges >= LoadEdgeFirst);
        a_load_in_time : assert (f_a_loaded || f_a_ready_gap || f_a_dst_edges < LoadEdgeLast);
        // ... busy from the send until the acknowledge, which returns after the second or
        // third source edge after the loading edge.
        a_busy_until_load : assert (!f_a_sent || f_a_loaded || src_busy);
        a_busy_not_early : assert (!f_a_loaded || f_early_src_edges >= BusyFallFirst || src_busy);
        a_busy_in_time : assert (f_a_acked || f_late_src_edges < BusyFallLast);
      end
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(*) begin
    if (f_dst_started) begin
      c_load_third : cover (f_a_clean && f_a_shown && !f_a_taken && f_a_dst_edges == 3'd3);
      c_load_fourth : cover (f_a_clean && f_a_shown && !f_a_taken && f_a_dst_edges == 3'd4);
      c_busy_fall_earliest :
      cover (f_a_clean && f_a_loaded && !src_busy && f_early_src_edges == 3'd2);
      c_busy_fall_latest :
      cover (f_a_clean && f_a_loaded && !f_a_acked_reg && !src_busy && f_late_src_edges == 3'd3);
      c_send_after_reset : cover (f_accept && f_src_out_edges == BusyAfterResetEdges);
      // A word in flight at a reset taken whole, and one dropped with the next one taken.
      c_taken_through_reset : cover (f_a_shown && f_a_reset && !f_a_acked);
      c_dropped_next_taken : cover (f_b_shown && !f_a_taken);
      // A source reset after A was taken, then B taken: the source reset in the race's place.
      c_source_reset_after_take : cover (f_b_shown && f_a_taken && f_a_sent_up && f_a_reset);
    end
  end

`ifdef FV_LINK_RTL
  // ------------------------------------------------------------------ the link's own properties
  // "Resets", Duration: with both clocks running and TCK at most clk / 4, LINK_UP (the tck
  // side out of link reset) reads 1 in captures from 16 tck periods after the last reset
  // edge of either side. A capture samples the link reset of the edge before it, so the tck
  // side is out from the fifteenth tck edge after that reset edge, for as long as every tck
  // period since has held at least four clk edges. "Handshakes after a link reset": the clk
  // side leaves at most three clk edges after the tck side, so with four clk edges a tck
  // period it is out from the sixteenth (the tck side out for good by the fifteenth).
  localparam [4:0] LinkUpCaptureEdges = 5'd16;
  localparam [2:0] ClkEdgesPerTck = 3'd4;
  localparam [4:0] LiveCountMax = 5'd31;

  reg f_tck_clk_before = 1'b0;
  reg f_clk_clk_before = 1'b0;
  reg f_tck_link_rst_before = 1'b1;
  reg f_clk_link_rst_before = 1'b1;
  reg f_tck_own_rst_before = 1'b1;
  reg f_clk_own_rst_before = 1'b1;
  wire f_tck_rise = tck_clk && !f_tck_clk_before;
  wire f_clk_rise = clk_clk && !f_clk_clk_before;
  // A reset edge samples the own reset of the step before; an own reset that is high now
  // has its reset edge still to come.
  wire f_own_reset_edge =
      (f_tck_rise && f_tck_own_rst_before) || (f_clk_rise && f_clk_own_rst_before);
  wire f_own_reset_pending = f_own_reset_edge || tck_own_rst || clk_own_rst;

  // clk edges in the present tck period, counting one at this step's tck edge.
  reg [2:0] f_clk_edges_in_tck = 3'd0;
  wire [2:0] f_clk_edges_in_tck_now =
      (f_clk_rise && f_clk_edges_in_tck != ClkEdgesPerTck) ?
      f_clk_edges_in_tck + 3'd1 : f_clk_edges_in_tck;
  // tck edges since the last reset edge of either side, and whether every tck period ended
  // since had at least four clk edges.
  reg [4:0] f_live_tck_edges = 5'd0;
  reg f_live_ratio_ok = 1'b0;

  always @($global_clock) begin
    f_tck_clk_before      <= tck_clk;
    f_clk_clk_before      <= clk_clk;
    f_tck_link_rst_before <= tck_link_rst;
    f_clk_link_rst_before <= clk_link_rst;
    f_tck_own_rst_before  <= tck_own_rst;
    f_clk_own_rst_before  <= clk_own_rst;
    if (f_tck_rise) f_clk_edges_in_tck <= 3'd0;
    else f_clk_edges_in_tck <= f_clk_edges_in_tck_now;
    if (f_own_reset_pending) begin
      f_live_tck_edges <= 5'd0;
      f_live_ratio_ok  <= 1'b1;
    end else begin
      if (f_tck_rise && f_live_tck_edges != LiveCountMax)
        f_live_tck_edges <= f_live_tck_edges + 5'd1;
      if (f_tck_rise && f_clk_edges_in_tck_now < ClkEdgesPerTck) f_live_ratio_ok <= 1'b0;
    end
  end

  // Own edges since each own reset last ended, up to 3.
  reg [1:0] f_tck_own_off_edges = 2'd0;
  reg [1:0] f_clk_own_off_edges = 2'd0;
  always @(posedge tck_clk) begin
    if (tck_own_rst) f_tck_own_off_edges <= 2'd0;
    else if (f_tck_own_off_edges != 2'd3) f_tck_own_off_edges <= f_tck_own_off_edges + 2'd1;
  end
  always @(posedge clk_clk) begin
    if (clk_own_rst) f_clk_own_off_edges <= 2'd0;
    else if (f_clk_own_off_edges != 2'd3) f_clk_own_off_edges <= f_clk_own_off_edges + 2'd1;
  end

  wire f_own_rst_off = !tck_own_rst && !clk_own_rst;
  wire f_link_up_due =
      f_own_rst_off && f_live_ratio_ok && f_live_tck_edges >= LinkUpCaptureEdges - 5'd1;
  wire f_both_up_due = f_own_rst_off && f_live_ratio_ok && f_live_tck_edges >= LinkUpCaptureEdges;

  // A side leaves link reset, and an own reset begins after the first one.
  wire f_tck_leaves = f_tck_link_rst_before && !tck_link_rst;
  wire f_clk_leaves = f_clk_link_rst_before && !clk_link_rst;
  wire f_tck_own_begins = f_src_started && f_dst_started && tck_own_rst && !f_tck_own_rst_before;
  wire f_clk_own_begins = f_src_started && f_dst_started && clk_own_rst && !f_clk_own_rst_before;

  always @(*) begin
    if (f_src_started && f_dst_started) begin
      a_link_up_tck_in_time : assert (!f_link_up_due || !tck_link_rst);
      a_link_up_clk_in_time : assert (!f_both_up_due || !clk_link_rst);
    end
  end

  always @(*) begin
    if (f_src_started && f_dst_started) begin
      // Either side may leave the link reset first.
      c_tck_leaves_first : cover (f_tck_leaves && clk_link_rst);
      c_clk_leaves_first : cover (f_clk_leaves && tck_link_rst);
      // Back-to-back resets: an own reset begins a few own edges after the previous one
      // ended, while its side is still in the link reset of that one.
      c_tck_reset_in_link_reset :
      cover (f_tck_own_begins && f_tck_link_rst_before && f_tck_own_off_edges >= 2'd2);
      c_clk_reset_in_link_reset :
      cover (f_clk_own_begins && f_clk_link_rst_before && f_clk_own_off_edges >= 2'd2);
      // The bound is reached with the clocks in the specification's ratio.
      c_link_up_due : cover (f_both_up_due && !tck_link_rst && !clk_link_rst);
    end
  end
`endif

endmodule
