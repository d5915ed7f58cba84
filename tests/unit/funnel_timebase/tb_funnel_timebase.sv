// Unit test of apron_funnel_timebase: all ones while rst_n is low (the first reset cycle from
// random initial state included), cycle c after reset reads c, resets in operation.
module tb_funnel_timebase;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  wire  [63:0] ts_value;

  apron_funnel_timebase dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ts_value(ts_value)
  );

  always #5 clk = ~clk;

  int unsigned rng_state = 32'hA511_E9B3;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  initial begin
    longint expected;
    bit out_of_reset;
    int resets;
    out_of_reset = 0;
    resets = 0;
    expected = 0;
    for (int cycle = 0; cycle < 50000; cycle++) begin
      @(posedge clk);
      #1;
      // reset for 1 to 3 cycles at random points, the first one at the start
      if (cycle < 2) rst_n = 0;
      else if (rst_n && rnd() % 3000 == 0) rst_n = 0;
      else if (!rst_n && rnd() % 2 == 0) rst_n = 1;
      #1;
      if (!rst_n) begin
        if (ts_value !== 64'hFFFF_FFFF_FFFF_FFFF)
          $fatal(1, "cycle %0d: ts_value in reset expected all ones got %h", cycle, ts_value);
        if (out_of_reset) resets++;
        out_of_reset = 0;
        expected = 0;
      end else begin
        if (ts_value !== 64'(expected))
          $fatal(1, "cycle %0d: ts_value expected %0d got %0d", cycle, expected, ts_value);
        out_of_reset = 1;
        expected++;
      end
    end
    $display("tb_funnel_timebase: 50000 cycles, %0d resets in operation", resets);
    if (resets == 0) $fatal(1, "no reset in operation");
    $display("TEST PASSED");
    $finish;
  end
endmodule
