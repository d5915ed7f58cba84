// Unit test of apron_redirect_check: the redirect window, the expected PC and the retire PC
// sequence (doc/spec.rst, "Violation classes"), directed and seeded random, with a reference
// model written from the specification that predicts every flag and register each cycle. The
// bench stands in for the scoreboard (stored static target) and the retire unit (ev_pc/_instr).
`timescale 1ns / 1ps
`include "apron_defs.vh"

module tb_redirect_check #(
    parameter integer XLEN = 32,
    parameter integer EPOCH_W = 1,
    parameter integer REDIRECT_LAT = 1
);
  localparam integer WatchdogCycles = 400000;
  localparam integer RandomCycles = 25000;
  localparam logic [XLEN-1:0] Four = XLEN'(4);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------ DUT
  logic check_active;
  logic cap_fetch_valid;
  logic [XLEN-1:0] cap_fetch_pc;
  logic [EPOCH_W-1:0] cap_fetch_epoch;
  logic [EPOCH_W-1:0] mon_epoch;
  logic rp_redirect;
  logic cap_exec_fire;
  logic cap_exec_kill;
  logic cap_exec_redirect;
  logic [XLEN-1:0] cap_exec_target;
  logic comp_valid;
  logic comp_tracked;
  logic comp_wrong;
  logic comp_right;
  logic [XLEN-1:0] comp_pc;
  logic [31:0] comp_instr;  // the bench's instruction; the unit sees only what follows from it
  logic [`APRON_KIND_W-1:0] comp_kind;
  logic [XLEN-1:0] comp_static_target;
  logic comp_offset_is_4;
  logic [XLEN-1:0] ev_pc;
  logic [31:0] ev_instr;
  wire redirect_miss_flag;
  wire [XLEN-1:0] miss_pc;
  wire [31:0] miss_instr;
  wire pcseq_flag;
  wire [XLEN-1:0] expected_pc;
  wire expected_pc_valid;

  apron_redirect_check #(
      .XLEN        (XLEN),
      .EPOCH_W     (EPOCH_W),
      .REDIRECT_LAT(REDIRECT_LAT)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_active      (check_active),
      .cap_fetch_valid   (cap_fetch_valid),
      .cap_fetch_pc      (cap_fetch_pc),
      .cap_fetch_epoch   (cap_fetch_epoch),
      .mon_epoch         (mon_epoch),
      .rp_redirect       (rp_redirect),
      .cap_exec_fire     (cap_exec_fire),
      .cap_exec_kill     (cap_exec_kill),
      .cap_exec_redirect (cap_exec_redirect),
      .cap_exec_target   (cap_exec_target),
      .comp_valid        (comp_valid),
      .comp_tracked      (comp_tracked),
      .comp_wrong        (comp_wrong),
      .comp_right        (comp_right),
      .comp_pc           (comp_pc),
      .comp_kind         (comp_kind),
      .comp_static_target(comp_static_target),
      .comp_offset_is_4  (comp_offset_is_4),
      .ev_pc             (ev_pc),
      .ev_instr          (ev_instr),
      .redirect_miss_flag(redirect_miss_flag),
      .miss_pc           (miss_pc),
      .miss_instr        (miss_instr),
      .pcseq_flag        (pcseq_flag),
      .expected_pc       (expected_pc),
      .expected_pc_valid (expected_pc_valid)
  );

  // ------------------------------------------------------------------ seeded generator
  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic logic [31:0] rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic logic [XLEN-1:0] rnd_xlen();
    logic [63:0] wide;
    wide = {rnd32(), rnd32()};
    return wide[XLEN-1:0];
  endfunction

  function automatic logic [EPOCH_W-1:0] rnd_epoch();
    logic [31:0] word;
    word = rnd32();
    return word[EPOCH_W-1:0];
  endfunction

  function automatic bit chance(input integer percent);
    return (rnd32() % 100) < percent;
  endfunction

  // ------------------------------------------------------------------ instruction encodings
  // Encodings are the RISC-V base formats; the offsets follow the specification's dec_offset.
  function automatic logic [31:0] enc_branch(input logic [2:0] funct3, input logic [12:0] imm,
                                             input logic [4:0] rs1, input logic [4:0] rs2);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], `APRON_OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_jal(input logic [20:0] imm, input logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, `APRON_OPC_JAL};
  endfunction

  function automatic logic [31:0] enc_jalr(input logic [11:0] imm, input logic [4:0] rs1,
                                           input logic [4:0] rd);
    return {imm, rs1, 3'b000, rd, `APRON_OPC_JALR};
  endfunction

  function automatic logic [31:0] enc_addi(input logic [11:0] imm, input logic [4:0] rs1,
                                           input logic [4:0] rd);
    return {imm, rs1, 3'b000, rd, `APRON_OPC_OP_IMM};
  endfunction

  function automatic logic [`APRON_KIND_W-1:0] ref_kind(input logic [31:0] instr);
    logic [2:0] funct3;
    funct3 = instr[14:12];
    case (instr[6:0])
      `APRON_OPC_BRANCH:
      return (funct3 == 3'b010 || funct3 == 3'b011) ? `APRON_KIND_UNKNOWN : `APRON_KIND_BRANCH;
      `APRON_OPC_JAL: return `APRON_KIND_JAL;
      `APRON_OPC_JALR: return (funct3 == 3'b000) ? `APRON_KIND_JALR : `APRON_KIND_UNKNOWN;
      `APRON_OPC_OP_IMM: return (funct3 == 3'b000) ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN;
      default: return `APRON_KIND_UNKNOWN;
    endcase
  endfunction

  function automatic logic [20:0] ref_offset(input logic [31:0] instr);
    logic [12:0] b_imm;
    logic [20:0] j_imm;
    b_imm = {instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
    j_imm = {instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};
    case (ref_kind(
        instr
    ))
      `APRON_KIND_BRANCH: return {{8{b_imm[12]}}, b_imm};
      `APRON_KIND_JAL: return j_imm;
      default: return 21'd0;
    endcase
  endfunction

  function automatic logic [XLEN-1:0] sext_offset(input logic [20:0] offset);
    return {{(XLEN - 21) {offset[20]}}, offset};
  endfunction

  // ------------------------------------------------------------------ reference model
  // Window state: open flag, target, epoch, age (0 in the redirect cycle R) and the
  // redirecting instruction reported on a miss.
  logic ref_open;
  logic [XLEN-1:0] ref_target;
  logic [EPOCH_W-1:0] ref_epoch;
  integer ref_age;
  logic [XLEN-1:0] ref_win_pc;
  logic [31:0] ref_win_instr;
  logic ref_exp_valid;
  logic [XLEN-1:0] ref_exp_pc;
  // expected_pc is zero from reset until the first set ("zero until set").
  logic ref_never_set;
  // Monitor epoch as the epoch checker would hold it: advanced by every right-path redirect.
  logic [EPOCH_W-1:0] epoch_track;
  integer cycle_index = 0;
  integer miss_count = 0;
  integer pcseq_count = 0;
  integer double_miss_count = 0;

  logic exp_miss;
  logic [XLEN-1:0] exp_miss_pc;
  logic [31:0] exp_miss_instr;
  logic exp_pcseq;

  task automatic ref_reset();
    ref_open = 1'b0;
    ref_target = '0;
    ref_epoch = '0;
    ref_age = 0;
    ref_win_pc = '0;
    ref_win_instr = '0;
    ref_exp_valid = 1'b0;
    ref_exp_pc = '0;
    ref_never_set = 1'b1;
  endtask

  initial ref_reset();

  always @(posedge clk) begin
    logic old_live;
    logic old_takes_fetch;
    logic [EPOCH_W-1:0] new_epoch;
    logic [XLEN-1:0] new_pc;
    logic [31:0] new_instr;
    logic next_open;
    integer next_age;
    logic [XLEN-1:0] next_target;
    logic [EPOCH_W-1:0] next_epoch;
    logic [XLEN-1:0] next_win_pc;
    logic [31:0] next_win_instr;
    logic next_exp_valid;
    logic [XLEN-1:0] next_exp_pc;
    cycle_index <= cycle_index + 1;
    if (cycle_index > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
    if (!rst_n) begin
      ref_reset();
      epoch_track <= rnd_epoch();
    end else begin
      exp_miss = 1'b0;
      exp_miss_pc = '0;
      exp_miss_instr = '0;
      exp_pcseq = 1'b0;
      next_open = ref_open;
      next_age = ref_age + 1;
      next_target = ref_target;
      next_epoch = ref_epoch;
      next_win_pc = ref_win_pc;
      next_win_instr = ref_win_instr;
      next_exp_valid = ref_exp_valid;
      next_exp_pc = ref_exp_pc;
      if (check_active) begin
        // The open window: closed by the first fetch of its epoch, by its last cycle, or
        // replaced by a new right-path redirect.
        old_live = ref_open;
        old_takes_fetch = ref_open && cap_fetch_valid && (cap_fetch_epoch == ref_epoch);
        if (ref_open) begin
          if (old_takes_fetch) begin
            old_live = 1'b0;
            if (cap_fetch_pc != ref_target) exp_miss = 1'b1;
          end else if (ref_age == REDIRECT_LAT || rp_redirect) begin
            old_live = 1'b0;
            exp_miss = 1'b1;
          end
          if (exp_miss) begin
            exp_miss_pc = ref_win_pc;
            exp_miss_instr = ref_win_instr;
          end
        end
        next_open = old_live;
        if (rp_redirect) begin
          new_epoch = mon_epoch + 1'b1;
          // The redirecting instruction as the retire unit reports it in this cycle.
          new_pc = ev_pc;
          new_instr = ev_instr;
          if (cap_fetch_valid && cap_fetch_epoch == new_epoch && !old_takes_fetch) begin
            // Target fetched in the redirect cycle itself.
            next_open = 1'b0;
            if (cap_fetch_pc != cap_exec_target) begin
              if (exp_miss) begin
                // Both windows miss in one cycle; the open (older) one is reported.
                double_miss_count++;
              end else begin
                exp_miss = 1'b1;
                exp_miss_pc = new_pc;
                exp_miss_instr = new_instr;
              end
            end
          end else begin
            next_open = 1'b1;
            next_age = 1;
            next_target = cap_exec_target;
            next_epoch = new_epoch;
            next_win_pc = new_pc;
            next_win_instr = new_instr;
          end
        end
        // PC sequence.
        if (comp_valid) begin
          // The right-path cases take the scoreboard's one decision, comp_right.
          if (comp_right && !cap_exec_kill) begin
            if (ref_exp_valid && comp_pc != ref_exp_pc) exp_pcseq = 1'b1;  // (a)
            // (d) and (e) compare the entry's stored static target and offset-is-4 bit.
            if ((comp_kind == `APRON_KIND_BRANCH || comp_kind == `APRON_KIND_JAL) &&
                cap_exec_redirect && cap_exec_target != comp_static_target)
              exp_pcseq = 1'b1;  // (d)
            if (comp_kind == `APRON_KIND_JAL && !cap_exec_redirect && !comp_offset_is_4)
              exp_pcseq = 1'b1;  // (e)
            next_exp_pc = cap_exec_redirect ? cap_exec_target : comp_pc + Four;
            next_exp_valid = 1'b1;
          end else if (comp_right && cap_exec_kill) begin
            exp_pcseq = 1'b1;  // (b) skipped retire
            next_exp_pc = comp_pc + Four;
            next_exp_valid = 1'b1;
          end else if (comp_tracked && comp_wrong && !cap_exec_kill) begin
            exp_pcseq = 1'b1;  // (c) wrong-path retire; expected PC unchanged
          end else if (!comp_tracked && !cap_exec_kill) begin
            // Untracked: taken as right-path with the expected PC as its pc.
            next_exp_pc = cap_exec_redirect ? cap_exec_target : ref_exp_pc + Four;
            next_exp_valid = 1'b1;
          end
        end
      end else begin
        // Inactive: the window and the expected PC start afresh.
        next_open = 1'b0;
        next_exp_valid = 1'b0;
      end

      // Compare this cycle's outputs.
      if (redirect_miss_flag !== exp_miss)
        $fatal(
            1,
            "cycle %0d: redirect_miss_flag expected %0b got %0b",
            cycle_index,
            exp_miss,
            redirect_miss_flag
        );
      if (exp_miss && miss_pc !== exp_miss_pc)
        $fatal(1, "cycle %0d: miss_pc expected %h got %h", cycle_index, exp_miss_pc, miss_pc);
      if (exp_miss && miss_instr !== exp_miss_instr)
        $fatal(
            1, "cycle %0d: miss_instr expected %h got %h", cycle_index, exp_miss_instr, miss_instr
        );
      if (pcseq_flag !== exp_pcseq)
        $fatal(1, "cycle %0d: pcseq_flag expected %0b got %0b", cycle_index, exp_pcseq, pcseq_flag);
      if (expected_pc_valid !== ref_exp_valid)
        $fatal(
            1,
            "cycle %0d: expected_pc_valid expected %0b got %0b",
            cycle_index,
            ref_exp_valid,
            expected_pc_valid
        );
      if (ref_exp_valid && expected_pc !== ref_exp_pc)
        $fatal(
            1, "cycle %0d: expected_pc expected %h got %h", cycle_index, ref_exp_pc, expected_pc
        );
      if (ref_never_set && expected_pc !== '0)
        $fatal(
            1,
            "cycle %0d: expected_pc before the first set expected 0 got %h",
            cycle_index,
            expected_pc
        );
      if (exp_miss) miss_count++;
      if (exp_pcseq) pcseq_count++;

      ref_open = next_open;
      ref_age = next_age;
      ref_target = next_target;
      ref_epoch = next_epoch;
      ref_win_pc = next_win_pc;
      ref_win_instr = next_win_instr;
      if (next_exp_valid) ref_never_set = 1'b0;
      ref_exp_valid = next_exp_valid;
      ref_exp_pc = next_exp_pc;
      epoch_track <= (check_active && rp_redirect) ? mon_epoch + 1'b1 : mon_epoch;
    end
  end

  // ------------------------------------------------------------------ stimulus tasks
  task automatic set_idle();
    check_active = 1'b1;
    cap_fetch_valid = 1'b0;
    cap_fetch_pc = rnd_xlen();
    cap_fetch_epoch = rnd_epoch();
    mon_epoch = epoch_track;
    rp_redirect = 1'b0;
    cap_exec_fire = 1'b0;
    cap_exec_kill = 1'b0;
    cap_exec_redirect = 1'b0;
    cap_exec_target = rnd_xlen();
    comp_valid = 1'b0;
    comp_tracked = 1'b0;
    comp_wrong = 1'b0;
    comp_right = 1'b0;
    comp_pc = rnd_xlen();
    comp_instr = rnd32();
    comp_kind = 3'(rnd32());
    comp_static_target = rnd_xlen();
    comp_offset_is_4 = chance(50);
    // No completion: the retire unit reports the expected PC and instr 0.
    ev_pc = expected_pc;
    ev_instr = 32'd0;
  endtask

  // Completion of an instruction; kind, static target and offset-is-4 follow the instruction
  // as the scoreboard stores them at issue, ev_pc/_instr as the retire unit reports the
  // completion. rp_redirect is what the scoreboard reports for these pins.
  task automatic set_comp(input logic tracked, input logic wrong, input logic kill,
                          input logic redirect, input logic [XLEN-1:0] target,
                          input logic [XLEN-1:0] pc, input logic [31:0] instr);
    cap_exec_fire = 1'b1;
    comp_valid = 1'b1;
    comp_tracked = tracked;
    comp_wrong = tracked ? wrong : 1'b0;
    // The scoreboard's tracked right-path completion, kill not considered.
    comp_right = tracked && !wrong;
    cap_exec_kill = kill;
    cap_exec_redirect = redirect;
    cap_exec_target = target;
    if (tracked) begin
      comp_pc = pc;
      comp_instr = instr;
    end
    comp_kind = ref_kind(comp_instr);
    comp_static_target = comp_pc + sext_offset(ref_offset(comp_instr));
    comp_offset_is_4 = (ref_offset(comp_instr) == 21'd4);
    ev_pc = tracked ? comp_pc : expected_pc;
    ev_instr = tracked ? comp_instr : 32'd0;
    rp_redirect = redirect && !kill && (!tracked || !wrong);
  endtask

  task automatic set_fetch(input logic [EPOCH_W-1:0] epoch, input logic [XLEN-1:0] pc);
    cap_fetch_valid = 1'b1;
    cap_fetch_epoch = epoch;
    cap_fetch_pc = pc;
  endtask

  // Ends the cycle: checks the flags against the directed expectation, then moves to the
  // middle of the next cycle with idle inputs.
  task automatic finish_cycle(input logic want_miss, input logic want_pcseq, input string what);
    #1;
    if (redirect_miss_flag !== want_miss)
      $fatal(
          1,
          "cycle %0d (%s): redirect_miss_flag expected %0b got %0b",
          cycle_index,
          what,
          want_miss,
          redirect_miss_flag
      );
    if (pcseq_flag !== want_pcseq)
      $fatal(
          1,
          "cycle %0d (%s): pcseq_flag expected %0b got %0b",
          cycle_index,
          what,
          want_pcseq,
          pcseq_flag
      );
    @(negedge clk);
    set_idle();
  endtask

  task automatic check_miss_id(input logic [XLEN-1:0] want_pc, input logic [31:0] want_instr,
                               input string what);
    #1;
    if (miss_pc !== want_pc || miss_instr !== want_instr)
      $fatal(
          1,
          "cycle %0d (%s): miss_pc/miss_instr expected %h/%h got %h/%h",
          cycle_index,
          what,
          want_pc,
          want_instr,
          miss_pc,
          miss_instr
      );
  endtask

  task automatic check_expected(input logic want_valid, input logic [XLEN-1:0] want_pc,
                                input string what);
    #1;
    if (expected_pc_valid !== want_valid || (want_valid && expected_pc !== want_pc))
      $fatal(
          1,
          "cycle %0d (%s): expected_pc_valid/expected_pc expected %0b/%h got %0b/%h",
          cycle_index,
          what,
          want_valid,
          want_pc,
          expected_pc_valid,
          expected_pc
      );
  endtask

  // Clears every checker state with one inactive cycle.
  task automatic go_inactive();
    check_active = 1'b0;
    finish_cycle(1'b0, 1'b0, "inactive");
  endtask

  task automatic do_reset(input integer cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      set_idle();
    end
    rst_n = 1'b1;
  endtask

  // A retire that sets the expected PC to next_pc (a plain ADDI at pc = next_pc - 4).
  task automatic retire_plain(input logic [XLEN-1:0] pc, input logic want_pcseq, input string what);
    set_comp(1'b1, 1'b0, 1'b0, 1'b0, '0, pc, enc_addi(12'h001, 5'd1, 5'd2));
    finish_cycle(1'b0, want_pcseq, what);
  endtask

  // ------------------------------------------------------------------ directed: window
  // A redirect at R from a right-path BRANCH whose target is its static target.
  logic [XLEN-1:0] branch_pc;
  logic [31:0] branch_instr;
  logic [XLEN-1:0] branch_target;

  task automatic open_window(input string what);
    branch_pc = rnd_xlen() & ~XLEN'(3);
    branch_instr = enc_branch(3'b000, 13'h0040, 5'd3, 5'd4);  // beq +64
    branch_target = branch_pc + XLEN'(64);
    // The expected PC is set to the branch first so the redirect raises no PCSEQ.
    retire_plain(branch_pc - Four, 1'b0, {what, ": setup retire"});
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, branch_target, branch_pc, branch_instr);
  endtask

  task automatic test_window_pass();
    for (int delay = 0; delay <= REDIRECT_LAT; delay++) begin
      go_inactive();
      open_window("window pass");
      if (delay == 0) set_fetch(mon_epoch + 1'b1, branch_target);
      finish_cycle(1'b0, 1'b0, $sformatf("redirect, fetch after %0d", delay));
      for (int k = 1; k <= delay; k++) begin
        if (k == delay) set_fetch(mon_epoch, branch_target);
        finish_cycle(1'b0, 1'b0, $sformatf("window cycle %0d of %0d", k, delay));
      end
      // The closed window raises nothing later, even for a stray fetch of its epoch.
      repeat (REDIRECT_LAT + 2) begin
        set_fetch(mon_epoch, rnd_xlen());
        finish_cycle(1'b0, 1'b0, "after a closed window");
      end
    end
  endtask

  task automatic test_window_late();
    go_inactive();
    open_window("late fetch");
    finish_cycle(1'b0, 1'b0, "redirect cycle");
    for (int k = 1; k < REDIRECT_LAT; k++) finish_cycle(1'b0, 1'b0, "window open");
    check_miss_id(branch_pc, branch_instr, "late fetch");
    finish_cycle(1'b1, 1'b0, "last window cycle without fetch");
    // The target fetch one cycle late raises nothing more.
    set_fetch(mon_epoch, branch_target);
    finish_cycle(1'b0, 1'b0, "late target fetch");
    finish_cycle(1'b0, 1'b0, "after late fetch");
  endtask

  task automatic test_window_wrong_fetch();
    for (int delay = 0; delay <= REDIRECT_LAT; delay++) begin
      go_inactive();
      open_window("wrong fetch");
      if (delay == 0) begin
        set_fetch(mon_epoch + 1'b1, branch_target + Four);
        check_miss_id(branch_pc, branch_instr, "wrong fetch in R");
        finish_cycle(1'b1, 1'b0, "new-epoch fetch elsewhere in R");
      end else begin
        finish_cycle(1'b0, 1'b0, "redirect cycle");
        for (int k = 1; k <= delay; k++) begin
          if (k == delay) begin
            set_fetch(mon_epoch, branch_target ^ XLEN'(8));
            check_miss_id(branch_pc, branch_instr, "wrong fetch");
            finish_cycle(1'b1, 1'b0, "new-epoch fetch elsewhere");
          end else begin
            finish_cycle(1'b0, 1'b0, "window open");
          end
        end
      end
      // Closed by the first new-epoch fetch: no deadline miss follows.
      repeat (REDIRECT_LAT + 1) finish_cycle(1'b0, 1'b0, "after wrong fetch");
    end
  endtask

  task automatic test_window_old_epoch();
    logic [EPOCH_W-1:0] window_epoch;
    go_inactive();
    open_window("old epoch");
    window_epoch = mon_epoch + 1'b1;
    // An old-epoch fetch elsewhere in R is ignored.
    set_fetch(mon_epoch, branch_pc + Four);
    finish_cycle(1'b0, 1'b0, "old-epoch fetch in R");
    for (int k = 1; k <= REDIRECT_LAT; k++) begin
      if (k == REDIRECT_LAT) begin
        set_fetch(window_epoch, branch_target);
      end else begin
        // Every other epoch value is ignored in the window.
        set_fetch(window_epoch + EPOCH_W'(k), rnd_xlen());
        if (window_epoch + EPOCH_W'(k) == window_epoch) set_fetch(window_epoch - 1'b1, rnd_xlen());
      end
      finish_cycle(1'b0, 1'b0, "old-epoch fetches ignored");
    end
    // Other-epoch fetches until the deadline then a miss.
    go_inactive();
    open_window("old epoch to deadline");
    window_epoch = mon_epoch + 1'b1;
    set_fetch(window_epoch - 1'b1, branch_target);
    finish_cycle(1'b0, 1'b0, "old-epoch target fetch in R");
    for (int k = 1; k <= REDIRECT_LAT; k++) begin
      set_fetch(window_epoch - 1'b1, branch_target);
      if (k == REDIRECT_LAT) check_miss_id(branch_pc, branch_instr, "deadline");
      finish_cycle(k == REDIRECT_LAT, 1'b0, "old-epoch fetches to the deadline");
    end
  endtask

  task automatic test_window_new_redirect();
    logic [XLEN-1:0] first_pc;
    logic [31:0] first_instr;
    logic [XLEN-1:0] second_target;
    logic [31:0] jalr_instr;
    // A second redirect in R+1 without a fetch of the first target: the first misses.
    go_inactive();
    open_window("new redirect while open");
    first_pc = branch_pc;
    first_instr = branch_instr;
    finish_cycle(1'b0, 1'b0, "first redirect");
    // The second redirecting instruction is a JALR at the first target.
    jalr_instr = enc_jalr(12'h010, 5'd5, 5'd1);
    second_target = rnd_xlen() & ~XLEN'(3);
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, second_target, branch_target, jalr_instr);
    check_miss_id(first_pc, first_instr, "open window replaced");
    finish_cycle(1'b1, 1'b0, "new redirect while open");
    // The new window's epoch is the monitor epoch as advanced by the first redirect, plus one,
    // which is the monitor epoch from now on.
    set_fetch(mon_epoch, second_target);
    finish_cycle(1'b0, 1'b0, "second target fetched");
    repeat (REDIRECT_LAT + 1) finish_cycle(1'b0, 1'b0, "after the second window");

    // Same, but the first window closes in the cycle of the second redirect: no miss.
    go_inactive();
    open_window("new redirect as the old closes");
    finish_cycle(1'b0, 1'b0, "first redirect");
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, second_target, branch_target, jalr_instr);
    set_fetch(mon_epoch, branch_target);
    finish_cycle(1'b0, 1'b0, "new redirect, old window closes");
    for (int k = 1; k <= REDIRECT_LAT; k++) begin
      if (k == REDIRECT_LAT) check_miss_id(branch_target, jalr_instr, "second window deadline");
      finish_cycle(k == REDIRECT_LAT, 1'b0, "second window runs to its deadline");
    end
  endtask

  task automatic test_window_untracked();
    logic [XLEN-1:0] untracked_target;
    logic [XLEN-1:0] exp_before;
    go_inactive();
    exp_before = rnd_xlen() & ~XLEN'(3);
    retire_plain(exp_before - Four, 1'b0, "set the expected PC");
    untracked_target = rnd_xlen();
    // Untracked: comp_pc and comp_instr are garbage; the expected PC stands for the pc.
    set_comp(1'b0, 1'b0, 1'b0, 1'b1, untracked_target, rnd_xlen(), rnd32());
    comp_pc = rnd_xlen();
    finish_cycle(1'b0, 1'b0, "untracked redirect");
    check_expected(1'b1, untracked_target, "untracked redirect sets the expected PC");
    for (int k = 1; k <= REDIRECT_LAT; k++) begin
      if (k == REDIRECT_LAT) check_miss_id(exp_before, 32'd0, "untracked redirect miss");
      finish_cycle(k == REDIRECT_LAT, 1'b0, "untracked window to its deadline");
    end
  endtask

  task automatic test_window_inactive();
    // An inactive cycle inside the window clears it: no deadline miss, no fetch check.
    for (int gap = 1; gap <= REDIRECT_LAT; gap++) begin
      go_inactive();
      open_window("inactive clears");
      finish_cycle(1'b0, 1'b0, "redirect cycle");
      for (int k = 1; k < gap; k++) finish_cycle(1'b0, 1'b0, "window open");
      check_active = 1'b0;
      set_fetch(mon_epoch, branch_target ^ XLEN'(4));
      finish_cycle(1'b0, 1'b0, "inactive cycle with a wrong fetch");
      check_expected(1'b0, '0, "expected PC cleared by an inactive cycle");
      repeat (REDIRECT_LAT + 1) begin
        set_fetch(mon_epoch, branch_target ^ XLEN'(4));
        finish_cycle(1'b0, 1'b0, "after the cleared window");
      end
    end
  endtask

  // ------------------------------------------------------------------ directed: PC sequence
  task automatic test_pc_sequence();
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] target;
    logic [31:0] jal_instr;
    go_inactive();
    check_expected(1'b0, '0, "not set after an inactive cycle");
    // First retire: any pc, not checked; sets pc + 4.
    pc = rnd_xlen() & ~XLEN'(3);
    retire_plain(pc, 1'b0, "first retire");
    check_expected(1'b1, pc + Four, "first retire sets the expected PC");
    retire_plain(pc + Four, 1'b0, "in sequence");
    check_expected(1'b1, pc + XLEN'(8), "pc + 4");
    // (a) out of sequence, then resynchronised to its successor.
    pc = pc + XLEN'(64);
    retire_plain(pc, 1'b1, "(a) pc not the expected PC");
    check_expected(1'b1, pc + Four, "(a) resynchronised");
    retire_plain(pc + Four, 1'b0, "(a) next in sequence");
    pc = pc + XLEN'(8);
    // (b) a right-path entry killed: skipped retire, expected PC moves to its pc + 4.
    set_comp(1'b1, 1'b0, 1'b1, 1'b0, '0, pc, enc_addi(12'h005, 5'd1, 5'd1));
    finish_cycle(1'b0, 1'b1, "(b) right-path kill");
    check_expected(1'b1, pc + Four, "(b) moves to pc + 4");
    pc = pc + Four;
    // (b) with a redirect pin: the redirect is not followed.
    set_comp(1'b1, 1'b0, 1'b1, 1'b1, rnd_xlen(), pc, enc_jal(21'h000100, 5'd1));
    finish_cycle(1'b0, 1'b1, "(b) right-path kill with redirect");
    check_expected(1'b1, pc + Four, "(b) with redirect moves to pc + 4");
    pc = pc + Four;
    // (c) a wrong-path entry retired: flagged, expected PC unchanged.
    set_comp(1'b1, 1'b1, 1'b0, 1'b0, '0, pc + XLEN'(400), enc_addi(12'h005, 5'd1, 5'd1));
    finish_cycle(1'b0, 1'b1, "(c) wrong-path retire");
    check_expected(1'b1, pc, "(c) unchanged");
    // (c) with a redirect from the wrong-path entry: not followed, no window.
    set_comp(1'b1, 1'b1, 1'b0, 1'b1, rnd_xlen(), pc + XLEN'(400), enc_addi(12'h005, 5'd1, 5'd1));
    finish_cycle(1'b0, 1'b1, "(c) wrong-path redirect");
    check_expected(1'b1, pc, "(c) redirect unchanged");
    repeat (REDIRECT_LAT + 1) finish_cycle(1'b0, 1'b0, "no window from a wrong-path redirect");
    // Killed wrong-path completions: ignored.
    repeat (3) begin
      set_comp(1'b1, 1'b1, 1'b1, chance(50), rnd_xlen(), rnd_xlen(), rnd32());
      finish_cycle(1'b0, 1'b0, "killed wrong-path ignored");
      check_expected(1'b1, pc, "killed wrong-path leaves the expected PC");
    end
    // (d) BRANCH redirect to the right and to a wrong static target.
    target = pc + XLEN'(-16);
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, target, pc, enc_branch(3'b001, 13'h1FF0, 5'd1, 5'd2));
    set_fetch(mon_epoch + 1'b1, target);
    finish_cycle(1'b0, 1'b0, "BRANCH to its static target");
    check_expected(1'b1, target, "redirect sets the target");
    pc = target;
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, pc + XLEN'(36), pc, enc_branch(3'b101, 13'h0020, 5'd1, 5'd2));
    set_fetch(mon_epoch + 1'b1, pc + XLEN'(36));
    finish_cycle(1'b0, 1'b1, "(d) BRANCH to a wrong target");
    check_expected(1'b1, pc + XLEN'(36), "(d) follows the actual target");
    pc = pc + XLEN'(36);
    // (d) JAL redirect right and wrong.
    jal_instr = enc_jal(21'h1FF000, 5'd1);  // jal -4096
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, pc - XLEN'(4096), pc, jal_instr);
    set_fetch(mon_epoch + 1'b1, pc - XLEN'(4096));
    finish_cycle(1'b0, 1'b0, "JAL to its static target");
    pc = pc - XLEN'(4096);
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, pc + XLEN'(8), pc, enc_jal(21'h000800, 5'd1));
    set_fetch(mon_epoch + 1'b1, pc + XLEN'(8));
    finish_cycle(1'b0, 1'b1, "(d) JAL to a wrong target");
    pc = pc + XLEN'(8);
    // (e) JAL without redirect: fine only with offset 4.
    set_comp(1'b1, 1'b0, 1'b0, 1'b0, '0, pc, enc_jal(21'h000004, 5'd1));
    finish_cycle(1'b0, 1'b0, "JAL +4 without redirect");
    pc = pc + Four;
    set_comp(1'b1, 1'b0, 1'b0, 1'b0, '0, pc, enc_jal(21'h000010, 5'd1));
    finish_cycle(1'b0, 1'b1, "(e) JAL +16 without redirect");
    pc = pc + Four;
    // A BRANCH not taken (no redirect) is in sequence.
    set_comp(1'b1, 1'b0, 1'b0, 1'b0, '0, pc, enc_branch(3'b100, 13'h0100, 5'd1, 5'd2));
    finish_cycle(1'b0, 1'b0, "BRANCH without redirect");
    pc = pc + Four;
    // JALR: targets not checked.
    target = rnd_xlen();
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, target, pc, enc_jalr(12'h123, 5'd7, 5'd1));
    set_fetch(mon_epoch + 1'b1, target);
    finish_cycle(1'b0, 1'b0, "JALR to any target");
    check_expected(1'b1, target, "JALR target followed");
    pc = target;
    // Untracked completions: no check, expected PC advances by 4 or to the target.
    set_comp(1'b0, 1'b0, 1'b0, 1'b0, '0, rnd_xlen(), rnd32());
    finish_cycle(1'b0, 1'b0, "untracked retire");
    check_expected(1'b1, pc + Four, "untracked advances by 4");
    pc = pc + Four;
    target = rnd_xlen();
    set_comp(1'b0, 1'b0, 1'b0, 1'b1, target, rnd_xlen(), rnd32());
    set_fetch(mon_epoch + 1'b1, target);
    finish_cycle(1'b0, 1'b0, "untracked redirect");
    check_expected(1'b1, target, "untracked redirect followed");
    pc = target;
    // An underrun fire (fire without comp_valid) changes nothing.
    cap_exec_fire = 1'b1;
    cap_exec_redirect = 1'b1;
    finish_cycle(1'b0, 1'b0, "underrun fire");
    check_expected(1'b1, pc, "underrun leaves the expected PC");
    retire_plain(pc, 1'b0, "in sequence after untracked");
    // Reset clears the expected PC.
    do_reset(2);
    check_expected(1'b0, '0, "reset clears the expected PC");
    #1;
    if (expected_pc !== '0) $fatal(1, "cycle %0d: expected_pc after reset not zero", cycle_index);
  endtask

  task automatic test_first_retire_kinds();
    // First retire after arming as a JAL with a wrong static target: the sequence is not
    // checked, the static target is (choice: (d) and (e) are not sequence checks).
    go_inactive();
    set_comp(1'b1, 1'b0, 1'b0, 1'b1, XLEN'(32'h1000), XLEN'(32'h2000), enc_jal(21'h000010, 5'd1));
    finish_cycle(1'b0, 1'b1, "first retire, JAL to a wrong target");
    go_inactive();
    // First completion killed on the right path: flagged (b), and it sets the expected PC.
    set_comp(1'b1, 1'b0, 1'b1, 1'b0, '0, XLEN'(32'h3000), enc_addi(12'h0, 5'd0, 5'd0));
    finish_cycle(1'b0, 1'b1, "first completion killed");
    check_expected(1'b1, XLEN'(32'h3004), "killed first completion sets pc + 4");
    // A killed untracked completion does not advance the expected PC (choice).
    set_comp(1'b0, 1'b0, 1'b1, 1'b0, '0, rnd_xlen(), rnd32());
    finish_cycle(1'b0, 1'b0, "killed untracked");
    check_expected(1'b1, XLEN'(32'h3004), "killed untracked leaves the expected PC");
  endtask

  // ------------------------------------------------------------------ random traffic
  task automatic random_cycle();
    logic tracked;
    logic wrong;
    logic kill;
    logic redirect;
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] target;
    logic [31:0] instr;
    logic [20:0] offset;
    integer pick;
    set_idle();
    if (chance(2)) check_active = 1'b0;
    // A first issue sets the epoch; no window can be open before it.
    if (!ref_open && chance(2)) mon_epoch = rnd_epoch();
    // Fetch: new epoch, old epoch or any; target or elsewhere.
    if (chance(55)) begin
      cap_fetch_valid = 1'b1;
      pick = rnd32() % 100;
      if (pick < 50) cap_fetch_epoch = ref_open ? ref_epoch : mon_epoch + 1'b1;
      else if (pick < 80) cap_fetch_epoch = mon_epoch;
      else cap_fetch_epoch = rnd_epoch();
      cap_fetch_pc = chance(75) ? ref_target : rnd_xlen();
    end
    if (check_active && chance(55)) begin
      // Untracked and wrong-path completions only once the expected PC is set, as after a
      // real arming (the first completion is the first, right-path issue).
      tracked = !ref_exp_valid || chance(85);
      wrong = ref_exp_valid && chance(20);
      kill = wrong ? chance(70) : (ref_exp_valid ? chance(5) : 1'b0);
      redirect = chance(35);
      pc = (chance(80) && ref_exp_valid) ? ref_exp_pc : rnd_xlen();
      pick = rnd32() % 100;
      offset = 21'(rnd32()) & ~21'd1;
      if (chance(15)) offset = 21'd4;
      if (pick < 30) begin
        instr = enc_branch(chance(90) ? 3'b000 : 3'b010, offset[12:0], 5'(rnd32()), 5'(rnd32()));
      end else if (pick < 55) begin
        if (chance(30)) offset = 21'd4;
        instr = enc_jal(offset, 5'(rnd32()));
      end else if (pick < 70) begin
        instr = enc_jalr(12'(rnd32()), 5'(rnd32()), 5'(rnd32()));
      end else if (pick < 92) begin
        instr = enc_addi(12'(rnd32()), 5'(rnd32()), 5'(rnd32()));
      end else begin
        instr = rnd32() | 32'h3;
      end
      target = chance(80) ? pc + sext_offset(ref_offset(instr)) : rnd_xlen();
      // A JAL normally redirects unless its offset is 4.
      if (ref_kind(instr) == `APRON_KIND_JAL && chance(80)) redirect = (ref_offset(instr) != 21'd4);
      set_comp(tracked, wrong, kill, redirect, target, pc, instr);
      // The unit compares what it is given: a stored static target or offset bit that does not
      // follow from the instruction, and a reported identity other than comp_pc, must be used
      // as they are (no decoder or adder of the unit's own).
      if (chance(10)) comp_static_target = chance(50) ? target : rnd_xlen();
      if (chance(10)) comp_offset_is_4 = !comp_offset_is_4;
      if (chance(10)) begin
        ev_pc = rnd_xlen();
        ev_instr = rnd32();
      end
      // The window may also be closed in the redirect cycle itself.
      if (rp_redirect && chance(25)) begin
        cap_fetch_valid = 1'b1;
        cap_fetch_epoch = mon_epoch + 1'b1;
        cap_fetch_pc = chance(80) ? target : rnd_xlen();
      end
    end else if (chance(3)) begin
      cap_exec_fire = 1'b1;  // underrun, or a fire in an inactive cycle
      cap_exec_redirect = chance(50);
    end
  endtask

  task automatic random_phase(input logic [63:0] seed);
    rng_state = seed;
    for (int n = 0; n < RandomCycles; n++) begin
      random_cycle();
      if (chance(1) && chance(30)) begin
        // Monitor reset while the core runs: the pins keep moving.
        rst_n = 1'b0;
        repeat (1 + rnd32() % 3) begin
          @(negedge clk);
          random_cycle();
        end
        rst_n = 1'b1;
      end
      @(negedge clk);
    end
    set_idle();
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    set_idle();
    epoch_track = '0;
    do_reset(3);
    test_window_pass();
    test_window_late();
    test_window_wrong_fetch();
    test_window_old_epoch();
    test_window_new_redirect();
    test_window_untracked();
    test_window_inactive();
    test_pc_sequence();
    test_first_retire_kinds();
    random_phase(64'h0123_4567_89AB_CDEF);
    random_phase(64'hDEAD_BEEF_0BAD_F00D);
    random_phase(64'h5555_AAAA_3333_CCCC);
    if (miss_count < 100 || pcseq_count < 100)
      $fatal(1, "random traffic too thin: %0d misses, %0d pcseq", miss_count, pcseq_count);
    $display(
        "redirect_check XLEN=%0d EPOCH_W=%0d REDIRECT_LAT=%0d: %0d misses, %0d pcseq, %0d double",
        XLEN, EPOCH_W, REDIRECT_LAT, miss_count, pcseq_count, double_miss_count);
    $display("TEST PASSED");
    $finish;
  end
endmodule
