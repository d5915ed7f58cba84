// Checks and the run after reset shared by the gate-level reset benches, included inside each
// bench module. The bench declares clk, rst_n, errors, cycle, CHECK_CYCLES and HALF_PERIOD and
// its own check_controls task, drives the reset phase, then calls run_after_reset.

// A reduction XOR is unknown when any bit is unknown.
task automatic check_known(input [1023:0] name, input value_has_x);
  if (value_has_x) begin
    $display("cycle %0d after reset: %0s is unknown", cycle, name);
    errors = errors + 1;
  end
endtask

task automatic check_expected(input [1023:0] name, input as_expected);
  if (!as_expected) begin
    $display("cycle %0d after reset: %0s", cycle, name);
    errors = errors + 1;
  end
endtask

always #HALF_PERIOD clk = !clk;

// Outputs are sampled one time unit before the clock edge that ends their cycle, settled
// through the unit-delay cells; cycle 0 is the first cycle with rst_n high.
task automatic run_after_reset;
  @(negedge clk);
  rst_n = 1'b1;
  // The outputs of the first cycle out of reset, then of idle cycles after it.
  for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
    #(HALF_PERIOD - 1);
    check_controls();
    @(negedge clk);
  end
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d unknown or wrong control outputs", errors);
  end
  $finish;
endtask
