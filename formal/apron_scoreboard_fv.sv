// Formal harness of apron_scoreboard's slot accounting and wrong-path marking: free inputs
// (path_resync included), a shadow model written from the specification ("The shadow
// scoreboard", "Arming", "Unit interfaces") and immediate assertions for sby, each also written
// as concurrent SVA in the scoreboard's bound checkers. Lemmas tie the model to the state the
// specification names for proofs (read by hierarchical reference), so that induction closes.
`include "apron_defs.vh"

module apron_scoreboard_fv #(
    parameter integer SB_SIZE  = 2,
    parameter integer SB_SPARE = 2,
    parameter integer BYPASS   = 0
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     check_active,
    input wire                     cap_decode_fire,
    input wire [             31:0] cap_decode_pc,
    input wire [             31:0] cap_decode_instr,
    input wire [              0:0] cap_decode_epoch,
    input wire                     dec_known,
    input wire [`APRON_KIND_W-1:0] dec_kind,
    input wire [              4:0] dec_rs1,
    input wire                     dec_rs1_used,
    input wire [              4:0] dec_rs2,
    input wire                     dec_rs2_used,
    input wire [              4:0] dec_rd,
    input wire                     dec_rd_used,
    input wire [             20:0] dec_offset,
    input wire                     cap_exec_fire,
    input wire                     cap_exec_kill,
    input wire                     cap_exec_redirect,
    input wire [              0:0] mon_epoch,
    input wire                     path_resync
);

  // Data widths play no part in slot accounting: the smallest legal ones keep the model small.
  localparam integer XLEN = 32;
  localparam integer EPOCH_W = 1;
  localparam integer CNT_W = `APRON_INFLIGHT_W;
  localparam [CNT_W-1:0] CntZero = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CntOne = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CntMax = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CntSize = SB_SIZE[CNT_W-1:0];
  localparam integer SLOTS = SB_SIZE + SB_SPARE;
  localparam [CNT_W-1:0] CntSlots = SLOTS[CNT_W-1:0];
  localparam [4:0] StoredSize = SB_SIZE[4:0];
  localparam [4:0] StoredMax = SLOTS[4:0];

  wire                     comp_valid;
  wire                     comp_tracked;
  wire [         XLEN-1:0] comp_pc;
  wire [             31:0] comp_instr;
  wire [`APRON_KIND_W-1:0] comp_kind;
  wire [              4:0] comp_dst;
  wire                     comp_dst_valid;
  wire                     comp_wrong;
  wire                     comp_unmarked;
  wire                     comp_right;
  wire [         XLEN-1:0] comp_static_target;
  wire                     comp_offset_is_4;
  wire                     old_valid;
  wire [         XLEN-1:0] old_pc;
  wire [             31:0] old_instr;
  wire                     old_wrong;
  wire                     rp_redirect;
  wire                     raw_flag;
  wire                     overrun_flag;
  wire                     underrun_flag;
  wire                     raw_paused;
  wire                     untracked_mode;
  wire [        CNT_W-1:0] inflight_count;

  apron_scoreboard #(
      .XLEN    (XLEN),
      .SB_SIZE (SB_SIZE),
      .SB_SPARE(SB_SPARE),
      .BYPASS  (BYPASS),
      .EPOCH_W (EPOCH_W)
  ) u_scoreboard (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (check_active),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_pc    (cap_decode_pc),
      .cap_decode_instr (cap_decode_instr),
      .cap_decode_epoch (cap_decode_epoch),
      .dec_known        (dec_known),
      .dec_kind         (dec_kind),
      .dec_rs1          (dec_rs1),
      .dec_rs1_used     (dec_rs1_used),
      .dec_rs2          (dec_rs2),
      .dec_rs2_used     (dec_rs2_used),
      .dec_rd           (dec_rd),
      .dec_rd_used      (dec_rd_used),
      .dec_offset       (dec_offset),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .mon_epoch        (mon_epoch),
      .path_resync      (path_resync),
      .comp_valid       (comp_valid),
      .comp_tracked     (comp_tracked),
      .comp_pc          (comp_pc),
      .comp_instr       (comp_instr),
      .comp_kind        (comp_kind),
      .comp_dst         (comp_dst),
      .comp_dst_valid   (comp_dst_valid),
      .comp_wrong       (comp_wrong),
      .comp_unmarked    (comp_unmarked),
      .comp_right       (comp_right),
      .comp_static_target(comp_static_target),
      .comp_offset_is_4 (comp_offset_is_4),
      .old_valid        (old_valid),
      .old_pc           (old_pc),
      .old_instr        (old_instr),
      .old_wrong        (old_wrong),
      .rp_redirect      (rp_redirect),
      .raw_flag         (raw_flag),
      .overrun_flag     (overrun_flag),
      .underrun_flag    (underrun_flag),
      .raw_paused       (raw_paused),
      .untracked_mode   (untracked_mode),
      .inflight_count   (inflight_count)
  );

  // ------------------------------------------------------------------ environment
  // The spec leaves every scoreboard input free (an underrun fire, a kill without fire and
  // any decode are legal); the only constraint is that the run starts with a reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // In-flight count (issued minus completed, saturating), RAW pause, the gap (untracked
  // instructions in flight) with the stored entries older than it, the fallback and the stored
  // entries, each as the spec defines it at the start of the capture cycle.
  reg  [CNT_W-1:0] f_inflight;
  reg              f_paused;
  reg  [CNT_W-1:0] f_gap;
  reg  [      4:0] f_ahead;
  reg              f_fallback;
  reg  [      4:0] f_stored;
  // The oldest stored entries known to be wrong-path since a path_resync cycle: a resync marks
  // every entry that stays stored (not the cycle's issue), and entries leave from the oldest.
  reg  [      4:0] f_marked;

  wire             f_issue = check_active && cap_decode_fire;
  wire             f_fire = check_active && cap_exec_fire;
  // A completion applies to the oldest in-flight instruction, counting a same-cycle insert: the
  // stored entries older than the gap, the gap, the younger stored entries, the fallback's.
  wire             f_comp = f_fire && (f_inflight != CntZero || f_issue);
  wire             f_stored_first = (f_gap != CntZero) ? (f_ahead != 5'd0) : (f_stored != 5'd0);
  wire             f_comp_stored = f_comp && f_inflight != CntZero && f_stored_first;
  wire             f_comp_gap = f_comp && !f_comp_stored && f_gap != CntZero;

  reg  [CNT_W-1:0] f_inflight_next;
  always @(*) begin
    f_inflight_next = f_inflight;
    if (f_issue && !f_comp && f_inflight != CntMax) f_inflight_next = f_inflight + CntOne;
    else if (!f_issue && f_comp) f_inflight_next = f_inflight - CntOne;
  end

  // Overrun: an issue that leaves more than SB_SIZE in flight at the end of the cycle.
  wire f_overrun = f_issue && f_inflight_next > CntSize;
  // The issue is judged against the scoreboard as the completion leaves it.
  wire [4:0] f_stored_after = f_stored - {4'd0, f_comp_stored};
  wire [CNT_W-1:0] f_gap_after = f_gap - {{(CNT_W - 1) {1'b0}}, f_comp_gap};
  wire [4:0] f_ahead_after = (f_gap_after == CntZero) ? 5'd0 : f_ahead - {4'd0, f_comp_stored};
  wire f_full_after = f_stored_after == StoredMax;
  // An issue at the saturated count is counted neither in flight nor in the gap (it may still
  // start the fallback).
  wire f_saturated = f_issue && !f_comp && f_inflight == CntMax;
  wire f_store = f_issue && !f_fallback && !f_full_after;
  wire f_placed_full = f_issue && !f_fallback && f_full_after;
  wire f_gap_start = f_placed_full && !f_saturated && f_gap_after == CntZero;
  wire f_gap_join = f_placed_full && !f_saturated && f_gap_after != CntZero &&
      f_stored_after == f_ahead_after;
  wire f_fallback_start = f_placed_full && f_gap_after != CntZero && f_stored_after != f_ahead_after;
  wire f_tracked = f_comp_stored || (f_comp && f_inflight == CntZero && f_store);
  wire f_old_valid = (f_inflight != CntZero && f_stored_first) || (f_inflight == CntZero && f_store);
  wire [CNT_W-1:0] f_gap_next = f_gap_start ? CntOne : f_gap_join ? f_gap_after + CntOne :
      f_gap_after;

  // The scoreboard is held empty in cycles that are not checking-active and cleared by reset.
  always @(posedge clk) begin
    if (!rst_n || !check_active) begin
      f_inflight <= CntZero;
      f_paused   <= 1'b0;
      f_gap      <= CntZero;
      f_ahead    <= 5'd0;
      f_fallback <= 1'b0;
      f_stored   <= 5'd0;
      f_marked   <= 5'd0;
    end else begin
      f_inflight <= f_inflight_next;
      f_paused   <= (f_paused || f_overrun) && f_inflight_next != CntZero;
      f_gap      <= (f_inflight_next == CntZero) ? CntZero : f_gap_next;
      f_ahead    <= (f_inflight_next == CntZero || f_gap_next == CntZero) ? 5'd0 :
          f_gap_start ? f_stored_after : f_ahead_after;
      f_fallback <= (f_fallback || f_fallback_start) && f_inflight_next != CntZero;
      // The scoreboard's own comp_tracked removes an entry: a wrong one shows as a bound breach.
      f_stored   <= f_stored + {4'd0, f_store} - {4'd0, comp_tracked};
      f_marked   <= path_resync ? f_stored_after :
          (f_comp_stored && f_marked != 5'd0) ? f_marked - 5'd1 : f_marked;
    end
  end

  // The completing or oldest entry is a stored one (not the same-cycle insert, not the gap's).
  wire f_old_stored = check_active && old_valid && f_inflight != CntZero;
  wire f_comp_insert = f_tracked && !f_comp_stored;
  wire f_head_wrong = u_scoreboard.slot_wrong_reg[0];

  // ------------------------------------------------------------------ properties
  // Registered outputs hold from the first cycle after the initial reset on.
  always @(posedge clk) begin
    if (f_past_valid) begin
      a_inflight_shadow : assert (inflight_count == f_inflight);
      a_raw_paused_shadow : assert (raw_paused == f_paused);
      // UNTRACKED: a gap open or the fallback on.
      a_untracked_shadow : assert (untracked_mode == (f_gap != CntZero || f_fallback));
      a_untracked_has_inflight : assert (!untracked_mode || inflight_count != CntZero);
      a_paused_has_inflight : assert (!raw_paused || inflight_count != CntZero);
      a_untracked_pauses_raw : assert (!untracked_mode || raw_paused);
      a_stored_bound : assert (f_stored <= StoredMax);
      // Outside the fallback the gap count plus the stored entries is the in-flight count.
      a_gap_plus_stored : assert (f_fallback || f_gap + {3'd0, f_stored} == inflight_count);
      // In the fallback its own instructions are in flight too.
      a_gap_plus_stored_fallback : assert (f_gap + {3'd0, f_stored} <= inflight_count);
      // The gap grows only while every slot is stored below the saturated count.
      a_gap_bound : assert (f_gap <= CntMax - CntSlots);
      // The gap's position: the stored entries older than it, zero without a gap.
      a_gap_position : assert (f_ahead <= f_stored && (f_gap != CntZero || f_ahead == 5'd0));
      // The spare slots hold entries only while RAW is paused.
      a_spare_only_paused : assert (f_stored <= StoredSize || raw_paused);
      if (!$past(rst_n) || !$past(check_active)) begin
        a_empty_after_inactive : assert (inflight_count == CntZero && !raw_paused &&
                                         !untracked_mode);
      end
      if ($past(rst_n) && $past(check_active)) begin
        // The RAW pause starts only with an overrun and always follows one; a gap or the
        // fallback starts only on an overrun that finds every slot stored.
        a_pause_set_by_overrun : assert (raw_paused || !$past(overrun_flag));
        a_pause_only_by_overrun : assert (!raw_paused || $past(raw_paused) || $past(overrun_flag));
        a_untracked_only_by_overrun :
        assert (!untracked_mode || $past(untracked_mode) ||
                $past(overrun_flag && inflight_count >= CntSlots));
      end
      if ($past(raw_paused)) begin
        a_pause_clears_at_zero : assert (raw_paused == (inflight_count != CntZero));
      end
    end
  end

  // Lemmas: the shadow gap, fallback, stored entries and the entries ahead of the gap are the
  // scoreboard's own state (slots are valid from slot 0 upwards, the entries ahead of the gap
  // are the oldest).
  wire [SLOTS:0] f_valid_mask = ({{SLOTS{1'b0}}, 1'b1} << f_stored) - 1'b1;
  wire [SLOTS:0] f_ahead_mask = ({{SLOTS{1'b0}}, 1'b1} << f_ahead) - 1'b1;
  wire [SLOTS:0] f_marked_mask = ({{SLOTS{1'b0}}, 1'b1} << f_marked) - 1'b1;
  always @(posedge clk) begin
    if (f_past_valid) begin
      a_lemma_gap : assert (u_scoreboard.gap_count_reg == f_gap);
      a_lemma_fallback : assert (u_scoreboard.fallback_reg == f_fallback);
      a_lemma_stored : assert (u_scoreboard.slot_valid_reg == f_valid_mask[SLOTS-1:0]);
      a_lemma_ahead : assert (u_scoreboard.slot_ahead_reg == f_ahead_mask[SLOTS-1:0]);
      // After a path_resync cycle every entry that remains stored is wrong-path.
      a_lemma_marked :
      assert (f_marked <= f_stored &&
              (u_scoreboard.slot_wrong_reg & f_marked_mask[SLOTS-1:0]) == f_marked_mask[SLOTS-1:0]);
    end
  end

  // Combinational flags are checked outside reset cycles, which the spec leaves open.
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      a_comp_valid_exact : assert (comp_valid == f_comp);
      a_comp_valid_needs_inflight : assert (!comp_valid || inflight_count != CntZero || f_issue);
      a_underrun_exact :
      assert (underrun_flag == (f_fire && inflight_count == CntZero && !f_issue));
      // Every issue that leaves more than SB_SIZE in flight, with a gap or in the fallback too.
      a_overrun_exact :
      assert (overrun_flag == (f_issue && (comp_valid ? inflight_count > CntSize :
                                           inflight_count >= CntSize)));
      a_tracked_needs_valid : assert (!comp_tracked || comp_valid);
      // Completion order: the stored entries older than the gap, the gap, the younger ones,
      // the fallback's.
      a_tracked_exact : assert (comp_tracked == f_tracked);
      a_untracked_comp_not_wrong : assert (comp_tracked || !comp_valid || !comp_wrong);
      a_comp_right_exact : assert (comp_right == (comp_valid && comp_tracked && !comp_wrong));
      a_rp_redirect_exact :
      assert (rp_redirect == (comp_valid && cap_exec_redirect && !cap_exec_kill && !comp_wrong));
      a_raw_needs_issue : assert (!raw_flag || f_issue);
      a_raw_paused : assert (!raw_flag || !raw_paused);
      // path_resync: comp_wrong and old_wrong of a stored entry are its bit OR path_resync;
      // the issuing instruction, completing in its own cycle, is judged against the epoch in
      // force; entries marked by an earlier resync stay wrong-path.
      a_resync_comp_wrong : assert (!(f_comp_stored && path_resync) || comp_wrong);
      a_resync_old_wrong : assert (!(f_old_stored && path_resync) || old_wrong);
      a_comp_wrong_stored :
      assert (!f_comp_stored || comp_wrong == (f_head_wrong || path_resync));
      a_old_wrong_stored : assert (!f_old_stored || old_wrong == (f_head_wrong || path_resync));
      a_insert_judged_in_force :
      assert (!f_comp_insert || comp_wrong == (cap_decode_epoch != mon_epoch));
      a_marked_comp_wrong : assert (!(f_comp_stored && f_marked != 5'd0) || comp_wrong);
      a_marked_old_wrong : assert (!(f_old_stored && f_marked != 5'd0) || old_wrong);
      // comp_unmarked: a stored entry completing with its stored bit 0, or the same-cycle
      // insert completing; mon_epoch and path_resync are free and play no part.
      a_unmarked_exact :
      assert (comp_unmarked == ((f_comp_stored && !f_head_wrong) || f_comp_insert));
      a_unmarked_insert : assert (!f_comp_insert || comp_unmarked);
      a_unmarked_needs_tracked : assert (!comp_unmarked || comp_tracked);
      a_unmarked_seen_unresynced :
      assert (!(f_comp_stored && !path_resync) || comp_unmarked == !comp_wrong);
      a_unmarked_not_marked : assert (!(f_comp_stored && f_marked != 5'd0) || !comp_unmarked);
      if (check_active) begin
        a_old_valid_exact : assert (old_valid == f_old_valid);
      end else begin
        a_no_flag_inactive :
        assert (!comp_valid && !comp_tracked && !comp_right && !rp_redirect && !raw_flag &&
                !overrun_flag && !underrun_flag && !comp_unmarked);
      end
    end
  end

  // ------------------------------------------------------------------ reachability
  // Covers (run by the cover task) show that the proofs are not vacuous.
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_overrun : cover (overrun_flag);
      c_underrun : cover (underrun_flag);
      c_same_cycle_insert : cover (comp_tracked && inflight_count == CntZero);
      c_spare_store : cover (overrun_flag && f_store);
      c_spare_completion : cover (comp_right && f_stored > StoredSize);
      c_overrun_with_completion : cover (overrun_flag && comp_valid);
      c_gap_start : cover (f_gap_start);
      c_gap_join : cover (f_gap_join);
      c_store_behind_gap : cover (f_store && f_gap_after != CntZero);
      c_fallback_start : cover (f_fallback_start);
      c_gap_completion : cover (comp_valid && !comp_tracked && f_gap != CntZero);
      c_gap_closes_with_younger : cover (f_comp_gap && f_gap == CntOne && f_stored != 5'd0);
      c_fallback_completion : cover (comp_valid && !comp_tracked && f_gap == CntZero);
      c_raw : cover (raw_flag);
      c_rp_redirect_untracked : cover (rp_redirect && !comp_tracked);
      // A resync marks an unmarked stored head as it completes, and entries that stay stored.
      c_resync_marks_completion : cover (path_resync && f_comp_stored && !f_head_wrong);
      c_resync_marks_remaining : cover (path_resync && f_stored_after > 5'd1);
      c_marked_completion : cover (f_comp_stored && f_marked != 5'd0 && !path_resync);
      c_unmarked_insert_killed : cover (comp_unmarked && f_comp_insert && cap_exec_kill);
    end
    if (f_past_valid && $past(raw_paused)) begin
      c_pause_ends : cover (!raw_paused && $past(rst_n) && $past(check_active));
    end
    if (f_past_valid && $past(untracked_mode)) begin
      c_gap_closes_paused : cover (!untracked_mode && raw_paused);
    end
  end

endmodule
