// One direction of the handshake test: an apron_sync_handshake between two clocks, a random
// sender (a new src_word every cycle, sends while busy now and then, which must be ignored), a
// destination with random dst_ready, and the checks of the specification's "Clock-domain
// crossings" section: every word sent taken exactly once, whole and in order, the load edge and
// the fall of src_busy within the edge counts of "Handshake timing", src_busy high up to the
// second source edge out of reset, dst_word changing only with dst_valid. Resets come as the
// link gives them: the destination first, then the source, both held, both released.
module sync_hs_lane #(
    parameter int WIDTH = 34,
    parameter int SEED  = 1
) (
    input logic src_clk,
    input logic dst_clk,
    input logic reset_request,
    input logic quiet
);
  import jtag_tb_pkg::*;

  localparam int SeqRunning = 0;
  localparam int SeqDst = 1;
  localparam int SeqBoth = 2;
  // "Handshake timing": the source lowers the request at its third or fourth edge after the
  // loading edge, the destination lowers the acknowledge at its third or fourth edge after
  // that, and src_busy falls after the second or third source edge after that. Out of its
  // reset the source is busy up to its second edge at the earliest.
  localparam int RequestLowFirst = 3;
  localparam int RequestLowLast = 4;
  localparam int AckLowFirst = 3;
  localparam int AckLowLast = 4;
  localparam int BusyFallFirst = 2;
  localparam int BusyFallLast = 3;
  localparam int BusyAfterResetEdges = 2;
  localparam int EdgeHistory = 256;
  localparam time NotYet = '1;

  logic             src_rst_n = 1'b0;
  logic             src_send = 1'b0;
  logic [WIDTH-1:0] src_word = '0;
  wire              src_busy;
  logic             dst_rst_n = 1'b0;
  logic             dst_ready = 1'b0;
  wire              dst_valid;
  wire  [WIDTH-1:0] dst_word;

  apron_sync_handshake #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_send (src_send),
      .src_word (src_word),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_ready(dst_ready),
      .dst_valid(dst_valid),
      .dst_word (dst_word)
  );

  xorshift src_rng = new(SEED * 7919 + 1);
  xorshift dst_rng = new(SEED * 104729 + 3);
  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int n_sent = 0, n_taken = 0, n_ignored_sends = 0, n_resets = 0;
  int n_lat[8];
  int n_busy_lat[8];
  int seq = SeqBoth;
  int src_rst_count = 0, dst_rst_count = 0;
  time src_edge_times[$];
  time dst_edge_times[$];
  longint src_edges = 0, dst_edges = 0;
  int src_out_edges = 0;  // source edges out of reset since the last reset
  time last_dst_rise = 0;
  // load-latency check of the newest send
  longint send_dst_edges;
  bit ready_all_along = 1'b0;
  // busy-fall check: the time of the loading edge (known at the destination's next falling
  // edge) and of the source edge after which src_busy fell (known at the source's next one)
  bit load_known = 1'b0, fall_known = 1'b0;
  time load_time, fall_time;
  bit busy_before = 1'b0;
  logic [WIDTH-1:0] last_dst_word;
  bit last_dst_known = 1'b0;

  function automatic logic [WIDTH-1:0] random_word(xorshift rng);
    logic [WIDTH-1:0] value = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) value = {value, rng.word()};
    return value;
  endfunction

  bit debug;
  initial begin
    debug = $test$plusargs("debug");
    foreach (n_lat[index]) n_lat[index] = 0;
    foreach (n_busy_lat[index]) n_busy_lat[index] = 0;
  end

  // The time of the count-th source (destination) edge strictly after `after`, NotYet if it
  // has not come: an edge at the same time as a change samples the value before it.
  function automatic time src_edge_after(time after, int count);
    int seen = 0;
    foreach (src_edge_times[index]) begin
      if (src_edge_times[index] > after) seen++;
      if (seen == count) return src_edge_times[index];
    end
    return NotYet;
  endfunction
  function automatic time dst_edge_after(time after, int count);
    int seen = 0;
    foreach (dst_edge_times[index]) begin
      if (dst_edge_times[index] > after) seen++;
      if (seen == count) return dst_edge_times[index];
    end
    return NotYet;
  endfunction

  // The request and acknowledge falls are inside the handshake, so the fall of src_busy is
  // bounded through the earliest and the latest edge each phase may take.
  function automatic void check_busy_fall();
    if (load_known && fall_known) begin
      time earliest = src_edge_after(
          dst_edge_after(src_edge_after(load_time, RequestLowFirst), AckLowFirst), BusyFallFirst
      );
      time latest = src_edge_after(
          dst_edge_after(src_edge_after(load_time, RequestLowLast), AckLowLast), BusyFallLast
      );
      load_known = 1'b0;
      fall_known = 1'b0;
      if (fall_time < earliest || fall_time > latest) begin
        errors++;
        $display("ERROR %0t: src_busy fell at %0t, after a load at %0t: expected from %0t to %0t",
                 $time, fall_time, load_time, earliest, latest);
      end else n_busy_lat[(fall_time==earliest)?0 : (fall_time==latest)?2 : 1]++;
    end
  endfunction

  // ------------------------------------------------------------------ source side
  always @(posedge src_clk) begin
    src_edges++;
    src_edge_times.push_back($time);
    if (src_edge_times.size() > EdgeHistory) void'(src_edge_times.pop_front());
    if (src_rst_n) src_out_edges++;
    else src_out_edges = 0;
    // A word sent after the destination has gone into reset is dropped by the reset.
    if (src_rst_n && src_send && seq == SeqRunning) begin
      if (!src_busy) begin
        expected.push_back(src_word);
        if (debug) $display("%0t %m: sent %h", $time, src_word);
        send_dst_edges  = dst_edges;
        ready_all_along = 1'b1;
        n_sent++;
      end else n_ignored_sends++;
    end
  end

  always @(negedge src_clk) begin
    if (src_rst_n && src_out_edges < BusyAfterResetEdges && !src_busy) begin
      errors++;
      $display("ERROR %0t: src_busy low after %0d source edges out of reset", $time, src_out_edges);
    end
    if (src_rst_n && load_known && busy_before && !src_busy && seq == SeqRunning) begin
      fall_known = 1'b1;
      fall_time  = src_edge_times[$];
    end
    busy_before = src_busy && src_rst_n;
    check_busy_fall();
    if (seq == SeqDst) begin
      src_rst_n = 1'b0;
      src_rst_count = 0;
      seq = SeqBoth;
    end else if (!src_rst_n) begin
      src_rst_count++;
      if (seq == SeqBoth && src_rst_count >= 3 && dst_rst_count >= 3) src_rst_n = 1'b1;
    end
    if (seq == SeqBoth && src_rst_n && dst_rst_n) seq = SeqRunning;
    src_word = random_word(src_rng);
    if (seq != SeqRunning || quiet) src_send = 1'b0;
    else if (!src_busy) src_send = src_rng.chance(60);
    else src_send = src_rng.chance(5);  // a send while busy, to be ignored
  end

  // ------------------------------------------------------------------ destination side
  always @(posedge dst_clk) begin
    dst_edges++;
    last_dst_rise = $time;
    dst_edge_times.push_back($time);
    if (dst_edge_times.size() > EdgeHistory) void'(dst_edge_times.pop_front());
  end

  always @(negedge dst_clk) begin
    if (dst_rst_n && dst_valid) begin
      n_taken++;
      if (debug) $display("%0t %m: taken %h", $time, dst_word);
      if (expected.size() == 0) begin
        errors++;
        $display("ERROR %0t: word %h taken with nothing sent", $time, dst_word);
      end else begin
        automatic logic [WIDTH-1:0] want = expected.pop_front();
        if (dst_word !== want) begin
          errors++;
          $display("ERROR %0t: word %h taken, expected %h", $time, dst_word, want);
        end
        if (ready_all_along && expected.size() == 0) begin
          automatic longint edges_after = dst_edges - send_dst_edges;
          if (edges_after < 3 || edges_after > 4) begin
            errors++;
            $display("ERROR %0t: word loaded %0d destination edges after its send", $time,
                     edges_after);
          end else n_lat[edges_after]++;
        end
        load_time  = last_dst_rise;
        load_known = 1'b1;
        check_busy_fall();
      end
    end
    if (dst_rst_n && last_dst_known && !dst_valid && dst_word !== last_dst_word) begin
      errors++;
      $display("ERROR %0t: dst_word changed without dst_valid", $time);
    end
    last_dst_word  = dst_word;
    last_dst_known = dst_rst_n;
    // reset sequence: the destination goes first, the words in flight are dropped
    if (seq == SeqRunning && reset_request) begin
      seq = SeqDst;
      dst_rst_n = 1'b0;
      dst_rst_count = 0;
      n_resets++;
      expected.delete();
      load_known = 1'b0;
      fall_known = 1'b0;
      ready_all_along = 1'b0;
    end else if (!dst_rst_n) begin
      dst_rst_count++;
      if (seq == SeqBoth && dst_rst_count >= 3 && src_rst_count >= 3) dst_rst_n = 1'b1;
    end
    if (seq == SeqBoth && src_rst_n && dst_rst_n) seq = SeqRunning;
    // dst_ready: mostly high, sometimes low for a stretch
    if (dst_rng.chance(4)) dst_ready = 1'b0;
    else if (!dst_ready && dst_rng.chance(85)) dst_ready = 1'b0;
    else dst_ready = 1'b1;
    if (dst_rst_n && !dst_ready) ready_all_along = 1'b0;
  end
endmodule
