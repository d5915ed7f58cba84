// Unit test of apron_timebase: cycle count from reset, the elapsed rules after start_write,
// pack_write and idle cycles, and delta_sat at DELTA_MAX; directed, then random with resets.
`include "apron_defs.vh"

module tb_timebase;

  localparam longint unsigned DeltaMax = 64'(`APRON_DELTA_MAX);
  localparam longint unsigned WatchdogCycles = 2_000_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        start_write = 1'b0;
  logic        pack_write = 1'b0;
  wire  [63:0] cycle_count;
  wire  [63:0] elapsed;
  wire         delta_sat;

  apron_timebase dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_write(start_write),
      .pack_write (pack_write),
      .cycle_count(cycle_count),
      .elapsed    (elapsed),
      .delta_sat  (delta_sat)
  );

  always #5 clk = ~clk;

  // Reference state: the values the outputs must show in the current cycle.
  longint unsigned bench_cycle = 0;  // cycles since time zero, for messages and the watchdog
  longint unsigned ref_count = 0;
  longint unsigned ref_elapsed = 0;
  bit ref_elapsed_known = 1'b0;  // elapsed is only defined once a record has been written
  bit ref_defined = 1'b0;  // the first reset has been applied
  int unsigned sat_seen = 0;

  // Stimulus for the next cycle.
  bit stim_rst_n = 1'b0;
  bit stim_start = 1'b0;
  bit stim_pack = 1'b0;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction
  function automatic bit chance(int unsigned per_mille);
    return (rand32() % 1000) < per_mille;
  endfunction

  always @(posedge clk) begin
    bench_cycle <= bench_cycle + 1;
    if (bench_cycle > WatchdogCycles)
      $fatal(1, "watchdog: test still running at cycle %0d", bench_cycle);
  end

  task automatic fail_value(string signal, longint unsigned expected, longint unsigned got);
    $fatal(1, "cycle %0d: %s expected %0d got %0d", bench_cycle, signal, expected, got);
  endtask

  // One clock cycle: apply the stimulus after the edge, check in mid-cycle, advance the reference.
  task automatic step();
    @(posedge clk);
    #1;
    rst_n       = stim_rst_n;
    start_write = stim_start;
    pack_write  = stim_pack;
    #2;
    if (ref_defined) begin
      if (cycle_count !== ref_count) fail_value("cycle_count", ref_count, cycle_count);
      if (ref_elapsed_known) begin
        if (elapsed !== ref_elapsed) fail_value("elapsed", ref_elapsed, elapsed);
        if (delta_sat !== (ref_elapsed == DeltaMax))
          fail_value("delta_sat", longint'(ref_elapsed == DeltaMax), 64'(delta_sat));
      end else if (delta_sat !== (elapsed == DeltaMax)) begin
        fail_value("delta_sat (elapsed not yet defined)", longint'(elapsed == DeltaMax),
                   64'(delta_sat));
      end
      if (delta_sat) sat_seen++;
    end
    // Transition at the end of this cycle.
    // The reset is synchronous: a cycle with rst_n low still shows the old values.
    if (!stim_rst_n) begin
      ref_defined = 1'b1;
      ref_count = 0;
      ref_elapsed_known = 1'b0;
    end else begin
      ref_count++;
      if (stim_start) begin
        ref_elapsed = 0;
        ref_elapsed_known = 1'b1;
      end else if (stim_pack) begin
        ref_elapsed = 1;
        ref_elapsed_known = 1'b1;
      end else begin
        ref_elapsed++;
      end
    end
  endtask

  task automatic idle(int unsigned cycles);
    stim_start = 1'b0;
    stim_pack  = 1'b0;
    repeat (cycles) step();
  endtask

  task automatic reset_for(int unsigned cycles);
    stim_rst_n = 1'b0;
    stim_start = 1'b0;
    stim_pack  = 1'b0;
    repeat (cycles) step();
    stim_rst_n = 1'b1;
  endtask

  task automatic pulse_start();
    stim_start = 1'b1;
    stim_pack  = 1'b0;
    step();
    stim_start = 1'b0;
  endtask

  task automatic pulse_pack();
    stim_start = 1'b0;
    stim_pack  = 1'b1;
    step();
    stim_pack = 1'b0;
  endtask

  // Elapsed must run through DELTA_MAX (delta_sat for exactly that cycle) and beyond it.
  // After idle(n) the outputs still show the last idle cycle.
  task automatic directed_saturation();
    int unsigned sat_before = sat_seen;
    pulse_start();
    idle(int'(DeltaMax) + 40);
    if (sat_seen != sat_before + 1)
      $fatal(
          1,
          "cycle %0d: delta_sat seen %0d times in one stall, expected 1",
          bench_cycle,
          sat_seen - sat_before
      );
    if (elapsed !== 64'(DeltaMax + 39))
      fail_value("elapsed beyond DELTA_MAX", DeltaMax + 39, elapsed);
    // A write in the saturated cycle itself restarts the count.
    pulse_start();
    idle(int'(DeltaMax));
    if (delta_sat !== 1'b0) fail_value("delta_sat one cycle before DELTA_MAX", 0, 64'(delta_sat));
    pulse_pack();
    if (elapsed !== 64'(DeltaMax)) fail_value("elapsed in the pack_write cycle", DeltaMax, elapsed);
    if (delta_sat !== 1'b1) fail_value("delta_sat at DELTA_MAX", 1, 64'(delta_sat));
    idle(1);
    if (elapsed !== 64'd1) fail_value("elapsed after pack_write at DELTA_MAX", 1, elapsed);
    idle(int'(DeltaMax) - 1);
    if (delta_sat !== 1'b1)
      fail_value("delta_sat at DELTA_MAX after pack_write", 1, 64'(delta_sat));
    idle(3);
  endtask

  task automatic random_phase(int unsigned cycles, int unsigned write_per_mille,
                              int unsigned reset_per_mille);
    repeat (cycles) begin
      if (chance(reset_per_mille)) begin
        // Writes requested during reset are bad input: they must not survive the reset.
        stim_rst_n = 1'b0;
        repeat (1 + rand32() % 4) begin
          stim_start = chance(500);
          stim_pack  = chance(500);
          step();
        end
        stim_rst_n = 1'b1;
      end
      stim_start = 1'b0;
      stim_pack  = 1'b0;
      if (chance(write_per_mille)) begin
        if (chance(200)) stim_start = 1'b1;
        else stim_pack = 1'b1;
      end
      step();
    end
  endtask

  initial begin
    static
    longint unsigned
    seeds[4] = '{64'h1, 64'hDEAD_BEEF, 64'h0123_4567_89AB_CDEF, 64'h5A5A_0F0F};
    // Random initial state: hold reset for a few cycles first.
    reset_for(3);
    idle(5);
    if (cycle_count !== 64'd4)
      fail_value("cycle_count in the fifth cycle after reset", 4, cycle_count);
    pulse_start();
    idle(10);
    pulse_pack();
    idle(3);
    pulse_pack();
    pulse_pack();
    pulse_start();
    idle(2);
    directed_saturation();
    // Reset in operation: counting restarts at zero.
    reset_for(1);
    idle(7);
    if (cycle_count !== 64'd6) fail_value("cycle_count after a one-cycle reset", 6, cycle_count);
    reset_for(2);
    pulse_pack();
    foreach (seeds[i]) begin
      rng_state = seeds[i];
      random_phase(20000, 300, 2);
      random_phase(20000, 20, 1);
      random_phase(5000, 900, 5);
    end
    // A long random stall from a random write pattern still saturates exactly once.
    directed_saturation();
    $display("timebase: %0d cycles, delta_sat seen %0d times", bench_cycle, sat_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
