// Bound checker of apron_axi_check_hs (doc/axi_check.rst, "Rules"): a port-reset cycle has no
// beat and only the reset-valid rule, the handshake rules need a wait begun in the previous
// cycle, and one wait raises the READY time-out at most once.
module apron_axi_check_hs_sva #(
    parameter integer PAYLOAD_W = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 cap_aresetn,
    input wire                 cap_valid,
    input wire                 cap_ready,
    input wire [PAYLOAD_W-1:0] cap_payload,
    input wire [         15:0] ready_timeout,
    input wire                 fire,
    input wire                 rule_reset_valid,
    input wire                 rule_valid_drop,
    input wire                 rule_payload,
    input wire                 rule_ready_timeout
);

  a_fire_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire == (cap_aresetn && cap_valid && cap_ready))
  else $error("axi_check hs: fire %b with valid %b ready %b", fire, cap_valid, cap_ready);

  a_reset_cycle_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cap_aresetn |-> !fire && !rule_valid_drop && !rule_payload && !rule_ready_timeout)
  else $error("axi_check hs: a rule other than reset-valid in a port-reset cycle");

  a_drop_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rule_valid_drop |-> $past(
      cap_aresetn && cap_valid && !cap_ready
  ) && !cap_valid)
  else $error("axi_check hs: VALID_DROP without a wait in the previous cycle");

  a_payload_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rule_payload |-> $past(
      cap_aresetn && cap_valid && !cap_ready
  ) && cap_valid && (cap_payload != $past(
      cap_payload
  )))
  else $error("axi_check hs: PAYLOAD without a wait or a change");

  a_timeout_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_ready_timeout |-> cap_aresetn && cap_valid && !cap_ready && (ready_timeout != 16'd0))
  else $error("axi_check hs: READY time-out outside a stall");

  // Fired in the current wait, with the threshold unchanged since.
  logic fired_in_wait;
  wire  stall = cap_aresetn && cap_valid && !cap_ready;
  always @(posedge clk) begin
    if (!rst_n || !stall || ($past(ready_timeout) != ready_timeout)) begin
      fired_in_wait <= 1'b0;
    end else if (rule_ready_timeout) begin
      fired_in_wait <= 1'b1;
    end
  end

  a_timeout_once :
  assert property (@(posedge clk) disable iff (!rst_n) rule_ready_timeout && $stable(
      ready_timeout
  ) |-> !fired_in_wait)
  else $error("axi_check hs: a second READY time-out in one wait");

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rule_ready_timeout);
  c_payload :
  cover property (@(posedge clk) disable iff (!rst_n) rule_payload);

endmodule
