// Unit test of apron_timebase at EXT_TIMEBASE 0 and 1: the cycle counter from reset, or the
// shared-time sample (ts_value of the previous cycle, reset cycles included) with its sticky
// step check and clear; the elapsed rules after start_write, pack_write and idle cycles, and
// delta_sat at DELTA_MAX; directed, then random with resets, bad time steps and clears.
`include "apron_defs.vh"

module tb_timebase #(
    parameter integer EXT_TIMEBASE = 0
);

  localparam longint unsigned DeltaMax = 64'(`APRON_DELTA_MAX);
  localparam longint unsigned WatchdogCycles = 2_000_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        start_write = 1'b0;
  logic        pack_write = 1'b0;
  logic [63:0] ts_value = '0;
  logic        ts_step_clear = 1'b0;
  wire  [63:0] cycle_count;
  wire  [63:0] elapsed;
  wire         delta_sat;
  wire         ts_step_err;

  apron_timebase #(
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ts_value     (ts_value),
      .ts_step_clear(ts_step_clear),
      .start_write  (start_write),
      .pack_write   (pack_write),
      .cycle_count  (cycle_count),
      .elapsed      (elapsed),
      .delta_sat    (delta_sat),
      .ts_step_err  (ts_step_err)
  );

  always #5 clk = ~clk;

  // Reference state: the values the outputs must show in the current cycle.
  longint unsigned bench_cycle = 0;  // cycles since time zero, for messages and the watchdog
  longint unsigned ref_count = 0;
  longint unsigned ref_prev_ts = 0;  // ts_value applied in the previous cycle
  longint unsigned ref_elapsed = 0;
  bit ref_elapsed_known = 1'b0;  // elapsed is only defined once a record has been written
  bit ref_defined = 1'b0;  // the first reset has been applied
  int unsigned sat_seen = 0;
  // Shared time: the sample shown in this cycle is ts_value of the previous cycle.
  bit ref_sample_known = 1'b0;
  longint unsigned ref_prev_count = 0;  // cycle_count of the previous cycle
  bit ref_step_valid = 1'b0;  // a previous sample taken out of reset exists
  bit ref_step_err = 1'b0;
  int unsigned step_errors_raised = 0;
  int unsigned step_clears_kept = 0;

  // Stimulus for the next cycle.
  bit stim_rst_n = 1'b0;
  bit stim_start = 1'b0;
  bit stim_pack = 1'b0;
  bit stim_clear = 1'b0;
  longint unsigned stim_ts = 64'h0000_0123_4567_0000;
  int unsigned bad_step_per_mille = 0;  // ts_value steps other than +1, as bad input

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

  // The next shared time: +1 a cycle, or now and then a bad step (bad input).
  function automatic longint unsigned next_ts(longint unsigned now);
    if (!chance(bad_step_per_mille)) return now + 1;
    case (rand32() % 5)
      0: return now;
      1: return now + 2;
      2: return now - 1;
      3: return 64'hFFFF_FFFF_FFFF_FFFF - (rand32() % 4);  // near the wrap-around
      default: return {rand32(), rand32()};
    endcase
  endfunction

  // One clock cycle: apply the stimulus after the edge, check in mid-cycle, advance the reference.
  task automatic step();
    longint unsigned want_count;
    @(posedge clk);
    #1;
    rst_n         = stim_rst_n;
    start_write   = stim_start;
    pack_write    = stim_pack;
    ts_step_clear = stim_clear;
    // ts_value is random without the shared timebase: it must not reach anything.
    ts_value      = (EXT_TIMEBASE != 0) ? stim_ts : {rand32(), rand32()};
    #2;
    want_count = (EXT_TIMEBASE != 0) ? ref_prev_ts : ref_count;
    if ((EXT_TIMEBASE != 0) ? ref_sample_known : ref_defined) begin
      if (cycle_count !== want_count) fail_value("cycle_count", want_count, cycle_count);
    end
    if (ref_defined) begin
      if (ts_step_err !== ref_step_err)
        fail_value("ts_step_err", 64'(ref_step_err), 64'(ts_step_err));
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
    // The shared-time sample loads in every cycle, reset cycles included, and is not reset.
    if (EXT_TIMEBASE != 0) begin
      if (!stim_rst_n) begin
        ref_step_err   = 1'b0;
        ref_step_valid = 1'b0;
      end else begin
        bit bad_step = ref_step_valid && (want_count != ref_prev_count + 1);
        if (bad_step && !ref_step_err) step_errors_raised++;
        if (bad_step && stim_clear) step_clears_kept++;
        ref_step_err   = bad_step || (ref_step_err && !stim_clear);
        ref_step_valid = 1'b1;
      end
      ref_prev_count = want_count;
      ref_prev_ts = ts_value;
      ref_sample_known = 1'b1;
    end else begin
      ref_step_err = 1'b0;
    end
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
    stim_ts = next_ts(stim_ts);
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
      stim_clear = chance(20);
      step();
      stim_clear = 1'b0;
    end
  endtask

  // Shared time, directed: the sample is ts_value of the previous cycle; a step other than
  // +1 on the pins of cycle t sets TS_STEP at the end of cycle t + 1 (it reads 1 from
  // t + 2); the bit is sticky until CLEAR_TS_STEP; an error in the clear cycle keeps it.
  task automatic expect_step_err(bit want, string what);
    if (ts_step_err !== want)
      $fatal(
          1,
          "cycle %0d (%s): ts_step_err expected %0b got %0b",
          bench_cycle,
          what,
          want,
          ts_step_err
      );
  endtask

  task automatic directed_shared_time();
    bad_step_per_mille = 0;
    // A jump between two reset cycles is not checked; one from the last reset cycle to cycle 0
    // is (it is on the pins of cycle 0).
    stim_ts = 64'h10;
    stim_rst_n = 1'b0;
    step();
    stim_ts = 64'h5000;  // a jump between two reset cycles
    step();
    stim_rst_n = 1'b1;
    idle(4);
    expect_step_err(1'b0, "steady time after reset");
    stim_rst_n = 1'b0;
    step();  // a reset cycle with ts_value 0x5005
    stim_ts = 64'h9000;  // the pins of cycle 0 jump
    stim_rst_n = 1'b1;
    step();  // cycle 0: sample of the last reset cycle, not checked
    expect_step_err(1'b0, "cycle 0");
    if (cycle_count !== 64'h5005) fail_value("sample in cycle 0", 64'h5005, cycle_count);
    step();  // cycle 1: its sample is the jump, set at the end of this cycle
    expect_step_err(1'b0, "cycle 1, error set at its end");
    if (cycle_count !== 64'h9000) fail_value("sample in cycle 1", 64'h9000, cycle_count);
    step();
    expect_step_err(1'b1, "cycle 2 after a jump on the pins of cycle 0");
    idle(20);
    expect_step_err(1'b1, "TS_STEP sticky");
    // Clear: 0 from the next cycle.
    stim_clear = 1'b1;
    step();
    stim_clear = 1'b0;
    expect_step_err(1'b1, "clear cycle");
    step();
    expect_step_err(1'b0, "after the clear");
    // One bad step on the pins of cycle t: set from t + 2.
    idle(3);
    stim_ts = stim_ts + 5;
    step();  // cycle t
    step();  // t + 1
    expect_step_err(1'b0, "cycle t + 1 of a bad step");
    step();  // t + 2
    expect_step_err(1'b1, "cycle t + 2 of a bad step");
    // Clear in the cycle in which a new error is found: the bit stays set.
    stim_clear = 1'b1;
    step();
    stim_clear = 1'b0;
    step();
    expect_step_err(1'b0, "cleared");
    stim_ts = stim_ts - 1;  // a repeated time
    step();
    stim_clear = 1'b1;
    step();  // the repeat is found in this cycle, the cycle of the clear
    stim_clear = 1'b0;
    step();
    expect_step_err(1'b1, "error in the clear cycle keeps TS_STEP");
    // Wrap-around of 2^64 is a step of one.
    stim_clear = 1'b1;
    step();
    stim_clear = 1'b0;
    stim_ts = 64'hFFFF_FFFF_FFFF_FFFD;
    idle(2);
    stim_clear = 1'b1;
    step();
    stim_clear = 1'b0;
    idle(8);
    expect_step_err(1'b0, "wrap-around of the shared time");
    // Reset clears TS_STEP, and the check runs from the first cycle after reset on.
    stim_ts = 64'h1234;
    idle(3);
    expect_step_err(1'b1, "jump before a reset");
    reset_for(1);
    expect_step_err(1'b1, "reset cycle still shows the bit");
    step();
    expect_step_err(1'b0, "reset clears TS_STEP");
    idle(10);
    expect_step_err(1'b0, "steady after reset");
  endtask

  initial begin
    static
    longint unsigned
    seeds[4] = '{64'h1, 64'hDEAD_BEEF, 64'h0123_4567_89AB_CDEF, 64'h5A5A_0F0F};
    // Random initial state: hold reset for a few cycles first.
    reset_for(3);
    idle(5);
    if (EXT_TIMEBASE == 0 && cycle_count !== 64'd4)
      fail_value("cycle_count in the fifth cycle after reset", 4, cycle_count);
    if (EXT_TIMEBASE != 0) directed_shared_time();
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
    if (EXT_TIMEBASE == 0 && cycle_count !== 64'd6)
      fail_value("cycle_count after a one-cycle reset", 6, cycle_count);
    reset_for(2);
    pulse_pack();
    foreach (seeds[i]) begin
      rng_state = seeds[i];
      bad_step_per_mille = (i % 2 == 0) ? 2 : 30;
      random_phase(20000, 300, 2);
      random_phase(20000, 20, 1);
      random_phase(5000, 900, 5);
    end
    // A long random stall from a random write pattern still saturates exactly once.
    directed_saturation();
    $display("timebase EXT_TIMEBASE %0d: %0d cycles, delta_sat seen %0d times", EXT_TIMEBASE,
             bench_cycle, sat_seen);
    $display("  TS_STEP raised %0d times, %0d errors in a clear cycle", step_errors_raised,
             step_clears_kept);
    if (EXT_TIMEBASE != 0 && (step_errors_raised < 50 || step_clears_kept < 3))
      $fatal(
          1,
          "coverage: TS_STEP raised %0d times, kept by an error in its clear cycle %0d",
          step_errors_raised,
          step_clears_kept
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule
