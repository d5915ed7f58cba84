// Unit test of apron_jtag_runctl against the run-control reference (the specification's
// "Run control" section): every cycle's halt_req and resume_req and every status snapshot
// compared exactly, on a core that mostly follows the handshake and sometimes does not (halting
// on its own, dropping halted), with random commands, triggers, retires, status back-pressure,
// random initial state and resets in operation.
module tb_jtag_runctl;
  import jtag_tb_pkg::*;
  import jtag_ref_pkg::*;

  parameter int NUM_TRIG = 4;
  localparam int CmdWidth = 29;
  localparam int StsWidth = 66;
  localparam int NumCycles = 60000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                rst_n = 1'b0;
  logic                cmd_valid = 1'b0;
  logic [CmdWidth-1:0] cmd_word = '0;
  wire                 sts_send;
  wire  [StsWidth-1:0] sts_word;
  logic                sts_busy = 1'b0;
  wire                 halt_req;
  wire                 resume_req;
  logic                halted = 1'b0;
  logic                tap_exec_fire = 1'b0;
  logic                tap_exec_kill = 1'b0;
  logic [NUM_TRIG-1:0] trig_in = '0;

  apron_jtag_runctl #(
      .NUM_TRIG(NUM_TRIG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_word     (cmd_word),
      .sts_send     (sts_send),
      .sts_word     (sts_word),
      .sts_busy     (sts_busy),
      .halt_req     (halt_req),
      .resume_req   (resume_req),
      .halted       (halted),
      .tap_exec_fire(tap_exec_fire),
      .tap_exec_kill(tap_exec_kill),
      .trig_in      (trig_in)
  );

  xorshift rng;
  runctl_model #(NUM_TRIG) model;
  int errors = 0;
  int checks = 0;
  int n_cause[8];
  int n_step_n = 0, n_step_1 = 0, n_resets = 0, n_snapshots = 0, n_clear = 0, n_mask = 0;
  int n_index[8];
  int n_state[4];
  int n_core_deviation = 0, n_ignored_cmd = 0;

  // core behaviour: latency counters of a responder that answers the requests
  int halt_delay = -1, resume_delay = -1;
  int busy_left = 0;
  int profile = 0;

  function automatic command_t random_command();
    command_t command = '0;
    int kind = rng.below(100);
    if (kind < 22) command.halt = 1'b1;
    else if (kind < 40) command.resume = 1'b1;
    else if (kind < 62) begin
      command.step = 1'b1;
      command.step_count = rng.chance(30) ?
          16'd1 : (rng.chance(10) ? 16'd0 : 16'(rng.range(2, 12)));
    end else if (kind < 77) begin
      command.set_mask  = 1'b1;
      command.trig_mask = rng.chance(50) ? 8'hFF : 8'(rng.next());
    end else if (kind < 87) command.clear = 1'b1;
    else if (kind < 95) command = command_t'(rng.next());  // any mix of bits
    else command = '0;
    if (rng.chance(20)) command.trig_mask = 8'(rng.next());
    if (rng.chance(20) && !command.step) command.step_count = 16'(rng.next());
    return command;
  endfunction

  task automatic check_cycle();
    status_t expected = model.status(halted);
    checks++;
    if (halt_req !== model.halt_req() || resume_req !== model.resume_req()) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR cycle %0d: halt_req %b resume_req %b, expected %b %b (state %s)",
            model.cycle,
            halt_req,
            resume_req,
            model.halt_req(),
            model.resume_req(),
            state_name(
                model.state
            )
        );
    end
    if (sts_send !== 1'b0 && sts_send !== 1'b1) begin
      errors++;
      $display("ERROR cycle %0d: sts_send unknown", model.cycle);
    end else if (sts_send && sts_busy) begin
      errors++;
      $display("ERROR cycle %0d: status sent while busy", model.cycle);
    end else if (!sts_busy && !sts_send) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: status not sent while not busy", model.cycle);
    end
    if (sts_send) begin
      n_snapshots++;
      if (sts_word !== StsWidth'(expected)) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d: status %h, expected %h", model.cycle, sts_word, StsWidth'(expected)
          );
      end
    end
    n_state[model.state]++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 5;
    rng   = new(seed);
    model = new();
    foreach (n_cause[index]) n_cause[index] = 0;
    foreach (n_index[index]) n_index[index] = 0;
    foreach (n_state[index]) n_state[index] = 0;
    repeat (3) @(negedge clk);
    for (int cycle_number = 0; cycle_number < NumCycles; cycle_number++) begin
      command_t command;
      bit present;
      bit halt_now;
      @(negedge clk);
      // The cycle in which rst_n rises is the first cycle after reset (its registers hold their
      // reset values); its inputs count.
      if (!rst_n) begin
        rst_n = 1'b1;
        model.reset();
      end
      // random profiles: quiet stretches, trigger storms, step-heavy, deviant core
      if (rng.chance(1) && rng.chance(10)) profile = rng.below(4);
      // reset in operation
      if (rng.below(8000) == 0) begin
        rst_n = 1'b0;
        cmd_valid = 1'b0;
        repeat (rng.range(0, 2)) @(negedge clk);
        n_resets++;
        halt_delay = -1;
        resume_delay = -1;
        busy_left = 0;
        sts_busy = 1'b0;
        #1;
        continue;
      end
      // inputs of this cycle
      present = rng.chance(profile == 2 ? 12 : 4);
      command = present ? random_command() : command_t'(rng.next());
      cmd_valid = present;
      cmd_word = CmdWidth'(command);
      trig_in = (rng.chance(profile == 1 ? 10 : 1)) ? NUM_TRIG'(rng.next()) : '0;
      tap_exec_fire = !halted && rng.chance(profile == 2 ? 70 : 40);
      if (halted && rng.chance(2)) tap_exec_fire = 1'b1;  // retires outside running count nothing
      tap_exec_kill = tap_exec_fire && rng.chance(15);
      // the core: answers halt_req and resume_req after a random latency; in profile 3 it also
      // halts on its own and drops halted at random
      halt_now = halted;
      if (halt_req && !halted) begin
        if (halt_delay < 0) halt_delay = rng.range(0, 6);
        else if (halt_delay == 0) begin
          halt_now   = 1'b1;
          halt_delay = -1;
        end else halt_delay--;
      end else halt_delay = -1;
      if (resume_req && halted) begin
        if (resume_delay < 0) resume_delay = rng.range(0, 6);
        else if (resume_delay == 0) begin
          halt_now = 1'b0;
          resume_delay = -1;
        end else resume_delay--;
      end else resume_delay = -1;
      if (profile == 3 && rng.chance(2)) begin
        halt_now = !halt_now;
        n_core_deviation++;
      end
      halted = halt_now;
      // status back-pressure: the handshake is busy for a few cycles after each send
      if (busy_left > 0) busy_left--;
      sts_busy = (busy_left > 0);
      #1;
      check_cycle();
      if (sts_send) busy_left = rng.chance(20) ? 1 : rng.range(2, 12);
      if (present && command.step && command.step_count > 1 && model.state == StHalted) n_step_n++;
      if (present && command.step && command.step_count == 1 && model.state == StHalted) n_step_1++;
      if (present && command.clear) n_clear++;
      if (present && command.set_mask) n_mask++;
      model.step(halted, tap_exec_fire, tap_exec_kill, trig_in, present, command);
      if (model.last_record_written) begin
        n_cause[model.last_reason]++;
        if (model.last_reason == CauseTrigger) n_index[model.last_index]++;
      end
    end
    $display("cycles %0d, checks %0d, snapshots %0d, resets %0d", NumCycles, checks, n_snapshots,
             n_resets);
    $display("records: debugger %0d, step %0d, trigger %0d, core %0d; step 1 %0d, step N %0d",
             n_cause[CauseDebugger], n_cause[CauseStep], n_cause[CauseTrigger], n_cause[CauseCore],
             n_step_1, n_step_n);
    $display("states: RUN %0d HALT_WAIT %0d HALTED %0d RESUME_WAIT %0d; clears %0d, masks %0d",
             n_state[0], n_state[1], n_state[2], n_state[3], n_clear, n_mask);
    for (int index = 0; index < NUM_TRIG; index++) begin
      if (n_index[index] == 0) begin
        errors++;
        $display("ERROR: no trigger halt on trig_in[%0d]", index);
      end
    end
    if (n_cause[CauseDebugger] == 0 || n_cause[CauseStep] == 0 || n_cause[CauseTrigger] == 0 ||
        n_cause[CauseCore] == 0 || n_step_n == 0 || n_step_1 == 0 || n_resets == 0 ||
        n_state[StResumeWait] == 0 || n_state[StHaltWait] == 0) begin
      errors++;
      $display("ERROR: a case was not reached");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
