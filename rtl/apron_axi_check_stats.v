// apron_axi_check statistics of one direction: completed transactions, summed and maximum
// latency and the tracked high-water mark, all saturating and cleared by software.
`include "apron_axi_check_defs.vh"

module apron_axi_check_stats (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          clear,
    input  wire                          complete,
    input  wire [  `APRON_AXC_AGE_W-1:0] complete_latency,
    input  wire [`APRON_AXC_TRACK_W-1:0] tracked_next,
    output wire [                  31:0] completed,
    output wire [                  63:0] lat_sum,
    output wire [  `APRON_AXC_AGE_W-1:0] lat_max,
    output wire [`APRON_AXC_TRACK_W-1:0] high_water
);

  localparam integer AGE_W = `APRON_AXC_AGE_W;
  localparam integer CW = `APRON_AXC_TRACK_W;
  localparam [31:0] COMPLETED_MAX = 32'hFFFFFFFF;
  localparam [64:0] SUM_MAX = {1'b0, 64'hFFFFFFFFFFFFFFFF};

  reg  [   31:0] completed_reg;
  reg  [   31:0] completed_next;
  reg  [   63:0] lat_sum_reg;
  reg  [   63:0] lat_sum_next;
  reg  [AGE_W-1:0] lat_max_reg;
  reg  [AGE_W-1:0] lat_max_next;
  reg  [   CW-1:0] high_water_reg;
  reg  [   CW-1:0] high_water_next;
  wire [   31:0] completed_base;
  wire [   63:0] lat_sum_base;
  wire [AGE_W-1:0] lat_max_base;
  wire [   64:0] lat_sum_wide;

  // A completion in the cycle of the clear counts after it.
  assign completed_base = clear ? 32'd0 : completed_reg;
  assign lat_sum_base   = clear ? 64'd0 : lat_sum_reg;
  assign lat_max_base   = clear ? {AGE_W{1'b0}} : lat_max_reg;
  assign lat_sum_wide   = {1'b0, lat_sum_base} + {{(65 - AGE_W) {1'b0}}, complete_latency};

  always @* begin
    completed_next = completed_base;
    lat_sum_next   = lat_sum_base;
    lat_max_next   = lat_max_base;
    if (complete) begin
      if (completed_base != COMPLETED_MAX) begin
        completed_next = completed_base + 32'd1;
      end
      lat_sum_next = (lat_sum_wide > SUM_MAX) ? SUM_MAX[63:0] : lat_sum_wide[63:0];
      if (complete_latency > lat_max_base) begin
        lat_max_next = complete_latency;
      end
    end
    if (clear || (tracked_next > high_water_reg)) begin
      high_water_next = tracked_next;
    end else begin
      high_water_next = high_water_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      completed_reg  <= 32'd0;
      lat_sum_reg    <= 64'd0;
      lat_max_reg    <= {AGE_W{1'b0}};
      high_water_reg <= {CW{1'b0}};
    end else begin
      completed_reg  <= completed_next;
      lat_sum_reg    <= lat_sum_next;
      lat_max_reg    <= lat_max_next;
      high_water_reg <= high_water_next;
    end
  end

  assign completed  = completed_reg;
  assign lat_sum    = lat_sum_reg;
  assign lat_max    = lat_max_reg;
  assign high_water = high_water_reg;

endmodule
