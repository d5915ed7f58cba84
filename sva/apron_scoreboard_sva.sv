// Bound checker of apron_scoreboard: slot accounting with the spare slots, the gap and the
// fallback, the RAW pause, completion order, comp_right and underrun consistency, nothing
// flagged in inactive cycles, the static target of a same-cycle insert, and the wrong-path bits
// that path_resync marks and comp_unmarked reads (the specification, "Arming").
`include "apron_defs.vh"
module apron_scoreboard_sva #(
    parameter integer XLEN     = 32,
    parameter integer SB_SIZE  = 2,
    parameter integer SB_SPARE = 2,
    parameter integer BYPASS   = 0,
    parameter integer EPOCH_W  = 1
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         check_active,
    input wire                         cap_decode_fire,
    input wire [             XLEN-1:0] cap_decode_pc,
    input wire [          EPOCH_W-1:0] cap_decode_epoch,
    input wire [                 20:0] dec_offset,
    input wire                         cap_exec_fire,
    input wire                         cap_exec_kill,
    input wire                         cap_exec_redirect,
    input wire [          EPOCH_W-1:0] mon_epoch,
    input wire                         path_resync,
    input wire                         comp_valid,
    input wire                         comp_tracked,
    input wire                         comp_wrong,
    input wire                         comp_unmarked,
    input wire                         comp_right,
    input wire [             XLEN-1:0] comp_static_target,
    input wire                         comp_offset_is_4,
    input wire                         old_valid,
    input wire                         old_wrong,
    input wire                         rp_redirect,
    input wire                         raw_flag,
    input wire                         overrun_flag,
    input wire                         underrun_flag,
    input wire                         raw_paused,
    input wire                         untracked_mode,
    input wire [`APRON_INFLIGHT_W-1:0] inflight_count,
    // Internal: one valid bit and one wrong-path bit per stored slot, the slots older than the
    // gap, the gap count and the fallback.
    input wire [ SB_SIZE+SB_SPARE-1:0] slot_valid,
    input wire [ SB_SIZE+SB_SPARE-1:0] slot_wrong,
    input wire [ SB_SIZE+SB_SPARE-1:0] slot_ahead,
    input wire [`APRON_INFLIGHT_W-1:0] gap_count,
    input wire                         fallback
);

  localparam integer SbSlots = SB_SIZE + SB_SPARE;
  localparam [`APRON_INFLIGHT_W-1:0] InflightMax = {`APRON_INFLIGHT_W{1'b1}};
  localparam [`APRON_INFLIGHT_W-1:0] InflightFull = SB_SIZE[`APRON_INFLIGHT_W-1:0];
  localparam [`APRON_INFLIGHT_W-1:0] InflightSlots = SbSlots[`APRON_INFLIGHT_W-1:0];

  wire [`APRON_INFLIGHT_W-1:0] stored_count = `APRON_INFLIGHT_W'($countones(slot_valid));
  // The count the in-flight register must hold after this cycle, saturating at 255.
  wire [`APRON_INFLIGHT_W:0] inflight_sum = {1'b0, inflight_count} + cap_decode_fire - comp_valid;
  wire [`APRON_INFLIGHT_W-1:0] inflight_after =
      inflight_sum[`APRON_INFLIGHT_W] ? InflightMax : inflight_sum[`APRON_INFLIGHT_W-1:0];

  // Slot accounting.
  a_stored_le_slots :
  assert property (@(posedge clk) disable iff (!rst_n) stored_count <= InflightSlots)
  else $error("scoreboard: more entries stored than SB_SIZE + SB_SPARE");

  // The spare slots hold entries only while RAW is paused.
  a_spare_only_paused :
  assert property (@(posedge clk) disable iff (!rst_n) stored_count > InflightFull |-> raw_paused)
  else $error("scoreboard: a spare slot holds an entry while RAW is not paused");

  a_paused_beyond_size :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count > InflightFull |-> raw_paused)
  else $error("scoreboard: more than SB_SIZE in flight while RAW is not paused");

  a_inflight_ge_stored :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count >= stored_count)
  else $error("scoreboard: in-flight count below the stored count");

  a_tracked_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      !untracked_mode |-> (inflight_count == stored_count))
  else $error("scoreboard: with nothing untracked the in-flight count is not the stored count");

  // The gap: counted with the stored entries, the older ones a prefix of the slots.
  a_gap_accounting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fallback |-> (inflight_count == stored_count + gap_count))
  else $error("scoreboard: gap count plus stored entries is not the in-flight count");

  a_ahead_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_ahead & ~slot_valid) == '0) && ((slot_ahead & (slot_ahead + 1'b1)) == '0))
  else $error("scoreboard: the entries older than the gap are not a prefix of the stored slots");

  a_ahead_needs_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (gap_count == 0) |-> (slot_ahead == '0))
  else $error("scoreboard: entries marked older than a gap that does not exist");

  a_untracked_is_gap_or_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      untracked_mode == ((gap_count != 0) || fallback))
  else $error("scoreboard: untracked_mode is not the gap or the fallback");

  a_no_store_in_fallback :
  assert property (@(posedge clk) disable iff (!rst_n) fallback |=> (stored_count <= $past(
      stored_count
  )))
  else $error("scoreboard: an entry was stored in the fallback");

  a_inflight_next :
  assert property (@(posedge clk) disable iff (!rst_n) check_active |=> (inflight_count == $past(
      inflight_after
  )))
  else $error("scoreboard: the in-flight count did not follow issues and completions");

  a_inactive_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_active |=> (inflight_count == 0) && !untracked_mode && (slot_valid == '0))
  else $error("scoreboard: not empty after an inactive cycle");

  a_reset_empties :
  assert property (@(posedge clk) !rst_n |=> (inflight_count == 0) && !untracked_mode &&
                                            (slot_valid == '0))
  else $error("scoreboard: not empty after reset");

  // The RAW pause and the untracked mode.
  a_paused_no_raw :
  assert property (@(posedge clk) disable iff (!rst_n) raw_paused |-> !raw_flag)
  else $error("scoreboard: RAW raised while paused");

  a_untracked_is_paused :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> raw_paused)
  else $error("scoreboard: untracked mode without the RAW pause");

  a_untracked_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> (inflight_count != 0))
  else $error("scoreboard: untracked mode with nothing in flight");

  a_paused_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) raw_paused |-> (inflight_count != 0))
  else $error("scoreboard: RAW paused with nothing in flight");

  // Every issue that leaves more than SB_SIZE in flight overruns, in the untracked mode too.
  a_overrun_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun_flag == (check_active && cap_decode_fire &&
                       ((inflight_count > InflightFull) ||
                        ((inflight_count == InflightFull) && !cap_exec_fire))))
  else $error("scoreboard: overrun_flag is not an issue leaving more than SB_SIZE in flight");

  a_overrun_pauses :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_flag |=> raw_paused)
  else $error("scoreboard: an overrun did not pause RAW");

  a_pause_only_by_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !raw_paused ##1 raw_paused |-> $past(
      overrun_flag
  ))
  else $error("scoreboard: RAW paused without an overrun");

  // An issue that finds every slot full (a tracked completion frees one first) extends the
  // gap, or starts the fallback when stored entries are younger than the gap.
  wire active_issue = check_active && cap_decode_fire;
  wire tracked_removal = comp_tracked && (stored_count != 0);
  wire finds_full = active_issue && !fallback && (stored_count == InflightSlots) &&
      !tracked_removal;
  wire gap_completes = comp_valid && !comp_tracked && (gap_count != 0);
  wire gap_left = (gap_count != 0) && !(gap_completes && (gap_count == 1));
  wire has_younger = (slot_valid & ~slot_ahead) != '0;

  a_full_overruns :
  assert property (@(posedge clk) disable iff (!rst_n) finds_full |-> overrun_flag)
  else $error("scoreboard: an issue into full slots did not overrun");

  a_gap_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      finds_full && !gap_left |=> (gap_count == 1) && (slot_ahead == slot_valid) && !fallback)
  else $error("scoreboard: an issue into full slots without a gap did not start one");

  a_gap_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      finds_full && gap_left && !has_younger && (inflight_count != InflightMax) |=>
      (gap_count == $past(
      gap_count
  ) + 1'b1) && !fallback)
  else $error("scoreboard: an issue into full slots behind the gap did not join it");

  a_fallback_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      finds_full && gap_left && has_younger |=> fallback || (inflight_count == 0))
  else $error("scoreboard: a second gap did not start the fallback");

  a_fallback_only_by_second_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !fallback ##1 fallback |-> $past(
      finds_full && gap_left && has_younger
  ))
  else $error("scoreboard: the fallback started without a second gap");

  a_store_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_issue && !fallback && !finds_full && !(comp_valid && (inflight_count == 0)) |=>
      (stored_count == $past(
      stored_count
  ) + 1'b1 - $past(
      tracked_removal
  )))
  else $error("scoreboard: an issue that found a free slot was not stored");

  a_fallback_ends_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fallback && check_active |=> fallback == (inflight_count != 0))
  else $error("scoreboard: the fallback did not last exactly until nothing was in flight");

  a_paused_ends_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_paused && check_active |=> raw_paused == (inflight_count != 0))
  else $error("scoreboard: the RAW pause did not last exactly until nothing was in flight");

  a_inactive_unpaused :
  assert property (@(posedge clk) disable iff (!rst_n) !check_active |=> !raw_paused)
  else $error("scoreboard: RAW paused after an inactive cycle");

  // Completions.
  a_tracked_implies_valid :
  assert property (@(posedge clk) disable iff (!rst_n) comp_tracked |-> comp_valid)
  else $error("scoreboard: comp_tracked without comp_valid");

  a_valid_implies_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid |-> (cap_exec_fire && check_active))
  else $error("scoreboard: comp_valid without an active fire");

  a_fire_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && cap_exec_fire |-> (comp_valid != underrun_flag))
  else $error("scoreboard: an active fire is neither a completion nor an underrun");

  a_underrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      underrun_flag |-> (cap_exec_fire && !comp_valid && !cap_decode_fire &&
                         (inflight_count == 0)))
  else $error("scoreboard: underrun with something in flight or an issue");

  a_untracked_comp_not_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid && !comp_tracked |-> !comp_wrong)
  else $error("scoreboard: comp_wrong on an untracked completion");

  a_comp_right_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_right == (comp_valid && comp_tracked && !comp_wrong))
  else $error("scoreboard: comp_right is not a tracked right-path completion");

  // Completion order: stored entries older than the gap, the gap, the younger ones, then the
  // fallback's instructions.
  a_untracked_comp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid && !comp_tracked |->
      ((gap_count != 0) && !slot_ahead[0]) || (fallback && (gap_count == 0) && (stored_count == 0)))
  else $error("scoreboard: an untracked completion while a stored entry is the oldest");

  a_tracked_comp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid && comp_tracked && (stored_count != 0) |-> (gap_count == 0) || slot_ahead[0])
  else $error("scoreboard: a stored entry completed while the gap was ahead of it");

  a_rp_redirect_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_redirect |-> (comp_valid && cap_exec_redirect && !cap_exec_kill &&
                       !(comp_tracked && comp_wrong)))
  else $error("scoreboard: rp_redirect without a right-path redirecting completion");

  a_rp_redirect_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (comp_valid && cap_exec_redirect && !cap_exec_kill && !(comp_tracked && comp_wrong)) |->
      rp_redirect)
  else $error("scoreboard: a right-path redirecting completion without rp_redirect");

  a_old_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active |-> (old_valid == (((stored_count != 0) && ((gap_count == 0) || slot_ahead[0]))
                                      || (cap_decode_fire && (inflight_count == 0)))))
  else $error("scoreboard: old_valid does not match the stored entries and the same-cycle insert");

  // Nothing is flagged or completed in an inactive cycle.
  a_inactive_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_active |-> !(raw_flag || overrun_flag || underrun_flag || comp_valid ||
                          comp_tracked || rp_redirect))
  else $error("scoreboard: a flag or a completion in an inactive cycle");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        comp_valid,
        comp_tracked,
        rp_redirect,
        raw_flag,
        overrun_flag,
        underrun_flag,
        raw_paused,
        untracked_mode,
        inflight_count,
        comp_right,
        old_valid
      }
  ))
  else $error("scoreboard: a control output is unknown");

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_flag);
  c_overrun_untracked :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_flag && untracked_mode);
  c_spare_comp :
  cover property (@(posedge clk) disable iff (!rst_n)
      comp_tracked && raw_paused && !untracked_mode);
  c_gap_join :
  cover property (@(posedge clk) disable iff (!rst_n) finds_full && gap_left && !has_younger);
  c_store_behind_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      active_issue && !fallback && !finds_full && (gap_count != 0));
  c_tracked_after_gap :
  cover property (@(posedge clk) disable iff (!rst_n) comp_tracked && (gap_count == 0) && $past(
      gap_count != 0
  ) && !fallback);
  c_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) finds_full && gap_left && has_younger);
  c_untracked_comp :
  cover property (@(posedge clk) disable iff (!rst_n) comp_valid && !comp_tracked);
  c_full_issue_complete :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && inflight_count == InflightFull && cap_decode_fire && cap_exec_fire);

  // A completion with nothing stored at the start of the cycle is the same-cycle insert: its
  // static target is the issue-path sum.
  a_insert_static_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid && comp_tracked && (slot_valid == '0) |->
      comp_static_target == cap_decode_pc + {{(XLEN - 21) {dec_offset[20]}}, dec_offset} &&
      comp_offset_is_4 == (dec_offset == 21'd4))
  else $error("scoreboard: static target of a same-cycle insert is not pc + dec_offset");

  // path_resync marks every stored entry wrong-path in its cycle: comp_wrong and old_wrong of a
  // stored entry (slot 0, the oldest) are its bit OR path_resync, and the entries that stay
  // stored keep the mark; the issuing instruction is judged against the epoch in force.
  wire comp_insert = comp_tracked && (slot_valid == '0);
  wire old_stored = check_active && old_valid && (inflight_count != 0);
  // The slots of the entries that stay stored after this cycle's completion, this cycle's issue
  // not included.
  wire [SbSlots-1:0] remaining = SbSlots'(({{SbSlots{1'b0}}, 1'b1} << (stored_count -
      tracked_removal)) - 1'b1);

  a_comp_wrong_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_removal |-> comp_wrong == (slot_wrong[0] || path_resync))
  else $error("scoreboard: comp_wrong of a stored entry is not its bit OR path_resync");

  a_old_wrong_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      old_stored |-> old_wrong == (slot_wrong[0] || path_resync))
  else $error("scoreboard: old_wrong of a stored entry is not its bit OR path_resync");

  a_insert_judged_in_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_insert |-> comp_wrong == (cap_decode_epoch != mon_epoch))
  else $error("scoreboard: a same-cycle insert is not judged against the epoch in force");

  a_resync_remaining_wrong :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && path_resync |=> (slot_wrong & $past(
      remaining
  )) == $past(
      remaining
  ))
  else $error("scoreboard: an entry stored through a path_resync cycle is not wrong-path");

  // comp_unmarked reads the stored bit and the fire and issue pins, never mon_epoch.
  a_unmarked_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_unmarked == ((tracked_removal && !slot_wrong[0]) || comp_insert))
  else $error("scoreboard: comp_unmarked is not an unmarked stored head or the insert completing");

endmodule

bind apron_scoreboard apron_scoreboard_sva #(
    .XLEN    (XLEN),
    .SB_SIZE (SB_SIZE),
    .SB_SPARE(SB_SPARE),
    .BYPASS  (BYPASS),
    .EPOCH_W (EPOCH_W)
) u_apron_scoreboard_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .check_active      (check_active),
    .cap_decode_fire   (cap_decode_fire),
    .cap_decode_pc     (cap_decode_pc),
    .cap_decode_epoch  (cap_decode_epoch),
    .dec_offset        (dec_offset),
    .cap_exec_fire     (cap_exec_fire),
    .cap_exec_kill     (cap_exec_kill),
    .cap_exec_redirect (cap_exec_redirect),
    .mon_epoch         (mon_epoch),
    .path_resync       (path_resync),
    .comp_valid        (comp_valid),
    .comp_tracked      (comp_tracked),
    .comp_wrong        (comp_wrong),
    .comp_unmarked     (comp_unmarked),
    .comp_right        (comp_right),
    .comp_static_target(comp_static_target),
    .comp_offset_is_4  (comp_offset_is_4),
    .old_valid         (old_valid),
    .old_wrong         (old_wrong),
    .rp_redirect       (rp_redirect),
    .raw_flag          (raw_flag),
    .overrun_flag      (overrun_flag),
    .underrun_flag     (underrun_flag),
    .raw_paused        (raw_paused),
    .untracked_mode    (untracked_mode),
    .inflight_count    (inflight_count),
    .slot_valid        (slot_valid_reg),
    .slot_wrong        (slot_wrong_reg),
    .slot_ahead        (slot_ahead_reg),
    .gap_count         (gap_count_reg),
    .fallback          (fallback_reg)
);
