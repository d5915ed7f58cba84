// Bound checker of apron_scoreboard's slot accounting (in-flight count, spare slots, the gap,
// the fallback, completion order, underrun, overrun, the RAW pause) and of path_resync's
// wrong-path marking and comp_unmarked at its ports, against a shadow model written from the
// specification ("The shadow scoreboard", "Arming", "Unit interfaces"). The scoreboard's formal
// harness proves the same properties unbounded; this copy checks them in every simulation.
`include "apron_defs.vh"

module apron_scoreboard_props_sva #(
    parameter integer SB_SIZE  = 2,
    parameter integer SB_SPARE = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         check_active,
    input logic                         cap_decode_fire,
    input logic                         cap_exec_fire,
    input logic                         cap_exec_kill,
    input logic                         cap_exec_redirect,
    input logic                         path_resync,
    input logic                         comp_valid,
    input logic                         comp_tracked,
    input logic                         comp_wrong,
    input logic                         comp_unmarked,
    input logic                         comp_right,
    input logic                         old_valid,
    input logic                         old_wrong,
    input logic                         rp_redirect,
    input logic                         raw_flag,
    input logic                         overrun_flag,
    input logic                         underrun_flag,
    input logic                         raw_paused,
    input logic                         untracked_mode,
    input logic [`APRON_INFLIGHT_W-1:0] inflight_count
);

  localparam integer CntW = `APRON_INFLIGHT_W;
  localparam logic [CntW-1:0] CntZero = '0;
  localparam logic [CntW-1:0] CntOne = CntW'(1);
  localparam logic [CntW-1:0] CntMax = '1;
  localparam logic [CntW-1:0] CntSize = CntW'(SB_SIZE);
  localparam logic [CntW-1:0] CntSlots = CntW'(SB_SIZE + SB_SPARE);
  localparam logic [4:0] StoredSize = 5'(SB_SIZE);
  localparam logic [4:0] StoredMax = 5'(SB_SIZE + SB_SPARE);

  // ------------------------------------------------------------------ shadow model
  // In-flight count (issued minus completed, saturating), RAW pause, the gap (untracked
  // instructions in flight) with the stored entries older than it, the fallback and the stored
  // entries, at the start of the capture cycle. The testbench starts in reset, which clears them.
  logic [CntW-1:0] shadow_inflight;
  logic shadow_paused;
  logic [CntW-1:0] shadow_gap;
  logic [4:0] shadow_ahead;
  logic shadow_fallback;
  logic [4:0] shadow_stored;
  // The oldest stored entries known to be wrong-path since a path_resync cycle: a resync marks
  // every entry that stays stored (not the cycle's issue), and entries leave from the oldest.
  logic [4:0] shadow_marked;

  wire issue = check_active && cap_decode_fire;
  wire fire = check_active && cap_exec_fire;
  // A completion applies to the oldest in-flight instruction, counting a same-cycle insert: the
  // stored entries older than the gap, the gap, the younger stored entries, the fallback's.
  wire shadow_comp = fire && (shadow_inflight != CntZero || issue);
  wire stored_first = (shadow_gap != CntZero) ? (shadow_ahead != 5'd0) : (shadow_stored != 5'd0);
  wire comp_stored = shadow_comp && shadow_inflight != CntZero && stored_first;
  wire comp_gap = shadow_comp && !comp_stored && shadow_gap != CntZero;
  logic [CntW-1:0] shadow_inflight_next;
  always_comb begin
    shadow_inflight_next = shadow_inflight;
    if (issue && !shadow_comp && shadow_inflight != CntMax) begin
      shadow_inflight_next = shadow_inflight + CntOne;
    end else if (!issue && shadow_comp) begin
      shadow_inflight_next = shadow_inflight - CntOne;
    end
  end
  // Overrun: an issue that leaves more than SB_SIZE in flight at the end of the cycle.
  wire shadow_overrun = issue && (shadow_inflight_next > CntSize);
  // The issue is judged against the scoreboard as the completion leaves it.
  wire [4:0] stored_after = shadow_stored - 5'(comp_stored);
  wire [CntW-1:0] gap_after = shadow_gap - CntW'(comp_gap);
  wire [4:0] ahead_after = (gap_after == CntZero) ? 5'd0 : shadow_ahead - 5'(comp_stored);
  wire full_after = stored_after == StoredMax;
  // An issue at the saturated count is counted neither in flight nor in the gap (it may still
  // start the fallback).
  wire saturated = issue && !shadow_comp && shadow_inflight == CntMax;
  wire shadow_store = issue && !shadow_fallback && !full_after;
  wire placed_full = issue && !shadow_fallback && full_after;
  wire gap_start = placed_full && !saturated && gap_after == CntZero;
  wire gap_join = placed_full && !saturated && gap_after != CntZero && stored_after == ahead_after;
  wire fallback_start = placed_full && gap_after != CntZero && stored_after != ahead_after;
  wire shadow_tracked = comp_stored || (shadow_comp && shadow_inflight == CntZero && shadow_store);
  wire shadow_old_valid = (shadow_inflight != CntZero && stored_first) ||
      (shadow_inflight == CntZero && shadow_store);
  wire [CntW-1:0] gap_next = gap_start ? CntOne : gap_join ? gap_after + CntOne : gap_after;

  // The scoreboard is held empty in cycles that are not checking-active, and cleared by reset.
  always_ff @(posedge clk) begin
    if (!rst_n || !check_active) begin
      shadow_inflight <= CntZero;
      shadow_paused   <= 1'b0;
      shadow_gap      <= CntZero;
      shadow_ahead    <= 5'd0;
      shadow_fallback <= 1'b0;
      shadow_stored   <= 5'd0;
      shadow_marked   <= 5'd0;
    end else begin
      shadow_inflight <= shadow_inflight_next;
      shadow_paused <= (shadow_paused || shadow_overrun) && shadow_inflight_next != CntZero;
      shadow_gap <= (shadow_inflight_next == CntZero) ? CntZero : gap_next;
      shadow_ahead    <= (shadow_inflight_next == CntZero || gap_next == CntZero) ? 5'd0 :
          gap_start ? stored_after : ahead_after;
      shadow_fallback <= (shadow_fallback || fallback_start) && shadow_inflight_next != CntZero;
      // The scoreboard's own comp_tracked removes an entry: a wrong one shows as a bound breach.
      shadow_stored <= shadow_stored + 5'(shadow_store) - 5'(comp_tracked);
      shadow_marked <= path_resync ? stored_after :
          (comp_stored && shadow_marked != 5'd0) ? shadow_marked - 5'd1 : shadow_marked;
    end
  end

  // The completing or oldest entry is a stored one (not the same-cycle insert, not the gap's).
  wire old_stored = check_active && old_valid && shadow_inflight != CntZero;
  wire comp_insert = shadow_tracked && !comp_stored;

  // ------------------------------------------------------------------ registered outputs
  a_inflight_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count == shadow_inflight)
  else $error("scoreboard: inflight_count %0d, expected %0d", inflight_count, shadow_inflight);

  a_raw_paused_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) raw_paused == shadow_paused)
  else $error("scoreboard: raw_paused %0b, expected %0b", raw_paused, shadow_paused);

  // UNTRACKED: a gap open or the fallback on.
  a_untracked_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      untracked_mode == (shadow_gap != CntZero || shadow_fallback))
  else
    $error(
        "scoreboard: untracked_mode %0b, gap %0d, fallback %0b",
        untracked_mode,
        shadow_gap,
        shadow_fallback
    );

  a_untracked_has_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> inflight_count != CntZero)
  else $error("scoreboard: untracked with nothing in flight");

  a_paused_has_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) raw_paused |-> inflight_count != CntZero)
  else $error("scoreboard: RAW paused with nothing in flight");

  // A gap exists only after an overrun: RAW is paused throughout.
  a_untracked_pauses_raw :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> raw_paused)
  else $error("scoreboard: untracked without the RAW pause");

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_stored <= StoredMax)
  else $error("scoreboard: %0d entries stored, more than the %0d slots", shadow_stored, StoredMax);

  // Outside the fallback the gap count plus the stored entries is the in-flight count.
  a_gap_plus_stored :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_fallback |->
      shadow_gap + CntW'(shadow_stored) == inflight_count)
  else
    $error(
        "scoreboard: %0d stored and a gap of %0d, but %0d in flight",
        shadow_stored,
        shadow_gap,
        inflight_count
    );

  // The gap grows only while every slot is stored below the saturated count.
  a_gap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_gap <= CntMax - CntSlots)
  else $error("scoreboard: a gap of %0d with %0d slots", shadow_gap, CntSlots);

  // In the fallback its own instructions are in flight too.
  a_gap_plus_stored_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_gap + CntW'(shadow_stored) <= inflight_count)
  else
    $error(
        "scoreboard: %0d stored and a gap of %0d, but only %0d in flight",
        shadow_stored,
        shadow_gap,
        inflight_count
    );

  // The gap's position: the stored entries older than it, zero without a gap.
  a_gap_position :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_ahead <= shadow_stored &&
      (shadow_gap != CntZero || shadow_ahead == 5'd0))
  else $error("scoreboard: %0d entries ahead of a gap of %0d", shadow_ahead, shadow_gap);

  // The spare slots hold entries only while RAW is paused.
  a_spare_only_paused :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_stored > StoredSize |-> raw_paused)
  else $error("scoreboard: %0d stored beyond SB_SIZE without the RAW pause", shadow_stored);

  // Reset and cycles that are not checking-active hold the scoreboard empty, whatever follows.
  a_empty_after_inactive :
  assert property (@(posedge clk) !rst_n || !check_active |=>
      inflight_count == CntZero && !raw_paused && !untracked_mode)
  else $error("scoreboard: not empty after an inactive cycle (inflight %0d)", inflight_count);

  // The RAW pause starts only with an overrun and always follows one.
  a_pause_set_by_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_flag |=> raw_paused)
  else $error("scoreboard: overrun did not pause RAW");

  a_pause_only_by_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(raw_paused) |-> $past(overrun_flag))
  else $error("scoreboard: RAW paused without an overrun");

  // A gap or the fallback starts only on an overrun that finds every slot stored.
  a_untracked_only_by_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      untracked_mode
  ) |-> $past(
      overrun_flag && inflight_count >= CntSlots
  ))
  else $error("scoreboard: untracked started with a slot free");

  a_pause_clears_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) raw_paused |=>
      raw_paused == (inflight_count != CntZero))
  else $error("scoreboard: raw_paused %0b with %0d in flight", raw_paused, inflight_count);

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

  // Every issue that leaves more than SB_SIZE in flight, with a gap open or in the fallback too.
  a_overrun_exact :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_flag == (issue && (comp_valid ?
      inflight_count > CntSize : inflight_count >= CntSize)))
  else
    $error(
        "scoreboard: overrun_flag %0b with issue %0b, completion %0b, inflight %0d",
        overrun_flag,
        issue,
        comp_valid,
        inflight_count
    );

  a_tracked_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) comp_tracked |-> comp_valid)
  else $error("scoreboard: comp_tracked without comp_valid");

  // Completion order: stored entries older than the gap, the gap, the younger ones, the
  // fallback's.
  a_tracked_exact :
  assert property (@(posedge clk) disable iff (!rst_n) comp_tracked == shadow_tracked)
  else
    $error(
        "scoreboard: comp_tracked %0b, expected %0b (gap %0d, ahead %0d, stored %0d)",
        comp_tracked,
        shadow_tracked,
        shadow_gap,
        shadow_ahead,
        shadow_stored
    );

  a_untracked_comp_not_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid && !comp_tracked |-> !comp_wrong)
  else $error("scoreboard: comp_wrong on an untracked completion");

  a_comp_right_exact :
  assert property (@(posedge clk) disable iff (!rst_n) comp_right == (comp_valid && comp_tracked &&
      !comp_wrong))
  else $error("scoreboard: comp_right %0b against its definition", comp_right);

  a_rp_redirect_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rp_redirect == (comp_valid &&
      cap_exec_redirect && !cap_exec_kill && !comp_wrong))
  else $error("scoreboard: rp_redirect %0b against its definition", rp_redirect);

  a_raw_needs_issue :
  assert property (@(posedge clk) disable iff (!rst_n) raw_flag |-> issue)
  else $error("scoreboard: raw_flag without an active issue");

  a_raw_paused :
  assert property (@(posedge clk) disable iff (!rst_n) raw_flag |-> !raw_paused)
  else $error("scoreboard: raw_flag while RAW is paused");

  a_old_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) check_active |->
      old_valid == shadow_old_valid)
  else $error("scoreboard: old_valid %0b, expected %0b", old_valid, shadow_old_valid);

  a_no_flag_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !check_active |-> !comp_valid &&
      !comp_tracked && !comp_right && !rp_redirect && !raw_flag && !overrun_flag &&
      !underrun_flag && !comp_unmarked)
  else $error("scoreboard: a flag in an inactive cycle");

  // ------------------------------------------------------------------ path_resync, comp_unmarked
  // comp_wrong and old_wrong of a stored entry include path_resync.
  a_resync_comp_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) comp_stored && path_resync |-> comp_wrong)
  else $error("scoreboard: a stored entry completing in a path_resync cycle is not wrong-path");

  a_resync_old_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) old_stored && path_resync |-> old_wrong)
  else $error("scoreboard: the oldest stored entry in a path_resync cycle is not wrong-path");

  // After a path_resync cycle every entry that remains stored is wrong-path.
  a_marked_comp_wrong :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_stored && shadow_marked != 5'd0 |-> comp_wrong)
  else $error("scoreboard: an entry stored through a path_resync completes right-path");

  a_marked_old_wrong :
  assert property (@(posedge clk) disable iff (!rst_n)
      old_stored && shadow_marked != 5'd0 |-> old_wrong)
  else $error("scoreboard: an entry stored through a path_resync is the oldest, right-path");

  // comp_unmarked: a stored entry completing with its stored wrong-path bit 0 (the bit
  // comp_wrong shows outside a resync), or the same-cycle insert completing.
  a_unmarked_insert :
  assert property (@(posedge clk) disable iff (!rst_n) comp_insert |-> comp_unmarked)
  else $error("scoreboard: the same-cycle insert completes without comp_unmarked");

  a_unmarked_needs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) comp_unmarked |-> comp_tracked)
  else $error("scoreboard: comp_unmarked without a tracked completion");

  a_unmarked_seen_unresynced :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_stored && !path_resync |-> comp_unmarked == !comp_wrong)
  else $error("scoreboard: comp_unmarked %0b against comp_wrong %0b", comp_unmarked, comp_wrong);

  a_unmarked_not_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_stored && shadow_marked != 5'd0 |-> !comp_unmarked)
  else $error("scoreboard: comp_unmarked on an entry stored through a path_resync");

endmodule

bind apron_scoreboard apron_scoreboard_props_sva #(
    .SB_SIZE (SB_SIZE),
    .SB_SPARE(SB_SPARE)
) u_scoreboard_props_sva (.*);
