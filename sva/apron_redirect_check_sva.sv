// Bound checker of apron_redirect_check: redirect window with the reported redirecting
// instruction, PC sequence cases (a) to (e) against the stored static target, and the expected
// PC register, written from doc/spec.rst, "Violation classes".
`include "apron_defs.vh"

module apron_redirect_check_sva #(
    parameter integer XLEN = 32,
    parameter integer EPOCH_W = 1,
    parameter integer REDIRECT_LAT = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     check_active,
    input logic                     cap_fetch_valid,
    input logic [         XLEN-1:0] cap_fetch_pc,
    input logic [      EPOCH_W-1:0] cap_fetch_epoch,
    input logic [      EPOCH_W-1:0] mon_epoch,
    input logic                     rp_redirect,
    input logic                     cap_exec_fire,
    input logic                     cap_exec_kill,
    input logic                     cap_exec_redirect,
    input logic [         XLEN-1:0] cap_exec_target,
    input logic                     comp_valid,
    input logic                     comp_tracked,
    input logic                     comp_wrong,
    input logic                     comp_right,
    input logic [         XLEN-1:0] comp_pc,
    input logic [`APRON_KIND_W-1:0] comp_kind,
    input logic [         XLEN-1:0] comp_static_target,
    input logic                     comp_offset_is_4,
    input logic [         XLEN-1:0] ev_pc,
    input logic [             31:0] ev_instr,
    input logic                     redirect_miss_flag,
    input logic [         XLEN-1:0] miss_pc,
    input logic [             31:0] miss_instr,
    input logic                     pcseq_flag,
    input logic [         XLEN-1:0] expected_pc,
    input logic                     expected_pc_valid
);
  localparam logic [XLEN-1:0] Four = XLEN'(4);

  // The tracked right-path decision is the scoreboard's comp_right, qualified by the kill.
  wire right_retire = comp_valid && comp_right && !cap_exec_kill;
  wire right_killed = comp_valid && comp_right && cap_exec_kill;
  wire wrong_retire = comp_valid && comp_tracked && comp_wrong && !cap_exec_kill;
  wire wrong_killed = comp_valid && comp_tracked && comp_wrong && cap_exec_kill;
  wire untracked_retire = comp_valid && !comp_tracked && !cap_exec_kill;
  wire case_a = right_retire && expected_pc_valid && (comp_pc != expected_pc);
  wire case_d = right_retire && cap_exec_redirect && (comp_kind == `APRON_KIND_BRANCH ||
                                                      comp_kind == `APRON_KIND_JAL) &&
      (cap_exec_target != comp_static_target);
  wire case_e = right_retire && !cap_exec_redirect && (comp_kind == `APRON_KIND_JAL) &&
      !comp_offset_is_4;

  // ---------------------------------------------------------------- observer of the window
  // Tracks the open window from the spec's rules, to check when a miss must or must not be
  // raised.
  logic window_open;
  logic [1:0] window_age;
  logic [EPOCH_W-1:0] window_epoch;
  logic [XLEN-1:0] window_target;
  logic [XLEN-1:0] window_pc;
  logic [31:0] window_instr;
  logic never_set;

  wire [EPOCH_W-1:0] new_epoch = mon_epoch + 1'b1;
  wire old_fetch = window_open && cap_fetch_valid && (cap_fetch_epoch == window_epoch);
  wire new_fetch = rp_redirect && !old_fetch && cap_fetch_valid && (cap_fetch_epoch == new_epoch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      window_age  <= 2'd0;
      never_set   <= 1'b1;
    end else begin
      if (expected_pc_valid) never_set <= 1'b0;
      if (!check_active) begin
        window_open <= 1'b0;
      end else if (rp_redirect) begin
        window_open   <= !new_fetch;
        window_age    <= 2'd1;
        window_epoch  <= new_epoch;
        window_target <= cap_exec_target;
        window_pc     <= ev_pc;
        window_instr  <= ev_instr;
      end else if (window_open) begin
        window_open <= !old_fetch && (window_age != 2'(REDIRECT_LAT));
        window_age  <= window_age + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------- flags
  a_no_flags_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_active |-> !redirect_miss_flag && !pcseq_flag);

  a_miss_needs_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      redirect_miss_flag |-> window_open || rp_redirect);

  a_miss_wrong_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && old_fetch && (cap_fetch_pc != window_target) |-> redirect_miss_flag);

  a_miss_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && window_open && !old_fetch && (window_age == 2'(REDIRECT_LAT))
      |-> redirect_miss_flag);

  a_miss_replaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && window_open && !old_fetch && rp_redirect |-> redirect_miss_flag);

  a_miss_in_redirect_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && new_fetch && (cap_fetch_pc != cap_exec_target) |-> redirect_miss_flag);

  a_no_miss_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !rp_redirect && window_open && (old_fetch ? (cap_fetch_pc == window_target)
      : (window_age != 2'(REDIRECT_LAT))) |-> !redirect_miss_flag);

  // The reported instruction: the open window's when it fails (also when both fail), else the
  // redirecting instruction of this cycle as the retire unit reports it.
  wire old_fails = check_active && window_open &&
      (old_fetch ? (cap_fetch_pc != window_target) : ((window_age == 2'(REDIRECT_LAT)) ||
                                                      rp_redirect));
  a_miss_id_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      old_fails |-> miss_pc == window_pc && miss_instr == window_instr);

  a_miss_id_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !old_fails && new_fetch && (cap_fetch_pc != cap_exec_target)
      |-> miss_pc == ev_pc && miss_instr == ev_instr);

  a_pcseq_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active |-> pcseq_flag == (case_a || case_d || case_e || right_killed || wrong_retire));

  // ---------------------------------------------------------------- expected PC
  a_expected_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && right_retire |=> expected_pc_valid &&
      expected_pc == $past(
      cap_exec_redirect ? cap_exec_target : comp_pc + Four
  ));

  a_expected_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && right_killed |=> expected_pc_valid && expected_pc == $past(
      comp_pc + Four
  ));

  a_expected_untracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && untracked_retire |=> expected_pc_valid &&
      expected_pc == $past(
      cap_exec_redirect ? cap_exec_target : expected_pc + Four
  ));

  a_expected_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && (!comp_valid || wrong_retire || wrong_killed)
      |=> $stable(
      expected_pc_valid
  ) && (!expected_pc_valid || $stable(
      expected_pc
  )));

  a_expected_cleared_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !check_active |=> !expected_pc_valid);

  a_expected_zero_until_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      never_set && !expected_pc_valid |-> expected_pc == '0);

endmodule

bind apron_redirect_check apron_redirect_check_sva #(
    .XLEN        (XLEN),
    .EPOCH_W     (EPOCH_W),
    .REDIRECT_LAT(REDIRECT_LAT)
) u_redirect_check_sva (.*);
