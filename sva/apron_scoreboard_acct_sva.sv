// Bound checker of apron_scoreboard's slot accounting: in-flight count, completion, underrun,
// overrun, the untracked mode and the stored entries against a shadow model written from
// doc/spec.rst ("The shadow scoreboard", "Unit interfaces"). The same properties are proved
// unbounded by formal/apron_scoreboard_fv.sv; this copy checks them in every simulation.
`include "apron_defs.vh"

module apron_scoreboard_acct_sva #(
    parameter integer SB_SIZE = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         check_active,
    input logic                         cap_decode_fire,
    input logic                         cap_exec_fire,
    input logic                         cap_exec_kill,
    input logic                         cap_exec_redirect,
    input logic                         comp_valid,
    input logic                         comp_tracked,
    input logic                         comp_wrong,
    input logic                         old_valid,
    input logic                         rp_redirect,
    input logic                         raw_flag,
    input logic                         overrun_flag,
    input logic                         underrun_flag,
    input logic                         untracked_mode,
    input logic [`APRON_INFLIGHT_W-1:0] inflight_count
);

  localparam integer CntW = `APRON_INFLIGHT_W;
  localparam logic [CntW-1:0] CntZero = '0;
  localparam logic [CntW-1:0] CntOne = CntW'(1);
  localparam logic [CntW-1:0] CntMax = '1;
  localparam logic [CntW-1:0] CntFull = CntW'(SB_SIZE);
  localparam logic [3:0] StoredMax = 4'(SB_SIZE);

  // ------------------------------------------------------------------ shadow model
  // In-flight count (issued minus completed, saturating), untracked mode and stored entries at
  // the start of the capture cycle. The testbench starts in reset, which clears them.
  logic [CntW-1:0] shadow_inflight;
  logic shadow_untracked;
  logic [3:0] shadow_stored;

  wire issue = check_active && cap_decode_fire;
  wire fire = check_active && cap_exec_fire;
  // A completion applies to the oldest in-flight instruction, counting a same-cycle insert.
  wire shadow_comp = fire && (shadow_inflight != CntZero || issue);
  // More than SB_SIZE in flight at the end of the cycle, outside the untracked mode.
  wire shadow_overrun = issue && !shadow_untracked && shadow_inflight == CntFull && !shadow_comp;
  wire shadow_store = issue && !shadow_untracked && !shadow_overrun;
  // Stored entries are older than untracked ones, so they complete first.
  wire shadow_tracked = shadow_comp && (shadow_stored != 4'd0 || shadow_store);
  wire shadow_old_valid = shadow_stored != 4'd0 || (shadow_inflight == CntZero && shadow_store);

  logic [CntW-1:0] shadow_inflight_next;
  always_comb begin
    shadow_inflight_next = shadow_inflight;
    if (issue && !shadow_comp && shadow_inflight != CntMax) begin
      shadow_inflight_next = shadow_inflight + CntOne;
    end else if (!issue && shadow_comp) begin
      shadow_inflight_next = shadow_inflight - CntOne;
    end
  end

  // The scoreboard is held empty in inactive cycles and cleared by reset.
  always_ff @(posedge clk) begin
    if (!rst_n || !check_active) begin
      shadow_inflight  <= CntZero;
      shadow_untracked <= 1'b0;
      shadow_stored    <= 4'd0;
    end else begin
      shadow_inflight  <= shadow_inflight_next;
      shadow_untracked <= (shadow_untracked || shadow_overrun) && shadow_inflight_next != CntZero;
      // The scoreboard's own comp_tracked removes an entry: a wrong one shows as a bound breach.
      shadow_stored    <= shadow_stored + {3'd0, shadow_store} - {3'd0, comp_tracked};
    end
  end

  // ------------------------------------------------------------------ registered outputs
  a_inflight_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count == shadow_inflight)
  else $error("scoreboard: inflight_count %0d, expected %0d", inflight_count, shadow_inflight);

  a_untracked_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode == shadow_untracked)
  else $error("scoreboard: untracked_mode %0b, expected %0b", untracked_mode, shadow_untracked);

  a_untracked_has_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> inflight_count != CntZero)
  else $error("scoreboard: untracked mode with nothing in flight");

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_stored <= StoredMax)
  else $error("scoreboard: %0d entries stored, more than SB_SIZE %0d", shadow_stored, SB_SIZE);

  a_stored_is_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) !untracked_mode |->
      {4'd0, shadow_stored} == inflight_count)
  else $error("scoreboard: %0d stored but %0d in flight", shadow_stored, inflight_count);

  // Reset and inactive cycles hold the scoreboard empty, whatever follows.
  a_empty_after_inactive :
  assert property (@(posedge clk) !rst_n || !check_active |=>
      inflight_count == CntZero && !untracked_mode)
  else $error("scoreboard: not empty after an inactive cycle (inflight %0d)", inflight_count);

  // The untracked mode starts only with an overrun and always follows one.
  a_untracked_set_by_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_flag |=> untracked_mode)
  else $error("scoreboard: overrun did not start the untracked mode");

  a_untracked_only_by_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      untracked_mode
  ) |-> $past(
      overrun_flag
  ))
  else $error("scoreboard: untracked mode started without an overrun");

  a_untracked_clears_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |=>
      untracked_mode == (inflight_count != CntZero))
  else $error("scoreboard: untracked mode %0b with %0d in flight", untracked_mode, inflight_count);

  // ------------------------------------------------------------------ combinational flags
  a_comp_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid == shadow_comp)
  else $error("scoreboard: comp_valid %0b, expected %0b", comp_valid, shadow_comp);

  a_comp_valid_needs_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid |->
      inflight_count != CntZero || issue)
  else $error("scoreboard: completion with nothing in flight and no issue");

  a_underrun_exact :
  assert property (@(posedge clk) disable iff (!rst_n) underrun_flag == (fire &&
      inflight_count == CntZero && !issue))
  else
    $error(
        "scoreboard: underrun_flag %0b with fire %0b, issue %0b, inflight %0d",
        underrun_flag,
        fire,
        issue,
        inflight_count
    );

  a_overrun_exact :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_flag == (issue && !untracked_mode &&
      inflight_count == CntFull && !cap_exec_fire))
  else
    $error(
        "scoreboard: overrun_flag %0b with issue %0b, inflight %0d, untracked %0b",
        overrun_flag,
        issue,
        inflight_count,
        untracked_mode
    );

  a_tracked_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) comp_tracked |-> comp_valid)
  else $error("scoreboard: comp_tracked without comp_valid");

  a_tracked_exact :
  assert property (@(posedge clk) disable iff (!rst_n) comp_tracked == shadow_tracked)
  else $error("scoreboard: comp_tracked %0b, expected %0b", comp_tracked, shadow_tracked);

  a_tracked_when_stored :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid && shadow_stored != 4'd0 |->
      comp_tracked)
  else $error("scoreboard: untracked completion with %0d entries stored", shadow_stored);

  a_untracked_comp_not_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid && !comp_tracked |-> !comp_wrong)
  else $error("scoreboard: comp_wrong on an untracked completion");

  a_rp_redirect_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rp_redirect == (comp_valid &&
      cap_exec_redirect && !cap_exec_kill && !comp_wrong))
  else $error("scoreboard: rp_redirect %0b against its definition", rp_redirect);

  a_raw_needs_issue :
  assert property (@(posedge clk) disable iff (!rst_n) raw_flag |-> issue)
  else $error("scoreboard: raw_flag without an active issue");

  a_raw_paused :
  assert property (@(posedge clk) disable iff (!rst_n) raw_flag |-> !untracked_mode)
  else $error("scoreboard: raw_flag in the untracked mode");

  a_old_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) check_active |->
      old_valid == shadow_old_valid)
  else $error("scoreboard: old_valid %0b, expected %0b", old_valid, shadow_old_valid);

  a_no_flag_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !check_active |-> !comp_valid &&
      !comp_tracked && !rp_redirect && !raw_flag && !overrun_flag && !underrun_flag)
  else $error("scoreboard: a flag in an inactive cycle");

endmodule

bind apron_scoreboard apron_scoreboard_acct_sva #(.SB_SIZE(SB_SIZE)) u_scoreboard_acct_sva (.*);
