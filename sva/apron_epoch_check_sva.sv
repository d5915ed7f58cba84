// Bound checker of apron_epoch_check (block specification, "Arming" and "Unit interfaces"): the
// epoch in force in first-issue, undecided and resynchronised cycles and others, path_resync,
// the monitor epoch register, its valid bit, undecided_reg and resynced_reg at the end of each
// cycle, the fetch epoch register and the stale flags, each exact; covers of every table row,
// of an old-epoch issue once resynchronised and of a fetch resync after a kill resync.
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
    input wire               cap_exec_kill,
    input wire               cap_exec_redirect,
    input wire               comp_tracked,
    input wire               comp_wrong,
    input wire               comp_unmarked,
    input wire               reg_write,
    input wire               cap_dmem_valid,
    input wire               cap_dmem_write,
    input wire               old_valid,
    input wire               old_wrong,
    input wire               cap_fetch_valid,
    input wire [EPOCH_W-1:0] cap_fetch_epoch,
    input wire [EPOCH_W-1:0] mon_epoch,
    input wire               mon_epoch_valid,
    input wire               path_resync,
    input wire               stale_reg_flag,
    input wire               stale_mem_flag,
    // The internal registers named by the specification: the fetch epoch register and its
    // valid bit, undecided_reg, resynced_reg and the monitor epoch register.
    input wire [EPOCH_W-1:0] fetch_epoch_reg,
    input wire               fetch_seen_reg,
    input wire               undecided_reg,
    input wire               resynced_reg,
    input wire [EPOCH_W-1:0] epoch_reg
);

  localparam [EPOCH_W-1:0] EpochOne = {{(EPOCH_W - 1) {1'b0}}, 1'b1};

  // The cycle classes of the unit's interface: the valid register is mon_epoch_valid.
  wire first_issue = check_active && cap_decode_fire && !mon_epoch_valid;
  wire first_issue_decided = first_issue && fetch_seen_reg;
  wire undecided_cycle = (first_issue && !fetch_seen_reg) || (check_active && undecided_reg);
  // The working epoch: the first issue's decode epoch in its cycle, the register after it.
  wire [EPOCH_W-1:0] working_epoch = first_issue ? cap_decode_epoch : epoch_reg;
  // An execute fire with a redirect and without kill: its same-cycle fetch may be its target,
  // so the table is not applied and the epoch in force stays the working one.
  wire redirect_claim = cap_exec_fire && cap_exec_redirect && !cap_exec_kill;
  wire row_fetch = cap_fetch_valid;
  // The issue and kill rows apply only until the path is resynchronised; after that an
  // old-epoch instruction still waiting is judged wrong-path against the epoch in force.
  wire row_issue = !resynced_reg && cap_decode_fire && (cap_decode_epoch != working_epoch);
  wire row_kill = !resynced_reg && cap_exec_fire && cap_exec_kill && comp_unmarked;
  wire [EPOCH_W-1:0] table_epoch =
      redirect_claim ? working_epoch :
      row_fetch ? cap_fetch_epoch :
      row_issue ? cap_decode_epoch :
      row_kill ? working_epoch + EpochOne : working_epoch;
  wire resync_model = undecided_cycle && (table_epoch != working_epoch);
  wire undecided_next = check_active && undecided_cycle && !(row_fetch && !redirect_claim) &&
      !rp_redirect;
  wire resynced_next = undecided_next && (resynced_reg || resync_model);

  // For the covers only: the resync that set resynced_reg came from the kill row.
  wire kill_row_resync = undecided_cycle && !redirect_claim && !row_fetch && !row_issue && row_kill;
  wire fetch_row_resync = undecided_cycle && !redirect_claim && row_fetch &&
      (cap_fetch_epoch != working_epoch);
  reg resynced_by_kill_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) resynced_by_kill_reg <= 1'b0;
    else resynced_by_kill_reg <= undecided_next && (resynced_by_kill_reg || kill_row_resync);
  end

  // ------------------------------------------------------------------ the epoch in force
  a_in_force_first_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_issue_decided |-> (mon_epoch == fetch_epoch_reg))
  else $error("epoch_check: the epoch in force at a decided first issue is not the fetch epoch");

  a_in_force_undecided :
  assert property (@(posedge clk) disable iff (!rst_n)
      undecided_cycle |-> (mon_epoch == table_epoch))
  else $error("epoch_check: the epoch in force in an undecided cycle is not the table's");

  a_in_force_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_issue_decided && !undecided_cycle |-> (mon_epoch == epoch_reg))
  else $error("epoch_check: the epoch in force is not the register in another cycle");

  a_resync_exact :
  assert property (@(posedge clk) disable iff (!rst_n) path_resync == resync_model)
  else $error("epoch_check: path_resync is not an undecided cycle whose epoch in force moved");

  // ------------------------------------------------------------------ registers
  a_register_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active |=> (epoch_reg == EPOCH_W'($past(
      mon_epoch
  ) + $past(
      rp_redirect
  ))))
  else $error("epoch_check: the epoch register did not take the epoch in force (+1 on a redirect)");

  a_reset_clears :
  assert property (@(posedge clk) !rst_n |=> !mon_epoch_valid && !undecided_reg && !resynced_reg)
  else $error("epoch_check: the valid register, undecided_reg or resynced_reg set after reset");

  a_inactive_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_active |=> !mon_epoch_valid && !undecided_reg && !resynced_reg)
  else $error("epoch_check: the valid register, undecided_reg or resynced_reg set after inactive");

  a_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && cap_decode_fire |=> mon_epoch_valid)
  else $error("epoch_check: an active issue did not set the valid register");

  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !cap_decode_fire |=> (mon_epoch_valid == $past(
      mon_epoch_valid
  )))
  else $error("epoch_check: the valid register changed without an issue or an inactive cycle");

  a_undecided_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (undecided_reg == $past(
      undecided_next
  )))
  else $error("epoch_check: undecided_reg is not set exactly by an undecided cycle left undecided");

  a_resynced_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (resynced_reg == $past(
      resynced_next
  )))
  else $error("epoch_check: resynced_reg is not set exactly after a resync left undecided");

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

  // ------------------------------------------------------------------ stale flags
  a_stale_reg_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_reg_flag == (check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong))
  else $error("epoch_check: stale_reg_flag is not a wrong-path stored completion with a write");

  a_stale_mem_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_mem_flag == (check_active && cap_dmem_valid && cap_dmem_write && old_valid &&
                         old_wrong))
  else $error("epoch_check: stale_mem_flag is not a write request of a wrong-path oldest entry");

  // ------------------------------------------------------------------ covers
  c_adopt_and_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) first_issue_decided && rp_redirect);

  // A first issue fetched before the last redirect: another decode epoch than the fetch epoch.
  c_first_issue_wrong_path :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_issue_decided && (cap_decode_epoch != fetch_epoch_reg));

  c_first_issue_no_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) first_issue && !fetch_seen_reg);

  c_first_issue_same_cycle_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_issue_decided && cap_fetch_valid && (cap_fetch_epoch != fetch_epoch_reg));

  // The undecided path's rows: the fetch decides in the first issue's own cycle and later.
  c_fetch_decides_first_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_issue && !fetch_seen_reg && !redirect_claim && row_fetch);

  c_fetch_decides_later :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && undecided_reg && !redirect_claim && row_fetch);

  c_issue_other_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
      undecided_cycle && !redirect_claim && !row_fetch && row_issue);

  c_kill_unmarked :
  cover property (@(posedge clk) disable iff (!rst_n)
      undecided_cycle && !redirect_claim && !row_fetch && !row_issue && row_kill);

  c_redirect_decides :
  cover property (@(posedge clk) disable iff (!rst_n) undecided_cycle && rp_redirect);

  c_resync_with_completion :
  cover property (@(posedge clk) disable iff (!rst_n) path_resync && cap_exec_fire);

  // Once resynchronised: an old-epoch issue judged against the epoch in force, with no resync.
  c_old_issue_resynced :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_active && undecided_reg && resynced_reg && cap_decode_fire &&
      (cap_decode_epoch != mon_epoch) && !path_resync);

  // The fetch row still moves the epoch after a resync by the kill row.
  c_fetch_resync_after_kill :
  cover property (@(posedge clk) disable iff (!rst_n)
      resynced_reg && resynced_by_kill_reg && fetch_row_resync && path_resync);

