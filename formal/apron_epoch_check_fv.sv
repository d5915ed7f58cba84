// Formal harness of apron_epoch_check's arming (block specification, "Arming", "Unit
// interfaces"): free inputs with reset in operation, a shadow of the fetch side and of the
// monitor epoch, and immediate assertions for sby: the first active issue is judged against and
// adopts the latest fetch epoch of an earlier cycle, else its own decode epoch; fetch_seen_reg is
// 0 from reset until a captured fetch (the concurrent twins: sva/apron_epoch_check_sva.sv).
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
    input wire               comp_tracked,
    input wire               comp_wrong,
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
  wire               stale_reg_flag;
  wire               stale_mem_flag;

  apron_epoch_check #(
      .EPOCH_W(EPOCH_W)
  ) u_epoch_check (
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
      .stale_mem_flag  (stale_mem_flag)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset in operation included. The run starts in reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // The fetch side: the epoch of the latest captured fetch since reset, in any state. The
  // monitor epoch: cleared when not checking-active, set by the first active issue to the
  // adopted epoch (+ 1 if it redirects), advanced by a right-path redirect.
  reg                f_fetch_seen;
  reg  [EPOCH_W-1:0] f_fetch_epoch;
  reg                f_valid;
  reg  [EPOCH_W-1:0] f_epoch;
  // For the covers only: a fetch was captured before the last reset.
  reg                f_fetch_before_reset;

  wire               f_first_issue = check_active && cap_decode_fire && !f_valid;
  // A fetch in the first issue's own cycle is not yet in the shadow, so it does not count.
  wire [EPOCH_W-1:0] f_adopted = f_fetch_seen ? f_fetch_epoch : cap_decode_epoch;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_fetch_seen <= 1'b0;
    end else if (cap_fetch_valid) begin
      f_fetch_seen  <= 1'b1;
      f_fetch_epoch <= cap_fetch_epoch;
    end
    if (!rst_n || !check_active) begin
      f_valid <= 1'b0;
    end else if (f_first_issue) begin
      f_valid <= 1'b1;
      f_epoch <= rp_redirect ? (f_adopted + EpochOne) : f_adopted;
    end else if (f_valid && rp_redirect) begin
      f_epoch <= f_epoch + EpochOne;
    end
    if (!rst_n) f_fetch_before_reset <= f_fetch_before_reset || f_fetch_seen;
  end

  initial f_fetch_before_reset = 1'b0;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid && rst_n) begin
      // The arming rule, through the ports: at the first checking-active issue the epoch in
      // force is the latest earlier fetch's, else the issue's decode epoch.
      if (check_active && cap_decode_fire && !mon_epoch_valid) begin
        a_first_issue_epoch : assert (mon_epoch == f_adopted);
      end
      a_valid_exact : assert (mon_epoch_valid == f_valid);
      if (f_valid) begin
        a_epoch_exact : assert (mon_epoch == f_epoch);
      end
      // The fetch epoch register: 0 from reset until a captured fetch, then the latest one.
      if (!f_fetch_seen) begin
        a_fetch_unseen : assert (!u_epoch_check.fetch_seen_reg);
      end else begin
        a_fetch_seen :
        assert (u_epoch_check.fetch_seen_reg && u_epoch_check.fetch_epoch_reg == f_fetch_epoch);
      end
      // An old-epoch first issue next to a newer fetch, a same-cycle fetch of another epoch, a
      // decode-epoch adoption after a reset that forgot a fetch, a redirecting first issue.
      c_first_issue_wrong_path :
      cover (f_first_issue && f_fetch_seen && cap_decode_epoch != f_adopted);
      c_first_issue_same_cycle_fetch :
      cover (f_first_issue && f_fetch_seen && cap_fetch_valid && cap_fetch_epoch != f_adopted);
      c_first_issue_reset_forgot : cover (f_first_issue && !f_fetch_seen && f_fetch_before_reset);
      c_first_issue_redirect : cover (f_first_issue && f_fetch_seen && rp_redirect);
    end
  end

endmodule
