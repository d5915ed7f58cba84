// Bound checker of apron_lockstep at its ports: the error pair is always complementary and
// rises only with a mismatch pulse, the trigger is a single pulse that comes with a mismatch
// pulse, and nothing is flagged in the first cycles after reset.
module apron_lockstep_sva (
    input wire       clk,
    input wire       rst_n,
    input wire [6:0] mismatch_pulse,
    input wire [1:0] lockstep_err,
    input wire       irq,
    input wire       trigger
);

  localparam [1:0] ErrNone = 2'b01;
  localparam [1:0] ErrSet = 2'b10;

  a_err_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep_err == ErrNone || lockstep_err == ErrSet)
  else $error("lockstep: lockstep_err %b is not a complementary pair", lockstep_err);

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> lockstep_err == ErrNone && !trigger && !irq &&
      mismatch_pulse == 7'd0)
  else $error("lockstep: outputs after reset");

  a_err_rises_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep_err == ErrSet && $past(
      lockstep_err
  ) == ErrNone && $past(
      rst_n
  ) |-> mismatch_pulse != 7'd0)
  else $error("lockstep: lockstep_err set without a mismatch pulse");

  a_trigger_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |-> mismatch_pulse != 7'd0)
  else $error("lockstep: trigger without a mismatch pulse");

  a_trigger_single :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |=> !trigger)
  else $error("lockstep: trigger high for two cycles");

  c_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) trigger);

endmodule

bind apron_lockstep apron_lockstep_sva u_lockstep_sva (.*);
