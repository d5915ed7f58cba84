// Unit test of apron_jtag_link against the specification's "Resets" (link rounds, the guarantee,
// no deadlock, duration, handshakes after a link reset): two unrelated clocks at random ratios
// and phases, random own resets of either side, back-to-back on one side and on both, and either
// clock stopped after a reset of the other side. Only the ports are observed.
module tb_jtag_link #(
    parameter int SEED = 17,
    // 0: TCK at most clk / 4 (every check); 1: any ratio, TCK up to eight times clk as well
    parameter bit ANY_RATIO = 1'b0,
    parameter int NUM_BURSTS = 600,
    // clock settings of the directed sweep of a second reset over the first one's round
    parameter int NUM_SWEEP_CLOCKS = 6,
    parameter int SWEEP_PHASES = 3,
    parameter int CHAIN_PHASES = 8
);
  import jtag_tb_pkg::*;

  // The specification's duration: LINK_UP reads 1 in captures from 16 tck periods after the last
  // reset edge (TCK at most clk / 4); a capture at an edge reads LINK_UP = !lr_tck of that edge.
  localparam int LinkUpPeriods = 16;
  // After a link reset the clk side leaves at most three clk edges after the tck side: its last
  // edge in link reset is at most the third clk edge after the tck side's last one. (A side may
  // leave and begin a further round before the last reset edge's rounds are done; the bound is
  // of the leave that ends them, after which both stay out.)
  localparam int ClkLeaveEdges = 3;
  // An own reset sets the request and resets the two-flop echo synchronizer to 0, and the request
  // is cleared only at an edge that sees the echo high: the first three edges out of the own
  // reset are still in link reset.
  localparam int EdgesInResetAfterOwn = 3;
  // No deadlock: every round ends. The specification gives no bound but for TCK at most clk / 4;
  // at other ratios the link must be up within this many periods of the slower clock (a few
  // rounds of crossings of two or three edges each fit many times over).
  localparam int DeadlockPeriods = 64;

  // ------------------------------------------------------------------ clocks
  // Half periods are even and the tck edges lie at odd times, the clk edges at even ones, so no
  // two edges of the two clocks ever coincide and "before" and "after" are always defined.
  logic clk = 1'b0;
  logic tck = 1'b0;
  int unsigned clk_half = 4000;
  int unsigned tck_half = 20000;
  int unsigned tck_phase = 1;
  int unsigned tck_shift = 0;  // an even delay of the next tck edge: a new phase
  bit clk_running = 1'b1;
  bit tck_running = 1'b1;
  time clock_restart_time = 0;

  initial begin
    forever begin
      #(clk_half);
      if (clk_running) clk = ~clk;
    end
  end
  initial begin
    #(tck_phase);
    forever begin
      #(tck_half);
      if (tck_shift != 0) begin
        #(tck_shift);
        tck_shift = 0;
      end
      if (tck_running) tck = ~tck;
    end
  end

  // ------------------------------------------------------------------ the link
  logic tck_rst = 1'b1;
  logic rst_n = 1'b0;
  wire  lr_tck;
  wire  lr_clk;

  apron_jtag_link u_dut (
      .tck    (tck),
      .tck_rst(tck_rst),
      .clk    (clk),
      .rst_n  (rst_n),
      .lr_tck (lr_tck),
      .lr_clk (lr_clk)
  );

  // ------------------------------------------------------------------ bookkeeping
  xorshift rng;
  bit debug = $test$plusargs("debug");
  int errors = 0;
  bit checking = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $time, what);
  endtask

  function automatic time tck_period();
    return time'(2 * tck_half);
  endfunction
  function automatic time clk_period();
    return time'(2 * clk_half);
  endfunction
  function automatic bit slow_tck();
    return tck_half >= 4 * clk_half;
  endfunction
  function automatic time slow_period();
    return (tck_half > clk_half) ? tck_period() : clk_period();
  endfunction

  // The last own reset edge of either side, and whether both clocks ran since it (the duration
  // bound's condition); a clock stopped and started again gives only the deadlock bound.
  time last_reset_time = 0;
  bit  bound_armed = 1'b0;
  function automatic time deadlock_ref();
    return (clock_restart_time > last_reset_time) ? clock_restart_time : last_reset_time;
  endfunction

  // Each side's present link-reset interval: from its first edge in link reset to its first edge
  // out; whether the other side has had an edge in link reset since it began.
  bit tck_in_lr = 1'b0, clk_in_lr = 1'b0;
  time tck_lr_start = 0, clk_lr_start = 0;
  bit clk_seen_for_tck = 1'b0, tck_seen_for_clk = 1'b0;
  time prev_tck_edge = 0, prev_clk_edge = 0;
  int tck_edges_out = EdgesInResetAfterOwn, clk_edges_out = EdgesInResetAfterOwn;
  // a side in its own reset while the other clock is stopped stays in link reset
  bit clk_reset_while_tck_stopped = 1'b0, tck_reset_while_clk_stopped = 1'b0;

  // Each side's last edge in link reset; the clk edges since the tck side's, and the count of
  // them at the clk side's last edge in link reset (0: at or before the tck side's last one).
  time last_lr_tck_high = 0;
  time last_lr_clk_high = 0;
  int  clk_edges_after_tck_high = 0;
  int  clk_last_high_index = 0;

  // statistics
  int n_tck_intervals = 0, n_clk_intervals = 0, n_tck_left_last = 0, n_clk_left_last = 0;
  int n_bound_checks = 0, n_fast_bursts = 0, n_slow_bursts = 0, n_sweep_trials = 0;
  real max_link_up_periods = 0.0;
  int  max_clk_leave_index = 0;

  // ------------------------------------------------------------------ tck side
  always @(posedge tck) begin
    bit lr_now;
    lr_now = lr_tck;  // the value the tck side's flops see at this edge
    if (checking) begin
      if ($isunknown(lr_now)) fail("lr_tck unknown");
      if (tck_rst) begin
        last_reset_time = $time;
        bound_armed = clk_running;
        tck_edges_out = 0;
        if (!clk_running) tck_reset_while_clk_stopped = 1'b1;
        if (!lr_now) fail("lr_tck low at an edge of the own reset");
      end else begin
        if (tck_edges_out < EdgesInResetAfterOwn && !lr_now)
          fail($sformatf("lr_tck low at edge %0d out of the own reset", tck_edges_out + 1));
        if (tck_edges_out < EdgesInResetAfterOwn) tck_edges_out++;
      end
      if (tck_reset_while_clk_stopped && !lr_now)
        fail("tck side out of link reset after its own reset with clk stopped");
      if (lr_now) begin
        last_lr_tck_high = $time;
        clk_edges_after_tck_high = 0;
        clk_last_high_index = 0;
        if (!tck_in_lr) begin
          tck_in_lr = 1'b1;
          tck_lr_start = $time;
          clk_seen_for_tck = 1'b0;
          n_tck_intervals++;
        end
        if (clk_in_lr) tck_seen_for_clk = 1'b1;
      end else if (tck_in_lr) begin
        tck_in_lr = 1'b0;
        if (!clk_seen_for_tck)
          fail($sformatf(
               "tck side left its link reset (begun %0t) with no clk edge in link reset since",
               tck_lr_start
               ));
      end
      // the duration bound and no deadlock
      if (lr_now && bound_armed && slow_tck() &&
          $time >= last_reset_time + LinkUpPeriods * tck_period()) begin
        fail($sformatf(
             "LINK_UP 0 in a capture %0d tck periods after the last reset edge %0t",
             LinkUpPeriods,
             last_reset_time
             ));
        bound_armed = 1'b0;
      end
      if (lr_now && clk_running && $time >= deadlock_ref() + DeadlockPeriods * slow_period()) begin
        fail($sformatf(
             "tck side still in link reset %0d periods after %0t", DeadlockPeriods, deadlock_ref()
             ));
        clock_restart_time = $time;
      end
    end
    prev_tck_edge = $time;
  end

  // ------------------------------------------------------------------ clk side
  always @(posedge clk) begin
    bit lr_now;
    lr_now = lr_clk;
    clk_edges_after_tck_high++;
    if (checking) begin
      if ($isunknown(lr_now)) fail("lr_clk unknown");
      if (!rst_n) begin
        last_reset_time = $time;
        bound_armed = tck_running;
        clk_edges_out = 0;
        if (!tck_running) clk_reset_while_tck_stopped = 1'b1;
        if (!lr_now) fail("lr_clk low at an edge of the own reset");
      end else begin
        if (clk_edges_out < EdgesInResetAfterOwn && !lr_now)
          fail($sformatf("lr_clk low at edge %0d out of the own reset", clk_edges_out + 1));
        if (clk_edges_out < EdgesInResetAfterOwn) clk_edges_out++;
      end
      if (clk_reset_while_tck_stopped && !lr_now)
        fail("clk side out of link reset after rst_n with tck stopped");
      if (lr_now) begin
        last_lr_clk_high = $time;
        clk_last_high_index = clk_edges_after_tck_high;
        if (!clk_in_lr) begin
          clk_in_lr = 1'b1;
          clk_lr_start = $time;
          tck_seen_for_clk = 1'b0;
          n_clk_intervals++;
        end
        if (tck_in_lr) clk_seen_for_tck = 1'b1;
      end else if (clk_in_lr) begin
        clk_in_lr = 1'b0;
        if (!tck_seen_for_clk)
          fail($sformatf(
               "clk side left its link reset (begun %0t) with no tck edge in link reset since",
               clk_lr_start
               ));
      end
      // out at the latest ClkLeaveEdges + 1 clk edges after the tck side's bound
      if (lr_now && bound_armed && slow_tck() &&
          $time >= last_reset_time + LinkUpPeriods * tck_period() +
          (ClkLeaveEdges + 1) * clk_period()) begin
        fail($sformatf(
             "lr_clk high %0d tck periods and %0d clk edges after the last reset edge",
             LinkUpPeriods,
             ClkLeaveEdges + 1
             ));
        bound_armed = 1'b0;
      end
      if (lr_now && tck_running && $time >= deadlock_ref() + DeadlockPeriods * slow_period()) begin
        fail($sformatf(
             "clk side still in link reset %0d periods after %0t", DeadlockPeriods, deadlock_ref()
             ));
        clock_restart_time = $time;
      end
    end
    prev_clk_edge = $time;
  end

  // ------------------------------------------------------------------ stimulus
  // A gap between two own resets of one side, in that side's edges: a few edges (back to back),
  // within a round trip, a few round trips, or long.
  function automatic int unsigned reset_gap();
    int unsigned pick;
    pick = rng.below(100);
    if (pick < 35) return rng.range(1, 4);
    else if (pick < 65) return rng.range(5, 16);
    else if (pick < 90) return rng.range(17, 60);
    else return rng.range(61, 200);
  endfunction

  function automatic int unsigned reset_length();
    return rng.chance(60) ? 1 : rng.range(2, 6);
  endfunction

  task automatic tck_reset(int unsigned edges);
    @(negedge tck);
    tck_rst = 1'b1;
    repeat (edges) @(posedge tck);
    @(negedge tck);
    tck_rst = 1'b0;
  endtask

  task automatic clk_reset(int unsigned edges);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (edges) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // `count` own resets of the tck side, the first after `first` tck edges
  task automatic tck_resets(int unsigned count, int unsigned first);
    repeat (first) @(posedge tck);
    for (int index = 0; index < int'(count); index++) begin
      if (index > 0) repeat (reset_gap()) @(posedge tck);
      tck_reset(reset_length());
    end
  endtask

  task automatic clk_resets(int unsigned count, int unsigned first);
    repeat (first) @(posedge clk);
    for (int index = 0; index < int'(count); index++) begin
      if (index > 0) repeat (reset_gap()) @(posedge clk);
      clk_reset(reset_length());
    end
  endtask

  // A new phase: the next tck edge delayed by an even time, so that the edges stay at odd times.
  task automatic new_phase();
    tck_shift = 2 * rng.below(tck_half);
    @(posedge tck);
  endtask

  // A new ratio and phase, taken while the link is up and quiet: TCK from clk / 4 to clk / 16
  // (kind 0), from clk to clk / 4 (1) or faster than clk (2); a negative kind picks one.
  task automatic new_clocks(int kind = -1);
    int unsigned pick;
    clk_half = 2 * rng.range(1000, 3000);
    pick = !ANY_RATIO ? 0 : (kind >= 0) ? kind : rng.below(3);
    if (pick == 0) tck_half = 4 * clk_half + 2 * rng.below(6 * clk_half);  // clk/4 to clk/16
    else if (pick == 1) tck_half = clk_half + 2 * rng.below(3 * clk_half / 2);  // clk to clk/4
    else tck_half = 2 * rng.range(clk_half / 16, clk_half / 2);  // up to eight times clk
    if (slow_tck()) n_slow_bursts++;
    else n_fast_bursts++;
    new_phase();
    if (debug) $display("%0t clocks: clk half %0d, tck half %0d", $time, clk_half, tck_half);
  endtask

  // Long enough for either bound after the last reset, and then some.
  task automatic settle();
    time wait_time;
    wait_time = DeadlockPeriods * slow_period() + 20 * slow_period();
    #(wait_time);
    if (lr_tck || lr_clk) fail("link not up after a quiet stretch");
    if (last_lr_clk_high > last_lr_tck_high) begin
      n_clk_left_last++;
      if (clk_last_high_index > max_clk_leave_index) max_clk_leave_index = clk_last_high_index;
      if (clk_last_high_index > ClkLeaveEdges)
        fail($sformatf(
             "clk side left its link reset %0d clk edges after the tck side (at %0t)",
             clk_last_high_index,
             last_lr_tck_high
             ));
    end else n_tck_left_last++;
    if (slow_tck() && bound_armed) begin
      real periods;
      periods = real'(last_lr_tck_high + tck_period() - last_reset_time) / real'(tck_period());
      if (periods > max_link_up_periods) max_link_up_periods = periods;
      n_bound_checks++;
    end
  endtask

  // A burst: random resets of one side, the other or both, close together or apart.
  task automatic burst();
    int unsigned tck_count, clk_count, pick;
    pick = rng.below(100);
    tck_count = (pick < 30) ? rng.range(1, 4) : (pick < 60) ? 0 : rng.range(1, 3);
    clk_count = (pick < 30) ? 0 : rng.range(1, 4);
    if (debug) $display("%0t burst: %0d tck resets, %0d clk resets", $time, tck_count, clk_count);
    fork
      tck_resets(tck_count, rng.chance(50) ? rng.below(4) : rng.below(40));
      clk_resets(clk_count, rng.chance(50) ? rng.below(4) : rng.below(160));
    join
  endtask

  // One side reset while the other clock is stopped: it stays in link reset until that clock
  // runs again, then the link comes up. The clock stops at a random point of the round.
  task automatic stopped_clock(bit stop_tck);
    if (stop_tck) begin
      fork
        clk_reset(reset_length());
        begin
          repeat (rng.below(12)) @(posedge clk);
          tck_running = 1'b0;
        end
      join
      if (!tck_running) clk_reset(reset_length());
      repeat (rng.range(50, 300)) @(posedge clk);
      clk_reset_while_tck_stopped = 1'b0;
      clock_restart_time = $time;
      tck_running = 1'b1;
    end else begin
      fork
        tck_reset(reset_length());
        begin
          repeat (rng.below(4)) @(posedge tck);
          clk_running = 1'b0;
        end
      join
      tck_reset(reset_length());
      repeat (rng.range(20, 80)) @(posedge tck);
      tck_reset_while_clk_stopped = 1'b0;
      clock_restart_time = $time;
      clk_running = 1'b1;
    end
  endtask

  // Edges of one side from the end of a one-edge own reset until the side is out of link reset.
  task automatic round_edges(bit on_tck, output int unsigned edges);
    edges = 0;
    if (on_tck) begin
      tck_reset(1);
      do begin
        @(posedge tck);
        edges++;
      end while (lr_tck);
    end else begin
      clk_reset(1);
      do begin
        @(posedge clk);
        edges++;
      end while (lr_clk);
    end
    settle();
  endtask

  // A second one-edge reset of one side `gap` of its edges after its first: the specification's
  // longest case when it falls just after the first round's request has been cleared, the view
  // of it still on its way back, whose late view or late echo begins further rounds. Swept from
  // back to back until after the side left, each gap at several phases of the clocks, some with
  // a third reset of either side a few edges later.
  task automatic sweep_second_reset(bit on_tck);
    int unsigned edges;
    round_edges(on_tck, edges);
    if (debug)
      $display(
          "%0t sweep: %s side out %0d edges after its reset", $time, on_tck ? "tck" : "clk", edges
      );
    for (int unsigned gap = 1; gap <= edges + 4; gap++) begin
      for (int phase = 0; phase < SWEEP_PHASES; phase++) begin
        int unsigned third;
        third = rng.below(6);
        new_phase();
        if (on_tck) begin
          tck_reset(1);
          repeat (gap - 1) @(posedge tck);
          tck_reset(1);
        end else begin
          clk_reset(1);
          repeat (gap - 1) @(posedge clk);
          clk_reset(1);
        end
        if (third == 1) tck_resets(1, rng.below(on_tck ? 8 : 3));
        else if (third == 2) clk_resets(1, rng.below(on_tck ? 24 : 8));
        settle();
        n_sweep_trials++;
      end
    end
  endtask

  // Three one-edge resets of one side `gap` of its edges apart, swept over up to three periods of
  // the other clock at several phases: each reset's request cleared early by the view of the one
  // before, whose late view comes back after the side has left, beginning a round there with
  // its echo high.
  task automatic sweep_reset_chain(bit on_tck);
    int unsigned span;
    span = 3 * (on_tck ? clk_half / tck_half : tck_half / clk_half) + 4;
    for (int unsigned gap = 1; gap <= span; gap++) begin
      for (int phase = 0; phase < CHAIN_PHASES; phase++) begin
        new_phase();
        for (int index = 0; index < 3; index++) begin
          if (on_tck) tck_resets(1, (index == 0) ? 0 : gap - 1);
          else clk_resets(1, (index == 0) ? 0 : gap - 1);
        end
        settle();
        n_sweep_trials++;
      end
    end
  endtask

  initial begin
    rng = new(SEED);
    tck_phase = 2 * rng.below(tck_half) + 1;
    // power-up: both sides in reset together
    tck_rst = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(posedge tck);
    checking = 1'b1;
    repeat (2) @(posedge tck);
    fork
      begin
        @(negedge tck);
        tck_rst = 1'b0;
      end
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    settle();
    for (int index = 0; index < NUM_SWEEP_CLOCKS; index++) begin
      // the late echoes need the answering side the faster one: each kind of ratio in turn
      new_clocks(index % 3);
      sweep_second_reset(1'b1);
      sweep_second_reset(1'b0);
      sweep_reset_chain(1'b1);
      sweep_reset_chain(1'b0);
    end
    for (int index = 0; index < NUM_BURSTS; index++) begin
      if (index % 8 == 0) new_clocks();
      if (index % 25 == 12) stopped_clock(rng.chance(50));
      else burst();
      settle();
    end
    $display(
        "%0d sweep trials, %0d bursts; clocks: %0d at TCK at most clk / 4, %0d faster; link resets: %0d tck side, %0d clk side",
        n_sweep_trials, NUM_BURSTS, n_slow_bursts, n_fast_bursts, n_tck_intervals, n_clk_intervals);
    $display(
        "last out: tck side %0d, clk side %0d (at most %0d clk edges after); LINK_UP from %0.2f tck periods after the last reset edge at most (%0d quiet stretches)",
        n_tck_left_last, n_clk_left_last, max_clk_leave_index, max_link_up_periods, n_bound_checks);
    if (n_tck_left_last == 0 || n_clk_left_last == 0)
      fail("the resets did not make each side leave last");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
