// Trace timebase: the 64-bit cycle counter and the packer-stage elapsed count since the event
// cycle of the last written record, with its saturation flag for extension records.
`include "apron_defs.vh"

module apron_timebase (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start_write,
    input  wire        pack_write,
    output wire [63:0] cycle_count,
    output wire [63:0] elapsed,
    output wire        delta_sat
);

  localparam [63:0] COUNT_ZERO = 64'd0;
  localparam [63:0] COUNT_ONE = 64'd1;
  localparam [63:0] ELAPSED_MAX = {48'd0, `APRON_DELTA_MAX};

  reg [63:0] cycle_count_reg;
  reg [63:0] cycle_count_next;
  reg [63:0] elapsed_reg;
  reg [63:0] elapsed_next;

  // The start record is written in its own event cycle, so the packer stage sees 0 in the
  // next cycle; a packer-stage record belongs to the previous cycle, so the count restarts
  // at 1.
  always @* begin
    cycle_count_next = cycle_count_reg + COUNT_ONE;
    elapsed_next = elapsed_reg + COUNT_ONE;
    if (start_write) begin
      elapsed_next = COUNT_ZERO;
    end else if (pack_write) begin
      elapsed_next = COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count_reg <= COUNT_ZERO;
      elapsed_reg     <= COUNT_ZERO;
    end else begin
      cycle_count_reg <= cycle_count_next;
      elapsed_reg     <= elapsed_next;
    end
  end

  assign cycle_count = cycle_count_reg;
  assign elapsed = elapsed_reg;
  assign delta_sat = (elapsed_reg == ELAPSED_MAX);

endmodule
