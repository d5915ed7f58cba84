// Unit test of apron_epoch_check against a reference of the monitor epoch (adoption at the
// first issue, advance on a right-path redirect, cleared when inactive) and the stale writes.
`include "apron_defs.vh"
module tb_epoch_check #(
    parameter int EPOCH_W = 1
);
  localparam int WatchdogCycles = 400000;
  localparam logic [EPOCH_W-1:0] EpochMax = {EPOCH_W{1'b1}};

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               check_active = 1'b0;
  logic               cap_decode_fire = 1'b0;
  logic [EPOCH_W-1:0] cap_decode_epoch = '0;
  logic               rp_redirect = 1'b0;
  logic               cap_exec_fire = 1'b0;
  logic               comp_tracked = 1'b0;
  logic               comp_wrong = 1'b0;
  logic               reg_write = 1'b0;
  logic               cap_dmem_valid = 1'b0;
  logic               cap_dmem_write = 1'b0;
  logic               old_valid = 1'b0;
  logic               old_wrong = 1'b0;
  logic [EPOCH_W-1:0] mon_epoch;
  logic               mon_epoch_valid;
  logic               stale_reg_flag;
  logic               stale_mem_flag;

  apron_epoch_check #(
      .EPOCH_W(EPOCH_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .check_active    (check_active),
      .cap_decode_fire (cap_decode_fire),
      .cap_decode_epoch(cap_decode_epoch),
      .rp_redirect     (rp_redirect),
      .cap_exec_fire   (cap_exec_fire),
      .comp_tracked    (comp_tracked),
      .comp_wrong      (comp_wrong),
      .reg_write       (reg_write),
      .cap_dmem_valid  (cap_dmem_valid),
      .cap_dmem_write  (cap_dmem_write),
      .old_valid       (old_valid),
      .old_wrong       (old_wrong),
      .mon_epoch       (mon_epoch),
      .mon_epoch_valid (mon_epoch_valid),
      .stale_reg_flag  (stale_reg_flag),
      .stale_mem_flag  (stale_mem_flag)
  );

  always #5 clk = ~clk;

  // Reference state at the start of the cycle.
  logic               ref_valid;
  logic [EPOCH_W-1:0] ref_epoch;
  logic               ref_known;
  logic               ref_stale_reg;
  logic               ref_stale_mem;

  int                 cycle = 0;
  int unsigned adoptions = 0, advances = 0, wraps = 0, stale_regs = 0, stale_mems = 0;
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
                               logic [31:0] got_value, logic active, logic issue, logic [3:0] epoch,
                               logic redirect);
      if (got_value !== expected_value)
        $fatal(
            1,
            "cycle %0d: %s expected %0h got %0h (active %0b issue %0b decode epoch %0h rp_redirect %0b)",
            cycle,
            signal_name,
            expected_value,
            got_value,
            active,
            issue,
            epoch,
            redirect
        );
    endfunction
  endclass

  function automatic void compare(string signal_name, logic [31:0] expected_value,
                                  logic [31:0] got_value);
    report::check(cycle, signal_name, expected_value, got_value, check_active, cap_decode_fire,
                  4'(cap_decode_epoch), rp_redirect);
  endfunction

  function automatic void evaluate_cycle();
    // reg_write is the retire unit's register-write test (wb_en and rd not x0).
    ref_stale_reg = check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong;
    ref_stale_mem = check_active && cap_dmem_valid && cap_dmem_write && old_valid && old_wrong;
    if (rst_n && ref_known) begin
      compare("mon_epoch_valid", 32'(ref_valid), 32'(mon_epoch_valid));
      // The epoch in force: the register while set, else the first issue's own decode epoch.
      if (ref_valid) compare("mon_epoch", 32'(ref_epoch), 32'(mon_epoch));
      else if (check_active && cap_decode_fire)
        compare("mon_epoch (in force at the first issue)", 32'(cap_decode_epoch), 32'(mon_epoch));
      compare("stale_reg_flag", 32'(ref_stale_reg), 32'(stale_reg_flag));
      compare("stale_mem_flag", 32'(ref_stale_mem), 32'(stale_mem_flag));
    end
    if (ref_stale_reg) stale_regs++;
    if (ref_stale_mem) stale_mems++;
    if (!rst_n) begin
      ref_valid = 1'b0;
      ref_known = 1'b1;
    end else if (!check_active) begin
      ref_valid = 1'b0;
    end else if (!ref_valid) begin
      if (cap_decode_fire) begin
        // The first issue is right-path; if it also redirects, the epoch moves past it.
        ref_epoch = cap_decode_epoch + EPOCH_W'(rp_redirect);
        ref_valid = 1'b1;
        adoptions++;
      end
    end else if (rp_redirect) begin
      if (ref_epoch == EpochMax) wraps++;
      ref_epoch = ref_epoch + 1'b1;
      advances++;
    end
  endfunction

  typedef struct {
    logic               active;
    logic               issue;
    logic [EPOCH_W-1:0] decode_epoch;
    logic               fire;
    logic               tracked;
    logic               wrong;
    logic               redirect;
    logic               reg_write;
    logic               dmem_valid;
    logic               dmem_write;
    logic               oldest_valid;
    logic               oldest_wrong;
  } pins_t;

  // One engine applies and checks every cycle, so the checking code is not copied into each
  // call site; a cycle without stimulus is a testbench error.
  pins_t next_pins;
  logic  next_reset;
  logic  pending = 1'b0;

  always @(negedge clk) begin
    if (!pending) $fatal(1, "testbench: cycle %0d has no stimulus", cycle);
    rst_n = !next_reset;
    check_active = next_pins.active;
    cap_decode_fire = next_pins.issue;
    cap_decode_epoch = next_pins.decode_epoch;
    cap_exec_fire = next_pins.fire;
    comp_tracked = next_pins.tracked;
    comp_wrong = next_pins.wrong;
    rp_redirect = next_pins.redirect;
    reg_write = next_pins.reg_write;
    cap_dmem_valid = next_pins.dmem_valid;
    cap_dmem_write = next_pins.dmem_write;
    old_valid = next_pins.oldest_valid;
    old_wrong = next_pins.oldest_wrong;
    #1;
    evaluate_cycle();
    cycle++;
    pending = 1'b0;
  end

  task automatic drive(pins_t pins, logic reset_now);
    next_pins = pins;
    next_reset = reset_now;
    pending = 1'b1;
    wait (!pending);
  endtask

  function automatic pins_t idle(logic active);
    pins_t pins;
    pins = '{default: '0};
    pins.active = active;
    return pins;
  endfunction

  function automatic pins_t issue_with(logic [EPOCH_W-1:0] epoch);
    pins_t pins = idle(1'b1);
    pins.issue = 1'b1;
    pins.decode_epoch = epoch;
    return pins;
  endfunction

  function automatic pins_t redirect_now();
    pins_t pins = idle(1'b1);
    pins.fire = 1'b1;
    pins.tracked = 1'b1;
    pins.redirect = 1'b1;
    return pins;
  endfunction

  function automatic void expect_epoch(logic valid, logic [EPOCH_W-1:0] epoch, string what);
    compare({"directed ", what, ": mon_epoch_valid"}, 32'(valid), 32'(mon_epoch_valid));
    if (valid) compare({"directed ", what, ": mon_epoch"}, 32'(epoch), 32'(mon_epoch));
  endfunction

  task automatic run_directed();
    pins_t pins;
    logic [EPOCH_W-1:0] start_epoch;
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b0);
    expect_epoch(1'b0, '0, "after reset");
    // Active cycles without an issue leave the epoch unset.
    drive(idle(1'b1), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "active, no issue yet");
    // Adoption at the first issue.
    start_epoch = EpochMax;
    drive(issue_with(start_epoch), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, start_epoch, "adopted at the first issue");
    // A later issue with another epoch is wrong-path: the epoch stays.
    drive(issue_with(start_epoch - 1'b1), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, start_epoch, "issue with a stale epoch");
    // Right-path redirects advance it modulo 2^EPOCH_W.
    drive(redirect_now(), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, '0, "wrapped after a redirect");
    for (int k = 0; k < (1 << EPOCH_W) + 1; k++) drive(redirect_now(), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, EPOCH_W'((1 << EPOCH_W) + 1), "after more redirects");
    // Cleared by one inactive cycle, adopted afresh.
    drive(idle(1'b0), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "cleared by an inactive cycle");
    // The first issue also redirects (a two-stage core): decode epoch + 1.
    pins = issue_with(EpochMax);
    pins.fire = 1'b1;
    pins.tracked = 1'b1;
    pins.redirect = 1'b1;
    drive(pins, 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, '0, "first issue that redirects");
    // An issue in an inactive cycle is not adopted.
    drive(idle(1'b0), 1'b0);
    pins = issue_with(EPOCH_W'(1));
    pins.active = 1'b0;
    drive(pins, 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "issue while inactive");
    drive(issue_with(EPOCH_W'(1)), 1'b0);
    // Stale register write: wrong-path stored completion with a writeback.
    pins = redirect_now();
    pins.redirect = 1'b0;
    pins.wrong = 1'b1;
    pins.reg_write = 1'b1;
    drive(pins, 1'b0);
    compare("directed: stale_reg_flag", 1, 32'(stale_reg_flag));
    pins.reg_write = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_reg_flag without a register write", 0, 32'(stale_reg_flag));
    pins.reg_write = 1'b1;
    pins.tracked = 1'b0;
    pins.wrong = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_reg_flag on an untracked completion", 0, 32'(stale_reg_flag));
    pins.tracked = 1'b1;
    pins.wrong   = 1'b1;
    pins.active  = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_reg_flag when inactive", 0, 32'(stale_reg_flag));
    // Stale memory write: a write request while the oldest entry is wrong-path.
    drive(issue_with(EPOCH_W'(2)), 1'b0);
    pins = idle(1'b1);
    pins.dmem_valid = 1'b1;
    pins.dmem_write = 1'b1;
    pins.oldest_valid = 1'b1;
    pins.oldest_wrong = 1'b1;
    drive(pins, 1'b0);
    compare("directed: stale_mem_flag", 1, 32'(stale_mem_flag));
    pins.dmem_write = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_mem_flag on a read", 0, 32'(stale_mem_flag));
    pins.dmem_write   = 1'b1;
    pins.oldest_valid = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_mem_flag with the oldest untracked", 0, 32'(stale_mem_flag));
    pins.oldest_valid = 1'b1;
    pins.oldest_wrong = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_mem_flag on a right-path oldest", 0, 32'(stale_mem_flag));
    // Reset in operation clears the epoch.
    drive(issue_with(EPOCH_W'(1)), 1'b0);
    drive(idle(1'b1), 1'b1);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "after a reset in operation");
  endtask

  // Legal random streams: comp_tracked only with a fire, comp_wrong only on a tracked entry,
  // rp_redirect only from a fire of a right-path or untracked instruction.
  task automatic run_random(int cycles_to_run);
    int inactive_left = 0;
    for (int n = 0; n < cycles_to_run; n++) begin
      pins_t pins;
      logic  reset_now;
      if (inactive_left > 0) inactive_left--;
      else if (chance(3)) inactive_left = 1 + int'(rng_next() % 5);
      pins.active = (inactive_left == 0);
      pins.issue = chance(50);
      // Mostly the current epoch, sometimes a stale or a random one.
      pins.decode_epoch = chance(70) ? ref_epoch : EPOCH_W'(rng_next());
      pins.fire = chance(50);
      pins.tracked = pins.fire && chance(80);
      pins.wrong = pins.tracked && chance(30);
      pins.redirect = pins.fire && !pins.wrong && chance(30) && (ref_valid || pins.issue);
      pins.reg_write = chance(40);
      pins.dmem_valid = chance(40);
      pins.dmem_write = chance(50);
      pins.oldest_valid = chance(70);
      pins.oldest_wrong = chance(30);
      reset_now = (rng_next() % 2000 == 0);
      drive(pins, reset_now);
    end
  endtask

  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: the test did not finish by cycle %0d", cycle);
  end

  initial begin
    static int seeds[3] = '{32'h0f0f_1234, 32'h5a5a_0001, 32'h3141_5926};
    ref_known = 1'b0;
    ref_valid = 1'b0;
    ref_epoch = '0;
    rng_state = seeds[0];
    run_directed();
    foreach (seeds[s]) begin
      rng_state = seeds[s];
      run_random(30000);
    end
    if (adoptions < 100 || wraps < 100 || stale_regs < 100 || stale_mems < 100)
      $fatal(
          1,
          "coverage: %0d adoptions, %0d wraps, %0d stale reg, %0d stale mem",
          adoptions,
          wraps,
          stale_regs,
          stale_mems
      );
    $display("tb_epoch_check: %0d adoptions, %0d advances, %0d wraps", adoptions, advances, wraps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
