// apron_axi_check byte-lane calculator: the byte lanes a write beat may drive, from the burst's
// start address, size, type, length and the beat number (narrow, unaligned and WRAP exact).
`include "apron_axi_check_defs.vh"

module apron_axi_check_lanes #(
    parameter integer DATA_W = 64
) (
    // A lane-checked burst stays inside a 256-byte container, so eight address bits decide.
    input  wire [`APRON_AXC_LANE_ADDR_W-1:0] addr_lo,
    input  wire [                       2:0] size,
    input  wire [                       1:0] burst,
    // Only WRAP bursts, at most 16 beats long, read the length.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                       7:0] len,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `APRON_AXC_BEAT_W-1:0] beat,
    output reg  [              DATA_W/8-1:0] lanes
);

  localparam integer STRB_W = DATA_W / 8;
  localparam integer LANE_IDX_W = (DATA_W == 128) ? 4 : (DATA_W == 64) ? 3 : 2;
  localparam integer LA_W = `APRON_AXC_LANE_ADDR_W;

  wire [LA_W-1:0] size_mask;
  wire [LA_W-1:0] aligned;
  wire [LA_W-1:0] step;
  wire [LA_W-1:0] wrap_total;
  wire [LA_W-1:0] wrap_mask;
  wire [LA_W-1:0] incr_addr;
  wire [LA_W-1:0] wrap_addr;
  // The container bits above the bus width only place a WRAP beat; the lanes read the bits
  // below it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [LA_W-1:0] beat_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LA_W-1:0] lane_lo;
  wire [LA_W-1:0] lane_hi;

  assign size_mask = ({{(LA_W - 1) {1'b0}}, 1'b1} << size) - {{(LA_W - 1) {1'b0}}, 1'b1};
  assign aligned = addr_lo & ~size_mask;
  // beat x 2^size and the WRAP container size, both modulo the 256-byte container (a
  // 256-byte container gives the mask 0xFF).
  assign step = beat[LA_W-1:0] << size;
  assign wrap_total = ({{(LA_W - 4) {1'b0}}, len[3:0]} + {{(LA_W - 1) {1'b0}}, 1'b1}) << size;
  assign wrap_mask = wrap_total - {{(LA_W - 1) {1'b0}}, 1'b1};
  assign incr_addr = aligned + step;
  assign wrap_addr = (addr_lo & ~wrap_mask) | ((addr_lo + step) & wrap_mask);

  always @* begin
    case (burst)
      `APRON_AXC_BURST_INCR: beat_addr = (beat == {`APRON_AXC_BEAT_W{1'b0}}) ? addr_lo : incr_addr;
      `APRON_AXC_BURST_WRAP: beat_addr = wrap_addr;
      default:               beat_addr = addr_lo;
    endcase
  end

  // Lanes lo .. hi of the bus: the beat address modulo the bus width, and the end of the
  // size-aligned transfer that holds it.
  assign lane_lo = {{(LA_W - LANE_IDX_W) {1'b0}}, beat_addr[LANE_IDX_W-1:0]};
  assign lane_hi = {{(LA_W - LANE_IDX_W) {1'b0}}, (beat_addr[LANE_IDX_W-1:0]
                 & ~size_mask[LANE_IDX_W-1:0])} + size_mask;

  integer lane;

  always @* begin
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin
      lanes[lane] = (lane[LA_W-1:0] >= lane_lo) && (lane[LA_W-1:0] <= lane_hi);
    end
  end

endmodule
