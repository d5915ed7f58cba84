// Trace timebase: the 64-bit absolute time (the monitor's own cycle counter, or the shared time
// sampled at capture, with its step check) and the packer-stage elapsed count since the event
// cycle of the last written record, with its saturation flag for extension records.
`include "apron_defs.vh"

module apron_timebase #(
    parameter integer EXT_TIMEBASE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    // The shared time is read only with EXT_TIMEBASE = 1; with 0 the monitor counts its own
    // cycles and the port is left unused by design.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] ts_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        ts_step_clear,
    input  wire        start_write,
    input  wire        pack_write,
    output wire [63:0] cycle_count,
    output wire [63:0] elapsed,
    output wire        delta_sat,
    output wire        ts_step_err
);

  localparam [63:0] COUNT_ZERO = 64'd0;
  localparam [63:0] COUNT_ONE = 64'd1;
  localparam [63:0] ELAPSED_MAX = {48'd0, `APRON_DELTA_MAX};

  wire [63:0] time_now;
  wire        step_error;

  generate
    if (EXT_TIMEBASE != 0) begin : g_shared
      // The sample is a capture-stage register like the tap pins: loaded in every cycle,
      // reset cycles included, and not reset, so in cycle 0 it holds the last reset cycle's
      // value. The successor of each sample is registered beside it, so the step check is a
      // compare of two registers.
      reg [63:0] sample_reg;
      reg [63:0] sample_next;
      reg [63:0] successor_reg;
      reg [63:0] successor_next;
      // A previous sample exists from cycle 1 on.
      reg        prev_valid_reg;
      reg        prev_valid_next;

      always @* begin
        sample_next     = ts_value;
        successor_next  = sample_reg + COUNT_ONE;
        prev_valid_next = 1'b1;
      end

      always @(posedge clk) begin
        sample_reg    <= sample_next;
        successor_reg <= successor_next;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          prev_valid_reg <= 1'b0;
        end else begin
          prev_valid_reg <= prev_valid_next;
        end
      end

      assign time_now   = sample_reg;
      assign step_error = prev_valid_reg && (sample_reg != successor_reg);
    end else begin : g_own
      reg [63:0] cycle_count_reg;
      reg [63:0] cycle_count_next;

      always @* begin
        cycle_count_next = cycle_count_reg + COUNT_ONE;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          cycle_count_reg <= COUNT_ZERO;
        end else begin
          cycle_count_reg <= cycle_count_next;
        end
      end

      assign time_now   = cycle_count_reg;
      assign step_error = 1'b0;
    end
  endgenerate

  reg [63:0] elapsed_reg;
  reg [63:0] elapsed_next;
  reg        step_err_reg;
  reg        step_err_next;

  // The start record is written in its own event cycle, so the packer stage sees 0 in the
  // next cycle; a packer-stage record belongs to the previous cycle, so the count restarts
  // at 1. A step error in the cycle of its clear keeps the bit set.
  always @* begin
    elapsed_next = elapsed_reg + COUNT_ONE;
    if (start_write) begin
      elapsed_next = COUNT_ZERO;
    end else if (pack_write) begin
      elapsed_next = COUNT_ONE;
    end
    step_err_next = (step_err_reg && !ts_step_clear) || step_error;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      elapsed_reg  <= COUNT_ZERO;
      step_err_reg <= 1'b0;
    end else begin
      elapsed_reg  <= elapsed_next;
      step_err_reg <= step_err_next;
    end
  end

  assign cycle_count = time_now;
  assign elapsed     = elapsed_reg;
  assign delta_sat   = (elapsed_reg == ELAPSED_MAX);
  assign ts_step_err = step_err_reg;

endmodule
