// AXI4 burst arithmetic written from the AMBA AXI and ACE Protocol Specification, "Burst
// address" and its pseudocode of the transfers: beat addresses, byte lanes, wrap boundaries,
// the 4 KB boundary and the legality of a request. Widths are the largest the checker takes.
package axi_rules_pkg;

  localparam int MaxAddrW = 64;
  localparam int MaxDataBytes = 16;
  localparam int MaxIdW = 8;

  typedef bit [MaxAddrW-1:0] addr_t;
  typedef bit [MaxDataBytes-1:0] lanes_t;

  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstIncr = 2'b01;
  localparam bit [1:0] BurstWrap = 2'b10;
  localparam bit [1:0] BurstReserved = 2'b11;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespExokay = 2'b01;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  // An address request as it appears on AW or AR.
  typedef struct {
    bit [MaxIdW-1:0] id;
    addr_t           addr;
    bit [7:0]        len;
    bit [2:0]        size;
    bit [1:0]        burst;
    bit              lock;
    bit [3:0]        cache;
    bit [2:0]        prot;
    bit [3:0]        qos;
    bit [3:0]        region;
  } req_t;

  function automatic addr_t mask_addr(addr_t addr, int addr_w);
    return addr_w >= MaxAddrW ? addr : addr & ((addr_t'(1) << addr_w) - 1);
  endfunction

  // The byte address of beat `beat` (0 = first), following the pseudocode: the first beat at
  // the start address, later INCR and WRAP beats aligned to the size, WRAP beats folded back
  // at the upper wrap boundary, FIXED beats all at the start address.
  function automatic addr_t beat_addr(req_t req, int beat, int addr_w);
    addr_t addr = req.addr;
    longint unsigned number_bytes = 64'd1 << req.size;
    longint unsigned dtsize = number_bytes * (longint'(req.len) + 1);
    addr_t aligned_address = (addr / number_bytes) * number_bytes;
    bit aligned = (aligned_address == addr);
    addr_t lower_wrap = (addr / dtsize) * dtsize;
    addr_t upper_wrap = lower_wrap + dtsize;
    for (int n = 0; n < beat; n++) begin
      if (req.burst != BurstFixed) begin
        if (aligned) begin
          addr = addr + number_bytes;
          if (req.burst == BurstWrap && addr >= upper_wrap) addr = lower_wrap;
        end else begin
          addr = aligned_address + number_bytes;
          aligned = 1'b1;
        end
      end
    end
    return mask_addr(addr, addr_w);
  endfunction

  // The byte lanes of beat `beat` on a bus of data_bytes bytes, as the pseudocode's
  // Lower_Byte_Lane and Upper_Byte_Lane. A size wider than the bus is not a legal transfer;
  // its lanes are clipped to the bus.
  function automatic lanes_t beat_lanes(req_t req, int beat, int data_bytes, int addr_w);
    addr_t addr;
    longint unsigned number_bytes = 64'd1 << req.size;
    addr_t aligned_address;
    int lower, upper;
    lanes_t lanes = '0;
    addr = beat_addr(req, beat, addr_w);
    // the first beat (and every FIXED beat) runs from the start address to the end of its
    // aligned container; later INCR and WRAP beats are aligned
    aligned_address = (addr / number_bytes) * number_bytes;
    lower = int'(addr % data_bytes);
    upper = int'(aligned_address % data_bytes) + int'(number_bytes) - 1;
    if (number_bytes > data_bytes) begin
      lower = int'(addr % data_bytes);
      upper = data_bytes - 1;
    end
    for (int lane = 0; lane < data_bytes; lane++)
    if (lane >= lower && lane <= upper) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  function automatic int log2_bytes(int data_bytes);
    int size = 0;
    while ((1 << size) < data_bytes) size++;
    return size;
  endfunction

  // The last byte address the burst touches (INCR only; FIXED and WRAP stay in their window).
  function automatic addr_t incr_last_byte(req_t req);
    longint unsigned number_bytes = 64'd1 << req.size;
    addr_t aligned_address = (req.addr / number_bytes) * number_bytes;
    return aligned_address + number_bytes * (longint'(req.len) + 1) - 1;
  endfunction

  function automatic bit crosses_4k(req_t req, int addr_w);
    addr_t last = incr_last_byte(req);
    // a burst that runs off the top of the address space crosses as well
    if (addr_w < MaxAddrW && (last >> addr_w) != 0) return 1'b1;
    if (addr_w == MaxAddrW && last < req.addr) return 1'b1;
    return (req.addr >> 12) != (last >> 12);
  endfunction

  function automatic bit is_pow2(longint unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  // The memory types of the specification's AxCACHE table; the other six codes (a
  // non-modifiable access with an allocate hint) are reserved.
  function automatic bit cache_reserved(bit [3:0] cache);
    return !cache[1] && cache[3:2] != 2'b00;
  endfunction

  // The address rules of one request, as separate findings.
  typedef struct {
    bit burst_reserved;
    bit wrap_len;
    bit wrap_align;
    bit fixed_len;
    bit size_wide;
    bit cross_4k;
    bit excl_shape;
    bit cache_reserved;
  } addr_findings_t;

  function automatic addr_findings_t judge_addr(req_t req, int data_bytes, int addr_w);
    addr_findings_t  f = '{default: 1'b0};
    longint unsigned number_bytes = 64'd1 << req.size;
    longint unsigned total = number_bytes * (longint'(req.len) + 1);
    f.burst_reserved = (req.burst == BurstReserved);
    f.wrap_len = (req.burst == BurstWrap) && !(req.len == 1 || req.len == 3 || req.len == 7 || req.len == 15);
    f.wrap_align = (req.burst == BurstWrap) && (req.addr % number_bytes) != 0;
    f.fixed_len = (req.burst == BurstFixed) && req.len > 15;
    f.size_wide = number_bytes > data_bytes;
    f.cross_4k = (req.burst == BurstIncr) && crosses_4k(req, addr_w);
    f.excl_shape = req.lock &&
        (!is_pow2(total) || total > 128 || (req.addr % total) != 0 || req.len > 15);
    f.cache_reserved = cache_reserved(req.cache);
    return f;
  endfunction

  function automatic bit addr_legal(req_t req, int data_bytes, int addr_w);
    addr_findings_t f = judge_addr(req, data_bytes, addr_w);
    return !(f.burst_reserved || f.wrap_len || f.wrap_align || f.fixed_len || f.size_wide ||
             f.cross_4k || f.excl_shape || f.cache_reserved);
  endfunction

  // A seeded generator (randomize() is slow in Verilator): xorshift32.
  class rng_c;
    int unsigned state;
    function new(int unsigned seed);
      state = seed == 0 ? 32'h1234_5678 : seed;
    endfunction
    function int unsigned next();
      int unsigned x = state;
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      state = x;
      return x;
    endfunction
    function int unsigned below(int unsigned limit);
      return limit == 0 ? 0 : next() % limit;
    endfunction
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
    function longint unsigned next64();
      return {next(), next()};
    endfunction
  endclass

endpackage
