// Trace funnel timebase: the shared 64-bit time, 0 in the first cycle after reset and +1 a cycle.
// It reads all ones while reset is held, so that it steps by one into the first cycle out of reset.
`include "apron_defs.vh"

module apron_funnel_timebase (
    input  wire        clk,
    input  wire        rst_n,
    output wire [63:0] ts_value
);

  localparam [63:0] COUNT_ZERO = 64'd0;
  localparam [63:0] COUNT_ONE = 64'd1;
  localparam [63:0] COUNT_RESET_VIEW = {64{1'b1}};

  reg  [63:0] count_reg;
  wire [63:0] count_next;

  assign count_next = count_reg + COUNT_ONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= COUNT_ZERO;
    end else begin
      count_reg <= count_next;
    end
  end

  // A register cannot tell the last reset cycle from the first cycle after it (both follow a
  // clock edge with reset low), so reset itself selects the value a monitor samples last
  // before it leaves reset: all ones, one below the first count.
  assign ts_value = rst_n ? count_reg : COUNT_RESET_VIEW;

endmodule
