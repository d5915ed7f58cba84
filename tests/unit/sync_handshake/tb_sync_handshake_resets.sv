// Unit test of apron_sync_handshake across resets: a source-side or destination-side reset at
// every offset from a send through the toggle's passage and the acknowledge's return, at random
// clock ratios (either clock up to twelve times the other), with the other side's reset arriving
// as the link of the specification's "Resets" gives it, after two or three of its own edges.
module tb_sync_handshake_resets #(
    parameter int SEED = 29,
    parameter int NUM_RATIOS = 10
);
  import jtag_tb_pkg::*;

  localparam int Width = 34;
  localparam int SeqWidth = 16;
  localparam int MaxOffset = 80;
  localparam int ResetCycles = 2;

  // ------------------------------------------------------------------ clocks
  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  int unsigned src_half = 5000;
  int unsigned dst_half = 5000;
  always #(src_half) src_clk = ~src_clk;
  always #(dst_half) dst_clk = ~dst_clk;

  // ------------------------------------------------------------------ the link, from the specification
  // Each side's own reset sets its request flop, which stays until its echo (the other side's
  // view of it, seen back) arrives; a side's link reset is its own reset, request or echo, or
  // the other side's request as seen there. Each crossing is a bit synchronizer whose change
  // shows after the second or third edge of its clock; the crossing of the initiating side's
  // request takes the latency the trial sets.
  logic src_own_rst = 1'b1;
  logic dst_own_rst = 1'b1;
  bit   far_slow = 1'b0;  // the request reaches the far side after three of its edges, not two
  logic src_rq = 1'b1, dst_rq = 1'b1;
  logic [2:0] src_rq_at_dst = '0, src_echo = '0, dst_rq_at_src = '0, dst_echo = '0;
  wire src_rq_seen = far_slow ? src_rq_at_dst[2] : src_rq_at_dst[1];
  wire dst_rq_seen = far_slow ? dst_rq_at_src[2] : dst_rq_at_src[1];
  wire src_echo_seen = src_echo[1];
  wire dst_echo_seen = dst_echo[1];
  wire src_link_rst = src_own_rst || src_rq || src_echo_seen || dst_rq_seen;
  wire dst_link_rst = dst_own_rst || dst_rq || dst_echo_seen || src_rq_seen;

  always @(posedge src_clk) begin
    if (src_own_rst) begin
      src_rq <= 1'b1;
      src_echo <= '0;
      dst_rq_at_src <= '0;
    end else begin
      if (src_echo_seen) src_rq <= 1'b0;
      src_echo <= {src_echo[1:0], src_rq_seen};
      dst_rq_at_src <= {dst_rq_at_src[1:0], dst_rq};
    end
  end

  always @(posedge dst_clk) begin
    if (dst_own_rst) begin
      dst_rq <= 1'b1;
      dst_echo <= '0;
      src_rq_at_dst <= '0;
    end else begin
      if (dst_echo_seen) dst_rq <= 1'b0;
      dst_echo <= {dst_echo[1:0], dst_rq_seen};
      src_rq_at_dst <= {src_rq_at_dst[1:0], src_rq};
    end
  end

  // ------------------------------------------------------------------ the wrapper
  logic src_send = 1'b0;
  logic [Width-1:0] src_word = '0;
  wire src_busy;
  wire dst_valid;
  wire [Width-1:0] dst_word;

  apron_sync_handshake #(
      .WIDTH(Width)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(!src_link_rst),
      .src_send (src_send),
      .src_word (src_word),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst_n(!dst_link_rst),
      .dst_ready(1'b1),
      .dst_valid(dst_valid),
      .dst_word (dst_word)
  );

  // ------------------------------------------------------------------ checks
  // Every word carries a sequence number from 1 in its low bits, so no reset value is a word.
  xorshift rng;
  bit debug = $test$plusargs("debug");
  int errors = 0;
  int unsigned next_seq = 1;
  logic [Width-1:0] loaded[int unsigned];  // by sequence number
  bit taken[int unsigned];
  int unsigned last_taken_seq = 0;
  int n_loaded = 0, n_taken = 0, n_trials = 0, n_in_flight_taken = 0, n_in_flight_dropped = 0;
  time busy_fall_time = 0;
  bit  busy_before = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $time, what);
  endtask

  // A load: a send at a source edge out of reset with no word held.
  always @(posedge src_clk) begin
    if (!src_link_rst && src_send && !src_busy) begin
      int unsigned seq;
      seq = int'(src_word[SeqWidth-1:0]);
      loaded[seq] = src_word;
      n_loaded++;
      if (debug) $display("%0t load %0d", $time, seq);
    end
  end

  always @(negedge src_clk) begin
    // the first fall after the send: the acknowledge (a later reset can raise busy again)
    if (busy_before && !src_busy && busy_fall_time == 0) busy_fall_time = $time;
    busy_before = src_busy;
  end

  // A take: dst_valid high after a destination edge. The word must be one a send loaded,
  // whole, not taken before, and later than the last one taken.
  always @(negedge dst_clk) begin
    if (dst_valid) begin
      int unsigned seq;
      seq = int'(dst_word[SeqWidth-1:0]);
      n_taken++;
      if (debug) $display("%0t take %0d (%h)", $time, seq, dst_word);
      if (!loaded.exists(seq))
        fail($sformatf("word %h taken that no send loaded (sequence %0d)", dst_word, seq));
      else if (loaded[seq] !== dst_word)
        fail($sformatf("word %h taken, the send loaded %h", dst_word, loaded[seq]));
      else if (taken.exists(seq)) fail($sformatf("word %h taken a second time", dst_word));
      else if (seq <= last_taken_seq)
        fail($sformatf("word %0d taken after word %0d", seq, last_taken_seq));
      taken[seq] = 1'b1;
      if (seq > last_taken_seq) last_taken_seq = seq;
    end
  end

  // ------------------------------------------------------------------ sequences
  function automatic logic [Width-1:0] new_word();
    logic [Width-1:0] value = {rng.word(), rng.word()};
    value[SeqWidth-1:0] = SeqWidth'(next_seq);
    next_seq++;
    return value;
  endfunction

  // One send at the next source edge (the source is idle); returns its sequence number.
  task automatic send_one(output int unsigned seq);
    @(negedge src_clk);
    src_word = new_word();
    seq = int'(src_word[SeqWidth-1:0]);
    src_send = 1'b1;
    @(posedge src_clk);
    #1;
    src_send = 1'b0;
  endtask

  task automatic wait_src(int edges);
    repeat (edges) @(posedge src_clk);
  endtask
  task automatic wait_dst(int edges);
    repeat (edges) @(posedge dst_clk);
  endtask

  // Both sides out of link reset and idle for a while.
  task automatic wait_link_up();
    int guard = 0;
    while ((src_link_rst || dst_link_rst || src_busy) && guard < 4000) begin
      @(posedge src_clk or posedge dst_clk);
      guard++;
    end
    if (guard >= 4000) fail("link never came out of reset");
    wait_src(4);
    wait_dst(4);
  endtask

  // Words sent with no reset are each taken once.
  task automatic check_traffic(int count);
    int unsigned seq;
    for (int index = 0; index < count; index++) begin
      send_one(seq);
      wait_dst(6);
      while (src_busy) @(posedge src_clk);
      wait_dst(2);
      if (!taken.exists(seq)) fail($sformatf("word %0d sent after the reset never taken", seq));
    end
  endtask

  // The reset of one side, its first reset edge `offset` edges of that side's clock after the
  // edge of the send (source side) or after the first destination edge after it (destination
  // side); own reset held for ResetCycles edges. Returns 1 once the acknowledge had already
  // returned at the first reset edge.
  task automatic trial(bit at_source, int offset, bit slow, output bit after_ack);
    int unsigned seq;
    time reset_edge;
    far_slow = slow;
    wait_link_up();
    if (debug)
      $display(
          "%0t trial: %s reset at offset %0d, far side after %0d edges",
          $time,
          at_source ? "source" : "destination",
          offset,
          slow ? 3 : 2
      );
    busy_fall_time = 0;
    send_one(seq);
    if (at_source) begin
      repeat (offset) @(posedge src_clk);
      @(negedge src_clk);
      src_own_rst = 1'b1;
      @(posedge src_clk);
      reset_edge = $time;
      repeat (ResetCycles - 1) @(posedge src_clk);
      #1;
      src_own_rst = 1'b0;
    end else begin
      @(posedge dst_clk);
      repeat (offset) @(posedge dst_clk);
      @(negedge dst_clk);
      dst_own_rst = 1'b1;
      @(posedge dst_clk);
      reset_edge = $time;
      repeat (ResetCycles - 1) @(posedge dst_clk);
      #1;
      dst_own_rst = 1'b0;
    end
    after_ack = busy_fall_time != 0 && busy_fall_time < reset_edge;
    if (debug)
      $display(
          "%0t first reset edge %0t, acknowledge back at %0t", $time, reset_edge, busy_fall_time
      );
    wait_link_up();
    if (taken.exists(seq)) n_in_flight_taken++;
    else n_in_flight_dropped++;
    check_traffic(2);
    n_trials++;
  endtask

  initial begin
    rng = new(SEED);
    // power-up: both sides reset together
    src_own_rst = 1'b1;
    dst_own_rst = 1'b1;
    #(200_000);
    @(negedge src_clk);
    src_own_rst = 1'b0;
    @(negedge dst_clk);
    dst_own_rst = 1'b0;
    wait_link_up();
    check_traffic(4);
    for (int ratio = 0; ratio < NUM_RATIOS; ratio++) begin
      int unsigned base;
      base = rng.range(1500, 6000);
      if (rng.chance(50)) begin
        src_half = base;
        dst_half = base * rng.range(1, 12) + rng.below(base);
      end else begin
        dst_half = base;
        src_half = base * rng.range(1, 12) + rng.below(base);
      end
      $display("ratio %0d: source half period %0d ps, destination %0d ps", ratio, src_half,
               dst_half);
      for (int side = 0; side < 2; side++) begin
        for (int slow = 0; slow < 2; slow++) begin
          int past_ack;
          past_ack = 0;
          // from the send until two offsets after the acknowledge had returned
          for (int offset = 0; offset < MaxOffset && past_ack < 2; offset++) begin
            bit after_ack;
            trial(side == 0, offset, slow != 0, after_ack);
            if (after_ack) past_ack++;
          end
          if (past_ack < 2) fail("sweep ended before the acknowledge returned");
        end
      end
    end
    $display(
        "%0d trials, %0d words loaded, %0d taken; words in flight at a reset: %0d taken, %0d dropped",
        n_trials, n_loaded, n_taken, n_in_flight_taken, n_in_flight_dropped);
    if (n_in_flight_taken == 0 || n_in_flight_dropped == 0)
      fail("the resets did not reach both outcomes");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
