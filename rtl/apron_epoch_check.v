// apron-trace epoch check: the monitor's own execute epoch, set at a session's first issue from
// the fetch side or, after a reset with no fetch captured, resolved on the undecided path from
// fetch, issue and kill evidence (path_resync); and the stale register and memory writes of
// wrong-path entries (block specification, "Arming" and "Violation classes").
`include "apron_defs.vh"

module apron_epoch_check #(
    parameter integer EPOCH_W = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               check_active,
    input  wire               cap_decode_fire,
    input  wire [EPOCH_W-1:0] cap_decode_epoch,
    input  wire               rp_redirect,
    input  wire               cap_exec_fire,
    input  wire               cap_exec_kill,
    input  wire               cap_exec_redirect,
    input  wire               comp_tracked,
    input  wire               comp_wrong,
    input  wire               comp_unmarked,
    input  wire               reg_write,
    input  wire               cap_dmem_valid,
    input  wire               cap_dmem_write,
    input  wire               old_valid,
    input  wire               old_wrong,
    input  wire               cap_fetch_valid,
    input  wire [EPOCH_W-1:0] cap_fetch_epoch,
    output wire [EPOCH_W-1:0] mon_epoch,
    output wire               mon_epoch_valid,
    output wire               path_resync,
    output wire               stale_reg_flag,
    output wire               stale_mem_flag
);

  localparam [EPOCH_W-1:0] EPOCH_ZERO = {EPOCH_W{1'b0}};
  localparam [EPOCH_W-1:0] EPOCH_ONE = {{(EPOCH_W - 1) {1'b0}}, 1'b1};

  reg  [EPOCH_W-1:0] epoch_reg;
  reg  [EPOCH_W-1:0] epoch_next;
  reg                epoch_valid_reg;
  reg                epoch_valid_next;
  reg                undecided_reg;
  reg                undecided_next;
  reg                resynced_reg;
  reg                resynced_next;
  reg  [EPOCH_W-1:0] epoch_in_force;
  reg  [EPOCH_W-1:0] fetch_epoch_reg;
  reg                fetch_seen_reg;

  wire               first_issue;
  wire               undecided;
  wire [EPOCH_W-1:0] working_epoch;
  wire               redirect_claim;
  wire               table_applies;
  wire               rows_open;
  wire               fetch_decides;
  wire               issue_differs;
  wire               unmarked_kill;

  // At pipe_empty no redirect is pending, so the fetch side is on the right path, while
  // instructions fetched before the last redirect may still wait to issue. The latest
  // fetch is therefore followed in every cycle, whatever the state; only reset forgets it.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_epoch_reg <= EPOCH_ZERO;
      fetch_seen_reg  <= 1'b0;
    end else if (cap_fetch_valid) begin
      fetch_epoch_reg <= cap_fetch_epoch;
      fetch_seen_reg  <= 1'b1;
    end
  end

  // A first issue with no fetch captured since reset cannot tell wrong-path from right-path
  // (a monitor reset while the front end waits): the path stays undecided until evidence.
  assign first_issue = check_active && cap_decode_fire && !epoch_valid_reg;
  assign undecided = (first_issue && !fetch_seen_reg) || (check_active && undecided_reg);
  // The working epoch is the one the undecided path assumes: the first issue's own decode
  // epoch in its cycle, the register after it.
  assign working_epoch = first_issue ? cap_decode_epoch : epoch_reg;
  // A redirect that is not killed may have its target fetched in the same cycle, so a fetch
  // there is no evidence of the old path's epoch; the redirect itself decides instead.
  assign redirect_claim = cap_exec_fire && cap_exec_redirect && !cap_exec_kill;
  assign table_applies = undecided && !redirect_claim;
  // A correct core issues at pipe_empty zero or more instructions of the epoch before the last
  // redirect, then the right epoch (that epoch + 1), and kills only wrong-path instructions;
  // the first of these pieces of evidence in the table of Arming sets the epoch. After the
  // first resync the epoch is the right one and old-epoch instructions may still wait behind,
  // so only the fetch side can move it again.
  assign rows_open = table_applies && !resynced_reg;
  assign fetch_decides = table_applies && cap_fetch_valid;
  assign issue_differs = cap_decode_fire && (cap_decode_epoch != working_epoch);
  assign unmarked_kill = cap_exec_fire && cap_exec_kill && comp_unmarked;

  // The epoch in force this cycle, against which the issue is judged; a redirect window opened
  // in the cycle expects it + 1. The first issue of a decided session takes the latest earlier
  // fetch's epoch (not one in its own cycle, which may be the target of its own redirect).
  always @* begin
    if (fetch_decides) begin
      epoch_in_force = cap_fetch_epoch;
    end else if (rows_open && issue_differs) begin
      epoch_in_force = cap_decode_epoch;
    end else if (rows_open && unmarked_kill) begin
      epoch_in_force = working_epoch + EPOCH_ONE;
    end else if (undecided) begin
      epoch_in_force = working_epoch;
    end else if (first_issue) begin
      epoch_in_force = fetch_epoch_reg;
    end else begin
      epoch_in_force = epoch_reg;
    end
  end

  // A changed epoch on the undecided path means every entry stored under the working epoch was
  // on the wrong path: the scoreboard marks them all in this cycle.
  assign path_resync = undecided && (epoch_in_force != working_epoch);

  always @* begin
    epoch_valid_next = epoch_valid_reg || first_issue;
    // Split redirection: a right-path redirect moves execute to the next epoch, modulo
    // 2^EPOCH_W; a first issue that redirects at once lands on the epoch in force + 1.
    epoch_next       = rp_redirect ? (epoch_in_force + EPOCH_ONE) : epoch_in_force;
    // A fetch counted by the table or a right-path redirect decides the path. undecided is 0
    // outside checking-active cycles, so the register clears there as well.
    undecided_next   = undecided && !fetch_decides && !rp_redirect;
    resynced_next    = undecided_next && (resynced_reg || path_resync);
    if (!check_active) begin
      epoch_next       = EPOCH_ZERO;
      epoch_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg       <= EPOCH_ZERO;
      epoch_valid_reg <= 1'b0;
      undecided_reg   <= 1'b0;
      resynced_reg    <= 1'b0;
    end else begin
      epoch_reg       <= epoch_next;
      epoch_valid_reg <= epoch_valid_next;
      undecided_reg   <= undecided_next;
      resynced_reg    <= resynced_next;
    end
  end

  assign mon_epoch = epoch_in_force;
  assign mon_epoch_valid = epoch_valid_reg;

  // reg_write (from the retire unit) excludes x0; an untracked completion is not checked.
  assign stale_reg_flag = check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong;
  // A same-cycle insert is the oldest only when nothing else is in flight (old_valid says so).
  assign stale_mem_flag  = check_active && cap_dmem_valid && cap_dmem_write && old_valid
                        && old_wrong;

endmodule
