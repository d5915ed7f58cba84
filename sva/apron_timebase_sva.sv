// Bound checker for apron_timebase: the cycle counter from reset or the shared-time sample,
// the sticky step check with its clear, and the packer-stage elapsed count with its
// saturation flag (block specification, "Timebase" and "Trace path").
`include "apron_defs.vh"

module apron_timebase_sva #(
    parameter integer EXT_TIMEBASE = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] ts_value,
    input wire        ts_step_clear,
    input wire        start_write,
    input wire        pack_write,
    input wire [63:0] cycle_count,
    input wire [63:0] elapsed,
    input wire        delta_sat,
    input wire        ts_step_err
);

  localparam logic [63:0] DeltaMax = {48'd0, `APRON_DELTA_MAX};

  generate
    if (EXT_TIMEBASE == 0) begin : g_counter
      // Cycle 0 is the first cycle after reset; the reset itself is synchronous.
      a_count_from_reset :
      assert property (@(posedge clk) !rst_n |=> cycle_count == 64'd0)
      else $error("timebase: cycle_count is %0d in the first cycle after reset", cycle_count);

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cycle_count == $past(
          cycle_count
      ) + 64'd1)
      else $error("timebase: cycle_count did not advance by one");

      a_no_step_error :
      assert property (@(posedge clk) disable iff (!rst_n) !ts_step_err)
      else $error("timebase: TS_STEP set without the shared timebase");
    end else begin : g_shared
      // The sample is a capture-stage register: ts_value of the previous cycle, reset cycles
      // included (deliberately not disabled by reset).
      logic sampled = 1'b0;
      always_ff @(posedge clk) sampled <= 1'b1;

      a_sample :
      assert property (@(posedge clk) sampled |=> cycle_count == $past(ts_value))
      else $error("timebase: cycle_count is not ts_value of the previous cycle");

      // Shadow of the step check: a previous sample taken out of reset, and that sample.
      logic        step_valid;
      logic [63:0] prev_sample;
      always_ff @(posedge clk) begin
        step_valid  <= rst_n;
        prev_sample <= cycle_count;
      end
      wire bad_step = step_valid && (cycle_count != prev_sample + 64'd1);

      a_step_sets :
      assert property (@(posedge clk) disable iff (!rst_n) bad_step |=> ts_step_err)
      else $error("timebase: a time step other than one did not set TS_STEP");

      // Sticky: only CLEAR_TS_STEP, in a cycle without a new error, clears it.
      a_step_sticky :
      assert property (@(posedge clk) disable iff (!rst_n) ts_step_err && !ts_step_clear |=>
          ts_step_err)
      else $error("timebase: TS_STEP fell without CLEAR_TS_STEP");

      a_step_clear :
      assert property (@(posedge clk) disable iff (!rst_n) ts_step_clear && !bad_step |=>
          !ts_step_err)
      else $error("timebase: TS_STEP not cleared by CLEAR_TS_STEP");

      a_step_not_spurious :
      assert property (@(posedge clk) disable iff (!rst_n) !ts_step_err && !bad_step |=>
          !ts_step_err)
      else $error("timebase: TS_STEP set without a time step error");

      c_step_error :
      cover property (@(posedge clk) disable iff (!rst_n) bad_step && ts_step_clear);
    end
  endgenerate

  a_step_reset :
  assert property (@(posedge clk) !rst_n |=> !ts_step_err)
  else $error("timebase: TS_STEP set after reset");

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

bind apron_timebase apron_timebase_sva #(.EXT_TIMEBASE(EXT_TIMEBASE)) u_timebase_sva (.*);
