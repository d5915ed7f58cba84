// apron-trace redirect checker: the redirect window after each right-path redirect, the
// expected PC with the retire PC sequence rules, and the static BRANCH and JAL targets, which
// the scoreboard computed at issue.
`include "apron_defs.vh"

module apron_redirect_check #(
    parameter integer XLEN         = 32,
    parameter integer EPOCH_W      = 1,
    parameter integer REDIRECT_LAT = 1
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     check_active,
    input  wire                     cap_fetch_valid,
    input  wire [         XLEN-1:0] cap_fetch_pc,
    input  wire [      EPOCH_W-1:0] cap_fetch_epoch,
    input  wire [      EPOCH_W-1:0] mon_epoch,
    input  wire                     rp_redirect,
    input  wire                     cap_exec_fire,
    input  wire                     cap_exec_kill,
    input  wire                     cap_exec_redirect,
    input  wire [         XLEN-1:0] cap_exec_target,
    input  wire                     comp_valid,
    input  wire                     comp_tracked,
    input  wire                     comp_wrong,
    input  wire                     comp_right,
    input  wire [         XLEN-1:0] comp_pc,
    input  wire [`APRON_KIND_W-1:0] comp_kind,
    input  wire [         XLEN-1:0] comp_static_target,
    input  wire                     comp_offset_is_4,
    input  wire [         XLEN-1:0] ev_pc,
    input  wire [             31:0] ev_instr,
    output wire                     redirect_miss_flag,
    output wire [         XLEN-1:0] miss_pc,
    output wire [             31:0] miss_instr,
    output wire                     pcseq_flag,
    output wire [         XLEN-1:0] expected_pc,
    output wire                     expected_pc_valid
);

  // The window age counts the cycles since the redirect (1 .. REDIRECT_LAT); 2 bits cover 3.
  localparam integer AGE_W = 2;
  localparam [AGE_W-1:0] AGE_FIRST = 1;
  localparam [AGE_W-1:0] AGE_LAST = REDIRECT_LAT[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [EPOCH_W-1:0] EPOCH_ONE = 1;
  localparam [XLEN-1:0] PC_STEP = 4;

  // ---------------------------------------------------------------- state
  reg                win_open_reg;
  reg                win_open_next;
  reg  [  AGE_W-1:0] win_age_reg;
  reg  [  AGE_W-1:0] win_age_next;
  reg  [EPOCH_W-1:0] win_epoch_reg;
  reg  [EPOCH_W-1:0] win_epoch_next;
  reg  [   XLEN-1:0] win_target_reg;
  reg  [   XLEN-1:0] win_target_next;
  reg  [   XLEN-1:0] win_pc_reg;
  reg  [   XLEN-1:0] win_pc_next;
  reg  [       31:0] win_instr_reg;
  reg  [       31:0] win_instr_next;
  reg  [   XLEN-1:0] expected_pc_reg;
  reg  [   XLEN-1:0] expected_pc_next;
  reg                expected_pc_valid_reg;
  reg                expected_pc_valid_next;

  // ---------------------------------------------------------------- completion classes
  // comp_valid already implies an active fire; the fire pin is kept in the term so that a
  // completion is never inferred without it. The tracked right-path decision is the
  // scoreboard's comp_right, qualified here by the kill pin only.
  wire               comp_active;
  wire               untracked_retire;
  wire               right_retire;
  wire               right_killed;
  wire               wrong_retire;
  wire               redirect_active;

  assign comp_active      = check_active && cap_exec_fire && comp_valid;
  assign untracked_retire = comp_active && !comp_tracked && !cap_exec_kill;
  assign right_retire     = comp_active && comp_right && !cap_exec_kill;
  assign right_killed     = comp_active && comp_right && cap_exec_kill;
  assign wrong_retire     = comp_active && comp_tracked && comp_wrong && !cap_exec_kill;
  assign redirect_active  = check_active && rp_redirect;

  // The redirecting instruction as reported (the retire unit's ev_pc and ev_instr): an
  // untracked one has no stored pc or instr, so it is the expected PC and instr 0 (unknown).
  wire [XLEN-1:0] redirect_pc;
  wire [    31:0] redirect_instr;

  assign redirect_pc    = ev_pc;
  assign redirect_instr = ev_instr;

  // ---------------------------------------------------------------- redirect window
  // The open window (opened in an earlier cycle) is judged first; a redirect in this cycle
  // opens a new window whose first cycle is this one, so a same-cycle fetch already counts.
  wire [EPOCH_W-1:0] new_epoch;
  wire               open_hit;
  wire               open_last;
  wire               open_miss;
  wire               new_hit;
  wire               new_miss;

  assign new_epoch = mon_epoch + EPOCH_ONE;
  assign open_hit = win_open_reg && cap_fetch_valid && (cap_fetch_epoch == win_epoch_reg);
  assign open_last = win_open_reg && (win_age_reg == AGE_LAST);
  // Without a closing fetch, the window fails at its last cycle or when a new right-path
  // redirect replaces it.
  assign open_miss = open_hit ? (cap_fetch_pc != win_target_reg)
                              : (win_open_reg && (open_last || redirect_active));
  assign new_hit = redirect_active && cap_fetch_valid && (cap_fetch_epoch == new_epoch);
  assign new_miss = new_hit && (cap_fetch_pc != cap_exec_target);

  assign redirect_miss_flag = check_active && (open_miss || new_miss);
  // When both windows fail in one cycle the older redirecting instruction is reported.
  assign miss_pc = open_miss ? win_pc_reg : redirect_pc;
  assign miss_instr = open_miss ? win_instr_reg : redirect_instr;

  always @* begin
    win_open_next   = win_open_reg;
    win_age_next    = win_age_reg;
    win_epoch_next  = win_epoch_reg;
    win_target_next = win_target_reg;
    win_pc_next     = win_pc_reg;
    win_instr_next  = win_instr_reg;
    if (!check_active) begin
      win_open_next   = 1'b0;
      win_age_next    = {AGE_W{1'b0}};
      win_epoch_next  = {EPOCH_W{1'b0}};
      win_target_next = {XLEN{1'b0}};
      win_pc_next     = {XLEN{1'b0}};
      win_instr_next  = 32'd0;
    end else if (redirect_active) begin
      win_open_next   = !new_hit;
      win_age_next    = AGE_FIRST;
      win_epoch_next  = new_epoch;
      win_target_next = cap_exec_target;
      win_pc_next     = redirect_pc;
      win_instr_next  = redirect_instr;
    end else if (win_open_reg) begin
      if (open_hit || open_last) begin
        win_open_next = 1'b0;
      end else begin
        win_age_next = win_age_reg + AGE_ONE;
      end
    end
  end

  // ---------------------------------------------------------------- PC sequence
  wire is_branch;
  wire is_jal;
  wire seq_mismatch;
  wire target_mismatch;
  wire jal_not_taken;

  assign is_branch = (comp_kind == `APRON_KIND_BRANCH);
  assign is_jal = (comp_kind == `APRON_KIND_JAL);
  // A right-path retire away from the expected PC; the first retire only sets it
  assign seq_mismatch = right_retire && expected_pc_valid_reg && (comp_pc != expected_pc_reg);
  // A BRANCH or JAL redirect to a target its own offset contradicts
  assign target_mismatch = right_retire && cap_exec_redirect && (is_branch || is_jal)
                        && (cap_exec_target != comp_static_target);
  // A JAL always leaves the sequential path unless its offset is 4
  assign jal_not_taken = right_retire && !cap_exec_redirect && is_jal && !comp_offset_is_4;

  // A skipped right-path retire, and a retired wrong-path instruction
  assign pcseq_flag = seq_mismatch || right_killed || wrong_retire || target_mismatch
                   || jal_not_taken;

  always @* begin
    expected_pc_next       = expected_pc_reg;
    expected_pc_valid_next = expected_pc_valid_reg;
    if (!check_active) begin
      expected_pc_next       = {XLEN{1'b0}};
      expected_pc_valid_next = 1'b0;
    end else if (right_retire) begin
      // Resynchronise to this instruction's successor whether or not it was in sequence.
      expected_pc_next       = cap_exec_redirect ? cap_exec_target : comp_pc + PC_STEP;
      expected_pc_valid_next = 1'b1;
    end else if (untracked_retire) begin
      expected_pc_next       = cap_exec_redirect ? cap_exec_target : expected_pc_reg + PC_STEP;
      expected_pc_valid_next = 1'b1;
    end else if (right_killed) begin
      expected_pc_next       = comp_pc + PC_STEP;
      expected_pc_valid_next = 1'b1;
    end
  end

  assign expected_pc       = expected_pc_reg;
  assign expected_pc_valid = expected_pc_valid_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      win_open_reg          <= 1'b0;
      win_age_reg           <= {AGE_W{1'b0}};
      win_epoch_reg         <= {EPOCH_W{1'b0}};
      win_target_reg        <= {XLEN{1'b0}};
      win_pc_reg            <= {XLEN{1'b0}};
      win_instr_reg         <= 32'd0;
      expected_pc_reg       <= {XLEN{1'b0}};
      expected_pc_valid_reg <= 1'b0;
    end else begin
      win_open_reg          <= win_open_next;
      win_age_reg           <= win_age_next;
      win_epoch_reg         <= win_epoch_next;
      win_target_reg        <= win_target_next;
      win_pc_reg            <= win_pc_next;
      win_instr_reg         <= win_instr_next;
      expected_pc_reg       <= expected_pc_next;
      expected_pc_valid_reg <= expected_pc_valid_next;
    end
  end

endmodule
