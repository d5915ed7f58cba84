// Unit test of apron_retire (combinational): the register-write test, every ORPHAN and LOST_WB
// case (stored UNKNOWN entries included) and every retire-event field, exhaustively over the
// control pins, then on seeded random data, against a reference written from the block
// specification ("Violation classes", "Unit interfaces"); comp_right is derived as the scoreboard
// defines it. The unit holds no state, so reset in operation does not apply.
`timescale 1ns / 1ps
`include "apron_defs.vh"

module tb_retire #(
    parameter integer XLEN = 32
);
  localparam integer WatchdogCycles = 200000;
  localparam integer RandomCases = 50000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic check_active;
  logic cap_exec_fire;
  logic cap_exec_kill;
  logic cap_exec_redirect;
  logic cap_wb_en;
  logic [4:0] cap_wb_rd;
  logic [XLEN-1:0] cap_wb_data;
  logic comp_valid;
  logic comp_tracked;
  logic comp_wrong;  // the bench's wrong-path bit, from which it derives comp_right
  // The scoreboard's one decision: a tracked completion whose wrong-path bit is 0.
  wire comp_right = comp_valid && comp_tracked && !comp_wrong;
  logic [XLEN-1:0] comp_pc;
  logic [31:0] comp_instr;
  logic [4:0] comp_dst;
  logic comp_dst_valid;
  logic [`APRON_KIND_W-1:0] comp_kind;
  logic [XLEN-1:0] expected_pc;
  wire reg_write;
  wire orphan_flag;
  wire lost_wb_flag;
  wire ev_valid;
  wire ev_killed;
  wire [XLEN-1:0] ev_pc;
  wire [31:0] ev_instr;
  wire ev_wb;
  wire [XLEN-1:0] ev_wb_data;
  wire ev_redirect;
  wire ev_untracked;
  wire retire_inc;

  apron_retire #(
      .XLEN(XLEN)
  ) dut (
      .check_active     (check_active),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .cap_wb_en        (cap_wb_en),
      .cap_wb_rd        (cap_wb_rd),
      .cap_wb_data      (cap_wb_data),
      .comp_valid       (comp_valid),
      .comp_tracked     (comp_tracked),
      .comp_right       (comp_right),
      .comp_pc          (comp_pc),
      .comp_instr       (comp_instr),
      .comp_dst         (comp_dst),
      .comp_dst_valid   (comp_dst_valid),
      .comp_kind        (comp_kind),
      .expected_pc      (expected_pc),
      .reg_write        (reg_write),
      .orphan_flag      (orphan_flag),
      .lost_wb_flag     (lost_wb_flag),
      .ev_valid         (ev_valid),
      .ev_killed        (ev_killed),
      .ev_pc            (ev_pc),
      .ev_instr         (ev_instr),
      .ev_wb            (ev_wb),
      .ev_wb_data       (ev_wb_data),
      .ev_redirect      (ev_redirect),
      .ev_untracked     (ev_untracked),
      .retire_inc       (retire_inc)
  );

  // ------------------------------------------------------------------ seeded generator
  logic [63:0] rng_state = 64'h2545_F491_4F6C_DD1D;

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

  function automatic bit chance(input integer percent);
    return (rnd32() % 100) < percent;
  endfunction

  integer case_count = 0;
  integer orphan_count = 0;
  integer lost_wb_count = 0;
  // Writes that a stored UNKNOWN completion accepts and a decoded kind would leave orphan.
  integer unknown_accept_count = 0;
  integer cycle_index = 0;

  always @(posedge clk) begin
    cycle_index <= cycle_index + 1;
    if (cycle_index > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
  end

  // ------------------------------------------------------------------ reference and compare
  // The scoreboard raises comp_tracked only with comp_valid; a cycle with comp_tracked and no
  // comp_valid is outside that contract, so the reported identity is not compared there.
  // The other event fields are compared only with ev_valid (the packer ignores them
  // otherwise); reg_write, the flags, ev_valid, ev_wb, ev_wb_data and retire_inc in every case.
  task automatic check_case(input string what);
    logic want_valid;
    logic want_orphan;
    logic want_lost_wb;
    logic write;
    logic tracked;
    logic undecoded;
    logic [XLEN-1:0] want_pc;
    logic [31:0] want_instr;
    #1;
    write = cap_wb_en && (cap_wb_rd != 5'd0);
    tracked = comp_valid && comp_tracked;
    // A stored UNKNOWN entry has no decoded destination: any write in its completion is
    // accepted, as for an untracked completion. LOST_WB does not look at the kind.
    undecoded = comp_kind == `APRON_KIND_UNKNOWN;
    want_valid = check_active && comp_valid;
    want_orphan = check_active && write &&
        (!comp_valid || (comp_tracked && !undecoded && (!comp_dst_valid || comp_dst != cap_wb_rd)));
    want_lost_wb = check_active && comp_right && comp_dst_valid && !cap_exec_kill && !write;
    want_pc = tracked ? comp_pc : expected_pc;
    want_instr = tracked ? comp_instr : 32'd0;
    if (reg_write !== write)
      $fatal(
          1, "case %0d (%s): reg_write expected %0b got %0b", case_count, what, write, reg_write
      );
    if (orphan_flag !== want_orphan)
      $fatal(
          1,
          "case %0d (%s): orphan_flag expected %0b got %0b",
          case_count,
          what,
          want_orphan,
          orphan_flag
      );
    if (lost_wb_flag !== want_lost_wb)
      $fatal(
          1,
          "case %0d (%s): lost_wb_flag expected %0b got %0b",
          case_count,
          what,
          want_lost_wb,
          lost_wb_flag
      );
    if (want_orphan && want_lost_wb)
      $fatal(1, "case %0d (%s): reference error, ORPHAN and LOST_WB together", case_count, what);
    if (ev_valid !== want_valid)
      $fatal(
          1, "case %0d (%s): ev_valid expected %0b got %0b", case_count, what, want_valid, ev_valid
      );
    if (retire_inc !== (want_valid && !cap_exec_kill))
      $fatal(
          1,
          "case %0d (%s): retire_inc expected %0b got %0b",
          case_count,
          what,
          want_valid && !cap_exec_kill,
          retire_inc
      );
    if (ev_wb !== write)
      $fatal(1, "case %0d (%s): ev_wb expected %0b got %0b", case_count, what, write, ev_wb);
    if (ev_wb_data !== (write ? cap_wb_data : '0))
      $fatal(
          1,
          "case %0d (%s): ev_wb_data expected %h got %h",
          case_count,
          what,
          write ? cap_wb_data : '0,
          ev_wb_data
      );
    // The reported identity feeds the offender of ORPHAN, PCSEQ, LOST_WB and the redirect
    // window in every cycle, with or without a completion.
    if (comp_valid || !comp_tracked) begin
      if (ev_pc !== want_pc)
        $fatal(1, "case %0d (%s): ev_pc expected %h got %h", case_count, what, want_pc, ev_pc);
      if (ev_instr !== want_instr)
        $fatal(
            1, "case %0d (%s): ev_instr expected %h got %h", case_count, what, want_instr, ev_instr
        );
    end
    if (want_valid) begin
      if (ev_killed !== cap_exec_kill)
        $fatal(
            1,
            "case %0d (%s): ev_killed expected %0b got %0b",
            case_count,
            what,
            cap_exec_kill,
            ev_killed
        );
      if (ev_redirect !== (cap_exec_redirect && !cap_exec_kill))
        $fatal(
            1,
            "case %0d (%s): ev_redirect expected %0b got %0b",
            case_count,
            what,
            cap_exec_redirect && !cap_exec_kill,
            ev_redirect
        );
      if (ev_untracked !== !comp_tracked)
        $fatal(
            1,
            "case %0d (%s): ev_untracked expected %0b got %0b",
            case_count,
            what,
            !comp_tracked,
            ev_untracked
        );
    end
    if (want_orphan) orphan_count++;
    if (want_lost_wb) lost_wb_count++;
    if (check_active && write && comp_valid && comp_tracked && undecoded &&
        (!comp_dst_valid || comp_dst != cap_wb_rd))
      unknown_accept_count++;
    case_count++;
    @(negedge clk);
  endtask

  task automatic randomize_data();
    cap_wb_data = rnd_xlen();
    comp_pc = rnd_xlen();
    comp_instr = rnd32();
    expected_pc = rnd_xlen();
    comp_dst = 5'(rnd32());
    // Mostly decoded kinds, an UNKNOWN entry now and then.
    comp_kind = chance(25) ? `APRON_KIND_UNKNOWN : `APRON_KIND_W'(rnd32() % 7);
  endtask

  // ------------------------------------------------------------------ directed
  // Every control combination, comp_valid only with an active fire as the scoreboard gives
  // it. wb_rd is x0, the entry's destination, or another register.
  task automatic exhaustive();
    for (int bits = 0; bits < 1024; bits++) begin
      for (int rd_choice = 0; rd_choice < 3; rd_choice++) begin
        randomize_data();
        check_active = bits[0];
        cap_exec_fire = bits[1];
        comp_valid = bits[2] && bits[0] && bits[1];
        comp_tracked = bits[3];
        comp_dst_valid = bits[4];
        cap_exec_kill = bits[5];
        cap_exec_redirect = bits[6];
        cap_wb_en = bits[7];
        comp_wrong = bits[8];
        comp_kind = bits[9] ? `APRON_KIND_UNKNOWN : `APRON_KIND_W'(rnd32() % 7);
        if (comp_dst == 5'd0) comp_dst = 5'd9;
        case (rd_choice)
          0: cap_wb_rd = 5'd0;
          1: cap_wb_rd = comp_dst;
          default: cap_wb_rd = comp_dst ^ 5'(1 + rnd32() % 31);
        endcase
        check_case($sformatf("control %03h rd choice %0d", bits, rd_choice));
      end
    end
  endtask

  localparam logic [`APRON_KIND_W-1:0] known_kinds[7] = '{
      `APRON_KIND_OTHER,
      `APRON_KIND_LOAD,
      `APRON_KIND_STORE,
      `APRON_KIND_BRANCH,
      `APRON_KIND_JAL,
      `APRON_KIND_JALR,
      `APRON_KIND_SYSTEM
  };

  // The ORPHAN cases one by one, each with its expected flag written out.
  task automatic orphan_cases();
    randomize_data();
    check_active = 1'b1;
    comp_wrong = 1'b0;
    cap_exec_kill = 1'b0;
    cap_exec_redirect = 1'b0;
    comp_dst = 5'd7;
    comp_kind = `APRON_KIND_OTHER;
    // Writeback with no completion.
    {cap_exec_fire, comp_valid, comp_tracked, comp_dst_valid} = 4'b0000;
    {cap_wb_en, cap_wb_rd} = {1'b1, 5'd7};
    #1 if (orphan_flag !== 1'b1) $fatal(1, "orphan: writeback with no completion not flagged");
    check_case("no completion");
    // Writeback with an underrun fire.
    {cap_exec_fire, comp_valid} = 2'b10;
    #1 if (orphan_flag !== 1'b1) $fatal(1, "orphan: writeback with an underrun not flagged");
    check_case("underrun");
    // Stored entry without destination.
    {cap_exec_fire, comp_valid, comp_tracked, comp_dst_valid} = 4'b1110;
    #1 if (orphan_flag !== 1'b1) $fatal(1, "orphan: entry without destination not flagged");
    check_case("no destination");
    // Stored entry with another destination: ORPHAN, and its own write is not LOST_WB.
    {comp_dst_valid, cap_wb_rd} = {1'b1, 5'd8};
    #1
      if (orphan_flag !== 1'b1 || lost_wb_flag !== 1'b0)
        $fatal(1, "orphan: other destination not flagged, or flagged as lost writeback");
    check_case("other destination");
    // Matching destination: fine, killed or not.
    cap_wb_rd = 5'd7;
    #1 if (orphan_flag !== 1'b0) $fatal(1, "orphan: matching destination flagged");
    check_case("matching destination");
    // Untracked completion: accepted whatever rd.
    {comp_tracked, comp_dst_valid, cap_wb_rd} = {1'b0, 1'b0, 5'd30};
    #1 if (orphan_flag !== 1'b0) $fatal(1, "orphan: untracked completion flagged");
    check_case("untracked");
    // Stored UNKNOWN entry (a CSR read, an M-extension result): no decoded destination, so its
    // write is accepted whatever rd, killed or not.
    {comp_tracked, comp_dst_valid, comp_kind, cap_wb_rd} = {1'b1, 1'b0, `APRON_KIND_UNKNOWN, 5'd5};
    #1 if (orphan_flag !== 1'b0) $fatal(1, "orphan: write of a stored UNKNOWN entry flagged");
    check_case("unknown, write");
    cap_exec_kill = 1'b1;
    #1 if (orphan_flag !== 1'b0) $fatal(1, "orphan: write of a killed UNKNOWN entry flagged");
    check_case("unknown, killed, write");
    cap_exec_kill = 1'b0;
    // The same write with no completion, or with an underrun fire, is still an orphan: the
    // acceptance belongs to the completion cycle of the entry.
    {cap_exec_fire, comp_valid, comp_tracked} = 3'b000;
    #1 if (orphan_flag !== 1'b1) $fatal(1, "orphan: write without the UNKNOWN completion accepted");
    check_case("unknown kind, no completion");
    {cap_exec_fire, comp_valid, comp_tracked} = 3'b111;
    // A known entry with no destination (a store, a branch) writing a register: still ORPHAN.
    foreach (known_kinds[k]) begin
      comp_kind = known_kinds[k];
      #1
      if (orphan_flag !== 1'b1)
        $fatal(1, "orphan: known kind %0d without destination accepted", comp_kind);
      check_case("known kind, no destination");
    end
    // Back to the untracked completion for the cases below.
    {comp_tracked, comp_kind, cap_wb_rd}   = {1'b0, `APRON_KIND_OTHER, 5'd30};
    // x0 writes are never register writes.
    {cap_exec_fire, comp_valid, cap_wb_rd} = {1'b0, 1'b0, 5'd0};
    #1
      if (orphan_flag !== 1'b0 || ev_valid !== 1'b0 || reg_write !== 1'b0)
        $fatal(1, "orphan: x0 write flagged");
    check_case("x0");
    // Inactive cycle: nothing, but reg_write is not gated by the active cycle.
    {check_active, cap_wb_rd} = {1'b0, 5'd3};
    #1
      if (orphan_flag !== 1'b0 || reg_write !== 1'b1)
        $fatal(1, "orphan: inactive cycle flagged, or reg_write gated");
    check_case("inactive");
  endtask

  // The LOST_WB cases one by one: a stored right-path entry with a destination completing
  // without kill and without a register write.
  task automatic lost_wb_cases();
    randomize_data();
    check_active = 1'b1;
    comp_dst = 5'd12;
    comp_kind = `APRON_KIND_OTHER;
    {cap_exec_fire, comp_valid, comp_tracked, comp_wrong, comp_dst_valid} = 5'b11101;
    {cap_exec_kill, cap_exec_redirect} = 2'b00;
    {cap_wb_en, cap_wb_rd} = {1'b0, 5'd12};
    #1
      if (lost_wb_flag !== 1'b1 || ev_pc !== comp_pc || ev_instr !== comp_instr)
        $fatal(1, "lost_wb: no writeback not flagged, or the entry not reported");
    check_case("no writeback");
    // A writeback to x0 is no register write: still lost.
    {cap_wb_en, cap_wb_rd} = {1'b1, 5'd0};
    #1 if (lost_wb_flag !== 1'b1) $fatal(1, "lost_wb: x0 writeback taken as the entry's write");
    check_case("x0 writeback");
    // The entry's write: not lost.
    cap_wb_rd = 5'd12;
    #1 if (lost_wb_flag !== 1'b0 || orphan_flag !== 1'b0) $fatal(1, "lost_wb: own write flagged");
    check_case("own write");
    // Redirecting completion without write: lost just the same.
    {cap_wb_en, cap_exec_redirect} = 2'b01;
    #1 if (lost_wb_flag !== 1'b1) $fatal(1, "lost_wb: redirecting completion not flagged");
    check_case("redirect, no write");
    // Killed, wrong-path, untracked, without destination, inactive: not checked.
    cap_exec_kill = 1'b1;
    #1 if (lost_wb_flag !== 1'b0) $fatal(1, "lost_wb: killed completion flagged");
    check_case("killed");
    {cap_exec_kill, comp_wrong} = 2'b01;
    #1 if (lost_wb_flag !== 1'b0) $fatal(1, "lost_wb: wrong-path completion flagged");
    check_case("wrong path");
    {comp_wrong, comp_tracked} = 2'b00;
    #1
      if (lost_wb_flag !== 1'b0 || ev_pc !== expected_pc || ev_instr !== 32'd0)
        $fatal(1, "lost_wb: untracked completion flagged, or not reported as the expected PC");
    check_case("untracked");
    {comp_tracked, comp_dst_valid} = 2'b10;
    #1 if (lost_wb_flag !== 1'b0) $fatal(1, "lost_wb: entry without destination flagged");
    check_case("no destination");
    {comp_dst_valid, check_active} = 2'b10;
    #1 if (lost_wb_flag !== 1'b0) $fatal(1, "lost_wb: inactive cycle flagged");
    check_case("inactive");
    // A stored UNKNOWN entry has no decoded destination: it owes no write and is never lost.
    {check_active, comp_tracked, comp_dst_valid, comp_kind} = {3'b110, `APRON_KIND_UNKNOWN};
    {cap_wb_en, cap_wb_rd} = {1'b0, 5'd12};
    #1
      if (lost_wb_flag !== 1'b0 || orphan_flag !== 1'b0)
        $fatal(1, "lost_wb: UNKNOWN entry without a write flagged");
    check_case("unknown, no write");
    comp_kind = `APRON_KIND_OTHER;
    // No completion at all: the reported identity is the expected PC and instr 0.
    {check_active, cap_exec_fire, comp_valid, comp_tracked} = 4'b1000;
    #1
      if (lost_wb_flag !== 1'b0 || ev_pc !== expected_pc || ev_instr !== 32'd0)
        $fatal(1, "lost_wb: no completion flagged, or not reported as the expected PC");
    check_case("no completion");
  endtask

  // ------------------------------------------------------------------ random
  task automatic random_phase(input logic [63:0] seed);
    rng_state = seed;
    for (int n = 0; n < RandomCases; n++) begin
      randomize_data();
      check_active = chance(90);
      cap_exec_fire = chance(60);
      comp_valid = check_active && cap_exec_fire && chance(90);
      // Outside the scoreboard's contract now and then: tracked without comp_valid.
      comp_tracked = chance(80) && (comp_valid || chance(10));
      comp_wrong = comp_tracked && chance(25);
      comp_dst_valid = chance(70);
      cap_exec_kill = chance(25);
      cap_exec_redirect = chance(30);
      cap_wb_en = chance(60);
      cap_wb_rd = chance(60) ? comp_dst : 5'(rnd32());
      check_case("random");
    end
  endtask

  initial begin
    @(negedge clk);
    exhaustive();
    orphan_cases();
    lost_wb_cases();
    random_phase(64'h0F1E_2D3C_4B5A_6978);
    random_phase(64'h1357_9BDF_2468_ACE0);
    if (orphan_count < 1000 || lost_wb_count < 1000 || unknown_accept_count < 1000)
      $fatal(
          1,
          "too few cases: %0d orphan, %0d lost writeback, %0d UNKNOWN writes accepted",
          orphan_count,
          lost_wb_count,
          unknown_accept_count
      );
    $display("retire XLEN=%0d: %0d cases, %0d orphan, %0d lost writeback, %0d UNKNOWN accepted",
             XLEN, case_count, orphan_count, lost_wb_count, unknown_accept_count);
    $display("TEST PASSED");
    $finish;
  end
endmodule
