// Formal harness of apron_epoch_check (block specification, "Arming", "Unit interfaces"): free
// inputs with reset in operation, a shadow of the fetch side, the monitor epoch register, its
// valid bit and the undecided path with its resynchronised state, and immediate assertions for
// sby that the epoch in force, path_resync and every register are exact (the concurrent twins:
// the unit's bound checker).
`include "apron_defs.vh"

module apron_epoch_check_fv #(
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
    input wire [EPOCH_W-1:0] cap_fetch_epoch
);

  localparam [EPOCH_W-1:0] EpochOne = {{(EPOCH_W - 1) {1'b0}}, 1'b1};

  wire [EPOCH_W-1:0] mon_epoch;
  wire               mon_epoch_valid;
  wire               path_resync;
  wire               stale_reg_flag;
  wire               stale_mem_flag;

  apron_epoch_check #(
      .EPOCH_W(EPOCH_W)
  ) u_epoch_check (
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
      .stale_mem_flag   (stale_mem_flag)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset in operation included. The run starts in reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // The fetch side: the epoch of the latest captured fetch since reset, in any state. The
  // monitor epoch register: the epoch in force (+ 1 on rp_redirect) at the end of every
  // checking-active cycle; after reset or an inactive cycle its value is not specified
  // (f_epoch_known 0). The valid register and the undecided path: cleared by reset and by
  // inactive cycles, set by an issue and by an undecided cycle left undecided. The path is
  // resynchronised after an undecided cycle left undecided that already was or had a resync.
  reg f_fetch_seen;
  reg [EPOCH_W-1:0] f_fetch_epoch;
  reg f_valid;
  reg f_undecided;
  reg f_resynced;
  reg [EPOCH_W-1:0] f_epoch;
  reg f_epoch_known;
  // For the covers only: a fetch was captured before the last reset; the resync that set
  // f_resynced came from the kill row.
  reg f_fetch_before_reset;
  reg f_resynced_by_kill;

  wire f_first_issue = check_active && cap_decode_fire && !f_valid;
  // A fetch in the first issue's own cycle is not yet in the shadow, so it does not count.
  wire f_first_decided = f_first_issue && f_fetch_seen;
  wire f_undecided_cycle = (f_first_issue && !f_fetch_seen) || (check_active && f_undecided);
  // Where the shadow does not know the register, the unit's own value is taken.
  wire [EPOCH_W-1:0] f_register = f_epoch_known ? f_epoch : u_epoch_check.epoch_reg;
  wire [EPOCH_W-1:0] f_working = f_first_issue ? cap_decode_epoch : f_register;
  // The table is not applied in a cycle whose execute fire redirects without kill: a fetch
  // in it may be that redirect's target.
  wire f_redirect_claim = cap_exec_fire && cap_exec_redirect && !cap_exec_kill;
  wire f_row_fetch = cap_fetch_valid;
  // The issue and kill rows apply only until the path is resynchronised.
  wire f_row_issue = !f_resynced && cap_decode_fire && cap_decode_epoch != f_working;
  wire f_row_kill = !f_resynced && cap_exec_fire && cap_exec_kill && comp_unmarked;
  wire [EPOCH_W-1:0] f_table =
      f_redirect_claim ? f_working :
      f_row_fetch ? cap_fetch_epoch :
      f_row_issue ? cap_decode_epoch :
      f_row_kill ? f_working + EpochOne : f_working;
  wire [EPOCH_W-1:0] f_in_force =
      f_first_decided ? f_fetch_epoch : f_undecided_cycle ? f_table : f_register;
  wire f_resync = f_undecided_cycle && f_table != f_working;
  wire f_undecided_next = f_undecided_cycle && !(f_row_fetch && !f_redirect_claim) && !rp_redirect;
  wire f_kill_row_resync =
      f_undecided_cycle && !f_redirect_claim && !f_row_fetch && !f_row_issue && f_row_kill;
  wire f_fetch_row_resync =
      f_undecided_cycle && !f_redirect_claim && f_row_fetch && cap_fetch_epoch != f_working;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_fetch_seen <= 1'b0;
    end else if (cap_fetch_valid) begin
      f_fetch_seen  <= 1'b1;
      f_fetch_epoch <= cap_fetch_epoch;
    end
    f_epoch_known <= rst_n && check_active;
    if (rst_n && check_active) f_epoch <= f_in_force + (rp_redirect ? EpochOne : {EPOCH_W{1'b0}});
    if (!rst_n || !check_active) begin
      f_valid            <= 1'b0;
      f_undecided        <= 1'b0;
      f_resynced         <= 1'b0;
      f_resynced_by_kill <= 1'b0;
    end else begin
      if (cap_decode_fire) f_valid <= 1'b1;
      f_undecided        <= f_undecided_next;
      f_resynced         <= f_undecided_next && (f_resynced || f_resync);
      f_resynced_by_kill <= f_undecided_next && (f_resynced_by_kill || f_kill_row_resync);
    end
    // Only a fetch captured in the run counts, not the free initial state of the shadow.
    if (!rst_n && f_past_valid) f_fetch_before_reset <= f_fetch_before_reset || f_fetch_seen;
  end

  initial f_fetch_before_reset = 1'b0;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid && rst_n) begin
      // The epoch in force: at a decided first issue the latest earlier fetch's; in an
      // undecided cycle the table's; else the register.
      if (f_first_decided) begin
        a_in_force_first_issue : assert (mon_epoch == f_fetch_epoch);
      end
      if (f_undecided_cycle) begin
        a_in_force_undecided : assert (mon_epoch == f_table);
      end
      if (!f_first_decided && !f_undecided_cycle) begin
        a_in_force_register : assert (mon_epoch == u_epoch_check.epoch_reg);
      end
      a_resync_exact : assert (path_resync == f_resync);
      // The registers at the start of the cycle.
      if (f_epoch_known) begin
        a_register_exact : assert (u_epoch_check.epoch_reg == f_epoch);
      end
      a_valid_exact : assert (mon_epoch_valid == f_valid);
      a_undecided_exact : assert (u_epoch_check.undecided_reg == f_undecided);
      a_resynced_exact : assert (u_epoch_check.resynced_reg == f_resynced);
      // The fetch epoch register: 0 from reset until a captured fetch, then the latest one.
      if (!f_fetch_seen) begin
        a_fetch_unseen : assert (!u_epoch_check.fetch_seen_reg);
      end else begin
        a_fetch_seen :
        assert (u_epoch_check.fetch_seen_reg && u_epoch_check.fetch_epoch_reg == f_fetch_epoch);
      end
      a_stale_reg_exact :
      assert (stale_reg_flag == (check_active && reg_write && cap_exec_fire && comp_tracked &&
                                 comp_wrong));
      a_stale_mem_exact :
      assert (stale_mem_flag == (check_active && cap_dmem_valid && cap_dmem_write && old_valid &&
                                 old_wrong));

      // Decided first issues: an old-epoch one, one beside a same-cycle fetch of another epoch,
      // one that redirects; an undecided one after a reset that forgot a fetch.
      c_first_issue_wrong_path : cover (f_first_decided && cap_decode_epoch != f_fetch_epoch);
      c_first_issue_same_cycle_fetch :
      cover (f_first_decided && cap_fetch_valid && cap_fetch_epoch != f_fetch_epoch);
      c_first_issue_redirect : cover (f_first_decided && rp_redirect);
      c_first_issue_reset_forgot : cover (f_first_issue && !f_fetch_seen && f_fetch_before_reset);
      // Each row of the table: the fetch decides in the first issue's own cycle and later; an
      // issue of another epoch; a kill; a right-path redirect decides, its fetch excluded.
      c_fetch_decides_first_issue :
      cover (f_first_issue && !f_fetch_seen && !f_redirect_claim && f_row_fetch &&
             cap_fetch_epoch != cap_decode_epoch);
      c_fetch_decides_later :
      cover (check_active && f_undecided && !f_redirect_claim && f_row_fetch &&
             cap_fetch_epoch != f_working);
      c_issue_other_epoch :
      cover (check_active && f_undecided && !f_redirect_claim && !f_row_fetch && f_row_issue);
      c_kill_unmarked :
      cover (f_undecided_cycle && !f_redirect_claim && !f_row_fetch && !f_row_issue && f_row_kill);
      c_redirect_decides :
      cover (check_active && f_undecided && f_redirect_claim && rp_redirect && f_row_fetch &&
             cap_fetch_epoch != f_working);
      c_resync_with_completion : cover (path_resync && cap_exec_fire && comp_tracked);
      // Once resynchronised: an old-epoch issue (decode epoch not the epoch in force) with no
      // resync, and a fetch that still moves the epoch after a resync by the kill row.
      c_old_issue_resynced :
      cover (check_active && f_undecided && f_resynced && cap_decode_fire &&
             cap_decode_epoch != mon_epoch && !path_resync);
      c_fetch_resync_after_kill :
      cover (f_resynced && f_resynced_by_kill && f_fetch_row_resync && path_resync);
    end
  end

endmodule
