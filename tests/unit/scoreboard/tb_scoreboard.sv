// Unit test of apron_scoreboard against the cycle-accurate reference: directed cases of the
// specification's corner rules, then random legal and illegal issue/complete streams and
// overfills through the spare slots into the gap and the fallback, with the undecided path's
// path_resync at random.
`include "apron_defs.vh"
module tb_scoreboard #(
    parameter int XLEN    = 32,
    parameter int SB_SIZE  = 2,
    parameter int SB_SPARE = 2,
    parameter int BYPASS   = 0,
    parameter int EPOCH_W = 1
);
  import scoreboard_ref_pkg::*;

  localparam int WatchdogCycles = 2_000_000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         check_active;
  logic                         cap_decode_fire;
  logic [             XLEN-1:0] cap_decode_pc;
  logic [                 31:0] cap_decode_instr;
  logic [          EPOCH_W-1:0] cap_decode_epoch;
  logic                         dec_known;
  logic [    `APRON_KIND_W-1:0] dec_kind;
  logic [                  4:0] dec_rs1;
  logic                         dec_rs1_used;
  logic [                  4:0] dec_rs2;
  logic                         dec_rs2_used;
  logic [                  4:0] dec_rd;
  logic                         dec_rd_used;
  logic [                 20:0] dec_offset;
  logic                         cap_exec_fire;
  logic                         cap_exec_kill;
  logic                         cap_exec_redirect;
  logic [          EPOCH_W-1:0] mon_epoch;
  logic                         path_resync;
  logic                         comp_valid;
  logic                         comp_tracked;
  logic [             XLEN-1:0] comp_pc;
  logic [                 31:0] comp_instr;
  logic [    `APRON_KIND_W-1:0] comp_kind;
  logic [                  4:0] comp_dst;
  logic                         comp_dst_valid;
  logic                         comp_wrong;
  logic                         comp_right;
  logic                         comp_unmarked;
  logic [             XLEN-1:0] comp_static_target;
  logic                         comp_offset_is_4;
  logic                         old_valid;
  logic [             XLEN-1:0] old_pc;
  logic [                 31:0] old_instr;
  logic                         old_wrong;
  logic                         rp_redirect;
  logic                         raw_flag;
  logic                         overrun_flag;
  logic                         underrun_flag;
  logic                         raw_paused;
  logic                         untracked_mode;
  logic [`APRON_INFLIGHT_W-1:0] inflight_count;

  apron_scoreboard #(
      .XLEN    (XLEN),
      .SB_SIZE (SB_SIZE),
      .SB_SPARE(SB_SPARE),
      .BYPASS  (BYPASS),
      .EPOCH_W (EPOCH_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_active      (check_active),
      .cap_decode_fire   (cap_decode_fire),
      .cap_decode_pc     (cap_decode_pc),
      .cap_decode_instr  (cap_decode_instr),
      .cap_decode_epoch  (cap_decode_epoch),
      .dec_known         (dec_known),
      .dec_kind          (dec_kind),
      .dec_rs1           (dec_rs1),
      .dec_rs1_used      (dec_rs1_used),
      .dec_rs2           (dec_rs2),
      .dec_rs2_used      (dec_rs2_used),
      .dec_rd            (dec_rd),
      .dec_rd_used       (dec_rd_used),
      .dec_offset        (dec_offset),
      .cap_exec_fire     (cap_exec_fire),
      .cap_exec_kill     (cap_exec_kill),
      .cap_exec_redirect (cap_exec_redirect),
      .mon_epoch         (mon_epoch),
      .path_resync       (path_resync),
      .comp_valid        (comp_valid),
      .comp_tracked      (comp_tracked),
      .comp_pc           (comp_pc),
      .comp_instr        (comp_instr),
      .comp_kind         (comp_kind),
      .comp_dst          (comp_dst),
      .comp_dst_valid    (comp_dst_valid),
      .comp_wrong        (comp_wrong),
      .comp_right        (comp_right),
      .comp_unmarked     (comp_unmarked),
      .comp_static_target(comp_static_target),
      .comp_offset_is_4  (comp_offset_is_4),
      .old_valid         (old_valid),
      .old_pc            (old_pc),
      .old_instr         (old_instr),
      .old_wrong         (old_wrong),
      .rp_redirect       (rp_redirect),
      .raw_flag          (raw_flag),
      .overrun_flag      (overrun_flag),
      .underrun_flag     (underrun_flag),
      .raw_paused        (raw_paused),
      .untracked_mode    (untracked_mode),
      .inflight_count    (inflight_count)
  );

  always #5 clk = ~clk;

  scoreboard_model model;
  logic model_known = 1'b0;
  // The monitor epoch as the epoch unit keeps it; the scoreboard takes it as an input.
  // While unset, the epoch in force is the adopted one (the latest earlier fetch's), which
  // the stimulus names relative to the decode epoch.
  logic [EPOCH_W-1:0] epoch_value = '0;
  logic epoch_valid = 1'b0;
  result_t expected;
  int cycle = 0;
  stim_t current_pins;  // the pins of the cycle being checked, for the report

  // Coverage of the rules the random streams must reach.
  int unsigned count_raw, count_overrun, count_underrun, count_untracked_comp, count_rp_redirect;
  int unsigned count_insert_comp, count_positional, count_wrong_comp, count_full_issue_comp;
  int unsigned count_spare_insert, count_spare_comp, count_spare_wrong, count_gap_start;
  int unsigned count_gap_join, count_fallback, count_behind_gap, count_gap_comp, count_younger_comp;
  int unsigned count_overrun_untracked, count_overrun_with_comp, count_pause_end;
  int unsigned count_first_old, count_first_adopted;
  int unsigned count_resync, count_resync_marks, count_resync_spare, count_resync_comp;
  int unsigned count_resync_old, count_resync_insert, count_resync_insert_comp;
  int unsigned count_unmarked_kill, count_marked_comp;

  function automatic void compare(string signal_name, logic [63:0] expected_value,
                                  logic [63:0] got_value);
    tb_util::check(cycle, signal_name, expected_value, got_value, current_pins, model.inflight,
                   model.stored.size(), model.untracked_now());
  endfunction

  function automatic logic [63:0] xlen_bits(logic [63:0] value);
    return value & ((XLEN == 64) ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff);
  endfunction

  function automatic void check_outputs(result_t want);
    compare("raw_paused", 64'(want.raw_paused), 64'(raw_paused));
    compare("untracked_mode", 64'(want.untracked_mode), 64'(untracked_mode));
    compare("inflight_count", 64'(want.inflight_count), 64'(inflight_count));
    compare("comp_valid", 64'(want.comp_valid), 64'(comp_valid));
    compare("comp_tracked", 64'(want.comp_tracked), 64'(comp_tracked));
    compare("comp_right", 64'(want.comp_right), 64'(comp_right));
    compare("comp_unmarked", 64'(want.comp_unmarked), 64'(comp_unmarked));
    compare("rp_redirect", 64'(want.rp_redirect), 64'(rp_redirect));
    compare("raw_flag", 64'(want.raw_flag), 64'(raw_flag));
    compare("overrun_flag", 64'(want.overrun_flag), 64'(overrun_flag));
    compare("underrun_flag", 64'(want.underrun_flag), 64'(underrun_flag));
    if (want.comp_valid && want.comp_tracked) begin
      compare("comp_pc", xlen_bits(want.comp.pc), 64'(comp_pc));
      compare("comp_instr", 64'(want.comp.instr), 64'(comp_instr));
      compare("comp_kind", 64'(want.comp.kind), 64'(comp_kind));
      compare("comp_dst_valid", 64'(want.comp.dst_valid), 64'(comp_dst_valid));
      if (want.comp.dst_valid) compare("comp_dst", 64'(want.comp.dst), 64'(comp_dst));
      compare("comp_wrong", 64'(want.comp.wrong), 64'(comp_wrong));
      compare("comp_static_target", xlen_bits(want.comp.static_target), 64'(comp_static_target));
      compare("comp_offset_is_4", 64'(want.comp.offset_is_4), 64'(comp_offset_is_4));
    end else if (want.comp_valid) begin
      compare("comp_wrong (untracked completion)", 0, 64'(comp_wrong));
    end
    // The oldest entry is only defined in active cycles.
    if (check_active) begin
      compare("old_valid", 64'(want.old_valid), 64'(old_valid));
      if (want.old_valid) begin
        compare("old_pc", xlen_bits(want.old.pc), 64'(old_pc));
        compare("old_instr", 64'(want.old.instr), 64'(old_instr));
        compare("old_wrong", 64'(want.old.wrong), 64'(old_wrong));
      end
    end
  endfunction

  // The value of an output a directed step names.
  function automatic logic [63:0] output_value(output_e signal);
    case (signal)
      OUT_COMP_VALID: return 64'(comp_valid);
      OUT_COMP_TRACKED: return 64'(comp_tracked);
      OUT_COMP_PC: return 64'(comp_pc);
      OUT_COMP_DST: return 64'(comp_dst);
      OUT_COMP_WRONG: return 64'(comp_wrong);
      OUT_COMP_RIGHT: return 64'(comp_right);
      OUT_COMP_UNMARKED: return 64'(comp_unmarked);
      OUT_OLD_VALID: return 64'(old_valid);
      OUT_OLD_WRONG: return 64'(old_wrong);
      OUT_RP_REDIRECT: return 64'(rp_redirect);
      OUT_RAW: return 64'(raw_flag);
      OUT_OVERRUN: return 64'(overrun_flag);
      OUT_UNDERRUN: return 64'(underrun_flag);
      OUT_RAW_PAUSED: return 64'(raw_paused);
      OUT_UNTRACKED: return 64'(untracked_mode);
      default: return 64'(inflight_count);
    endcase
  endfunction

  // Drive one capture cycle, compare every output with the reference, advance the epoch.
  task automatic cycle_apply(stim_t pins);
    @(negedge clk);
    rst_n = !pins.reset;
    // The epoch in force: the register (moved by a resync's shift) while set, else the adopted
    // epoch; relative decode epochs are taken from it while set.
    if (epoch_valid) begin
      pins.mon_epoch = 4'(epoch_value + EPOCH_W'(pins.force_shift));
      if (pins.epoch_relative) pins.decode_epoch = 4'(pins.mon_epoch + pins.epoch_offset);
    end else begin
      if (pins.epoch_relative) pins.decode_epoch = 4'(epoch_value + EPOCH_W'(pins.epoch_offset));
      pins.mon_epoch = 4'(pins.decode_epoch + pins.adopted_lead);
    end
    pins.pc = xlen_bits(pins.pc);
    check_active = pins.active;
    cap_decode_fire = pins.issue;
    cap_decode_pc = XLEN'(pins.pc);
    cap_decode_instr = pins.instr;
    cap_decode_epoch = EPOCH_W'(pins.decode_epoch);
    dec_known = pins.known;
    dec_kind = pins.kind;
    dec_rs1 = pins.rs1;
    dec_rs1_used = pins.rs1_used;
    dec_rs2 = pins.rs2;
    dec_rs2_used = pins.rs2_used;
    dec_rd = pins.rd;
    dec_rd_used = pins.rd_used;
    // dec_offset is the decoder's output in every cycle; without an issue it is don't care.
    dec_offset = pins.issue ? pins.offset : 21'(tb_util::rng_next());
    cap_exec_fire = pins.fire;
    cap_exec_kill = pins.kill;
    cap_exec_redirect = pins.redirect;
    mon_epoch = EPOCH_W'(pins.mon_epoch);
    path_resync = pins.path_resync;
    #1;
    current_pins = pins;
    if (pins.reset) begin
      model.clear();
      model_known = 1'b1;
      epoch_valid = 1'b0;
    end else begin
      if (model.stored.size() == SB_SIZE && pins.issue && pins.fire && pins.active)
        count_full_issue_comp++;
      expected = model.step(pins);
      if (model_known) check_outputs(expected);
      if (expected.raw_flag) count_raw++;
      if (expected.overrun_flag) count_overrun++;
      if (expected.underrun_flag) count_underrun++;
      if (expected.comp_valid && !expected.comp_tracked) count_untracked_comp++;
      if (expected.rp_redirect) count_rp_redirect++;
      if (expected.comp_is_insert) count_insert_comp++;
      if (expected.marked_positional) count_positional++;
      if (expected.comp_tracked && expected.comp.wrong) count_wrong_comp++;
      if (expected.spare_insert) count_spare_insert++;
      if (expected.comp_tracked && expected.comp.spare) count_spare_comp++;
      if (expected.comp_tracked && expected.comp.spare && expected.comp.wrong) count_spare_wrong++;
      if (expected.gap_start) count_gap_start++;
      if (expected.gap_join) count_gap_join++;
      if (expected.fallback_start) count_fallback++;
      if (expected.behind_gap) count_behind_gap++;
      if (expected.gap_comp) count_gap_comp++;
      if (expected.younger_comp) count_younger_comp++;
      if (expected.overrun_untracked) count_overrun_untracked++;
      if (expected.overrun_with_comp) count_overrun_with_comp++;
      if (expected.pause_ends) count_pause_end++;
      if (pins.active && pins.path_resync) count_resync++;
      if (expected.resync_marks) count_resync_marks++;
      if (expected.resync_spare) count_resync_spare++;
      if (expected.resync_comp) count_resync_comp++;
      if (expected.resync_old) count_resync_old++;
      if (expected.resync_insert) count_resync_insert++;
      if (expected.resync_insert_comp) count_resync_insert_comp++;
      if (expected.comp_unmarked && pins.kill) count_unmarked_kill++;
      if (expected.comp_tracked && !expected.comp_unmarked) count_marked_comp++;
      // The epoch rule: cleared when inactive, set at the first issue; the register takes the
      // epoch in force, + 1 on a right-path redirect.
      if (!pins.active) epoch_valid = 1'b0;
      else if (epoch_valid || pins.issue) begin
        if (!epoch_valid) begin
          if (EPOCH_W'(pins.decode_epoch) != EPOCH_W'(pins.mon_epoch)) count_first_old++;
          else count_first_adopted++;
        end
        epoch_value = EPOCH_W'(pins.mon_epoch) + EPOCH_W'(expected.rp_redirect);
        epoch_valid = 1'b1;
      end
    end
    cycle++;
  endtask

  // A random cycle: while the monitor epoch is not yet set, the adopted epoch is the decode
  // epoch or, as often, another one (a first issue fetched before the last redirect). In a few
  // active cycles a resync of the undecided path, never beside an execute fire that redirects
  // without kill (the epoch unit excludes those cycles); with the epoch set it moves the epoch
  // in force, as the table does.
  task automatic random_apply(stim_t pins);
    if (!epoch_valid && tb_util::chance(50))
      pins.adopted_lead = 4'(1 + tb_util::rng_next() % ((1 << EPOCH_W) - 1));
    if (pins.active && !(pins.fire && pins.redirect && !pins.kill) && tb_util::chance(5)) begin
      pins.path_resync = 1'b1;
      if (epoch_valid) pins.force_shift = 4'(1 + tb_util::rng_next() % ((1 << EPOCH_W) - 1));
    end
    cycle_apply(pins);
  endtask

  task automatic run_directed();
    int check_index = 0;
    directed_program::build(SB_SIZE, SB_SPARE, BYPASS);
    foreach (directed_program::steps[i]) begin
      cycle_apply(directed_program::steps[i]);
      // The hand-worked expectations of this step, on top of the reference's.
      while (check_index < directed_program::checks.size() &&
             directed_program::checks[check_index].step == i) begin
        check_t one_check = directed_program::checks[check_index];
        compare({"directed ", one_check.what}, (one_check.signal == OUT_COMP_PC) ? xlen_bits(
                one_check.value) : one_check.value, output_value(one_check.signal));
        check_index++;
      end
    end
    if (check_index != directed_program::checks.size())
      $fatal(
          1,
          "testbench: %0d directed checks were never applied",
          directed_program::checks.size() - check_index
      );
  endtask

  // Random streams. legal_percent: share of cycles that follow the tap contract (no underrun,
  // no overrun); the rest are free. Registers are drawn from a few so hazards are frequent.
  task automatic run_random(int cycles_to_run, int legal_percent, int issue_percent,
                            int fire_percent);
    int inactive_left = 0;
    for (int n = 0; n < cycles_to_run; n++) begin
      stim_t pins;
      logic legal;
      logic [2:0] kind;
      int rd, rs1, rs2;
      legal = tb_util::chance(legal_percent);
      if (inactive_left > 0) inactive_left--;
      else if (tb_util::chance(1)) inactive_left = 1 + int'(tb_util::rng_next() % 4);
      pins = tb_util::idle(inactive_left == 0);
      if (tb_util::chance(issue_percent)) begin
        kind = tb_util::chance(10) ? `APRON_KIND_UNKNOWN : 3'(tb_util::rng_next() % 7);
        rd = (kind inside {`APRON_KIND_STORE, `APRON_KIND_BRANCH, `APRON_KIND_SYSTEM, `APRON_KIND_UNKNOWN}) ? 0 :
            int'(tb_util::rng_next() % 5);
        rs1 = (kind inside {`APRON_KIND_OTHER, `APRON_KIND_LOAD, `APRON_KIND_STORE, `APRON_KIND_BRANCH, `APRON_KIND_JALR}) ?
            int'(tb_util::rng_next() % 5) : -1;
        rs2 = (kind inside {`APRON_KIND_STORE, `APRON_KIND_BRANCH} || (kind == `APRON_KIND_OTHER && tb_util::chance(
            50))) ? int'(tb_util::rng_next() % 5) : -1;
        // Mostly the monitor's epoch; sometimes another one (wrong path by epoch).
        pins = tb_util::issue_of(pins, kind, rd, rs1, rs2,
                                 tb_util::chance(25) ? 4'(tb_util::rng_next()) : 4'd0);
      end
      if (tb_util::chance(fire_percent))
        pins = tb_util::complete_of(pins, tb_util::chance(20), tb_util::chance(25));
      if (legal) begin
        if (pins.fire && model.inflight == 0 && !pins.issue) pins.fire = 1'b0;
        if (pins.issue && !pins.fire && model.inflight >= SB_SIZE) pins.issue = 1'b0;
      end
      pins.reset = (tb_util::rng_next() % 3000 == 0);
      random_apply(pins);
    end
  endtask

  // Overfills: issue past SB_SIZE into the spare slots and often past them into a gap, churn
  // near full (completions free slots that later issues take behind the gap, the gap grows
  // and shrinks, a second gap falls back), then drain to zero so the RAW pause, the gap and the
  // fallback end; RAW-prone sources, redirects and kills throughout.
  function automatic stim_t overfill_issue(stim_t base);
    return tb_util::issue_of(
        base,
        tb_util::chance(
            30
        ) ? `APRON_KIND_LOAD : `APRON_KIND_OTHER,
        int'(tb_util::rng_next() % 5),
        int'(tb_util::rng_next() % 5),
        -1,
        tb_util::chance(
            10) ? 4'd1 : 4'd0
    );
  endfunction

  task automatic run_overfill(int rounds);
    for (int r = 0; r < rounds; r++) begin
      int depth, churn;
      stim_t pins;
      depth = SB_SIZE + int'(tb_util::rng_next() % (SB_SPARE + 5));
      while (model.inflight < depth) begin
        pins = overfill_issue(tb_util::idle());
        if (tb_util::chance(15))
          pins = tb_util::complete_of(pins, tb_util::chance(20), tb_util::chance(20));
        random_apply(pins);
      end
      churn = int'(tb_util::rng_next() % 24);
      for (int k = 0; k < churn && model.inflight > 0; k++) begin
        pins = tb_util::idle();
        if (tb_util::chance(60)) pins = overfill_issue(pins);
        if (tb_util::chance(50))
          pins = tb_util::complete_of(pins, tb_util::chance(20), tb_util::chance(15));
        random_apply(pins);
      end
      while (model.inflight > 0) begin
        pins = tb_util::complete_of(tb_util::idle(), tb_util::chance(20), tb_util::chance(15));
        if (tb_util::chance(15)) pins = overfill_issue(pins);
        random_apply(pins);
      end
      // An empty cycle between overfills, sometimes an inactive one.
      random_apply(tb_util::idle(!tb_util::chance(10)));
    end
  endtask

  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: the test did not finish by cycle %0d", cycle);
  end

  initial begin
    static int seeds[4] = '{32'hace1_0001, 32'h1357_9bdf, 32'h2468_ace0, 32'h0c0f_fee0};
    stim_t reset_pins;
    model = new(SB_SIZE, SB_SPARE, BYPASS, EPOCH_W);
    tb_util::rng_state = seeds[0];
    $display("tb_scoreboard: XLEN=%0d SB_SIZE=%0d SB_SPARE=%0d BYPASS=%0d EPOCH_W=%0d", XLEN,
             SB_SIZE, SB_SPARE, BYPASS, EPOCH_W);
    run_directed();
    reset_pins = tb_util::idle(1'b0);
    reset_pins.reset = 1'b1;
    foreach (seeds[s]) begin
      tb_util::rng_state = seeds[s];
      cycle_apply(reset_pins);
      run_random(20000, 97, 55, 50);  // core-like: full, drain, redirect
      run_random(10000, 60, 60, 40);  // overruns and underruns
      run_random(10000, 100, 80, 30);  // full most of the time
      run_random(10000, 100, 30, 70);  // mostly empty: same-cycle completions
      run_overfill(150);  // spare slots, the gap, the fallback, the end of the RAW pause
    end
    $display(
        "tb_scoreboard: raw %0d, overrun %0d, underrun %0d, untracked completions %0d, rp_redirect %0d, same-cycle completions %0d, positional marks %0d, wrong completions %0d, full issue+complete %0d",
        count_raw, count_overrun, count_underrun, count_untracked_comp, count_rp_redirect,
        count_insert_comp, count_positional, count_wrong_comp, count_full_issue_comp);
    $display(
        "tb_scoreboard: spare-slot inserts %0d, spare-slot completions %0d (wrong-path %0d), overruns while untracked %0d, overruns with a completion %0d, RAW pause ends %0d",
        count_spare_insert, count_spare_comp, count_spare_wrong, count_overrun_untracked,
        count_overrun_with_comp, count_pause_end);
    $display(
        "tb_scoreboard: first issues in the adopted epoch %0d, in an older epoch (wrong-path) %0d",
        count_first_adopted, count_first_old);
    $display(
        "tb_scoreboard: resyncs %0d, marking stored entries %0d (spare slots %0d), the completing one %0d, the oldest %0d; beside a stored insert %0d, a completing insert %0d; unmarked killed completions %0d, marked completions %0d",
        count_resync, count_resync_marks, count_resync_spare, count_resync_comp, count_resync_old,
        count_resync_insert, count_resync_insert_comp, count_unmarked_kill, count_marked_comp);
    $display(
        "tb_scoreboard: gaps started %0d, joined %0d, fallbacks %0d, stored behind a gap %0d, gap completions %0d, completions behind a gap %0d",
        count_gap_start, count_gap_join, count_fallback, count_behind_gap, count_gap_comp,
        count_younger_comp);
    if (count_raw < 50 || count_overrun < 50 || count_underrun < 50 || count_untracked_comp < 50 ||
        count_rp_redirect < 100 || count_insert_comp < 50 || count_positional < 50 ||
        count_wrong_comp < 100 || count_full_issue_comp < 50 || count_gap_start < 50 ||
        count_gap_join < 50 || count_fallback < 20 || count_behind_gap < 50 ||
        count_gap_comp < 100 || count_younger_comp < 50 ||
        count_overrun_untracked < 50 || count_overrun_with_comp < 50 || count_pause_end < 100 ||
        count_first_adopted < 50 || count_first_old < 50 || count_resync_marks < 100 ||
        count_resync_comp < 50 || count_resync_old < 50 || count_resync_insert < 50 ||
        count_resync_insert_comp < 20 || count_unmarked_kill < 100 || count_marked_comp < 100 ||
        (SB_SPARE > 0 && (count_spare_insert < 100 || count_spare_comp < 100 ||
                          count_spare_wrong < 10 || count_resync_spare < 10)))
      $fatal(1, "coverage: a rule was reached too rarely (see the counts above)");
    $display("TEST PASSED");
    $finish;
  end

endmodule
