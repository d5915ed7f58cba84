// apron_axi_check handshake rules of one channel: VALID high in the port's reset, VALID dropped
// or payload changed while waiting for READY, and the READY time-out; also the channel's beat.
`include "apron_axi_check_defs.vh"

module apron_axi_check_hs #(
    parameter integer PAYLOAD_W = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            cap_aresetn,
    input  wire                            cap_valid,
    input  wire                            cap_ready,
    input  wire [           PAYLOAD_W-1:0] cap_payload,
    input  wire [`APRON_AXC_TIMEOUT_W-1:0] ready_timeout,
    output wire                            fire,
    output wire                            rule_reset_valid,
    output wire                            rule_valid_drop,
    output wire                            rule_payload,
    output wire                            rule_ready_timeout
);

  localparam integer TO_W = `APRON_AXC_TIMEOUT_W;
  localparam [TO_W-1:0] WAIT_ONE = {{(TO_W - 1) {1'b0}}, 1'b1};
  localparam [TO_W-1:0] WAIT_MAX = {TO_W{1'b1}};

  // waiting: the previous cycle (not a port-reset cycle) had VALID without READY.
  reg                  waiting_reg;
  reg  [PAYLOAD_W-1:0] payload_reg;
  reg  [     TO_W-1:0] wait_count_reg;

  wire                 stall;
  wire [     TO_W-1:0] wait_count_next;

  assign stall = cap_aresetn && cap_valid && !cap_ready;
  assign fire = cap_aresetn && cap_valid && cap_ready;
  assign rule_reset_valid = !cap_aresetn && cap_valid;
  assign rule_valid_drop = cap_aresetn && waiting_reg && !cap_valid;
  assign rule_payload = cap_aresetn && waiting_reg && cap_valid && (cap_payload != payload_reg);
  // The wait count stops at its maximum; the rule fires only in the cycle it reaches the
  // threshold, so one wait fires once.
  assign wait_count_next = !stall ? {TO_W{1'b0}}
                         : (wait_count_reg == WAIT_MAX) ? WAIT_MAX : wait_count_reg + WAIT_ONE;
  assign rule_ready_timeout = stall && (ready_timeout != {TO_W{1'b0}})
                           && (wait_count_reg != WAIT_MAX) && (wait_count_next == ready_timeout);

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg    <= 1'b0;
      wait_count_reg <= {TO_W{1'b0}};
    end else begin
      waiting_reg    <= stall;
      wait_count_reg <= wait_count_next;
    end
  end

  // The payload is compared only while waiting, which reset clears.
  always @(posedge clk) begin
    payload_reg <= cap_payload;
  end

endmodule
