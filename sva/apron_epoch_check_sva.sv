// Bound checker of apron_epoch_check: the monitor epoch is cleared when inactive, set at the
// first active issue to the fetch epoch (else its decode epoch), advanced by a right-path
// redirect; the fetch epoch register follows every captured fetch; the stale flags are exact.
`include "apron_defs.vh"
module apron_epoch_check_sva #(
    parameter integer EPOCH_W = 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire               check_active,
    input wire               cap_decode_fire,
    input wire [EPOCH_W-1:0] cap_decode_epoch,
    input wire               rp_redirect,
    input wire               cap_exec_fire,
    input wire               comp_tracked,
    input wire               comp_wrong,
    input wire               reg_write,
    input wire               cap_dmem_valid,
    input wire               cap_dmem_write,
    input wire               old_valid,
    input wire               old_wrong,
    input wire               cap_fetch_valid,
    input wire [EPOCH_W-1:0] cap_fetch_epoch,
    input wire [EPOCH_W-1:0] mon_epoch,
    input wire               mon_epoch_valid,
    input wire               stale_reg_flag,
    input wire               stale_mem_flag,
    // The fetch epoch register and its valid bit, named by the specification.
    input wire [EPOCH_W-1:0] fetch_epoch_reg,
    input wire               fetch_seen_reg
);

  // The epoch a first issue adopts: the latest fetch of an earlier cycle, else its own decode
  // epoch when no fetch has been captured since reset.
  wire [EPOCH_W-1:0] adopted_epoch = fetch_seen_reg ? fetch_epoch_reg : cap_decode_epoch;

  a_reset_clears :
  assert property (@(posedge clk) !rst_n |=> !mon_epoch_valid)
  else $error("epoch_check: epoch still set after reset");

  a_inactive_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !check_active |=> !mon_epoch_valid)
  else $error("epoch_check: epoch still set after an inactive cycle");

  a_unset_without_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mon_epoch_valid && !(check_active && cap_decode_fire) |=> !mon_epoch_valid)
  else $error("epoch_check: epoch set without an active issue");

  a_adoption :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire |=>
      mon_epoch_valid && (mon_epoch == EPOCH_W'($past(
      adopted_epoch
  ) + $past(
      rp_redirect
  ))))
  else $error("epoch_check: the first issue did not adopt the fetch epoch (+1 on a redirect)");

  // At the first issue the epoch in force is the adopted one, against which that issue is
  // judged; a fetch in the same cycle does not count (only the registers are read).
  a_in_force_at_first_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire |-> (mon_epoch == adopted_epoch))
  else $error("epoch_check: the epoch in force at the first issue is not the fetch epoch");

  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && mon_epoch_valid && rp_redirect |=>
      mon_epoch_valid && (mon_epoch == EPOCH_W'($past(
      mon_epoch
  ) + 1'b1)))
  else $error("epoch_check: a right-path redirect did not advance the epoch by one");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && mon_epoch_valid && !rp_redirect |=>
      mon_epoch_valid && (mon_epoch == $past(
      mon_epoch
  )))
  else $error("epoch_check: the epoch changed without a right-path redirect");

  // The fetch side is followed in every cycle, whatever check_active; only reset forgets it,
  // so fetch_seen_reg is 0 from reset until a captured fetch.
  a_fetch_reset_forgets :
  assert property (@(posedge clk) !rst_n |=> !fetch_seen_reg)
  else $error("epoch_check: a fetch still seen after reset");

  a_fetch_unseen_until_fetch :
  assert property (@(posedge clk) rst_n && !fetch_seen_reg && !cap_fetch_valid |=> !fetch_seen_reg)
  else $error("epoch_check: a fetch seen without a captured fetch");

  a_fetch_load :
  assert property (@(posedge clk) rst_n && cap_fetch_valid |=>
      fetch_seen_reg && (fetch_epoch_reg == $past(
      cap_fetch_epoch
  )))
  else $error("epoch_check: a captured fetch did not load the fetch epoch register");

  a_fetch_hold :
  assert property (@(posedge clk) rst_n && fetch_seen_reg && !cap_fetch_valid |=>
      fetch_seen_reg && (fetch_epoch_reg == $past(
      fetch_epoch_reg
  )))
  else $error("epoch_check: the fetch epoch register changed without a captured fetch");

  a_stale_reg_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_reg_flag == (check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong))
  else $error("epoch_check: stale_reg_flag is not a wrong-path stored completion with a write");

  a_stale_mem_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_mem_flag == (check_active && cap_dmem_valid && cap_dmem_write && old_valid &&
                         old_wrong))
  else $error("epoch_check: stale_mem_flag is not a write request of a wrong-path oldest entry");

  c_adopt_and_redirect :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire && rp_redirect);

  // A first issue fetched before the last redirect: another decode epoch than the fetch epoch.
  c_first_issue_wrong_path :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire && fetch_seen_reg &&
      (cap_decode_epoch != fetch_epoch_reg));

  // A first issue with no fetch since reset, and one with a fetch of another epoch beside it.
  c_first_issue_no_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire && !fetch_seen_reg);

  c_first_issue_same_cycle_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire && cap_fetch_valid &&
      (cap_fetch_epoch != adopted_epoch));

endmodule

bind apron_epoch_check apron_epoch_check_sva #(
    .EPOCH_W(EPOCH_W)
) u_apron_epoch_check_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .check_active    (check_active),
    .cap_decode_fire (cap_decode_fire),
    .cap_decode_epoch(cap_decode_epoch),
    .rp_redirect     (rp_redirect),
    .cap_exec_fire   (cap_exec_fire),
    .comp_tracked    (comp_tracked),
    .comp_wrong      (comp_wrong),
    .reg_write       (reg_write),
    .cap_dmem_valid  (cap_dmem_valid),
    .cap_dmem_write  (cap_dmem_write),
    .old_valid       (old_valid),
    .old_wrong       (old_wrong),
    .cap_fetch_valid (cap_fetch_valid),
    .cap_fetch_epoch (cap_fetch_epoch),
    .mon_epoch       (mon_epoch),
    .mon_epoch_valid (mon_epoch_valid),
    .stale_reg_flag  (stale_reg_flag),
    .stale_mem_flag  (stale_mem_flag),
    .fetch_epoch_reg (fetch_epoch_reg),
    .fetch_seen_reg  (fetch_seen_reg)
);
