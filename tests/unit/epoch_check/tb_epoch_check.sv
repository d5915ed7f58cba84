// Unit test of apron_epoch_check against a reference of the monitor epoch (the fetch epoch at the
// first issue, the undecided path's table while no fetch was captured since reset, its
// resynchronised state, path_resync, advance on a right-path redirect, cleared when inactive), of
// the fetch epoch register (every captured fetch, cleared by reset only) and the stale writes.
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
  logic               cap_exec_kill = 1'b0;
  logic               cap_exec_redirect = 1'b0;
  logic               comp_tracked = 1'b0;
  logic               comp_wrong = 1'b0;
  logic               comp_unmarked = 1'b0;
  logic               reg_write = 1'b0;
  logic               cap_dmem_valid = 1'b0;
  logic               cap_dmem_write = 1'b0;
  logic               old_valid = 1'b0;
  logic               old_wrong = 1'b0;
  logic               cap_fetch_valid = 1'b0;
  logic [EPOCH_W-1:0] cap_fetch_epoch = '0;
  logic [EPOCH_W-1:0] mon_epoch;
  logic               mon_epoch_valid;
  logic               path_resync;
  logic               stale_reg_flag;
  logic               stale_mem_flag;

  apron_epoch_check #(
      .EPOCH_W(EPOCH_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (check_active),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_epoch (cap_decode_epoch),
      .rp_redirect      (rp_redirect),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .comp_tracked     (comp_tracked),
      .comp_wrong       (comp_wrong),
      .comp_unmarked    (comp_unmarked),
      .reg_write        (reg_write),
      .cap_dmem_valid   (cap_dmem_valid),
      .cap_dmem_write   (cap_dmem_write),
      .old_valid        (old_valid),
      .old_wrong        (old_wrong),
      .cap_fetch_valid  (cap_fetch_valid),
      .cap_fetch_epoch  (cap_fetch_epoch),
      .mon_epoch        (mon_epoch),
      .mon_epoch_valid  (mon_epoch_valid),
      .path_resync      (path_resync),
      .stale_reg_flag   (stale_reg_flag),
      .stale_mem_flag   (stale_mem_flag)
  );

  always #5 clk = ~clk;

  // Reference state at the start of the cycle.
  logic               ref_valid;
  logic [EPOCH_W-1:0] ref_epoch;
  logic               ref_known;
  // The path is undecided (the specification's undecided_reg), and resynchronised: an issue or a
  // kill already moved the epoch, so only the fetch side can move it (resynced_reg).
  logic               ref_undecided;
  logic               ref_resynced;
  // The fetch side: the epoch of the latest captured fetch, and whether one was captured since
  // reset (the specification's fetch_epoch_reg and fetch_seen_reg).
  logic               ref_fetch_seen;
  logic [EPOCH_W-1:0] ref_fetch_epoch;
  logic               ref_stale_reg;
  logic               ref_stale_mem;

  // The row of the undecided path's table that set the epoch in force, or why none did.
  typedef enum int {
    ROW_DECIDED,   // not an undecided cycle
    ROW_EXCLUDED,  // undecided, with an execute fire that redirects without kill
    ROW_FETCH,
    ROW_ISSUE,
    ROW_KILL,
    ROW_NONE       // none of the rows, resynchronised cycles with issue or kill evidence included
  } row_e;

  int cycle = 0;
  int unsigned adoptions = 0, advances = 0, wraps = 0, stale_regs = 0, stale_mems = 0;
  // Adoptions by source, first issues judged wrong-path (another decode epoch than the fetch
  // epoch), first issues with a fetch of another epoch in their own cycle, redirecting ones.
  int unsigned
      fetch_adoptions = 0,
      decode_adoptions = 0,
      wrong_first_issues = 0,
      same_cycle_fetches = 0,
      redirecting_first = 0;
  // The undecided path: cycles by row, resyncs, rows that won over a lower one in the same
  // cycle, excluded cycles with and without a right-path redirect, and how undecided sessions end.
  int unsigned row_counts[ROW_NONE+1];
  int unsigned
      resyncs = 0,
      fetch_over_lower = 0,
      issue_over_kill = 0,
      excluded_with_rp = 0,
      excluded_without_rp = 0,
      excluded_with_evidence = 0,
      first_issue_rows = 0,
      decided_by_fetch = 0,
      decided_by_redirect = 0,
      undecided_left_inactive = 0,
      undecided_reset = 0;
  // The resynchronised state: its cycles, the issues of another epoch and the unmarked kills it
  // no longer follows (alone, or both in one cycle), the fetches that decide it (moving the epoch
  // or not), right-path redirects, and how it ends otherwise.
  int unsigned
      resynced_cycles = 0,
      resynced_issue_ignored = 0,
      resynced_kill_ignored = 0,
      resynced_both_ignored = 0,
      resynced_by_fetch_moved = 0,
      resynced_by_fetch_same = 0,
      resynced_by_redirect = 0,
      resynced_excluded = 0,
      resynced_left_inactive = 0,
      resynced_reset = 0;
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
    static function void check(int cycle_number, string signal_name, logic [31:0] expected_value,
                               logic [31:0] got_value, logic active, logic issue, logic [3:0] epoch,
                               logic redirect, logic fetch, logic [3:0] fetch_epoch, logic fire,
                               logic kill, logic exec_redirect, logic unmarked, logic undecided,
                               logic resynced);
      if (got_value !== expected_value)
        $fatal(
            1,
            "cycle %0d: %s expected %0h got %0h (active %0b issue %0b decode epoch %0h rp_redirect %0b fetch %0b epoch %0h fire %0b kill %0b redirect %0b comp_unmarked %0b; reference undecided_reg %0b resynced_reg %0b)",
            cycle_number,
            signal_name,
            expected_value,
            got_value,
            active,
            issue,
            epoch,
            redirect,
            fetch,
            fetch_epoch,
            fire,
            kill,
            exec_redirect,
            unmarked,
            undecided,
            resynced
        );
    endfunction
  endclass

  function automatic void compare(string signal_name, logic [31:0] expected_value,
                                  logic [31:0] got_value);
    report::check(cycle, signal_name, expected_value, got_value, check_active, cap_decode_fire,
                  4'(cap_decode_epoch), rp_redirect, cap_fetch_valid, 4'(cap_fetch_epoch),
                  cap_exec_fire, cap_exec_kill, cap_exec_redirect, comp_unmarked, ref_undecided,
                  ref_resynced);
  endfunction

  // The epoch in force in this cycle, its working epoch and the table row, from the state at
  // the start of the cycle and the pins (the specification's Arming and epoch unit sections).
  logic [EPOCH_W-1:0] now_in_force;
  logic [EPOCH_W-1:0] now_working;
  logic               now_undecided;
  logic               now_resync;
  row_e               now_row;

  function automatic void epoch_in_force();
    logic first_issue;
    logic excluded;
    first_issue = check_active && cap_decode_fire && !ref_valid;
    now_undecided = check_active && ((first_issue && !ref_fetch_seen) || ref_undecided);
    // The working epoch: the first issue's own decode epoch in its cycle, the register after.
    now_working = first_issue ? cap_decode_epoch : ref_epoch;
    // An execute fire that redirects without kill: its same-cycle fetch may be its target.
    excluded = cap_exec_fire && cap_exec_redirect && !cap_exec_kill;
    if (!now_undecided) begin
      now_row = ROW_DECIDED;
      now_in_force = (first_issue && ref_fetch_seen) ? ref_fetch_epoch : ref_epoch;
    end else if (excluded) begin
      now_row = ROW_EXCLUDED;
      now_in_force = now_working;
    end else if (cap_fetch_valid) begin
      now_row = ROW_FETCH;
      now_in_force = cap_fetch_epoch;
    end else if (!ref_resynced && cap_decode_fire && cap_decode_epoch != now_working) begin
      // The issue and kill rows apply only until the path is resynchronised.
      now_row = ROW_ISSUE;
      now_in_force = cap_decode_epoch;
    end else if (!ref_resynced && cap_exec_fire && cap_exec_kill && comp_unmarked) begin
      now_row = ROW_KILL;
      now_in_force = now_working + 1'b1;
    end else begin
      now_row = ROW_NONE;
      now_in_force = now_working;
    end
    now_resync = now_undecided && (now_in_force != now_working);
  endfunction

  function automatic void count_cycle();
    logic lower_kill;
    logic other_issue;
    if (ref_stale_reg) stale_regs++;
    if (ref_stale_mem) stale_mems++;
    if (now_row == ROW_DECIDED) return;
    row_counts[int'(now_row)]++;
    other_issue = cap_decode_fire && cap_decode_epoch != now_working;
    if (ref_resynced) begin
      resynced_cycles++;
      if (now_row == ROW_NONE) begin
        if (other_issue) resynced_issue_ignored++;
        if (cap_exec_fire && cap_exec_kill && comp_unmarked) resynced_kill_ignored++;
        if (other_issue && cap_exec_fire && cap_exec_kill && comp_unmarked) resynced_both_ignored++;
      end
      if (now_row == ROW_FETCH) begin
        if (now_resync) resynced_by_fetch_moved++;
        else resynced_by_fetch_same++;
      end
      if (now_row == ROW_EXCLUDED) resynced_excluded++;
      if (rp_redirect) resynced_by_redirect++;
    end
    if (now_resync) resyncs++;
    if (!ref_valid) first_issue_rows++;
    lower_kill = cap_exec_fire && cap_exec_kill && comp_unmarked;
    if (now_row == ROW_FETCH &&
        ((cap_decode_fire && cap_decode_epoch != now_working) || lower_kill))
      fetch_over_lower++;
    if (now_row == ROW_ISSUE && lower_kill) issue_over_kill++;
    if (now_row == ROW_EXCLUDED) begin
      if (rp_redirect) excluded_with_rp++;
      else excluded_without_rp++;
      if (cap_fetch_valid || (cap_decode_fire && cap_decode_epoch != now_working))
        excluded_with_evidence++;
    end
    if (now_row == ROW_FETCH) decided_by_fetch++;
    if (rp_redirect) decided_by_redirect++;
  endfunction

  function automatic void evaluate_cycle();
    epoch_in_force();
    // reg_write is the retire unit's register-write test (wb_en and rd not x0).
    ref_stale_reg = check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong;
    ref_stale_mem = check_active && cap_dmem_valid && cap_dmem_write && old_valid && old_wrong;
    if (rst_n && ref_known) begin
      compare("mon_epoch_valid", 32'(ref_valid), 32'(mon_epoch_valid));
      compare("undecided_reg", 32'(ref_undecided), 32'(dut.undecided_reg));
      compare("resynced_reg", 32'(ref_resynced), 32'(dut.resynced_reg));
      // The epoch in force: in an active cycle with the epoch set or a first issue, the rule's;
      // in an inactive cycle the register while it is still set.
      if (check_active && (ref_valid || cap_decode_fire))
        compare("mon_epoch (in force)", 32'(now_in_force), 32'(mon_epoch));
      else if (ref_valid) compare("mon_epoch (register)", 32'(ref_epoch), 32'(mon_epoch));
      compare("path_resync", 32'(now_resync), 32'(path_resync));
      compare("stale_reg_flag", 32'(ref_stale_reg), 32'(stale_reg_flag));
      compare("stale_mem_flag", 32'(ref_stale_mem), 32'(stale_mem_flag));
      compare("fetch_seen_reg", 32'(ref_fetch_seen), 32'(dut.fetch_seen_reg));
      if (ref_fetch_seen)
        compare("fetch_epoch_reg", 32'(ref_fetch_epoch), 32'(dut.fetch_epoch_reg));
    end
    if (rst_n) count_cycle();
    if (!rst_n) begin
      if (ref_undecided) undecided_reset++;
      if (ref_resynced) resynced_reset++;
      ref_valid = 1'b0;
      ref_undecided = 1'b0;
      ref_resynced = 1'b0;
      ref_known = 1'b1;
    end else if (!check_active) begin
      if (ref_undecided) undecided_left_inactive++;
      if (ref_resynced) resynced_left_inactive++;
      ref_valid = 1'b0;
      ref_undecided = 1'b0;
      ref_resynced = 1'b0;
    end else begin
      if (!ref_valid && cap_decode_fire) begin
        adoptions++;
        if (ref_fetch_seen) fetch_adoptions++;
        else decode_adoptions++;
        if (cap_decode_epoch != now_in_force) wrong_first_issues++;
        if (cap_fetch_valid && cap_fetch_epoch != now_in_force) same_cycle_fetches++;
        if (rp_redirect) redirecting_first++;
      end else if (ref_valid && rp_redirect) begin
        if (now_in_force == EpochMax) wraps++;
        advances++;
      end
      // The register takes the epoch in force, + 1 on a right-path redirect; an issue sets the
      // valid bit; the path stays undecided unless a counted fetch or a redirect decided it, and
      // is resynchronised once an undecided cycle moved the epoch, until it is decided.
      ref_epoch = now_in_force + EPOCH_W'(rp_redirect);
      ref_valid = ref_valid || cap_decode_fire;
      ref_undecided = now_undecided && (now_row != ROW_FETCH) && !rp_redirect;
      ref_resynced = ref_undecided && (ref_resynced || now_resync);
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
    logic               kill;
    logic               exec_redirect;
    logic               tracked;
    logic               wrong;
    logic               unmarked;
    logic               rp_redirect;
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
    cap_exec_kill = next_pins.kill;
    cap_exec_redirect = next_pins.exec_redirect;
    comp_tracked = next_pins.tracked;
    comp_wrong = next_pins.wrong;
    comp_unmarked = next_pins.unmarked;
    rp_redirect = next_pins.rp_redirect;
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

  // A right-path redirect: a tracked right-path completion that redirects without kill.
  function automatic pins_t redirect_now();
    pins_t pins = idle(1'b1);
    pins.fire = 1'b1;
    pins.tracked = 1'b1;
    pins.unmarked = 1'b1;
    pins.exec_redirect = 1'b1;
    pins.rp_redirect = 1'b1;
    return pins;
  endfunction

  // A completion of a stored entry; unmarked: its stored wrong-path bit is 0.
  function automatic pins_t complete_of(pins_t base, logic kill, logic unmarked);
    pins_t pins = base;
    pins.fire = 1'b1;
    pins.kill = kill;
    pins.tracked = 1'b1;
    pins.unmarked = unmarked;
    pins.wrong = !unmarked;
    return pins;
  endfunction

  function automatic void expect_epoch(logic valid, logic [EPOCH_W-1:0] epoch, string what);
    compare({"directed ", what, ": mon_epoch_valid"}, 32'(valid), 32'(mon_epoch_valid));
    if (valid) compare({"directed ", what, ": mon_epoch"}, 32'(epoch), 32'(mon_epoch));
  endfunction

  function automatic pins_t fetch_with(logic active, logic [EPOCH_W-1:0] epoch);
    pins_t pins = idle(active);
    pins.fetch = 1'b1;
    pins.fetch_epoch = epoch;
    return pins;
  endfunction

  task automatic run_directed();
    pins_t pins;
    logic [EPOCH_W-1:0] start_epoch;
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b0);
    expect_epoch(1'b0, '0, "after reset");
    // A fetch first: the cases below run on a decided path.
    start_epoch = EpochMax;
    drive(fetch_with(1'b0, start_epoch), 1'b0);
    // Active cycles without an issue leave the epoch unset.
    drive(idle(1'b1), 1'b0);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "active, no issue yet");
    // Adoption at the first issue.
    drive(issue_with(start_epoch), 1'b0);
    compare("directed: path_resync on a decided path", 0, 32'(path_resync));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, start_epoch, "adopted at the first issue");
    compare("directed: undecided_reg after a fetch", 0, 32'(dut.undecided_reg));
    // A later issue with another epoch is wrong-path: the epoch stays.
    drive(issue_with(start_epoch - 1'b1), 1'b0);
    compare("directed: path_resync, other epoch on a decided path", 0, 32'(path_resync));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, start_epoch, "issue with a stale epoch");
    // A killed unmarked completion on a decided path moves nothing.
    drive(complete_of(idle(1'b1), 1'b1, 1'b1), 1'b0);
    compare("directed: path_resync, kill on a decided path", 0, 32'(path_resync));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, start_epoch, "kill on a decided path");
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
    // The first issue also redirects (a two-stage core): adopted + 1.
    pins = redirect_now();
    pins.issue = 1'b1;
    pins.decode_epoch = EpochMax;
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
    pins = complete_of(idle(1'b1), 1'b0, 1'b0);
    pins.reg_write = 1'b1;
    drive(pins, 1'b0);
    compare("directed: stale_reg_flag", 1, 32'(stale_reg_flag));
    pins.reg_write = 1'b0;
    drive(pins, 1'b0);
    compare("directed: stale_reg_flag without a register write", 0, 32'(stale_reg_flag));
    pins.reg_write = 1'b1;
    pins.tracked = 1'b0;
    pins.wrong = 1'b0;
    pins.unmarked = 1'b0;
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

  // In a first-issue cycle: the epoch is not yet set, and the one in force is the rule's.
  function automatic void expect_in_force(logic [EPOCH_W-1:0] epoch, string what);
    compare({"directed ", what, ": mon_epoch_valid at the first issue"}, 0, 32'(mon_epoch_valid));
    compare({"directed ", what, ": mon_epoch in force at the first issue"}, 32'(epoch),
            32'(mon_epoch));
  endfunction

  // In any cycle: the epoch in force and path_resync.
  function automatic void expect_force(logic [EPOCH_W-1:0] epoch, logic resync, string what);
    compare({"directed ", what, ": mon_epoch in force"}, 32'(epoch), 32'(mon_epoch));
    compare({"directed ", what, ": path_resync"}, 32'(resync), 32'(path_resync));
  endfunction

  // One cycle of evidence, then an idle active cycle that shows the registers it left: the
  // epoch in force there is the register (no evidence), and undecided_reg as loaded.
  task automatic step_expect(pins_t pins, logic [EPOCH_W-1:0] in_force, logic resync,
                             logic [EPOCH_W-1:0] epoch_after, logic undecided_after, string what);
    drive(pins, 1'b0);
    expect_force(in_force, resync, what);
    drive(idle(1'b1), 1'b0);
    compare({"directed ", what, ": mon_epoch_valid after"}, 1, 32'(mon_epoch_valid));
    compare({"directed ", what, ": epoch register after"}, 32'(epoch_after), 32'(mon_epoch));
    compare({"directed ", what, ": path_resync in the idle cycle after"}, 0, 32'(path_resync));
    compare({"directed ", what, ": undecided_reg after"}, 32'(undecided_after),
            32'(dut.undecided_reg));
  endtask

  // The same, with resynced_reg as loaded.
  task automatic step_expect_resynced(pins_t pins, logic [EPOCH_W-1:0] in_force, logic resync,
                                      logic [EPOCH_W-1:0] epoch_after, logic undecided_after,
                                      logic resynced_after, string what);
    step_expect(pins, in_force, resync, epoch_after, undecided_after, what);
    compare({"directed ", what, ": resynced_reg after"}, 32'(resynced_after),
            32'(dut.resynced_reg));
  endtask

  task automatic reset_unit();
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b1);
    drive(idle(1'b0), 1'b0);
    compare("directed: fetch_seen_reg after reset", 0, 32'(dut.fetch_seen_reg));
    compare("directed: undecided_reg after reset", 0, 32'(dut.undecided_reg));
    compare("directed: resynced_reg after reset", 0, 32'(dut.resynced_reg));
  endtask

  // Arming next to instructions fetched before the last redirect: the first issue adopts the
  // epoch of the latest fetch captured before its cycle; with none since reset the path is
  // undecided (run_directed_undecided).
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
    compare("directed: path_resync at a decided first issue", 0, 32'(path_resync));
    pins = complete_of(issue_with(new_epoch), 1'b1, 1'b0);
    pins.fetch = 1'b1;
    pins.fetch_epoch = new_epoch;
    drive(pins, 1'b0);
    expect_epoch(1'b1, new_epoch, "the target path after an old-epoch first issue");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "held after the target issue");

    // A fetch in the first issue's own cycle does not count after an earlier one.
    reset_unit();
    drive(fetch_with(1'b0, old_epoch), 1'b0);
    drive(idle(1'b1), 1'b0);
    pins = issue_with(new_epoch);
    pins.fetch = 1'b1;
    pins.fetch_epoch = new_epoch;
    drive(pins, 1'b0);
    expect_in_force(old_epoch, "same-cycle fetch after an earlier one");
    compare("directed: path_resync, same-cycle fetch after an earlier one", 0, 32'(path_resync));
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
    // monitor reset amid a running core, before any new fetch, takes its decode epoch as the
    // working epoch.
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
    compare("directed: path_resync at an undecided first issue without evidence", 0,
            32'(path_resync));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, new_epoch, "reset forgot the fetch");
    compare("directed: undecided_reg after a first issue without a fetch", 1,
            32'(dut.undecided_reg));
  endtask

  // Arms the unit with no fetch since reset and issues the first instruction in epoch
  // working; leaves the path undecided with that working epoch.
  task automatic arm_undecided(logic [EPOCH_W-1:0] working);
    reset_unit();
    drive(idle(1'b1), 1'b0);
    drive(issue_with(working), 1'b0);
    expect_in_force(working, "undecided first issue");
    compare("directed: path_resync at an undecided first issue", 0, 32'(path_resync));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, working, "undecided first issue: the working epoch");
    compare("directed: undecided_reg after the first issue", 1, 32'(dut.undecided_reg));
    compare("directed: resynced_reg after the first issue", 0, 32'(dut.resynced_reg));
  endtask

  // The undecided path after a reset with no fetch: each row of the table, their priority,
  // the cycles the table skips, and the ways the path is decided or forgotten.
  task automatic run_directed_undecided();
    pins_t pins;
    logic [EPOCH_W-1:0] base;
    logic [EPOCH_W-1:0] next;
    base = EpochMax;
    next = base + 1'b1;

    // Row 4, none of the evidence: the working epoch stays in force cycle after cycle.
    arm_undecided(base);
    step_expect(issue_with(base), base, 1'b0, base, 1'b1, "issue of the working epoch");
    step_expect(complete_of(idle(1'b1), 1'b1, 1'b0), base, 1'b0, base, 1'b1,
                "killed completion of a marked entry");
    step_expect(complete_of(idle(1'b1), 1'b0, 1'b1), base, 1'b0, base, 1'b1,
                "unmarked completion without kill");
    pins = complete_of(idle(1'b1), 1'b0, 1'b1);
    pins.fire = 1'b0;
    pins.tracked = 1'b0;
    pins.kill = 1'b1;
    pins.unmarked = 1'b0;
    pins.wrong = 1'b0;
    step_expect(pins, base, 1'b0, base, 1'b1, "kill pin without a fire");
    // Row 3: a killed completion of an unmarked entry moves to the working epoch + 1 and
    // resynchronises the path; a second such kill no longer moves it.
    step_expect_resynced(complete_of(idle(1'b1), 1'b1, 1'b1), next, 1'b1, next, 1'b1, 1'b1,
                         "killed completion of an unmarked entry");
    step_expect_resynced(complete_of(idle(1'b1), 1'b1, 1'b1), next, 1'b0, next, 1'b1, 1'b1,
                         "second killed completion of an unmarked entry");
    // A fire with redirect and kill is not excluded: row 3 applies.
    arm_undecided(base);
    pins = complete_of(idle(1'b1), 1'b1, 1'b1);
    pins.exec_redirect = 1'b1;
    step_expect_resynced(pins, next, 1'b1, next, 1'b1, 1'b1,
                         "killed redirect of an unmarked entry");
    // Row 2: an issue of another epoch than the working one sets its own and resynchronises the
    // path; later issues of any epoch no longer move it.
    arm_undecided(base);
    step_expect_resynced(issue_with(next), next, 1'b1, next, 1'b1, 1'b1, "issue of the next epoch");
    step_expect_resynced(issue_with(next), next, 1'b0, next, 1'b1, 1'b1,
                         "issue of the new working epoch");
    step_expect_resynced(issue_with(next - 1'b1), next, 1'b0, next, 1'b1, 1'b1,
                         "resynchronised: issue of the epoch before");
    if (EPOCH_W > 1) begin
      step_expect_resynced(issue_with(base + EPOCH_W'(3)), next, 1'b0, next, 1'b1, 1'b1,
                           "resynchronised: issue three epochs on");
      arm_undecided(base);
      step_expect_resynced(issue_with(base - 1'b1), base - 1'b1, 1'b1, base - 1'b1, 1'b1, 1'b1,
                           "issue of the epoch before");
      arm_undecided(base);
      step_expect_resynced(issue_with(base + EPOCH_W'(3)), base + EPOCH_W'(3), 1'b1,
                           base + EPOCH_W'(3), 1'b1, 1'b1, "issue three epochs on");
    end
    // Row 1: a fetch decides, with its own epoch or the working one.
    arm_undecided(base);
    step_expect(fetch_with(1'b1, next), next, 1'b1, next, 1'b0, "fetch of another epoch");
    step_expect(issue_with(next + 1'b1), next, 1'b0, next, 1'b0, "decided: other epoch issue");
    step_expect(complete_of(idle(1'b1), 1'b1, 1'b1), next, 1'b0, next, 1'b0,
                "decided: unmarked kill");
    arm_undecided(base);
    step_expect(fetch_with(1'b1, base), base, 1'b0, base, 1'b0, "fetch of the working epoch");
    // Row 1 in the first issue's own cycle, with no fetch before.
    reset_unit();
    drive(idle(1'b1), 1'b0);
    pins = issue_with(base);
    pins.fetch = 1'b1;
    pins.fetch_epoch = next;
    step_expect(pins, next, 1'b1, next, 1'b0, "first issue with a same-cycle fetch");
    reset_unit();
    drive(idle(1'b1), 1'b0);
    pins.fetch_epoch = base;
    step_expect(pins, base, 1'b0, base, 1'b0, "first issue with a same-cycle fetch of its epoch");
    // Row 3 in the first issue's own cycle: the same-cycle insert completes with kill.
    reset_unit();
    drive(idle(1'b1), 1'b0);
    step_expect(complete_of(issue_with(base), 1'b1, 1'b1), next, 1'b1, next, 1'b1,
                "first issue killed in its own cycle");
    // Priority: a fetch wins over an issue of another epoch and a kill.
    arm_undecided(base);
    pins = complete_of(issue_with(next), 1'b1, 1'b1);
    pins.fetch = 1'b1;
    pins.fetch_epoch = base;
    step_expect(pins, base, 1'b0, base, 1'b0, "fetch over an issue and a kill");
    arm_undecided(base);
    pins = complete_of(idle(1'b1), 1'b1, 1'b1);
    pins.fetch = 1'b1;
    pins.fetch_epoch = base;
    step_expect(pins, base, 1'b0, base, 1'b0, "fetch over a kill");
    if (EPOCH_W > 1) begin
      arm_undecided(base);
      pins = complete_of(issue_with(next), 1'b1, 1'b1);
      pins.fetch = 1'b1;
      pins.fetch_epoch = next + 1'b1;
      step_expect(pins, next + 1'b1, 1'b1, next + 1'b1, 1'b0, "fetch epoch over the others");
    end
    // An issue of another epoch wins over a kill.
    arm_undecided(base);
    pins = complete_of(issue_with((EPOCH_W > 1) ? next + 1'b1 : next), 1'b1, 1'b1);
    step_expect(pins, (EPOCH_W > 1) ? next + 1'b1 : next, 1'b1, (EPOCH_W > 1) ? next + 1'b1 : next,
                1'b1, "issue over a kill");
    // An issue of the working epoch does not hide a kill.
    arm_undecided(base);
    step_expect(complete_of(issue_with(base), 1'b1, 1'b1), next, 1'b1, next, 1'b1,
                "working-epoch issue with a kill");
    // Excluded cycles: an execute fire with redirect and without kill. A right-path redirect
    // decides the path at the working epoch + 1, whatever fetch and issue come with it.
    arm_undecided(base);
    pins = redirect_now();
    pins.fetch = 1'b1;
    pins.fetch_epoch = next + 1'b1;
    pins.issue = 1'b1;
    pins.decode_epoch = next + 1'b1;
    step_expect(pins, base, 1'b0, next, 1'b0, "right-path redirect with a fetch and an issue");
    step_expect(issue_with(base), next, 1'b0, next, 1'b0, "decided by the redirect");
    // A redirect of a marked entry is not followed: excluded, the path stays undecided, though
    // its fetch is seen by the fetch side.
    arm_undecided(base);
    pins = complete_of(idle(1'b1), 1'b0, 1'b0);
    pins.exec_redirect = 1'b1;
    pins.fetch = 1'b1;
    pins.fetch_epoch = next;
    pins.issue = 1'b1;
    pins.decode_epoch = next;
    step_expect(pins, base, 1'b0, base, 1'b1, "wrong-path redirect with a fetch and an issue");
    compare("directed: fetch_seen_reg after an excluded fetch", 1, 32'(dut.fetch_seen_reg));
    step_expect(complete_of(idle(1'b1), 1'b1, 1'b1), next, 1'b1, next, 1'b1,
                "undecided after an excluded cycle: a kill");
    step_expect(fetch_with(1'b1, next), next, 1'b0, next, 1'b0, "then a fetch decides");
    // An untracked redirect is right-path and decides too.
    arm_undecided(base);
    pins = redirect_now();
    pins.tracked = 1'b0;
    pins.unmarked = 1'b0;
    step_expect(pins, base, 1'b0, next, 1'b0, "untracked redirect");
    // The first issue's own cycle is excluded by a two-stage redirect; its target fetch in
    // that cycle does not count.
    reset_unit();
    drive(idle(1'b1), 1'b0);
    pins = redirect_now();
    pins.issue = 1'b1;
    pins.decode_epoch = base;
    pins.fetch = 1'b1;
    pins.fetch_epoch = next + 1'b1;
    drive(pins, 1'b0);
    expect_in_force(base, "two-stage redirect at an undecided first issue");
    compare("directed: path_resync, two-stage redirect at an undecided first issue", 0,
            32'(path_resync));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, next, "two-stage redirect at an undecided first issue: + 1");
    compare("directed: undecided_reg after a two-stage redirect", 0, 32'(dut.undecided_reg));
    // Reset in operation while undecided: the next session is undecided again, from its own
    // first issue.
    arm_undecided(base);
    step_expect(issue_with(next), next, 1'b1, next, 1'b1, "undecided before a reset");
    drive(idle(1'b1), 1'b1);
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "reset while undecided");
    compare("directed: undecided_reg after a reset while undecided", 0, 32'(dut.undecided_reg));
    drive(issue_with(base), 1'b0);
    expect_in_force(base, "first issue after a reset while undecided");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, base, "undecided again after the reset");
    compare("directed: undecided_reg again after the reset", 1, 32'(dut.undecided_reg));
    // Leaving checking-active while undecided: the session and the path are forgotten, the
    // fetch side is not; a fetch while inactive decides the next session at its first issue.
    drive(idle(1'b0), 1'b0);
    compare("directed: undecided_reg in the inactive cycle", 1, 32'(dut.undecided_reg));
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b0, '0, "inactive while undecided");
    compare("directed: undecided_reg after leaving checking-active", 0, 32'(dut.undecided_reg));
    drive(issue_with(next), 1'b0);
    expect_in_force(next, "first issue of the next session, still no fetch");
    drive(idle(1'b1), 1'b0);
    expect_epoch(1'b1, next, "next session undecided");
    compare("directed: undecided_reg in the next session", 1, 32'(dut.undecided_reg));
    drive(fetch_with(1'b0, base), 1'b0);
    drive(idle(1'b1), 1'b0);
    drive(issue_with(next), 1'b0);
    expect_in_force(base, "first issue after an inactive fetch");
    compare("directed: path_resync at a decided first issue", 0, 32'(path_resync));
    drive(idle(1'b1), 1'b0);
    compare("directed: undecided_reg after a decided first issue", 0, 32'(dut.undecided_reg));
  endtask

  // The registers at the start of the cycle just driven: the state the previous cycle left.
  function automatic void expect_regs(logic undecided, logic resynced, string what);
    compare({"directed ", what, ": undecided_reg"}, 32'(undecided), 32'(dut.undecided_reg));
    compare({"directed ", what, ": resynced_reg"}, 32'(resynced), 32'(dut.resynced_reg));
  endfunction

  // The resynchronised undecided path: once an issue or a kill moved the epoch, only the fetch
  // side and a right-path redirect move it; old-epoch instructions still waiting behind are
  // judged against the right epoch.
  task automatic run_directed_resynced();
    pins_t pins;
    logic [EPOCH_W-1:0] old_epoch;
    logic [EPOCH_W-1:0] right_epoch;
    old_epoch   = EpochMax;
    right_epoch = old_epoch + 1'b1;

    // A two-stage core holding two or three old-epoch instructions after a monitor reset, each
    // issued and killed in its own cycle: the first kill resynchronises to the right epoch, the
    // next old ones are wrong-path against it and move nothing; then the target path.
    for (int waiting = 2; waiting <= 3; waiting++) begin
      reset_unit();
      drive(idle(1'b1), 1'b0);
      drive(complete_of(issue_with(old_epoch), 1'b1, 1'b1), 1'b0);
      expect_in_force(right_epoch, "two-stage: first old instruction killed");
      compare("directed: path_resync, two-stage: first old instruction killed", 1,
              32'(path_resync));
      for (int k = 1; k < waiting; k++) begin
        drive(complete_of(issue_with(old_epoch), 1'b1, 1'b1), 1'b0);
        expect_regs(1'b1, 1'b1, "two-stage: next old instruction");
        expect_force(right_epoch, 1'b0, "two-stage: next old instruction killed");
      end
      // The target completes in its own cycle, not killed; with three waiting, its cycle also
      // fetches the next pc, which decides.
      pins = complete_of(issue_with(right_epoch), 1'b0, 1'b1);
      pins.reg_write = 1'b1;
      pins.fetch = (waiting == 3);
      pins.fetch_epoch = right_epoch;
      drive(pins, 1'b0);
      expect_regs(1'b1, 1'b1, "two-stage: the target");
      expect_force(right_epoch, 1'b0, "two-stage: the target");
      if (waiting == 2) begin
        pins.fetch = 1'b1;
        drive(pins, 1'b0);
        expect_regs(1'b1, 1'b1, "two-stage: the target's successor");
        expect_force(right_epoch, 1'b0, "two-stage: the target's successor with a fetch");
      end
      drive(idle(1'b1), 1'b0);
      expect_regs(1'b0, 1'b0, "two-stage: decided by the fetch");
      expect_epoch(1'b1, right_epoch, "two-stage: decided by the fetch");
    end

    // A three-stage core: the old instruction issues, is killed in the next cycle as the next old
    // one issues (the kill resynchronises), which is killed, marked, as the next issues; the
    // issue of the old epoch after the resync moves nothing.
    for (int waiting = 2; waiting <= 3; waiting++) begin
      reset_unit();
      drive(idle(1'b1), 1'b0);
      drive(issue_with(old_epoch), 1'b0);
      expect_in_force(old_epoch, "three-stage: first old instruction issues");
      compare("directed: path_resync, three-stage: first old instruction issues", 0,
              32'(path_resync));
      drive(complete_of(issue_with(old_epoch), 1'b1, 1'b1), 1'b0);
      expect_regs(1'b1, 1'b0, "three-stage: first kill");
      expect_force(right_epoch, 1'b1, "three-stage: first kill with the next old issue");
      for (int k = 2; k <= waiting; k++) begin
        drive(complete_of(issue_with(old_epoch), 1'b1, 1'b0), 1'b0);
        expect_regs(1'b1, 1'b1, "three-stage: marked kill");
        expect_force(right_epoch, 1'b0, "three-stage: marked kill with the next old issue");
      end
      drive(complete_of(issue_with(right_epoch), 1'b1, 1'b0), 1'b0);
      expect_regs(1'b1, 1'b1, "three-stage: last kill");
      expect_force(right_epoch, 1'b0, "three-stage: last kill with the target issue");
      pins = complete_of(issue_with(right_epoch), 1'b0, 1'b1);
      pins.reg_write = 1'b1;
      pins.fetch = 1'b1;
      pins.fetch_epoch = right_epoch;
      drive(pins, 1'b0);
      expect_regs(1'b1, 1'b1, "three-stage: the target completes");
      expect_force(right_epoch, 1'b0, "three-stage: the target completes with a fetch");
      drive(idle(1'b1), 1'b0);
      expect_regs(1'b0, 1'b0, "three-stage: decided by the fetch");
      expect_epoch(1'b1, right_epoch, "three-stage: decided by the fetch");
    end

    // A faulty core kills a right-path first instruction: the kill resynchronises to the
    // working epoch + 1, a later right-path issue moves nothing, and a fetch of the right epoch
    // moves it back and decides.
    reset_unit();
    drive(idle(1'b1), 1'b0);
    drive(issue_with(right_epoch), 1'b0);
    expect_in_force(right_epoch, "faulty core: right-path first issue");
    drive(complete_of(idle(1'b1), 1'b1, 1'b1), 1'b0);
    expect_regs(1'b1, 1'b0, "faulty core: right-path kill");
    expect_force(right_epoch + 1'b1, 1'b1, "faulty core: right-path kill");
    drive(issue_with(right_epoch), 1'b0);
    expect_regs(1'b1, 1'b1, "faulty core: after the kill");
    expect_force(right_epoch + 1'b1, 1'b0, "faulty core: right-path issue after the kill");
    pins = fetch_with(1'b1, right_epoch);
    pins.issue = 1'b1;
    pins.decode_epoch = right_epoch;
    drive(pins, 1'b0);
    expect_regs(1'b1, 1'b1, "faulty core: the fetch");
    expect_force(right_epoch, 1'b1, "faulty core: the fetch moves it back");
    drive(idle(1'b1), 1'b0);
    expect_regs(1'b0, 1'b0, "faulty core: decided by the fetch");
    expect_epoch(1'b1, right_epoch, "faulty core: decided by the fetch");

    // An issue-row resync, then a kill of an unmarked entry, alone or with an old-epoch issue: no
    // second resync; an excluded cycle keeps the state; a right-path redirect decides.
    arm_undecided(old_epoch);
    step_expect_resynced(issue_with(right_epoch), right_epoch, 1'b1, right_epoch, 1'b1, 1'b1,
                         "issue-row resync");
    step_expect_resynced(complete_of(idle(1'b1), 1'b1, 1'b1), right_epoch, 1'b0, right_epoch, 1'b1,
                         1'b1, "kill after an issue-row resync");
    step_expect_resynced(complete_of(issue_with(old_epoch), 1'b1, 1'b1), right_epoch, 1'b0,
                         right_epoch, 1'b1, 1'b1, "kill and old issue after an issue-row resync");
    pins = complete_of(idle(1'b1), 1'b0, 1'b0);
    pins.exec_redirect = 1'b1;
    pins.issue = 1'b1;
    pins.decode_epoch = old_epoch;
    pins.fetch = 1'b1;
    pins.fetch_epoch = old_epoch;
    step_expect_resynced(pins, right_epoch, 1'b0, right_epoch, 1'b1, 1'b1,
                         "resynchronised: wrong-path redirect with a fetch and an issue");
    step_expect_resynced(redirect_now(), right_epoch, 1'b0, right_epoch + 1'b1, 1'b0, 1'b0,
                         "resynchronised: right-path redirect decides");
    // A kill-row resync, then an issue of the old epoch: no second resync.
    arm_undecided(old_epoch);
    step_expect_resynced(complete_of(idle(1'b1), 1'b1, 1'b1), right_epoch, 1'b1, right_epoch, 1'b1,
                         1'b1, "kill-row resync");
    step_expect_resynced(issue_with(old_epoch), right_epoch, 1'b0, right_epoch, 1'b1, 1'b1,
                         "old issue after a kill-row resync");
    // A fetch of the working epoch decides without a resync.
    step_expect_resynced(fetch_with(1'b1, right_epoch), right_epoch, 1'b0, right_epoch, 1'b0, 1'b0,
                         "resynchronised: fetch of the working epoch decides");

    // Reset while resynchronised: the next first issue starts an undecided path whose rows
    // apply again.
    arm_undecided(old_epoch);
    step_expect_resynced(issue_with(right_epoch), right_epoch, 1'b1, right_epoch, 1'b1, 1'b1,
                         "resync before a reset");
    drive(idle(1'b1), 1'b1);
    drive(idle(1'b1), 1'b0);
    expect_regs(1'b0, 1'b0, "after a reset while resynchronised");
    expect_epoch(1'b0, '0, "after a reset while resynchronised");
    drive(issue_with(right_epoch), 1'b0);
    expect_in_force(right_epoch, "first issue after a reset while resynchronised");
    drive(complete_of(idle(1'b1), 1'b1, 1'b1), 1'b0);
    expect_regs(1'b1, 1'b0, "undecided again after the reset");
    expect_force(right_epoch + 1'b1, 1'b1, "kill after a reset while resynchronised");
    drive(idle(1'b1), 1'b0);
    expect_regs(1'b1, 1'b1, "resynchronised again after the reset");
    // Disable while resynchronised: the inactive cycle still holds the state, the cycle after
    // has none; the next session is undecided with its rows in force again.
    drive(idle(1'b0), 1'b0);
    expect_regs(1'b1, 1'b1, "in the inactive cycle");
    drive(idle(1'b1), 1'b0);
    expect_regs(1'b0, 1'b0, "after leaving checking-active while resynchronised");
    expect_epoch(1'b0, '0, "after leaving checking-active while resynchronised");
    drive(issue_with(right_epoch), 1'b0);
    expect_in_force(right_epoch, "first issue of the next session");
    drive(issue_with(old_epoch), 1'b0);
    expect_regs(1'b1, 1'b0, "next session undecided");
    expect_force(old_epoch, 1'b1, "issue row in the next session");
    drive(idle(1'b1), 1'b0);
    expect_regs(1'b1, 1'b1, "next session resynchronised");
    expect_epoch(1'b1, old_epoch, "next session resynchronised");
  endtask

  // A monitor reset while the front end waits, as the epoch unit sees it (epochs 0 and 1): the
  // core holds 0x1020 (epoch 0) in decode after the branch redirected to 0x105C (epoch 1); at pipe_empty 0x1020 issues first, then is killed, and the target path
  // follows. Three cores: one fetching in the first issue's cycle, one whose next issue is the
  // first evidence, one whose kill comes first.
  task automatic run_directed_reset_while_waiting();
    pins_t pins;
    for (int variant = 0; variant < 3; variant++) begin
      reset_unit();
      for (int k = 0; k < 3; k++) drive(idle(1'b1), 1'b0);
      pins = issue_with(EPOCH_W'(0));
      if (variant == 0) begin
        pins.fetch = 1'b1;
        pins.fetch_epoch = EPOCH_W'(1);
      end
      drive(pins, 1'b0);
      expect_in_force(EPOCH_W'(variant == 0), "0x1020 issues");
      compare("directed: path_resync as 0x1020 issues", 32'(variant == 0), 32'(path_resync));
      if (variant == 2) begin
        // The kill of the unmarked 0x1020 alone.
        drive(complete_of(idle(1'b1), 1'b1, 1'b1), 1'b0);
        expect_force(EPOCH_W'(1), 1'b1, "0x1020 killed alone");
        pins = issue_with(EPOCH_W'(1));
      end else begin
        // 0x1020 completes with kill (marked if the fetch decided) as 0x105C issues.
        pins = complete_of(issue_with(EPOCH_W'(1)), 1'b1, variant == 1);
      end
      pins.fetch = (variant == 0);
      pins.fetch_epoch = EPOCH_W'(1);
      drive(pins, 1'b0);
      expect_force(EPOCH_W'(1), variant == 1, "0x105C issues");
      for (int k = 0; k < 10; k++) begin
        pins = complete_of(issue_with(EPOCH_W'(1)), 1'b0, 1'b1);
        pins.reg_write = 1'b1;
        pins.fetch = (variant == 0) || (k == 4);
        pins.fetch_epoch = EPOCH_W'(1);
        drive(pins, 1'b0);
        expect_force(EPOCH_W'(1), 1'b0, "the target path");
        compare("directed: no stale write on the target path", 0, 32'(stale_reg_flag));
      end
      drive(idle(1'b1), 1'b0);
      expect_epoch(1'b1, EPOCH_W'(1), "after the target path");
      compare("directed: decided after the target path", 0, 32'(dut.undecided_reg));
    end
  endtask

  // Legal random streams: comp_tracked only with a fire, comp_unmarked only on a tracked
  // completion (the same-cycle insert before the first issue), comp_wrong on every marked one,
  // rp_redirect exactly on a fire with redirect and without kill of a right-path or untracked
  // instruction (a same-cycle insert at the first issue is right-path against its working
  // epoch). quiet: the front end waits (few fetches) and resets are frequent, so that first
  // issues find no fetch since reset. Reset in operation lasts one to three cycles.
  logic [EPOCH_W-1:0] base_epoch = '0;

  task automatic run_random(int cycles_to_run, logic quiet);
    int inactive_left = 0;
    int reset_left = 0;
    for (int n = 0; n < cycles_to_run; n++) begin
      pins_t pins;
      logic reset_now;
      logic excluded;
      logic [EPOCH_W-1:0] current;
      if (inactive_left > 0) inactive_left--;
      else if (chance(quiet ? 4 : 3)) inactive_left = 1 + int'(rng_next() % 5);
      pins = idle(inactive_left == 0);
      current = ref_valid ? ref_epoch : (ref_fetch_seen ? ref_fetch_epoch : base_epoch);
      pins.issue = chance(50);
      // Mostly the epoch in force, often the next one, sometimes the one before or any.
      case (rng_next() % 10)
        0, 1, 2, 3, 4, 5: pins.decode_epoch = current;
        6, 7: pins.decode_epoch = current + 1'b1;
        8: pins.decode_epoch = current - 1'b1;
        default: pins.decode_epoch = EPOCH_W'(rng_next());
      endcase
      pins.fetch = chance(quiet ? 3 : 40);
      // Mostly the fetch side's current epoch or the one in force (a fetch that confirms a
      // resynchronised path), sometimes a new one.
      case (rng_next() % 20)
        0, 1, 2, 3, 4, 5, 6, 7: pins.fetch_epoch = ref_fetch_epoch;
        8, 9, 10, 11: pins.fetch_epoch = current;
        12, 13, 14, 15, 16: pins.fetch_epoch = current + 1'b1;
        default: pins.fetch_epoch = EPOCH_W'(rng_next());
      endcase
      pins.fire = chance(50);
      pins.kill = pins.fire && chance(30);
      pins.exec_redirect = pins.fire && chance(30);
      excluded = pins.fire && pins.exec_redirect && !pins.kill;
      if (!ref_valid) begin
        // Nothing stored yet: a fire completes the same-cycle insert, else it is an underrun.
        pins.tracked  = pins.fire && pins.issue;
        pins.unmarked = pins.tracked;
        pins.wrong    = pins.tracked && chance(30);
        if (excluded && pins.tracked)
          pins.wrong = ref_fetch_seen && (pins.decode_epoch != ref_fetch_epoch);
      end else begin
        pins.tracked  = pins.fire && chance(85);
        pins.unmarked = pins.tracked && chance(60);
        pins.wrong    = pins.tracked && (!pins.unmarked || (!excluded && chance(25)));
      end
      pins.rp_redirect = excluded && (!pins.tracked || !pins.wrong) && (ref_valid || pins.issue);
      pins.reg_write = chance(40);
      pins.dmem_valid = chance(40);
      pins.dmem_write = chance(50);
      pins.oldest_valid = chance(70);
      pins.oldest_wrong = chance(30);
      if (reset_left > 0) reset_left--;
      else if (rng_next() % (quiet ? 80 : 500) == 0) begin
        reset_left = 1 + int'(rng_next() % 3);
        base_epoch = EPOCH_W'(rng_next());
      end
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
    ref_undecided = 1'b0;
    ref_resynced = 1'b0;
    ref_fetch_seen = 1'b0;
    ref_fetch_epoch = '0;
    foreach (row_counts[row]) row_counts[row] = 0;
    rng_state = seeds[0];
    run_directed();
    run_directed_fetch();
    run_directed_undecided();
    run_directed_reset_while_waiting();
    run_directed_resynced();
    foreach (seeds[s]) begin
      rng_state = seeds[s];
      run_random(30000, 1'b0);
      run_random(30000, 1'b1);
    end
    $display("tb_epoch_check: %0d adoptions, %0d advances, %0d wraps", adoptions, advances, wraps);
    $display(
        "tb_epoch_check: first issues %0d/%0d fetch/decode, %0d wrong, %0d fetch, %0d redirect",
        fetch_adoptions, decode_adoptions, wrong_first_issues, same_cycle_fetches,
        redirecting_first);
    $display(
        "tb_epoch_check: undecided cycles by row: fetch %0d, issue %0d, kill %0d, none %0d, excluded %0d (%0d with rp_redirect, %0d without, %0d with other evidence); %0d at a first issue",
        row_counts[ROW_FETCH], row_counts[ROW_ISSUE], row_counts[ROW_KILL], row_counts[ROW_NONE],
        row_counts[ROW_EXCLUDED], excluded_with_rp, excluded_without_rp, excluded_with_evidence,
        first_issue_rows);
    $display(
        "tb_epoch_check: %0d resyncs; fetch over a lower row %0d, issue over a kill %0d; decided by a fetch %0d, by a redirect %0d; undecided left by an inactive cycle %0d, by reset %0d",
        resyncs, fetch_over_lower, issue_over_kill, decided_by_fetch, decided_by_redirect,
        undecided_left_inactive, undecided_reset);
    $display(
        "tb_epoch_check: resynchronised cycles %0d; ignored: other-epoch issues %0d, unmarked kills %0d, both %0d; decided by a fetch %0d moving the epoch, %0d not, by a redirect %0d; excluded %0d; left by an inactive cycle %0d, by reset %0d",
        resynced_cycles, resynced_issue_ignored, resynced_kill_ignored, resynced_both_ignored,
        resynced_by_fetch_moved, resynced_by_fetch_same, resynced_by_redirect, resynced_excluded,
        resynced_left_inactive, resynced_reset);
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
      $fatal(1, "coverage: first issues reached too rarely (see the counts above)");
    if (row_counts[ROW_FETCH] < 50 || row_counts[ROW_ISSUE] < 100 || row_counts[ROW_KILL] < 50 ||
        row_counts[ROW_NONE] < 100 || excluded_with_rp < 20 || excluded_without_rp < 20 ||
        excluded_with_evidence < 20 || first_issue_rows < 100 || resyncs < 100 ||
        fetch_over_lower < 20 || issue_over_kill < 20 || decided_by_redirect < 20 ||
        undecided_left_inactive < 20 || undecided_reset < 10)
      $fatal(1, "coverage: the undecided path was reached too rarely (see the counts above)");
    if (resynced_cycles < 1000 || resynced_issue_ignored < 100 || resynced_kill_ignored < 100 ||
        resynced_both_ignored < 20 || resynced_by_fetch_moved < 20 || resynced_by_fetch_same < 20 ||
        resynced_by_redirect < 20 || resynced_excluded < 50 || resynced_left_inactive < 20 ||
        resynced_reset < 10)
      $fatal(1, "coverage: the resynchronised state was reached too rarely (see the counts above)");
    $display("TEST PASSED");
    $finish;
  end

endmodule
