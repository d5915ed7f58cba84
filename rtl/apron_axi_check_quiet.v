// apron_axi_check quiet run of one direction: the quiet count of the sync wait and the cycle
// that completes a run of QUIET capture cycles with none of the direction's VALIDs 1
// (doc/axi_check.rst, "Synchronisation").
`include "apron_axi_check_defs.vh"

module apron_axi_check_quiet (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            cap_aresetn,
    input  wire                            dir_valid,
    input  wire                            sync_wait,
    input  wire [`APRON_AXC_TIMEOUT_W-1:0] resp_timeout,
    output wire                            quiet_done
);

  localparam integer QUIET_W = `APRON_AXC_QUIET_W;
  localparam [QUIET_W-1:0] QUIET_ZERO = {QUIET_W{1'b0}};
  localparam [QUIET_W-1:0] QUIET_ONE = {{(QUIET_W - 1) {1'b0}}, 1'b1};
  localparam [QUIET_W-1:0] QUIET_DEFAULT = `APRON_AXC_QUIET_DEFAULT;

  // The count holds the quiet cycles of the sync wait before this one.
  reg  [QUIET_W-1:0] quiet_reg;
  reg  [QUIET_W-1:0] quiet_next;

  // QUIET is the response time-out, else a fixed run. The run completes when this cycle brings
  // the count to QUIET, or past it after the time-out was lowered. A run ends at QUIET (at most
  // 2^QUIET_W - 1) at the latest, so the count stays below its maximum and the increment
  // cannot wrap.
  wire [QUIET_W-1:0] quiet_len;
  wire [QUIET_W-1:0] quiet_inc;
  wire               quiet_cycle;
  wire               quiet_reached;

  assign quiet_len = (resp_timeout != {`APRON_AXC_TIMEOUT_W{1'b0}}) ? resp_timeout : QUIET_DEFAULT;
  assign quiet_inc = quiet_reg + QUIET_ONE;
  // A port-reset cycle ends the sync wait itself and a VALID restarts the run.
  assign quiet_cycle = cap_aresetn && sync_wait && !dir_valid;
  assign quiet_reached = (quiet_inc >= quiet_len);
  assign quiet_done = quiet_cycle && quiet_reached;

  // Outside the sync wait the count is 0, so that every sync wait begins a new run.
  always @* begin
    quiet_next = QUIET_ZERO;
    if (quiet_cycle && !quiet_reached) begin
      quiet_next = quiet_inc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg <= QUIET_ZERO;
    end else begin
      quiet_reg <= quiet_next;
    end
  end

endmodule
