// Unit test of apron_epoch_check against a reference of the monitor epoch (adoption of the
// fetch epoch at the first issue, advance on a right-path redirect, cleared when inactive),
// of the fetch epoch register (every captured fetch, cleared by reset only) and the stale writes.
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
  logic               cap_fetch_valid = 1'b0;
  logic [EPOCH_W-1:0] cap_fetch_epoch = '0;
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
      .cap_fetch_valid (cap_fetch_valid),
      .cap_fetch_epoch (cap_fetch_epoch),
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
  // The fetch side: the epoch of the latest captured fetch, and whether one was captured since
  // reset (the specification's fetch_epoch_reg and fetch_seen_reg).
  logic               ref_fetch_seen;
  logic [EPOCH_W-1:0] ref_fetch_epoch;
  logic               ref_stale_reg;
  logic               ref_stale_mem;

  int                 cycle = 0;
  int unsigned adoptions = 0, advances = 0, wraps = 0, stale_regs = 0, stale_mems = 0;
  // Adoptions by source, first issues judged wrong-path (another decode epoch than the fetch
  // epoch), first issues with a fetch of another epoch in their own cycle, redirecting ones.
  int unsigned
      fetch_adoptions = 0,
      decode_adoptions = 0,
      wrong_first_issues = 0,
      same_cycle_fetches = 0,
      redirecting_first = 0;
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

  // The epoch a first issue in this cycle adopts: the latest fetch of an earlier cycle since
  // reset, else its own decode epoch (a fetch in this very cycle does not count).
  function automatic logic [EPOCH_W-1:0] adopted_epoch();
    return ref_fetch_seen ? ref_fetch_epoch : cap_decode_epoch;
  endfunction

  function automatic void evaluate_cycle();
    logic [EPOCH_W-1:0] adopted;
    adopted = adopted_epoch();
    // reg_write is the retire unit's register-write test (wb_en and rd not x0).
    ref_stale_reg = check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong;
    ref_stale_mem = check_active && cap_dmem_valid && cap_dmem_write && old_valid && old_wrong;
    if (rst_n && ref_known) begin
      compare("mon_epoch_valid", 32'(ref_valid), 32'(mon_epoch_valid));
      // The epoch in force: the register while set, else at the first issue the adopted one.
      if (ref_valid) compare("mon_epoch", 32'(ref_epoch), 32'(mon_epoch));
      else if (check_active && cap_decode_fire)
        compare("mon_epoch (in force at the first issue)", 32'(adopted), 32'(mon_epoch));
      compare("stale_reg_flag", 32'(ref_stale_reg), 32'(stale_reg_flag));
      compare("stale_mem_flag", 32'(ref_stale_mem), 32'(stale_mem_flag));
      compare("fetch_seen_reg", 32'(ref_fetch_seen), 32'(dut.fetch_seen_reg));
      if (ref_fetch_seen)
        compare("fetch_epoch_reg", 32'(ref_fetch_epoch), 32'(dut.fetch_epoch_reg));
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
        // The first issue is judged against the adopted epoch; if it also redirects, the epoch
        // moves past it.
        ref_epoch = adopted + EPOCH_W'(rp_redirect);
        ref_valid = 1'b1;
        adoptions++;
        if (ref_fetch_seen) fetch_adoptions++;
        else decode_adoptions++;
        if (cap_decode_epoch != adopted) wrong_first_issues++;
        if (cap_fetch_valid && cap_fetch_epoch != adopted) same_cycle_fetches++;
        if (rp_redirect) redirecting_first++;
      end
    end else if (rp_redirect) begin
      if (ref_epoch == EpochMax) wraps++;
      ref_epoch = ref_epoch + 1'b1;
      advances++;
    end
    // The fetch side is followed in every cycle whatever the state; only reset forgets it.
    if (!rst_n) begin
      ref_fetch_seen = 1'b0;
    end else if (cap_fetch_valid) begin
      ref_fetch_seen  = 1'b1;
      ref_fetch_epoch = cap_fetch_epoch;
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
    logic               fetch;
    logic [EPOCH_W-1:0] fetch_epoch;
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
    cap_fetch_valid = next_pins.fetch;
    cap_fetch_epoch = next_pins.fetch_epoch;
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

  function automatic pins_t fetch_with(logic active, logic [EPOCH_W-1:0] epoch);
    pins_t pins = idle(active);
    pins.fetch = 1'b1;
    pins.fetch_epoch = epoch;
    return pins;
  endfunction

  // In a first-issue cycle: the epoch is not yet set, and the one in force is the adopted one.
  function automatic void expect_in_force(logic [EPOCH_W-1:0] epoch, string what);
    compare({"directed ", what, ": mon_epoch_valid at the first issue"}, 0, 32'(mon_epoch_valid));
    compare({"directed ", what, ": mon_epoch in force at the first issue"}, 32'(epoch),
            32'(mon_epoch));
  endfunction

  task automatic reset_unit();
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b0);
    compare("directed: fetch_seen_reg after reset", 0, 32'(dut.fetch_seen_reg));
  endtask

  // Arming next to instructions fetched before the last redirect: the first issue adopts the
  // epoch of the latest fetch captured before its cycle, else its own decode epoch.
  task automatic run_directed_fetch();
    pins_t pins;
    logic [EPOCH_W-1:0] old_epoch;
    logic [EPOCH_W-1:0] new_epoch;
    old_epoch = EpochMax;
    new_epoch = old_epoch + 1'b1;

    // A flow in the old epoch while waiting for pipe_empty; a branch redirects; an instruction
    // fetched before it waits in decode; the target is fetched in the new epoch; at pipe_empty
    // the waiting instruction issues first, with the old epoch: judged against the new one.
    reset_unit();
    for (int k = 0; k < 4; k++) begin
      pins = fetch_with(1'b0, old_epoch);
      pins.issue = 1'b1;
      pins.decode_epoch = old_epoch;
      pins.fire = 1'b1;
      drive(pins, 1'b0);
    end
    pins = idle(1'b0);
    pins.fire = 1'b1;
    drive(pins, 1'b0);
    drive(fetch_with(1'b0, new_epoch), 1'b0);
    drive(issue_with(old_epoch), 1'b0);
    expect_in_force(new_epoch, "old-epoch first issue after a redirect");
    pins = issue_with(new_epoch);
    pins.fire = 1'b1;
    pins.fetch = 1'b1;
    pins.fetch_epoch = new_epoch;
    drive(pins, 1'b0);
    expect_epoch(1'b1, new_epoch, "the target path after an old-epoch first issue");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "held after the target issue");

    // No fetch since reset: the first issue adopts its own decode epoch.
    reset_unit();
    drive(idle(1'b1), 1'b0);
    drive(issue_with(new_epoch), 1'b0);
    expect_in_force(new_epoch, "no fetch since reset");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "adopted from the decode epoch");

    // A fetch in the first issue's own cycle does not count: with no earlier fetch the decode
    // epoch is adopted, with an earlier fetch that fetch's epoch.
    reset_unit();
    drive(idle(1'b1), 1'b0);
    pins = issue_with(old_epoch);
    pins.fetch = 1'b1;
    pins.fetch_epoch = new_epoch;
    drive(pins, 1'b0);
    expect_in_force(old_epoch, "same-cycle fetch, none before");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, old_epoch, "same-cycle fetch ignored, none before");
    reset_unit();
    drive(fetch_with(1'b0, old_epoch), 1'b0);
    drive(idle(1'b1), 1'b0);
    pins.decode_epoch = new_epoch;
    drive(pins, 1'b0);
    expect_in_force(old_epoch, "same-cycle fetch after an earlier one");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, old_epoch, "same-cycle fetch ignored after an earlier one");
    // A two-stage core: the first issue redirects and its target is fetched in the same cycle;
    // the epoch lands on the adopted one + 1.
    reset_unit();
    drive(fetch_with(1'b1, old_epoch), 1'b0);
    pins = redirect_now();
    pins.issue = 1'b1;
    pins.decode_epoch = old_epoch;
    pins.fetch = 1'b1;
    pins.fetch_epoch = new_epoch;
    drive(pins, 1'b0);
    expect_in_force(old_epoch, "redirecting first issue with its target fetch");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "redirecting first issue: adopted + 1");

    // A fetch in cycles that are not checking-active counts, and the latest one wins.
    reset_unit();
    drive(fetch_with(1'b0, new_epoch), 1'b0);
    drive(fetch_with(1'b0, old_epoch), 1'b0);
    drive(idle(1'b0), 1'b0);
    drive(idle(1'b0), 1'b0);
    drive(idle(1'b1), 1'b0);
    drive(issue_with(new_epoch), 1'b0);
    expect_in_force(old_epoch, "fetch while not checking-active");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, old_epoch, "the latest inactive fetch adopted");
    // Fetches in checking-active cycles are followed too: a new session adopts the latest.
    drive(fetch_with(1'b1, new_epoch), 1'b0);
    expect_epoch(1'b1, old_epoch, "a fetch does not move a set epoch");
    drive(idle(1'b0), 1'b0);
    drive(idle(1'b1), 1'b0);
    drive(issue_with(old_epoch), 1'b0);
    expect_in_force(new_epoch, "re-armed after a fetch in the last session");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "re-armed: the latest fetch adopted");

    // rst_n forgets the fetch side, a fetch in a reset cycle included: the first issue after a
    // monitor reset amid a running core, before any new fetch, adopts its decode epoch.
    reset_unit();
    drive(fetch_with(1'b1, old_epoch), 1'b0);
    drive(issue_with(old_epoch), 1'b0);
    expect_in_force(old_epoch, "before the reset in operation");
    pins = fetch_with(1'b1, old_epoch);
    pins.issue = 1'b1;
    pins.decode_epoch = old_epoch;
    drive(pins, 1'b1);
    drive(pins, 1'b1);
    drive(idle(1'b0), 1'b0);
    compare("directed: fetch_seen_reg after a reset in operation", 0, 32'(dut.fetch_seen_reg));
    drive(idle(1'b1), 1'b0);
    drive(issue_with(new_epoch), 1'b0);
    expect_in_force(new_epoch, "first issue after a reset in operation");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "reset forgot the fetch");
  endtask

  // Legal random streams: comp_tracked only with a fire, comp_wrong only on a tracked entry,
  // rp_redirect only from a fire of a right-path or untracked instruction (a first issue is
  // right-path only with the adopted epoch). Reset in operation lasts one to three cycles.
  task automatic run_random(int cycles_to_run);
    int inactive_left = 0;
    int reset_left = 0;
    for (int n = 0; n < cycles_to_run; n++) begin
      pins_t pins;
      logic  reset_now;
      logic  first_right;
      if (inactive_left > 0) inactive_left--;
      else if (chance(3)) inactive_left = 1 + int'(rng_next() % 5);
      pins.active = (inactive_left == 0);
      pins.issue = chance(50);
      // Mostly the epoch in force, sometimes a stale or a random one.
      pins.decode_epoch = chance(70) ? (ref_valid ? ref_epoch : ref_fetch_epoch) :
          EPOCH_W'(rng_next());
      pins.fetch = chance(40);
      // Mostly the fetch side's current epoch, sometimes a new one.
      pins.fetch_epoch = chance(60) ? ref_fetch_epoch : EPOCH_W'(rng_next());
      pins.fire = chance(50);
      pins.tracked = pins.fire && chance(80);
      pins.wrong = pins.tracked && chance(30);
      first_right = pins.issue && (!ref_fetch_seen || pins.decode_epoch == ref_fetch_epoch);
      pins.redirect = pins.fire && !pins.wrong && chance(30) && (ref_valid || first_right);
      pins.reg_write = chance(40);
      pins.dmem_valid = chance(40);
      pins.dmem_write = chance(50);
      pins.oldest_valid = chance(70);
      pins.oldest_wrong = chance(30);
      if (reset_left > 0) reset_left--;
      else if (rng_next() % 500 == 0) reset_left = 1 + int'(rng_next() % 3);
      reset_now = (reset_left > 0);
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
    ref_fetch_seen = 1'b0;
    ref_fetch_epoch = '0;
    rng_state = seeds[0];
    run_directed();
    run_directed_fetch();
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
    if (fetch_adoptions < 100 || decode_adoptions < 50 || wrong_first_issues < 50 ||
        same_cycle_fetches < 20 || redirecting_first < 20)
      $fatal(
          1,
          "coverage: first issues: %0d/%0d fetch/decode epoch, %0d wrong, %0d fetch, %0d redirect",
          fetch_adoptions,
          decode_adoptions,
          wrong_first_issues,
          same_cycle_fetches,
          redirecting_first
      );
    $display("tb_epoch_check: %0d adoptions, %0d advances, %0d wraps", adoptions, advances, wraps);
    $display(
        "tb_epoch_check: first issues %0d/%0d fetch/decode, %0d wrong, %0d fetch, %0d redirect",
        fetch_adoptions, decode_adoptions, wrong_first_issues, same_cycle_fetches,
        redirecting_first);
    $display("TEST PASSED");
    $finish;
  end

endmodule
