// apron_axi_check address rules of one AW or AR beat: burst type, WRAP and FIXED lengths, WRAP
// alignment, size against the bus, 4 KB crossing, exclusive shape and reserved AxCACHE values.
`include "apron_axi_check_defs.vh"

module apron_axi_check_addr #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 64
) (
    // Only the page offset decides a rule; the upper address bits never do.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   ADDR_W-1:0] addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                          7:0] len,
    input  wire [                          2:0] size,
    input  wire [                          1:0] burst,
    input  wire                                 lock,
    // AxCACHE[0] (Bufferable) is legal with every other value; it never decides a rule.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                          3:0] cache,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`APRON_AXC_NUM_ADDR_RULES-1:0] rules,
    output wire                                 lane_ok
);

  // log2 of the bus width in bytes: 2, 3 or 4.
  localparam integer BUS_SIZE = (DATA_W == 128) ? 4 : (DATA_W == 64) ? 3 : 2;
  localparam [2:0] BUS_SIZE_CODE = BUS_SIZE[2:0];
  localparam [16:0] PAGE_BYTES = 17'd4096;
  localparam [16:0] EXCL_MAX_BYTES = 17'd128;

  wire        is_fixed;
  wire        is_incr;
  wire        is_wrap;
  wire        len_pow2;
  wire [ 6:0] size_mask;
  wire [16:0] total_bytes;
  wire [11:0] total_mask;
  wire [11:0] page_offset_aligned;
  wire [16:0] burst_end;

  assign is_fixed = (burst == `APRON_AXC_BURST_FIXED);
  assign is_incr = (burst == `APRON_AXC_BURST_INCR);
  assign is_wrap = (burst == `APRON_AXC_BURST_WRAP);
  // LEN = len + 1 is 1, 2, 4, 8 or 16.
  assign len_pow2 = (len == 8'd0) || (len == 8'd1) || (len == 8'd3) || (len == 8'd7)
                 || (len == 8'd15);
  assign size_mask = (7'd1 << size) - 7'd1;
  assign total_bytes = ({9'd0, len} + 17'd1) << size;
  assign total_mask = total_bytes[11:0] - 12'd1;
  assign page_offset_aligned = addr[11:0] & ~{5'd0, size_mask};
  assign burst_end = {5'd0, page_offset_aligned} + total_bytes;

  wire burst_reserved;
  wire wrap_len;
  wire wrap_align;
  wire size_wide;

  assign burst_reserved = (burst == `APRON_AXC_BURST_RESERVED);
  assign wrap_len = is_wrap && !(len_pow2 && (len != 8'd0));
  assign wrap_align = is_wrap && ((addr[6:0] & size_mask) != 7'd0);
  assign size_wide = (size > BUS_SIZE_CODE);

  assign rules[`APRON_AXC_A_BURST_RESERVED] = burst_reserved;
  assign rules[`APRON_AXC_A_WRAP_LEN] = wrap_len;
  assign rules[`APRON_AXC_A_WRAP_ALIGN] = wrap_align;
  assign rules[`APRON_AXC_A_FIXED_LEN] = is_fixed && (len > 8'd15);
  assign rules[`APRON_AXC_A_SIZE_WIDE] = size_wide;
  assign rules[`APRON_AXC_A_CROSS_4K] = is_incr && (burst_end > PAGE_BYTES);
  // With LEN a power of two up to 16 the total is a power of two; it must also be at most 128
  // bytes and the address aligned to it.
  assign rules[`APRON_AXC_A_EXCL] = lock && (!len_pow2 || (total_bytes > EXCL_MAX_BYTES)
                                          || ((addr[11:0] & total_mask) != 12'd0));
  assign rules[`APRON_AXC_A_CACHE_RESERVED] = !cache[1] && (cache[3:2] != 2'b00);

  assign lane_ok = !burst_reserved && !size_wide && !wrap_len && !wrap_align;

endmodule
