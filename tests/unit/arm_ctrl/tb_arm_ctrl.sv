// Unit test of apron_arm_ctrl against a reference of the arming rules: OFF, WAIT_EMPTY, ARMED,
// FROZEN; the arming cycle, the checking-active and tracing-active cycles (FROZEN checks but does
// not trace), disable, re-enable, the post-trigger freeze (started by the first freeze trigger of
// a session, violation or cross-trigger) and the session end.
`include "apron_defs.vh"
module tb_arm_ctrl;
  localparam int WatchdogCycles = 400000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      ctrl_enable = 1'b1;
  logic                      mode_freeze_en = 1'b0;
  logic [              15:0] mode_post_count = 16'd0;
  logic                      cap_pipe_empty = 1'b0;
  logic                      trace_start_ok = 1'b1;
  logic                      freeze_trigger = 1'b0;
  logic [`APRON_STATE_W-1:0] arm_state;
  logic                      check_active;
  logic                      trace_active;
  logic                      arm_start;
  logic                      session_end;
  logic                      end_is_freeze;
  logic                      frozen_event;

  apron_arm_ctrl dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .mode_freeze_en (mode_freeze_en),
      .mode_post_count(mode_post_count),
      .cap_pipe_empty (cap_pipe_empty),
      .trace_start_ok (trace_start_ok),
      .freeze_trigger (freeze_trigger),
      .arm_state      (arm_state),
      .check_active   (check_active),
      .trace_active   (trace_active),
      .arm_start      (arm_start),
      .session_end    (session_end),
      .end_is_freeze  (end_is_freeze),
      .frozen_event   (frozen_event)
  );

  always #5 clk = ~clk;

  // Reference state at the start of the current cycle.
  logic [`APRON_STATE_W-1:0] ref_state;
  logic ref_counting;  // a freeze count is running
  int unsigned ref_count_left;  // active cycles still to come after this one's trigger
  logic ref_session_end;
  logic ref_end_is_freeze;
  logic ref_frozen_event;
  logic ref_known;  // the reference has seen a reset
  logic [`APRON_STATE_W-1:0] ref_last_state;  // the state of the cycle checked last
  // Values of the current cycle, for the directed checks: checking-active, tracing-active.
  logic ref_active;
  logic ref_trace;
  logic ref_arm_start;

  int cycle = 0;
  int unsigned sessions = 0;
  int unsigned freezes = 0;
  int unsigned frozen_checking = 0;  // FROZEN cycles seen checking-active
  int unsigned frozen_triggers = 0;  // freeze triggers in FROZEN, which must change nothing
  logic [31:0] rng_state;

  function automatic logic [31:0] rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rng_next() % 100) < percent;
  endfunction

  // The mismatch report, compiled once: a class method is not copied into each call site.
  class report;
    static function void check(int cycle, string signal_name, logic [31:0] expected_value,
                               logic [31:0] got_value, logic [`APRON_STATE_W-1:0] state,
                               logic enable, logic pipe_empty, logic start_ok, logic trigger);
      if (got_value !== expected_value)
        $fatal(
            1,
            "cycle %0d: %s expected %0h got %0h (state %0d, enable %0b, pipe_empty %0b, start_ok %0b, trigger %0b)",
            cycle,
            signal_name,
            expected_value,
            got_value,
            state,
            enable,
            pipe_empty,
            start_ok,
            trigger
        );
    endfunction
  endclass

  function automatic void compare(string signal_name, logic [31:0] expected_value,
                                  logic [31:0] got_value);
    report::check(cycle, signal_name, expected_value, got_value, ref_state, ctrl_enable,
                  cap_pipe_empty, trace_start_ok, freeze_trigger);
  endfunction

  // One cycle: inputs are already driven; compare with the reference, then advance it.
  function automatic void evaluate_cycle();
    logic [`APRON_STATE_W-1:0] next_state;
    logic next_counting;
    int unsigned next_count_left;
    logic freeze_now;
    // The arming cycle needs ENABLE: a WAIT_EMPTY cycle with ENABLE just cleared does not arm.
    ref_arm_start = (ref_state == `APRON_ST_WAIT_EMPTY) && ctrl_enable && cap_pipe_empty && trace_start_ok;
    ref_trace = (ref_state == `APRON_ST_ARMED) || ref_arm_start;
    // FROZEN stops the trace, not the checker.
    ref_active = ref_trace || (ref_state == `APRON_ST_FROZEN);
    if (rst_n && ref_known) begin
      compare("arm_state", 32'(ref_state), 32'(arm_state));
      compare("check_active", 32'(ref_active), 32'(check_active));
      compare("trace_active", 32'(ref_trace), 32'(trace_active));
      if (ref_state == `APRON_ST_FROZEN) begin
        frozen_checking++;
        if (freeze_trigger) frozen_triggers++;
      end
      compare("arm_start", 32'(ref_arm_start), 32'(arm_start));
      compare("session_end", 32'(ref_session_end), 32'(session_end));
      if (ref_session_end) compare("end_is_freeze", 32'(ref_end_is_freeze), 32'(end_is_freeze));
      compare("frozen_event", 32'(ref_frozen_event), 32'(frozen_event));
    end
    // The freeze: the trigger cycle plus POST_COUNT more tracing-active cycles, then FROZEN.
    freeze_now = 1'b0;
    next_counting = ref_counting;
    next_count_left = ref_count_left;
    if (ref_trace) begin
      if (ref_counting) begin
        if (ref_count_left <= 1) begin
          freeze_now = 1'b1;
          next_counting = 1'b0;
        end else begin
          next_count_left = ref_count_left - 1;
        end
      end else if (freeze_trigger && mode_freeze_en) begin
        if (mode_post_count == 16'd0) freeze_now = 1'b1;
        else begin
          next_counting   = 1'b1;
          next_count_left = 32'(mode_post_count);
        end
      end
    end
    if (!ctrl_enable) begin
      next_state = `APRON_ST_OFF;
      next_counting = 1'b0;
    end else begin
      case (ref_state)
        `APRON_ST_OFF: next_state = `APRON_ST_WAIT_EMPTY;
        `APRON_ST_WAIT_EMPTY:
        next_state = ref_arm_start ? (freeze_now ? `APRON_ST_FROZEN : `APRON_ST_ARMED) : `APRON_ST_WAIT_EMPTY;
        `APRON_ST_ARMED: next_state = freeze_now ? `APRON_ST_FROZEN : `APRON_ST_ARMED;
        default: next_state = `APRON_ST_FROZEN;
      endcase
    end
    // The end cycle is the first cycle that is not tracing-active after a tracing-active one.
    ref_session_end = ref_trace && (next_state == `APRON_ST_OFF || next_state == `APRON_ST_FROZEN);
    ref_end_is_freeze = ref_session_end && (next_state == `APRON_ST_FROZEN);
    ref_frozen_event = ref_end_is_freeze;
    if (ref_session_end) sessions++;
    if (ref_frozen_event) freezes++;
    ref_last_state = ref_state;
    ref_state = next_state;
    ref_counting = next_counting;
    ref_count_left = next_count_left;
    if (!rst_n) begin
      ref_state = `APRON_ST_OFF;
      ref_counting = 1'b0;
      ref_session_end = 1'b0;
      ref_end_is_freeze = 1'b0;
      ref_frozen_event = 1'b0;
      ref_known = 1'b1;
    end
  endfunction

  // One engine applies the inputs of every cycle and checks it, so the checking code is not
  // copied into each call site; a cycle without stimulus is a testbench error.
  logic next_rst_n, next_enable, next_pipe_empty, next_start_ok, next_trigger;
  logic pending = 1'b0;

  always @(negedge clk) begin
    if (!pending) $fatal(1, "testbench: cycle %0d has no stimulus", cycle);
    rst_n = next_rst_n;
    ctrl_enable = next_enable;
    cap_pipe_empty = next_pipe_empty;
    trace_start_ok = next_start_ok;
    freeze_trigger = next_trigger;
    #1;
    evaluate_cycle();
    // Cycle 0 is the first cycle after a reset.
    if (!rst_n) cycle = 0;
    else cycle++;
    pending = 1'b0;
  end

  task automatic drive_cycle(logic reset_now, logic enable, logic pipe_empty, logic start_ok,
                             logic trigger);
    next_rst_n = !reset_now;
    next_enable = enable;
    next_pipe_empty = pipe_empty;
    next_start_ok = start_ok;
    next_trigger = trigger;
    pending = 1'b1;
    wait (!pending);
  endtask

  task automatic step(logic enable, logic pipe_empty, logic start_ok, logic trigger);
    drive_cycle(1'b0, enable, pipe_empty, start_ok, trigger);
  endtask

  // Reset cycles with the other inputs left as they are.
  task automatic apply_reset(int cycles);
    repeat (cycles) drive_cycle(1'b1, ctrl_enable, cap_pipe_empty, trace_start_ok, 1'b0);
  endtask

  // MODE is writable only while ENABLE is 0, so it changes only in the OFF state.
  task automatic set_mode(logic freeze_en, logic [15:0] post_count);
    if (ctrl_enable || ref_state != `APRON_ST_OFF || ref_last_state != `APRON_ST_OFF)
      $fatal(1, "testbench: MODE changed while enabled");
    mode_freeze_en  = freeze_en;
    mode_post_count = post_count;
  endtask

  // tracing: the cycle is tracing-active; it is checking-active then too, and in FROZEN.
  function automatic void expect_now(logic [`APRON_STATE_W-1:0] state, logic tracing, logic start,
                                     string what);
    compare({"directed ", what, ": arm_state"}, 32'(state), 32'(arm_state));
    compare({"directed ", what, ": trace_active"}, 32'(tracing), 32'(trace_active));
    compare({"directed ", what, ": check_active"}, 32'(tracing || (state == `APRON_ST_FROZEN)),
            32'(check_active));
    compare({"directed ", what, ": arm_start"}, 32'(start), 32'(arm_start));
  endfunction

  // Disable: drop ENABLE for a cycle or more and come back to OFF with a new mode.
  task automatic disable_and_set(logic freeze_en, logic [15:0] post_count);
    step(0, 1, 1, 0);
    step(0, 1, 1, 0);
    set_mode(freeze_en, post_count);
  endtask

  task automatic run_directed();
    // Reset: OFF in cycle 0 although ENABLE is 1, then WAIT_EMPTY.
    apply_reset(2);
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "cycle 0 after reset");
    step(1, 0, 1, 0);
    expect_now(`APRON_ST_WAIT_EMPTY, 0, 0, "waiting, pipe busy");
    step(1, 0, 1, 0);
    step(1, 1, 0, 0);
    expect_now(`APRON_ST_WAIT_EMPTY, 0, 0, "pipe empty but trace path busy");
    step(1, 1, 0, 0);
    step(1, 0, 1, 0);
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_WAIT_EMPTY, 1, 1, "arming cycle");
    step(1, 0, 0, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "armed");
    repeat (4) step(1, chance(50), chance(50), 0);
    // Disable from ARMED: the ARMED cycle with ENABLE 0 is still active; next is the end cycle.
    step(0, 0, 1, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "armed with enable just cleared");
    step(0, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "end cycle after disable");
    compare("directed: session_end after disable", 1, 32'(session_end));
    compare("directed: end_is_freeze after disable", 0, 32'(end_is_freeze));
    compare("directed: frozen_event after disable", 0, 32'(frozen_event));
    step(0, 1, 1, 0);
    compare("directed: session_end is one cycle", 0, 32'(session_end));
    // Re-enable: WAIT_EMPTY, and arms again at the next pipe_empty.
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "re-enable cycle");
    step(1, 0, 1, 0);
    expect_now(`APRON_ST_WAIT_EMPTY, 0, 0, "waiting after re-enable");
    // Disable from WAIT_EMPTY: OFF and no session end.
    step(0, 0, 1, 0);
    step(0, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "off after disable from WAIT_EMPTY");
    compare("directed: no session_end without a session", 0, 32'(session_end));
    // Freeze with POST_COUNT 0, 1, 2 and 7.
    for (int post = 0; post < 4; post++) begin
      logic [15:0] post_count;
      post_count = (post == 3) ? 16'd7 : 16'(post);
      set_mode(1'b1, post_count);
      step(1, 0, 1, 0);
      step(1, 0, 1, 0);
      step(1, 1, 1, 0);
      expect_now(`APRON_ST_WAIT_EMPTY, 1, 1, "arming before a freeze");
      step(1, 0, 1, 0);
      step(1, 0, 1, 1);
      expect_now(`APRON_ST_ARMED, 1, 0, "trigger cycle");
      for (int k = 0; k < post_count; k++) begin
        step(1, chance(50), 1, 0);
        expect_now(`APRON_ST_ARMED, 1, 0, "post-trigger active cycle");
      end
      step(1, 1, 1, 0);
      expect_now(`APRON_ST_FROZEN, 0, 0, "end cycle of a freeze");
      compare("directed: session_end of a freeze", 1, 32'(session_end));
      compare("directed: end_is_freeze of a freeze", 1, 32'(end_is_freeze));
      compare("directed: frozen_event of a freeze", 1, 32'(frozen_event));
      // FROZEN holds through pipe_empty cycles and is left only by disable.
      repeat (5) begin
        step(1, 1, 1, 0);
        expect_now(`APRON_ST_FROZEN, 0, 0, "frozen");
        compare("directed: frozen_event is one cycle", 0, 32'(frozen_event));
        compare("directed: session_end is one cycle", 0, 32'(session_end));
      end
      step(0, 1, 1, 0);
      expect_now(`APRON_ST_FROZEN, 0, 0, "frozen with enable just cleared");
      step(0, 1, 1, 0);
      expect_now(`APRON_ST_OFF, 0, 0, "off after frozen");
      compare("directed: no second session_end", 0, 32'(session_end));
    end
    // FREEZE_EN 0: a trigger does not freeze.
    set_mode(1'b0, 16'd0);
    step(1, 1, 1, 0);
    step(1, 1, 1, 0);
    step(1, 1, 1, 1);
    repeat (3) step(1, 1, 1, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "armed after a trigger without FREEZE_EN");
    // A trigger in the arming cycle with POST_COUNT 0: the arming cycle is the last active one.
    disable_and_set(1'b1, 16'd0);
    step(1, 0, 1, 0);
    step(1, 1, 1, 1);
    expect_now(`APRON_ST_WAIT_EMPTY, 1, 1, "trigger in the arming cycle");
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_FROZEN, 0, 0, "frozen after a trigger in the arming cycle");
    compare("directed: session_end after the arming-cycle freeze", 1, 32'(session_end));
    // Disable in the last active cycle of a freeze: disable wins, the end reason is disable.
    disable_and_set(1'b1, 16'd2);
    step(1, 1, 1, 0);
    step(1, 1, 1, 0);
    step(1, 1, 1, 1);
    step(1, 1, 1, 0);
    step(0, 1, 1, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "last post-trigger cycle with disable");
    step(0, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "off after disable during a freeze count");
    compare("directed: session_end, disable during freeze", 1, 32'(session_end));
    compare("directed: end_is_freeze, disable during freeze", 0, 32'(end_is_freeze));
    compare("directed: frozen_event, disable during freeze", 0, 32'(frozen_event));
    // A WAIT_EMPTY cycle with pipe_empty but ENABLE just cleared does not arm.
    set_mode(1'b0, 16'd0);
    step(1, 0, 1, 0);
    step(1, 0, 1, 0);
    step(0, 1, 1, 0);
    expect_now(`APRON_ST_WAIT_EMPTY, 0, 0, "WAIT_EMPTY with enable just cleared");
    step(0, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "off after disable from WAIT_EMPTY with pipe_empty");
    compare("directed: no session_end without an arming cycle", 0, 32'(session_end));
    // Reset while ARMED: OFF, no session end (the stream ends without an end record).
    step(1, 1, 1, 0);
    step(1, 1, 1, 0);
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "armed before a reset");
    apply_reset(1);
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_OFF, 0, 0, "off after reset in operation");
    compare("directed: no session_end after reset", 0, 32'(session_end));
    step(1, 1, 1, 0);
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "armed again after reset");
    // Later freeze triggers (cross-triggers repeating, or a violation trigger after a
    // cross-trigger) do not move the freeze point.
    disable_and_set(1'b1, 16'd5);
    step(1, 1, 1, 1);  // a trigger in OFF: ignored
    step(1, 0, 1, 1);  // a trigger in WAIT_EMPTY outside the arming cycle: ignored
    step(1, 1, 0, 1);  // and with start_ok low: still not an arming cycle
    expect_now(`APRON_ST_WAIT_EMPTY, 0, 0, "trigger outside an active cycle");
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_WAIT_EMPTY, 1, 1, "arming after ignored triggers");
    repeat (3) step(1, 0, 1, 0);
    expect_now(`APRON_ST_ARMED, 1, 0, "not frozen by triggers outside active cycles");
    step(1, 0, 1, 1);
    for (int k = 0; k < 5; k++) begin
      step(1, chance(50), 1, 1);
      expect_now(`APRON_ST_ARMED, 1, 0, "post-trigger cycle with a repeated trigger");
    end
    step(1, 1, 1, 1);
    expect_now(`APRON_ST_FROZEN, 0, 0, "frozen at the first trigger's point");
    compare("directed: frozen_event, repeated triggers", 1, 32'(frozen_event));
    // FROZEN checks on: a freeze trigger there (a violation or cross-trigger of the checking
    // path) leaves the state, the end pulses and the trace as they are.
    repeat (3) begin
      step(1, 1, 1, 1);
      expect_now(`APRON_ST_FROZEN, 0, 0, "triggers in FROZEN change nothing");
      compare("directed: no session_end in FROZEN", 0, 32'(session_end));
      compare("directed: no frozen_event in FROZEN", 0, 32'(frozen_event));
    end
    // A long freeze count, to cover a count wider than a few bits.
    disable_and_set(1'b1, 16'd300);
    step(1, 1, 1, 0);
    step(1, 1, 1, 0);
    step(1, 1, 1, 1);
    repeat (300) step(1, chance(50), chance(50), 0);
    step(1, 1, 1, 0);
    expect_now(`APRON_ST_FROZEN, 0, 0, "frozen after 300 post-trigger cycles");
  endtask

  // Random sessions: pipe_empty and start_ok at varying rates, disables, resets, triggers.
  task automatic run_random(int cycles_to_run, int empty_percent);
    int disable_left = 0;
    for (int n = 0; n < cycles_to_run; n++) begin
      logic enable, trigger;
      if (disable_left > 0) disable_left--;
      else if (chance(2)) disable_left = 1 + int'(rng_next() % 6);
      enable  = (disable_left == 0);
      // Freeze triggers come in any cycle: a cross-trigger may repeat during a running count,
      // and one outside an active cycle is bad input that must be ignored.
      trigger = chance(4);
      if (rng_next() % 1500 == 0) begin
        apply_reset(1 + int'(rng_next() % 3));
      end
      begin
        logic pipe_empty, start_ok;
        pipe_empty = chance(empty_percent);
        start_ok   = chance(80);
        // Mostly in checking-active cycles (FROZEN included), as the capture unit raises it;
        // sometimes anywhere.
        if (!chance(20))
          trigger = trigger && ((ref_state == `APRON_ST_ARMED) || (ref_state == `APRON_ST_FROZEN) ||
                                (ref_state == `APRON_ST_WAIT_EMPTY && enable && pipe_empty && start_ok));
        drive_cycle(1'b0, enable, pipe_empty, start_ok, trigger);
      end
      // MODE changes only while disabled and OFF (already OFF in the cycle just checked, so no
      // mode the reference used differs from the one the unit sees).
      if (!ctrl_enable && ref_state == `APRON_ST_OFF && ref_last_state == `APRON_ST_OFF) begin
        mode_freeze_en = chance(60);
        case (rng_next() % 6)
          0: mode_post_count = 16'd0;
          1: mode_post_count = 16'd1;
          2: mode_post_count = 16'd2;
          3: mode_post_count = 16'(rng_next() % 40);
          4: mode_post_count = 16'(rng_next() % 300);
          default: mode_post_count = 16'd65535;
        endcase
      end
    end
  endtask

  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: the test did not finish by cycle %0d", cycle);
  end

  initial begin
    static int seeds[3] = '{32'h9e37_79b9, 32'h0123_4567, 32'hdead_0042};
    ref_known = 1'b0;
    ref_state = `APRON_ST_OFF;
    rng_state = seeds[0];
    run_directed();
    foreach (seeds[s]) begin
      rng_state = seeds[s];
      apply_reset(2);
      run_random(20000, 10 + 30 * s);
    end
    if (sessions < 50 || freezes < 10 || frozen_checking < 1000 || frozen_triggers < 50)
      $fatal(
          1,
          "coverage: only %0d sessions, %0d freezes, %0d FROZEN cycles, %0d triggers in FROZEN",
          sessions,
          freezes,
          frozen_checking,
          frozen_triggers
      );
    $display("tb_arm_ctrl: %0d session ends, %0d freezes, %0d FROZEN cycles (%0d with a trigger)",
             sessions, freezes, frozen_checking, frozen_triggers);
    $display("TEST PASSED");
    $finish;
  end

endmodule
