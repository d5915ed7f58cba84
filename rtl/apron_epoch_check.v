// apron-trace epoch check: the monitor's own execute epoch, and the stale register and
// memory writes of wrong-path entries (block specification, "Violation classes").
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
    input  wire               comp_tracked,
    input  wire               comp_wrong,
    input  wire               reg_write,
    input  wire               cap_dmem_valid,
    input  wire               cap_dmem_write,
    input  wire               old_valid,
    input  wire               old_wrong,
    input  wire               cap_fetch_valid,
    input  wire [EPOCH_W-1:0] cap_fetch_epoch,
    output wire [EPOCH_W-1:0] mon_epoch,
    output wire               mon_epoch_valid,
    output wire               stale_reg_flag,
    output wire               stale_mem_flag
);

  localparam [EPOCH_W-1:0] EPOCH_ZERO = {EPOCH_W{1'b0}};
  localparam [EPOCH_W-1:0] EPOCH_ONE = {{(EPOCH_W - 1) {1'b0}}, 1'b1};

  reg  [EPOCH_W-1:0] epoch_reg;
  reg  [EPOCH_W-1:0] epoch_next;
  reg                epoch_valid_reg;
  reg                epoch_valid_next;
  reg  [EPOCH_W-1:0] epoch_base;
  reg  [EPOCH_W-1:0] fetch_epoch_reg;
  reg                fetch_seen_reg;

  wire               first_issue;
  wire [EPOCH_W-1:0] first_epoch;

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

  // The first issue of a session takes the epoch of the latest earlier fetch (not a fetch
  // in its own cycle, which may be the target of its own redirect); with no fetch seen since
  // reset it can only take its own decode epoch.
  assign first_issue = check_active && cap_decode_fire && !epoch_valid_reg;
  assign first_epoch = fetch_seen_reg ? fetch_epoch_reg : cap_decode_epoch;

  always @* begin
    epoch_base       = first_issue ? first_epoch : epoch_reg;
    epoch_valid_next = epoch_valid_reg || first_issue;
    // Split redirection: a right-path redirect moves execute to the next epoch, modulo
    // 2^EPOCH_W; a first issue that redirects at once lands on the adopted epoch + 1.
    epoch_next       = rp_redirect ? (epoch_base + EPOCH_ONE) : epoch_base;
    if (!check_active) begin
      epoch_next       = EPOCH_ZERO;
      epoch_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg       <= EPOCH_ZERO;
      epoch_valid_reg <= 1'b0;
    end else begin
      epoch_reg       <= epoch_next;
      epoch_valid_reg <= epoch_valid_next;
    end
  end

  // The epoch in force this cycle: at the first issue of a session it is the adopted epoch,
  // against which that issue is judged, and a redirect window it opens expects epoch + 1.
  assign mon_epoch = epoch_base;
  assign mon_epoch_valid = epoch_valid_reg;

  // reg_write (from the retire unit) excludes x0; an untracked completion is not checked.
  assign stale_reg_flag = check_active && reg_write && cap_exec_fire && comp_tracked && comp_wrong;
  // A same-cycle insert is the oldest only when nothing else is in flight (old_valid says so).
  assign stale_mem_flag  = check_active && cap_dmem_valid && cap_dmem_write && old_valid
                        && old_wrong;

endmodule