endmodule

bind apron_epoch_check apron_epoch_check_sva #(
    .EPOCH_W(EPOCH_W)
) u_apron_epoch_check_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .check_active     (check_active),
    .cap_decode_fire  (cap_decode_fire),
    .cap_decode_epoch (cap_decode_epoch),
    .rp_redirect      (rp_redirect),
    .cap_exec_fire    (cap_exec_fire),
    .cap_exec_kill    (cap_exec_kill),
    .cap_exec_redirect(cap_exec_redirect),
    .comp_tracked     (comp_tracked),
    .comp_wrong       (comp_wrong),
    .comp_unmarked    (comp_unmarked),
    .reg_write        (reg_write),
    .cap_dmem_valid   (cap_dmem_valid),
    .cap_dmem_write   (cap_dmem_write),
    .old_valid        (old_valid),
    .old_wrong        (old_wrong),
    .cap_fetch_valid  (cap_fetch_valid),
    .cap_fetch_epoch  (cap_fetch_epoch),
    .mon_epoch        (mon_epoch),
    .mon_epoch_valid  (mon_epoch_valid),
    .path_resync      (path_resync),
    .stale_reg_flag   (stale_reg_flag),
    .stale_mem_flag   (stale_mem_flag),
    .fetch_epoch_reg  (fetch_epoch_reg),
    .fetch_seen_reg   (fetch_seen_reg),
    .undecided_reg    (undecided_reg),
    .resynced_reg     (resynced_reg),
    .epoch_reg        (epoch_reg)
);
