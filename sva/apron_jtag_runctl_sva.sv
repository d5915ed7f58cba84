// Bound checker of apron_jtag_runctl: the core-side handshake (never both requests, halt_req
// held until halted, resume_req held until halted falls) and a trigger halting in the next
// cycle while running.
`include "apron_jtag_defs.vh"

module apron_jtag_runctl_sva #(
    parameter integer NUM_TRIG = 4
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              halt_req,
    input wire                              resume_req,
    input wire                              halted,
    input wire                              running,
    input wire                              trig_hit,
    input wire [`APRON_JTAG_RC_STATE_W-1:0] state_reg,
    input wire [   `APRON_JTAG_CAUSE_W-1:0] cause_reg,
    input wire                              stepping_reg,
    input wire [    `APRON_JTAG_STEP_W-1:0] steps_reg
);

  a_requests_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(halt_req && resume_req))
  else $error("jtag_runctl: halt_req and resume_req both high");

  a_requests_follow_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_req == (state_reg == `APRON_JTAG_HALT_WAIT)
      && resume_req == (state_reg == `APRON_JTAG_RESUME_WAIT))
  else $error("jtag_runctl: requests %b %b in state %0d", halt_req, resume_req, state_reg);

  a_halt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) halt_req && !halted |=> halt_req)
  else $error("jtag_runctl: halt_req dropped before halted");

  a_halt_req_released :
  assert property (@(posedge clk) disable iff (!rst_n) halt_req && halted |=> !halt_req)
  else $error("jtag_runctl: halt_req held after halted");

  a_resume_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) resume_req && halted |=> resume_req)
  else $error("jtag_runctl: resume_req dropped while still halted");

  a_trigger_halts_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) running && trig_hit |=> halt_req && cause_reg == `APRON_JTAG_CAUSE_TRIGGER)
  else $error("jtag_runctl: an unmasked trigger did not raise halt_req in the next cycle");

  a_steps_only_while_stepping :
  assert property (@(posedge clk) disable iff (!rst_n) !stepping_reg |-> steps_reg == '0)
  else $error("jtag_runctl: STEP_REMAINING %0d while not stepping", steps_reg);

endmodule

bind apron_jtag_runctl apron_jtag_runctl_sva #(.NUM_TRIG(NUM_TRIG)) u_jtag_runctl_sva (.*);
