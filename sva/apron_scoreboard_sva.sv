// Bound checker of apron_scoreboard: slot accounting, the untracked mode, completion and
// underrun consistency, nothing flagged in inactive cycles, and the static target of a
// same-cycle insert taken from the issue path.
`include "apron_defs.vh"
module apron_scoreboard_sva #(
    parameter integer XLEN    = 32,
    parameter integer SB_SIZE = 2,
    parameter integer BYPASS  = 0,
    parameter integer EPOCH_W = 1
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         check_active,
    input wire                         cap_decode_fire,
    input wire [             XLEN-1:0] cap_decode_pc,
    input wire [                 20:0] dec_offset,
    input wire                         cap_exec_fire,
    input wire                         cap_exec_kill,
    input wire                         cap_exec_redirect,
    input wire                         comp_valid,
    input wire                         comp_tracked,
    input wire                         comp_wrong,
    input wire [             XLEN-1:0] comp_static_target,
    input wire                         comp_offset_is_4,
    input wire                         old_valid,
    input wire                         rp_redirect,
    input wire                         raw_flag,
    input wire                         overrun_flag,
    input wire                         underrun_flag,
    input wire                         untracked_mode,
    input wire [`APRON_INFLIGHT_W-1:0] inflight_count,
    // Internal: one valid bit per stored slot.
    input wire [          SB_SIZE-1:0] slot_valid
);

  localparam [`APRON_INFLIGHT_W-1:0] InflightMax = {`APRON_INFLIGHT_W{1'b1}};
  localparam [`APRON_INFLIGHT_W-1:0] InflightFull = SB_SIZE[`APRON_INFLIGHT_W-1:0];

  wire [`APRON_INFLIGHT_W-1:0] stored_count = `APRON_INFLIGHT_W'($countones(slot_valid));
  // The count the in-flight register must hold after this cycle, saturating at 255.
  wire [`APRON_INFLIGHT_W:0] inflight_sum = {1'b0, inflight_count} + cap_decode_fire - comp_valid;
  wire [`APRON_INFLIGHT_W-1:0] inflight_after =
      inflight_sum[`APRON_INFLIGHT_W] ? InflightMax : inflight_sum[`APRON_INFLIGHT_W-1:0];

  // Slot accounting.
  a_stored_le_size :
  assert property (@(posedge clk) disable iff (!rst_n) stored_count <= InflightFull)
  else $error("scoreboard: more entries stored than SB_SIZE");

  a_inflight_ge_stored :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count >= stored_count)
  else $error("scoreboard: in-flight count below the stored count");

  a_tracked_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      !untracked_mode |-> (inflight_count == stored_count))
  else $error("scoreboard: outside the untracked mode the in-flight count is not the stored count");

  a_no_store_while_untracked :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |=> (stored_count <= $past(
      stored_count
  )))
  else $error("scoreboard: an entry was stored in the untracked mode");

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

  // The untracked mode.
  a_untracked_no_raw :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> !raw_flag)
  else $error("scoreboard: RAW raised in the untracked mode");

  a_untracked_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_mode |-> (inflight_count != 0))
  else $error("scoreboard: untracked mode with nothing in flight");

  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun_flag |-> (check_active && cap_decode_fire && !cap_exec_fire && !untracked_mode &&
                        (inflight_count == InflightFull)))
  else $error("scoreboard: overrun without an issue into a full scoreboard");

  a_overrun_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check_active && cap_decode_fire && !cap_exec_fire && !untracked_mode &&
       (inflight_count == InflightFull)) |-> overrun_flag)
  else $error("scoreboard: an issue into a full scoreboard did not overrun");

  a_overrun_starts_untracked :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_flag |=> untracked_mode)
  else $error("scoreboard: an overrun did not start the untracked mode");

  a_untracked_ends_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      untracked_mode && check_active && (inflight_after != 0) |=> untracked_mode)
  else $error("scoreboard: the untracked mode ended with instructions in flight");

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

  a_untracked_comp_only_untracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid && !comp_tracked |-> (untracked_mode && (stored_count == 0)))
  else $error("scoreboard: an untracked completion with stored entries or outside the mode");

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
      check_active |-> (old_valid == ((stored_count != 0) ||
                                      (cap_decode_fire && (inflight_count == 0)))))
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
        untracked_mode,
        inflight_count,
        old_valid
      }
  ))
  else $error("scoreboard: a control output is unknown");

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_flag);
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

endmodule

bind apron_scoreboard apron_scoreboard_sva #(
    .XLEN   (XLEN),
    .SB_SIZE(SB_SIZE),
    .BYPASS (BYPASS),
    .EPOCH_W(EPOCH_W)
) u_apron_scoreboard_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .check_active      (check_active),
    .cap_decode_fire   (cap_decode_fire),
    .cap_decode_pc     (cap_decode_pc),
    .dec_offset        (dec_offset),
    .cap_exec_fire     (cap_exec_fire),
    .cap_exec_kill     (cap_exec_kill),
    .cap_exec_redirect (cap_exec_redirect),
    .comp_valid        (comp_valid),
    .comp_tracked      (comp_tracked),
    .comp_wrong        (comp_wrong),
    .comp_static_target(comp_static_target),
    .comp_offset_is_4  (comp_offset_is_4),
    .old_valid         (old_valid),
    .rp_redirect       (rp_redirect),
    .raw_flag          (raw_flag),
    .overrun_flag      (overrun_flag),
    .underrun_flag     (underrun_flag),
    .untracked_mode    (untracked_mode),
    .inflight_count    (inflight_count),
    .slot_valid        (slot_valid_reg)
);
