// Bound checker for apron_timebase: the cycle counter from reset and the packer-stage
// elapsed count with its saturation flag (block specification, "Trace path").
`include "apron_defs.vh"

module apron_timebase_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        start_write,
    input wire        pack_write,
    input wire [63:0] cycle_count,
    input wire [63:0] elapsed,
    input wire        delta_sat
);

  localparam logic [63:0] DeltaMax = {48'd0, `APRON_DELTA_MAX};

  // Cycle 0 is the first cycle after reset; the reset itself is synchronous.
  a_count_from_reset :
  assert property (@(posedge clk) !rst_n |=> cycle_count == 64'd0)
  else $error("timebase: cycle_count is %0d in the first cycle after reset", cycle_count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cycle_count == $past(
      cycle_count
  ) + 64'd1)
  else $error("timebase: cycle_count did not advance by one");

  // The start record of the arming cycle restarts the count at zero for the next event cycle.
  a_elapsed_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_write |=> elapsed == 64'd0)
  else $error("timebase: elapsed is %0d after start_write", elapsed);

  // A packer-stage record is of the previous event cycle, so one cycle has passed since it.
  a_elapsed_after_pack :
  assert property (@(posedge clk) disable iff (!rst_n) pack_write && !start_write |=>
      elapsed == 64'd1)
  else $error("timebase: elapsed is %0d after pack_write", elapsed);

  a_elapsed_step :
  assert property (@(posedge clk) disable iff (!rst_n) !start_write && !pack_write |=>
      elapsed == $past(
      elapsed
  ) + 64'd1)
  else $error("timebase: elapsed did not advance by one without a write");

  a_delta_sat :
  assert property (@(posedge clk) disable iff (!rst_n) delta_sat == (elapsed == DeltaMax))
  else $error("timebase: delta_sat is %0b with elapsed %0d", delta_sat, elapsed);

endmodule

bind apron_timebase apron_timebase_sva u_timebase_sva (.*);
