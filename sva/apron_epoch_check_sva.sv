// Bound checker of apron_epoch_check: the monitor epoch is cleared when inactive, adopted at
// the first active issue, advanced by a right-path redirect; the stale flags are exact.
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
    input wire [EPOCH_W-1:0] mon_epoch,
    input wire               mon_epoch_valid,
    input wire               stale_reg_flag,
    input wire               stale_mem_flag
);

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
      cap_decode_epoch
  ) + $past(
      rp_redirect
  ))))
  else $error("epoch_check: the first issue's epoch was not adopted");

  // While unset, the epoch in force is the issuing instruction's decode epoch.
  a_in_force_at_first_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !mon_epoch_valid && cap_decode_fire |-> (mon_epoch == cap_decode_epoch))
  else $error("epoch_check: the epoch in force at the first issue is not its decode epoch");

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
    .mon_epoch       (mon_epoch),
    .mon_epoch_valid (mon_epoch_valid),
    .stale_reg_flag  (stale_reg_flag),
    .stale_mem_flag  (stale_mem_flag)
);
