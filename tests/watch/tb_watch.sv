// Top-level testbench of apron_watch: the core model drives the tap over DPI, a bus master
// makes random configurations, reads and bad accesses, and the C reference of doc/watch.rst
// predicts trig_pulse, trig_out and irq every cycle and every bus response and read value.
module tb_watch;
  parameter int XLEN = 32;
  parameter int NUM_CMP = 4;
  parameter int INFLIGHT_MAX = 4;
  parameter int EXT_TIMEBASE = 0;

  import "DPI-C" function int wdpi_setup(
    input string elf,
    input int xlen,
    input int stages,
    input int sb_size,
    input int mem_lat,
    input int seed,
    input int passes,
    input string faults,
    input int num_cmp,
    input int inflight_max,
    input int ext_timebase
  );
  import "DPI-C" function string wdpi_error();
  import "DPI-C" function void wdpi_load_pins(input int cycle);
  import "DPI-C" function void wdpi_set_pin(
    input int pin,
    input longint value
  );
  import "DPI-C" function longint wdpi_pin(input int pin);
  import "DPI-C" function longint wdpi_pick(
    input int kind,
    input int r
  );
  import "DPI-C" function void wdpi_step(
    input int rst_n,
    input longint ts_value,
    input int wr_en,
    input int wr_addr,
    input int wr_data,
    input int wr_strb,
    input int rd_en,
    input int rd_addr,
    output int wr_err,
    output int rd_err,
    output int rd_data,
    output int rd_care
  );
  import "DPI-C" function int wdpi_trig_pulse();
  import "DPI-C" function int wdpi_trig_out();
  import "DPI-C" function int wdpi_irq();
  import "DPI-C" function int wdpi_peek(input int addr);
  import "DPI-C" function int wdpi_event(input int what);

  localparam bit [11:0] AddrCtrl = 12'h010;
  localparam bit [11:0] AddrCmpEnable = 12'h014;
  localparam bit [11:0] AddrSlotEnable = 12'h018;
  localparam bit [11:0] AddrIrqEnable = 12'h020;
  localparam bit [11:0] AddrIrqStatus = 12'h024;
  localparam bit [11:0] AddrSticky = 12'h028;
  localparam int MaxErrors = 20;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic tap_fetch_valid = 1'b0;
  logic [XLEN-1:0] tap_fetch_pc = '0;
  logic tap_decode_fire = 1'b0;
  logic [XLEN-1:0] tap_decode_pc = '0;
  logic tap_exec_fire = 1'b0;
  logic tap_exec_kill = 1'b0;
  logic tap_exec_redirect = 1'b0;
  logic [XLEN-1:0] tap_exec_target = '0;
  logic tap_wb_en = 1'b0;
  logic [4:0] tap_wb_rd = '0;
  logic [XLEN-1:0] tap_wb_data = '0;
  logic tap_dmem_valid = 1'b0;
  logic tap_dmem_write = 1'b0;
  logic tap_pipe_empty = 1'b1;
  logic [63:0] ts_value = '0;

  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire [NUM_CMP-1:0] trig_pulse;
  wire trig_out;
  wire irq;

  apron_watch #(
      .XLEN        (XLEN),
      .NUM_CMP     (NUM_CMP),
      .INFLIGHT_MAX(INFLIGHT_MAX),
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (tap_fetch_valid),
      .tap_fetch_pc     (tap_fetch_pc),
      .tap_decode_fire  (tap_decode_fire),
      .tap_decode_pc    (tap_decode_pc),
      .tap_exec_fire    (tap_exec_fire),
      .tap_exec_kill    (tap_exec_kill),
      .tap_exec_redirect(tap_exec_redirect),
      .tap_exec_target  (tap_exec_target),
      .tap_wb_en        (tap_wb_en),
      .tap_wb_rd        (tap_wb_rd),
      .tap_wb_data      (tap_wb_data),
      .tap_dmem_valid   (tap_dmem_valid),
      .tap_dmem_write   (tap_dmem_write),
      .tap_pipe_empty   (tap_pipe_empty),
      .ts_value         (ts_value),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .trig_pulse       (trig_pulse),
      .trig_out         (trig_out),
      .irq              (irq)
  );

  // ------------------------------------------------------------------ random numbers
  int unsigned rng_state = 32'h1234_5678;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction
  function automatic int unsigned below(int unsigned limit);
    return limit == 0 ? 0 : rnd() % limit;
  endfunction
  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // ------------------------------------------------------------------ errors and counts
  int errors = 0;
  longint cyc = 0;
  int n_reads = 0, n_writes = 0, n_slverr = 0, n_fires = 0, n_hits = 0, n_captures = 0;
  int n_overflow = 0, n_underrun = 0, n_retire = 0, n_resets = 0, n_cmp_hits = 0, n_irq = 0;
  int n_trig_out = 0, n_seq_fires = 0, n_expiries = 0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, what);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // ------------------------------------------------------------------ bus operations
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    int expect_err;  // -1: judged by the reference alone; 0 or 1: the document's answer
    bit with_write;  // a read performed only in the cycle a write is performed
  } bus_op_t;
  bus_op_t wq[$];
  bus_op_t rq[$];

  typedef enum {
    W_IDLE,
    W_ACTIVE,
    W_PERFORM,
    W_WAIT_B
  } wstate_e;
  wstate_e wstate = W_IDLE;
  bus_op_t wop;
  longint aw_at, w_at;
  bit aw_done, w_done;
  bit exp_bresp_err;
  bit r_waiting = 1'b0;
  bit exp_rresp_err;
  logic [31:0] exp_rdata, exp_rcare;
  bus_op_t rop;

  function automatic bit bus_idle();
    return wstate == W_IDLE && !r_waiting && !s_axil_bvalid && !s_axil_rvalid;
  endfunction

  task automatic push_write(input bit [11:0] addr, input bit [31:0] data,
                            input bit [3:0] strb = 4'hF, input int expect_err = -1);
    bus_op_t op;
    op.write = 1'b1;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.expect_err = expect_err;
    op.with_write = 1'b0;
    wq.push_back(op);
  endtask

  task automatic push_read(input bit [11:0] addr, input int expect_err = -1);
    bus_op_t op;
    op.write = 1'b0;
    op.addr = addr;
    op.data = 0;
    op.strb = 0;
    op.expect_err = expect_err;
    op.with_write = 1'b0;
    rq.push_back(op);
  endtask

  // A write and a read of the next two queue entries performed in the same cycle.
  task automatic push_pair(input bit [11:0] waddr, input bit [31:0] wdata, input bit [3:0] wstrb,
                           input bit [11:0] raddr, input int wexpect = -1, input int rexpect = -1);
    push_write(waddr, wdata, wstrb, wexpect);
    push_read(raddr, rexpect);
    rq[rq.size()-1].with_write = 1'b1;
  endtask

  // register addresses of the bad-input cases below
  bit [11:0] gap_addrs[] = '{
      12'h00C,
      12'h02C,
      12'h044,
      12'h048,
      12'h04C,
      12'h058,
      12'h05C,
      12'h080,
      12'h0FC,
      12'h3FC,
      12'h800
  };
  bit [11:0] ro_addrs[] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h01C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h050,
      12'h054
  };

  // Every SLVERR case of doc/watch.rst, "Register map", once, with the document's answer
  // beside each (the reference must agree, and the unit is compared with the reference).
  task automatic directed_bad();
    int last = NUM_CMP - 1;
    // unmapped: gaps, above the last block, comparators and slots at NUM_CMP and above
    foreach (gap_addrs[k]) begin
      push_read(gap_addrs[k], 1);
      push_write(gap_addrs[k], 32'hFFFF_FFFF, 4'hF, 1);
    end
    push_read(cmp_addr(last, 20), 1);
    push_read(cmp_addr(last, 28), 1);
    push_read(slot_addr(last, 12), 0);
    if (NUM_CMP < 8) begin
      push_read(cmp_addr(NUM_CMP, 0), 1);
      push_write(cmp_addr(NUM_CMP, 4), 32'h1, 4'hF, 1);
      push_read(slot_addr(NUM_CMP, 0), 1);
      push_write(slot_addr(NUM_CMP, 4), 32'h1, 4'hF, 1);
    end
    push_read(slot_addr(8, 0), 1);
    push_read(12'hFFC, 1);
    // the HI halves at XLEN 32 (CAP_PC_HI stays mapped)
    push_read(cmp_addr(0, 8), XLEN == 32 ? 1 : 0);
    push_write(cmp_addr(0, 16), 32'h0, 4'hF, XLEN == 32 ? 1 : -1);
    push_read(12'h03C, 0);
    // read-only registers
    foreach (ro_addrs[k]) push_write(ro_addrs[k], 32'h0, 4'hF, 1);
    push_write(slot_addr(0, 8), 32'h0, 4'hF, 1);
    push_write(slot_addr(0, 12), 32'h0, 4'hF, 1);
    // configuration of an enabled comparator and slot (the enables stay writable)
    push_write(AddrCmpEnable, 32'h0, 4'hF, 0);
    push_write(AddrSlotEnable, 32'h0, 4'hF, 0);
    push_write(cmp_addr(0, 0), 32'h0000_0101, 4'hF, 0);
    push_write(slot_addr(0, 0), 32'h0000_0004, 4'hF, 0);
    push_write(AddrCmpEnable, 32'h1, 4'hF, 0);
    push_write(AddrSlotEnable, 32'h1, 4'hF, 0);
    push_write(cmp_addr(0, 0), 32'h0000_0001, 4'hF, 1);
    push_write(cmp_addr(0, 4), 32'h0000_0001, 4'hF, 1);
    if (XLEN == 64) push_write(cmp_addr(0, 8), 32'h0000_0001, 4'hF, 1);
    push_write(cmp_addr(0, 12), 32'h0000_0001, 4'hF, 1);
    if (XLEN == 64) push_write(cmp_addr(0, 16), 32'h0000_0001, 4'hF, 1);
    push_write(slot_addr(0, 0), 32'h0000_0004, 4'hF, 1);
    push_write(slot_addr(0, 4), 32'h0000_0004, 4'hF, 1);
    push_write(AddrCmpEnable, 32'h0, 4'hF, 0);
    push_write(AddrSlotEnable, 32'h0, 4'hF, 0);
    // reserved codes, ARM_SLOT out of range; a field in a byte not strobed is not refused
    push_write(cmp_addr(0, 0), 32'h0000_0007, 4'hF, 1);
    push_write(cmp_addr(0, 0), 32'h0000_0032, 4'hF, 1);
    push_write(cmp_addr(0, 0), 32'h0000_0037, 4'h2, 0);
    push_write(cmp_addr(0, 0), 32'h0000_0006, 4'hF, 0);
    push_write(cmp_addr(0, 0), 32'h0000_0026, 4'hF, 0);
    if (NUM_CMP < 8) begin
      push_write(slot_addr(0, 0), 32'h0000_0004 | (32'(NUM_CMP) << 4), 4'hF, 1);
      push_write(slot_addr(0, 0), 32'h0000_0004 | (32'(NUM_CMP) << 4), 4'hC, 0);
    end
    push_write(slot_addr(0, 0), 32'h0000_0004 | (32'(last) << 4), 4'hF, 0);
    push_write(slot_addr(0, 0), 32'h0000_0004, 4'hF, 0);
    // addr[1:0] ignored, W1P and W1C registers accept writes
    push_read(12'h007, 0);
    push_write(AddrCtrl, 32'h3, 4'hF, 0);
    push_write(AddrIrqStatus, 32'h3, 4'hF, 0);
    push_write(AddrSticky, 32'h3, 4'hF, 0);
    push_read(12'h000, 0);
  endtask

  function automatic bit [11:0] cmp_addr(int index, int offset);
    return 12'(32'h100 + 32'h20 * index + offset);
  endfunction
  function automatic bit [11:0] slot_addr(int index, int offset);
    return 12'(32'h200 + 32'h10 * index + offset);
  endfunction

  // ------------------------------------------------------------------ configuration choices
  bit ext_ts;
  int pc_kind;
  function automatic longint pick_value(int src);
    case (src)
      0: return wdpi_pick(4, int'(rnd()));
      3: return wdpi_pick(1, int'(rnd()));
      4: return wdpi_pick(2, int'(rnd()));
      default: return wdpi_pick(0, int'(rnd()));
    endcase
  endfunction

  function automatic longint edge_offset();
    case (below(
        8
    ))
      0: return -1;
      1: return 1;
      2: return 4;
      3: return -4;
      default: return 0;
    endcase
  endfunction

  // simple: a plain slot on a program pc or fetch pc (no AND_NEXT, sequence or count)
  task automatic gen_reconfig(input bit simple = 1'b0, input int index = -1);
    int i = index >= 0 ? index : int'(below(NUM_CMP));
    int src = simple ? int'(below(3)) : int'(below(7));
    int mode = int'(below(3));
    int rd = int'(wdpi_pick(3, int'(rnd())));
    longint base = pick_value(src) + edge_offset();
    longint a, b;
    bit [31:0] cmp_en = wdpi_peek(32'(AddrCmpEnable));
    bit [31:0] slot_en = wdpi_peek(32'(AddrSlotEnable));
    bit [31:0] slot_cfg;
    bit [31:0] window;
    if (chance(5)) rd = int'(below(32));
    if (mode == 0) begin
      a = base;
      case (below(
          6
      ))
        0: b = -1;
        1: b = -4;
        2: b = -16;
        3: b = 64'hFFFF_0000;
        4: b = {rnd(), rnd()};
        default: b = 0;
      endcase
      if (chance(50)) b = -1;
    end else begin
      a = base;
      case (below(
          8
      ))
        0: b = a;
        1: b = a + 1;
        2: b = a + 4;
        3: b = a - 4;
        4: b = a + 64;
        5: b = pick_value(src) + edge_offset();
        default: b = a + 4 * longint'(below(16));
      endcase
    end
    slot_cfg = {
      16'(chance(70) ? 0 : 1 + below(chance(90) ? 4 : 65535)),
      9'd0,
      3'(below(NUM_CMP)),
      1'b0,
      1'(chance(80)),
      1'(chance(NUM_CMP == 1 ? 5 : 30)),  // a lone slot would arm itself: never fires
      1'(chance(20))
    };
    window = chance(50) ? 0 : (chance(80) ? 1 + below(12) : below(65536));
    if (simple) begin
      mode = 0;
      a = pick_value(src);
      b = chance(30) ? 0 : -1;  // an empty mask: every event of the source matches
      slot_cfg = 32'h4;
    end
    // disable, write the configuration, enable
    push_write(AddrCmpEnable, cmp_en & ~(32'd1 << i), chance(10) ? 4'h1 : 4'hF);
    push_write(AddrSlotEnable, slot_en & ~(32'd1 << i));
    push_write(cmp_addr(i, 0), 32'(src) | (32'(mode) << 4) | (32'(rd) << 8) | (chance(20
               ) ? 32'hFFFF_E0C8 : 0));
    if (chance(20)) begin
      // byte by byte, random order of the bytes
      for (int byte_index = 0; byte_index < 4; byte_index++)
      push_write(cmp_addr(i, 4), a[31:0], 4'(1 << byte_index));
    end else push_write(cmp_addr(i, 4), a[31:0]);
    if (XLEN == 64) push_write(cmp_addr(i, 8), a[63:32]);
    push_write(cmp_addr(i, 12), b[31:0]);
    if (XLEN == 64) push_write(cmp_addr(i, 16), b[63:32]);
    push_write(slot_addr(i, 0), slot_cfg);
    push_write(slot_addr(i, 4), window | (chance(20) ? 32'hABCD_0000 : 0));
    push_write(AddrCmpEnable, (cmp_en & ~(32'd1 << i)) | (chance(90) ? (32'd1 << i) : 0));
    push_write(AddrSlotEnable, (slot_en & ~(32'd1 << i)) | (chance(90) ? (32'd1 << i) : 0));
  endtask

  // A two-step sequence: slot j on an issue pc, slot i armed by it on a later issue pc
  // within a short window (the distance and the window drawn independently).
  task automatic gen_sequence();
    int i = int'(below(NUM_CMP));
    int j = NUM_CMP > 1 ? (i + 1 + int'(below(NUM_CMP - 1))) % NUM_CMP : i;
    longint first_pc = wdpi_pick(0, int'(rnd()));
    longint second_pc = first_pc + (chance(20) ? 0 : 4 * longint'(below(7)));
    bit [31:0] cmp_en = wdpi_peek(32'(AddrCmpEnable)) & ~((32'd1 << i) | (32'd1 << j));
    bit [31:0] slot_en = wdpi_peek(32'(AddrSlotEnable)) & ~((32'd1 << i) | (32'd1 << j));
    push_write(AddrCmpEnable, cmp_en);
    push_write(AddrSlotEnable, slot_en);
    push_write(cmp_addr(j, 0), 32'h1);
    push_write(cmp_addr(j, 4), first_pc[31:0]);
    if (XLEN == 64) push_write(cmp_addr(j, 8), first_pc[63:32]);
    push_write(cmp_addr(j, 12), 32'hFFFF_FFFF);
    if (XLEN == 64) push_write(cmp_addr(j, 16), 32'hFFFF_FFFF);
    push_write(slot_addr(j, 0), chance(50) ? 32'h0 : 32'h4);
    push_write(cmp_addr(i, 0), chance(70) ? 32'h1 : 32'h2);
    push_write(cmp_addr(i, 4), second_pc[31:0]);
    if (XLEN == 64) push_write(cmp_addr(i, 8), second_pc[63:32]);
    push_write(cmp_addr(i, 12), 32'hFFFF_FFFF);
    if (XLEN == 64) push_write(cmp_addr(i, 16), 32'hFFFF_FFFF);
    push_write(slot_addr(i, 0), 32'h6 | (32'(j) << 4) | (chance(20) ? 32'h0002_0000 : 0));
    push_write(slot_addr(i, 4), chance(30) ? 0 : 1 + below(8));
    push_write(AddrCmpEnable, cmp_en | (32'd1 << i) | (32'd1 << j));
    push_write(AddrSlotEnable, slot_en | (32'd1 << i) | (32'd1 << j));
  endtask

  task automatic gen_reads();
    int count = 1 + int'(below(6));
    for (int k = 0; k < count; k++) begin
      case (below(
          10
      ))
        0: begin
          push_read(12'h030);
          push_read(12'h034);
        end
        1: begin
          push_read(12'h038);
          push_read(12'h03C);
        end
        2: begin
          push_read(12'h050);
          push_read(12'h054);
        end
        3: push_read(12'h040);
        4: begin
          push_read(12'h01C);
          push_read(slot_addr(int'(below(NUM_CMP)), 12));
        end
        5: push_read(slot_addr(int'(below(NUM_CMP)), 8));
        6: push_read(slot_addr(int'(below(NUM_CMP)), 12));
        7: push_read(12'(below(4) * 4));
        8: push_read(12'h024 + 12'(below(2) * 4));
        default: push_read(cmp_addr(int'(below(NUM_CMP)), int'(below(5)) * 4));
      endcase
    end
  endtask

  task automatic read_everything();
    foreach (rq[k]) begin
    end
    for (int a = 0; a < 12'h058; a += 4) push_read(12'(a));
    for (int i = 0; i < NUM_CMP; i++) begin
      for (int o = 0; o < 20; o += 4) push_read(cmp_addr(i, o));
      for (int o = 0; o < 16; o += 4) push_read(slot_addr(i, o));
    end
  endtask

  // random bad accesses of every SLVERR kind, and a few that must be accepted
  task automatic gen_bad();
    bit [31:0] cmp_en = wdpi_peek(32'(AddrCmpEnable));
    bit [31:0] slot_en = wdpi_peek(32'(AddrSlotEnable));
    int i = int'(below(NUM_CMP));
    case (below(
        12
    ))
      0: push_write(cmp_addr(i, 4 * int'(below(5))), rnd());  // refused when enabled
      1: push_write(slot_addr(i, 4 * int'(below(2))), rnd() & 32'hFFFF_FF07);
      2: if (!cmp_en[i]) push_write(cmp_addr(i, 0), 32'h7 | (32'(below(3)) << 4));  // SRC 7
      3: if (!cmp_en[i]) push_write(cmp_addr(i, 0), 32'(below(7)) | 32'h30);  // MODE 3
      4:
      if (!slot_en[i])
        push_write(slot_addr(i, 0), 32'h4 | (32'(NUM_CMP + below(8 - NUM_CMP + 1)) << 4));
      5: begin  // read-only registers
        bit [11:0] ro[] = '{
            12'h000,
            12'h004,
            12'h008,
            12'h01C,
            12'h030,
            12'h034,
            12'h038,
            12'h03C,
            12'h040,
            12'h050,
            12'h054
        };
        push_write(ro[below(ro.size())], rnd());
        push_write(slot_addr(i, 8 + 4 * int'(below(2))), rnd());
      end
      6: begin  // gaps and reserved words
        bit [11:0] gap[] = '{
            12'h00C,
            12'h02C,
            12'h044,
            12'h048,
            12'h04C,
            12'h058,
            12'h05C,
            12'h080,
            12'h0FC,
            12'h3FC,
            12'hFFC,
            12'h800
        };
        bit [11:0] addr = gap[below(gap.size())];
        if (chance(50)) push_write(addr, rnd());
        else push_read(addr);
      end
      7: begin  // inside a comparator's or slot's block but unmapped, or beyond NUM_CMP
        bit [11:0] addr;
        case (below(
            4
        ))
          0: addr = cmp_addr(i, 20 + 4 * int'(below(3)));
          1: addr = cmp_addr(NUM_CMP + int'(below(9 - NUM_CMP)), 4 * int'(below(8)));
          2: addr = slot_addr(NUM_CMP + int'(below(17 - NUM_CMP)), 4 * int'(below(4)));
          default: addr = (XLEN == 32) ? cmp_addr(i, 8 + 8 * int'(below(2))) : 12'h0F0;
        endcase
        if (chance(50)) push_write(addr, rnd(), 4'(rnd()));
        else push_read(addr);
      end
      8: push_write(AddrCtrl, 32'(below(4)) | (chance(10) ? rnd() : 0));
      9: push_write(chance(50) ? AddrIrqStatus : AddrSticky, rnd(), 4'(rnd()));
      10: push_write(AddrIrqEnable, rnd(), 4'(rnd()));
      default: begin  // addr[1:0] ignored, no strobe, PROT ignored
        push_read(12'(32'h014 + below(4)));
        push_write(AddrIrqEnable, rnd(), 4'h0);
      end
    endcase
  endtask

  // ------------------------------------------------------------------ run controls
  string elf, faults, test_name;
  int stages, mem_lat, seed, passes, trace_len, tail, reset_rate, op_rate, bad_rate, noise_rate;
  int min_fires, ready_rate;
  longint ts_base, core_cycle, core_start, max_cycles;
  bit in_reset;
  bit directed;
  bit verbose;
  int reset_left;
  bit stepped;
  int noise_left;

  // ------------------------------------------------------------------ directed tests
  // The tap is driven by the test itself (dp_* pins, idle after every cycle) and bus accesses
  // happen at known cycles. Pins driven in cycle c are judged in capture cycle c + 1 and show
  // on trig_pulse and trig_out in c + 2. Each scenario states what it expects, derived from
  // doc/watch.rst by hand; the reference is compared in every cycle besides.
  bit dir_mode;  // +test=directed, +test=long or +test=two_writes: the directed tests
  bit bus_exact;  // AW and W without delay: a write pushed before cycle c is performed in c + 1
  int pair_rate;  // percent of random operations that are a write and a read in one cycle
  int n_pairs = 0;
  bit dp_fetch_valid, dp_decode_fire, dp_exec_fire, dp_exec_kill, dp_exec_redirect;
  bit dp_wb_en, dp_dmem_valid, dp_dmem_write, dp_pipe_empty;
  logic [63:0] dp_fetch_pc, dp_decode_pc, dp_exec_target, dp_wb_data;
  logic [4:0] dp_wb_rd;
  bit dp_pipe_empty_idle = 1'b1;
  bit [7:0] obs_pulse[longint];
  bit obs_out[longint];
  bit [7:0] exp_pulse[longint];  // pin cycle -> the slots expected to fire
  bit [31:0] read_log[longint];  // read cycle -> data returned
  longint read_cycle;
  int writes_done = 0, reads_done = 0;
  longint reset_end_cyc;  // the first cycle out of the last reset
  bit prev_do_reset;
  int n_dir_checks = 0;

  // The write channel driven by the test itself, cycle by cycle (man_bus): the bench's write
  // model and its ready and response rules are off, and the test tells the reference in which
  // cycle the specification performs each write (man_perform, taken once).
  bit man_bus;
  bit man_awvalid, man_wvalid, man_bready;
  bit [11:0] man_awaddr;
  bit [31:0] man_wdata;
  bit [3:0] man_wstrb;
  bit man_perform;
  bit [11:0] man_wr_addr;
  bit [31:0] man_wr_data;
  bit [3:0] man_wr_strb;
  // the write channel's outputs as the cycle's body saw them
  logic man_obs_awready, man_obs_wready, man_obs_bvalid;
  logic [1:0] man_obs_bresp;
  // The read channel driven by the test itself (man_rd): the bench's read model and its ready
  // and response rules are off, and the test tells the reference in which cycle the
  // specification performs each read (man_rperform, taken once), with the document's answer.
  bit man_rd;
  bit man_arvalid, man_rready;
  bit [11:0] man_araddr;
  bit man_rperform;
  bit [11:0] man_rd_addr;
  int man_rd_expect_err;
  // the read channel's outputs as the cycle's body saw them
  logic man_obs_arready, man_obs_rvalid;
  logic [31:0] man_obs_rdata;
  logic [ 1:0] man_obs_rresp;

  localparam longint XMask = (XLEN == 64) ? -64'sd1 : 64'h0000_0000_FFFF_FFFF;
  // program counters above 2^32 at XLEN 64, so that the high halves take part
  localparam longint PcBase = (XLEN == 64) ? 64'h0000_0004_0000_0000 : 64'h0;
  localparam bit [11:0] AddrStatus = 12'h01C;
  localparam bit [11:0] AddrCapCycleLo = 12'h030;
  localparam bit [11:0] AddrCapCycleHi = 12'h034;
  localparam bit [11:0] AddrCapPcLo = 12'h038;
  localparam bit [11:0] AddrCapPcHi = 12'h03C;
  localparam bit [11:0] AddrCapInfo = 12'h040;
  localparam int SrcFetch = 0;
  localparam int SrcIssue = 1;
  localparam int SrcRetire = 2;
  localparam int SrcRedirect = 3;
  localparam int SrcWbData = 4;
  localparam int SrcWbAny = 5;
  localparam int SrcDmemWrite = 6;
  localparam int ModeMaskedEq = 0;
  localparam int ModeInRange = 1;
  localparam int ModeOutRange = 2;

  task automatic idle_pins();
    dp_fetch_valid = 0;
    dp_decode_fire = 0;
    dp_exec_fire = 0;
    dp_exec_kill = 0;
    dp_exec_redirect = 0;
    dp_wb_en = 0;
    dp_dmem_valid = 0;
    dp_dmem_write = 0;
    dp_pipe_empty = dp_pipe_empty_idle;
  endtask

  // One cycle with the pins set by the caller, then idle pins. A single process steps the
  // cycles (dir_driver), so that the cycle's task has one caller.
  event tick_done;
  bit   driver_on;
  task automatic tick();
    @(tick_done);
  endtask

  task automatic dir_driver();
    forever begin
      @(negedge clk);
      if (!driver_on) break;
      cycle_body();
      idle_pins();
      ->tick_done;
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic until_cyc(longint c);
    while (cyc < c) tick();
  endtask

  task automatic dir_fail(string what);
    fail($sformatf("directed: %s", what));
  endtask

  // blocking accesses (the reference judges the response; expect_err is the document's)
  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, int expect_err = 0);
    int done;
    while (!bus_idle() || wq.size() != 0) tick();
    done = writes_done;
    push_write(addr, data, strb, expect_err);
    while (writes_done == done) tick();
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data, input int expect_err = 0);
    int done;
    while (!bus_idle() || rq.size() != 0) tick();
    done = reads_done;
    push_read(addr, expect_err);
    while (reads_done == done) tick();
    data = read_log[read_cycle];
  endtask

  task automatic rd_expect(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    rd(addr, data);
    n_dir_checks++;
    if (data !== value)
      dir_fail($sformatf("%s: read %h returned %h, expected %h", what, addr, data, value));
  endtask

  // a write performed in cycle c: it goes in at c - 1 (the caller ticks on)
  task automatic wr_at(longint c, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                       int expect_err = 0);
    while (!bus_idle() || wq.size() != 0) tick();
    if (cyc > c - 1) dir_fail($sformatf("write of %h for cycle %0d is late", addr, c));
    until_cyc(c - 1);
    push_write(addr, data, strb, expect_err);
  endtask

  // a write and a read performed together in cycle c; returns the read data
  task automatic pair_at(longint c, bit [11:0] waddr, bit [31:0] wdata, bit [11:0] raddr,
                         output bit [31:0] data, input int wexpect = 0);
    int done;
    while (!bus_idle() || wq.size() != 0 || rq.size() != 0) tick();
    if (cyc > c - 1) dir_fail($sformatf("paired access for cycle %0d is late", c));
    until_cyc(c - 1);
    done = reads_done;
    push_pair(waddr, wdata, 4'hF, raddr, wexpect, 0);
    while (reads_done == done || !bus_idle()) tick();
    if (read_cycle != c) dir_fail($sformatf("paired read in cycle %0d, not %0d", read_cycle, c));
    data = read_log[read_cycle];
  endtask

  // the time of cycle c (CAP_CYCLE of a capture in capture cycle c)
  function automatic longint time_of(longint c);
    return EXT_TIMEBASE != 0 ? ts_base + c - 1 : c - reset_end_cyc;
  endfunction

  // A reset of three cycles, with a read of CYCLE_LO waiting in it: performed in the first
  // cycle after the reset, it returns that cycle's time (own counter 0; with EXT_TIMEBASE the
  // last reset cycle's ts_value).
  task automatic dir_reset();
    int done;
    while (!bus_idle() || wq.size() != 0 || rq.size() != 0) tick();
    in_reset   = 1'b1;
    reset_left = 3;
    tick();
    done = reads_done;
    push_read(12'h050, 0);
    while (in_reset) tick();
    while (reads_done == done) tick();
    n_dir_checks++;
    if (read_cycle != reset_end_cyc)
      dir_fail($sformatf("CYCLE_LO read in cycle %0d, not %0d", read_cycle, reset_end_cyc));
    else if (read_log[read_cycle] !== 32'(time_of(reset_end_cyc)))
      dir_fail($sformatf(
               "CYCLE_LO in the first cycle after reset: %h, expected %h",
               read_log[read_cycle],
               32'(time_of(
                   reset_end_cyc
               ))
               ));
    ticks(2);
    exp_pulse.delete();
  endtask

  // ---- the other sources' events: redirect targets (not killed), write-back data and any
  // write-back to CFG.RD (never to x0), stores with a known head
  task automatic dir_sources();
    longint c, t = PcBase + 'h7770, d = (XLEN == 64) ? 64'h8765_4321_0000_00A5 : 64'hA5;
    dir_reset();
    cfg_cmp(0, SrcRedirect, ModeMaskedEq, 0, t, XMask);
    cfg_slot(0, 0, 0, 1, 0, 0, 0);
    enables(1, 1);
    c = cyc;
    dp_exec_fire = 1;  // an underrun as well: nothing in flight
    dp_exec_redirect = 1;
    dp_exec_target = t;
    exp_pulse[cyc] = 1;
    tick();
    dp_exec_fire = 1;
    dp_exec_redirect = 1;
    dp_exec_kill = 1;
    dp_exec_target = t;
    tick();
    dp_exec_redirect = 1;
    dp_exec_target   = t;
    tick();
    dp_exec_fire = 1;
    dp_exec_redirect = 1;
    dp_exec_target = t + 4;
    tick();
    check_pulses(c, cyc - 1, 8'h1, "REDIRECT_TARGET: not killed, fired, target matched");
    enables(0, 0);
    cfg_cmp(0, SrcWbData, ModeMaskedEq, 7, d, XMask);
    enables(1, 1);
    c = cyc;
    dp_wb_en = 1;
    dp_wb_rd = 7;
    dp_wb_data = d;
    exp_pulse[cyc] = 1;
    tick();
    dp_wb_en   = 1;
    dp_wb_rd   = 7;
    dp_wb_data = d ^ 64'h1;
    tick();
    dp_wb_en   = 1;
    dp_wb_rd   = 6;
    dp_wb_data = d;
    tick();
    dp_wb_rd   = 7;
    dp_wb_data = d;
    tick();
    check_pulses(c, cyc - 1, 8'h1, "WB_DATA: enable, rd and data");
    enables(0, 0);
    cfg_cmp(0, SrcWbAny, ModeMaskedEq, 0, 0, XMask);
    enables(1, 1);
    c = cyc;
    dp_wb_en = 1;
    dp_wb_rd = 0;
    dp_wb_data = 0;
    tick();
    check_pulses(c, cyc - 1, 8'h1, "WB_ANY with CFG.RD 0: no event");
    enables(0, 0);
    cfg_cmp(0, SrcDmemWrite, ModeMaskedEq, 0, PcBase + 'h7000, XMask);
    enables(1, 1);
    dp_pipe_empty_idle = 0;
    dp_pipe_empty = 0;
    c = cyc;
    dp_decode_fire = 1;  // the store issues
    dp_decode_pc = PcBase + 'h7000;
    tick();
    dp_dmem_valid = 1;  // a load by it: no event
    tick();
    dp_dmem_valid  = 1;
    dp_dmem_write  = 1;
    exp_pulse[cyc] = 1;
    tick();
    dp_dmem_valid  = 1;
    dp_dmem_write  = 1;
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 1;
    tick();
    dp_dmem_valid = 1;  // nothing in flight: no head, no event
    dp_dmem_write = 1;
    tick();
    check_pulses(c, cyc - 1, 8'h1, "DMEM_WRITE: the store's pc while it is the head");
    dp_pipe_empty_idle = 1;
  endtask

  task automatic cfg_cmp(int i, int src, int mode, int rdx, longint a, longint b);
    wr(cmp_addr(i, 0), 32'(src) | (32'(mode) << 4) | (32'(rdx) << 8));
    wr(cmp_addr(i, 4), a[31:0]);
    if (XLEN == 64) wr(cmp_addr(i, 8), a[63:32]);
    wr(cmp_addr(i, 12), b[31:0]);
    if (XLEN == 64) wr(cmp_addr(i, 16), b[63:32]);
  endtask

  task automatic cfg_slot(int i, bit and_next, bit seq_en, bit out_en, int arm, int count,
                          int window);
    wr(slot_addr(i, 0), {16'(count), 9'd0, 3'(arm), 1'b0, out_en, seq_en, and_next});
    wr(slot_addr(i, 4), 32'(window));
  endtask

  task automatic enables(bit [7:0] cmps, bit [7:0] slots);
    wr(AddrCmpEnable, 32'(cmps));
    wr(AddrSlotEnable, 32'(slots));
  endtask

  function automatic bit [7:0] all_slots();
    return 8'((1 << NUM_CMP) - 1);
  endfunction

  // pins of one cycle
  task automatic pin_fetch(longint pc);
    dp_fetch_valid = 1;
    dp_fetch_pc = pc;
  endtask
  // an issue that completes in the same cycle: with nothing else in flight, a retire
  task automatic pin_issue_done(longint pc);
    dp_decode_fire = 1;
    dp_decode_pc   = pc;
    dp_exec_fire   = 1;
  endtask

  // Compares trig_pulse for the pin cycles from .. to with exp_pulse (0 where not set);
  // trig_out with the slots of out_mask among them.
  task automatic check_pulses(longint from, longint to, bit [7:0] out_mask, string what);
    until_cyc(to + 3);
    for (longint c = from; c <= to; c++) begin
      bit [7:0] want = exp_pulse.exists(c) ? exp_pulse[c] : 8'h0;
      bit [7:0] got = obs_pulse.exists(c + 2) ? obs_pulse[c+2] : 8'hFF;
      want = want & all_slots();
      n_dir_checks++;
      if (got !== want)
        dir_fail($sformatf(
                 "%s: pins of cycle %0d: trig_pulse %b in cycle %0d, expected %b",
                 what,
                 c,
                 got,
                 c + 2,
                 want
                 ));
      if (obs_out[c+2] !== ((want & out_mask) != 0))
        dir_fail($sformatf(
                 "%s: pins of cycle %0d: trig_out %b, expected %b",
                 what,
                 c,
                 obs_out[c+2],
                 (want & out_mask) != 0
                 ));
    end
    exp_pulse.delete();
  endtask

  // ---- range edges, masks and AND pairs
  task automatic dir_ranges();
    longint c0;
    longint fpc[8] = '{'h0FFF, 'h1000, 'h100F, 'h1010, 'h1000, 'h100F, 'h1010, 'h1000};
    longint dpc[8] = '{'h1FFF, 'h2000, 'h2007, 'h2008, 'h1FFF, 'h2008, 'h1FFF, 'h1FFF};
    bit fv[8] = '{1, 1, 1, 1, 1, 1, 1, 0};
    bit [7:0] want[8] = '{2, 0, 0, 2, 3, 3, 2, 2};
    dir_reset();
    if (NUM_CMP >= 2) begin
      // comparator 0: fetch pc in [A, B); 1: issue pc outside [A, B); slot 0 ANDs them
      cfg_cmp(0, SrcFetch, ModeInRange, 0, PcBase + 'h1000, PcBase + 'h1010);
      cfg_cmp(1, SrcIssue, ModeOutRange, 0, PcBase + 'h2000, PcBase + 'h2008);
      cfg_slot(0, 1, 0, 1, 0, 0, 0);
      cfg_slot(1, 0, 0, 0, 0, 0, 0);
      enables(3, 3);
      c0 = cyc;
      for (int k = 0; k < 8; k++) begin
        if (fv[k]) pin_fetch(PcBase + fpc[k]);
        else dp_fetch_pc = PcBase + fpc[k];
        pin_issue_done(PcBase + dpc[k]);
        exp_pulse[cyc] = want[k];
        tick();
      end
      check_pulses(c0, c0 + 7, 8'h1, "range edges A-1, A, B-1, B with an AND pair");
      // the AND partner is the next comparator's hit, whatever its slot's enable
      wr(AddrSlotEnable, 1);
      c0 = cyc;
      pin_fetch(PcBase + 'h1000);
      pin_issue_done(PcBase + 'h1FFF);
      exp_pulse[cyc] = 1;
      tick();
      check_pulses(c0, c0, 8'h1, "AND pair, partner slot disabled");
      wr(AddrCmpEnable, 1);
      c0 = cyc;
      pin_fetch(PcBase + 'h1000);
      pin_issue_done(PcBase + 'h1FFF);
      tick();
      check_pulses(c0, c0, 8'h1, "AND pair, partner comparator disabled");
    end else begin
      // one comparator: AND_NEXT pairs the slot with its own comparator
      cfg_cmp(0, SrcFetch, ModeInRange, 0, PcBase + 'h1000, PcBase + 'h1010);
      cfg_slot(0, 1, 0, 1, 0, 0, 0);
      enables(1, 1);
      c0 = cyc;
      for (int k = 0; k < 8; k++) begin
        if (fv[k]) pin_fetch(PcBase + fpc[k]);
        if (fv[k] && (fpc[k] == 'h1000 || fpc[k] == 'h100F)) exp_pulse[cyc] = 1;
        tick();
      end
      check_pulses(c0, c0 + 7, 8'h1, "range edges, AND_NEXT with the only comparator");
    end
    // the ends of the value range, an empty range, a mask
    enables(0, 0);
    cfg_cmp(0, SrcFetch, ModeInRange, 0, 0, XMask);
    cfg_slot(0, 0, 0, 1, 0, 0, 0);
    if (NUM_CMP >= 2) begin
      cfg_cmp(1, SrcFetch, ModeOutRange, 0, 0, 0);  // value >= 0: every fetch
      cfg_slot(1, 0, 0, 1, 0, 0, 0);
      enables(3, 3);
    end else enables(1, 1);
    c0 = cyc;
    pin_fetch(0);
    exp_pulse[cyc] = 3;
    tick();
    pin_fetch(XMask);
    exp_pulse[cyc] = 2;
    tick();
    pin_fetch(XMask - 1);
    exp_pulse[cyc] = 3;
    tick();
    check_pulses(c0, c0 + 2, 8'h3, "IN_RANGE [0, all ones) and OUT_RANGE [0, 0)");
    enables(0, 0);
    cfg_cmp(0, SrcFetch, ModeInRange, 0, PcBase + 'h1000, PcBase + 'h1000);
    if (NUM_CMP >= 2) cfg_cmp(1, SrcFetch, ModeInRange, 0, PcBase + 'h1010, PcBase + 'h1000);
    enables(3, 3);
    c0 = cyc;
    pin_fetch(PcBase + 'h1000);
    tick();
    pin_fetch(PcBase + 'h1008);
    tick();
    check_pulses(c0, c0 + 1, 8'h3, "empty ranges (B = A, B < A)");
    enables(0, 0);
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, PcBase + 'h1234, XMask & ~64'hF);
    enables(1, 1);
    c0 = cyc;
    pin_fetch(PcBase + 'h123F);
    exp_pulse[cyc] = 1;
    tick();
    pin_fetch(PcBase + 'h1244);
    tick();
    pin_fetch('h1234);  // at XLEN 64 the high half differs
    if (XLEN == 32) exp_pulse[cyc] = 1;
    tick();
    check_pulses(c0, c0 + 2, 8'h1, "MASKED_EQ with the low four bits masked");
  endtask

  // ---- two-step sequences: windows 1, 3 and 0, the same cycle as the first step, re-arming,
  // a restarted window, a disabled second step, the enable racing the arming, chains
  task automatic dir_sequences();
    longint c, p0 = PcBase + 'h4000, p1 = PcBase + 'h5000, p2 = PcBase + 'h6000;
    bit [31:0] data;
    if (NUM_CMP < 2) begin
      // a lone slot armed by itself never fires
      dir_reset();
      cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, p0, XMask);
      cfg_slot(0, 0, 1, 1, 0, 0, 0);
      enables(1, 1);
      c = cyc;
      for (int k = 0; k < 5; k++) begin
        pin_fetch(p0);
        tick();
      end
      check_pulses(c, c + 4, 8'h1, "a second step armed by itself");
      return;
    end
    dir_reset();
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, p0, XMask);
    cfg_cmp(1, SrcIssue, ModeMaskedEq, 0, p1, XMask);
    cfg_slot(0, 0, 0, 0, 0, 0, 0);
    cfg_slot(1, 0, 1, 1, 0, 0, 1);
    enables(3, 3);
    // W = 1: armed in the capture cycle after the first step only
    c = cyc;
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    pin_issue_done(p1);
    exp_pulse[cyc] = 2;
    tick();
    ticks(2);
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    tick();
    pin_issue_done(p1);
    tick();
    // first and second step in one cycle: the second is not armed yet, then is
    pin_fetch(p0);
    pin_issue_done(p1);
    exp_pulse[cyc] = 1;
    tick();
    pin_issue_done(p1);
    exp_pulse[cyc] = 2;
    tick();
    check_pulses(c, cyc - 1, 8'h2, "sequence, window 1");
    // SLOT_STATE.ARMED in the window's cycle: read in capture cycle t + 1
    pin_fetch(p0);
    tick();
    tick();
    rd_expect(slot_addr(1, 12), 32'h0001_0002, "SLOT_STATE of slot 1 in its window");
    // W = 3 and its last cycle; W = 3 restarted by a second first step
    wr(AddrSlotEnable, 1);
    wr(slot_addr(1, 4), 3);
    wr(AddrSlotEnable, 3);
    c = cyc;
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    ticks(2);
    pin_issue_done(p1);  // capture t + 3: the window's last cycle
    exp_pulse[cyc] = 2;
    tick();
    ticks(3);
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    ticks(3);
    pin_issue_done(p1);  // capture t + 4: expired
    tick();
    ticks(3);
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    tick();
    pin_fetch(p0);  // restarts the window
    exp_pulse[cyc] = 1;
    tick();
    ticks(2);
    pin_issue_done(p1);  // capture 5 after the first arming, 3 after the second
    exp_pulse[cyc] = 2;
    tick();
    check_pulses(c, cyc - 1, 8'h2, "sequence, window 3, its edge and a restart");
    // W = 0: armed until it fires; the arming in the cycle of its own fire wins
    wr(AddrSlotEnable, 1);
    wr(slot_addr(1, 4), 0);
    wr(AddrSlotEnable, 3);
    c = cyc;
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    ticks(30);
    rd_expect(AddrStatus, 32'h0002_0001, "STATUS: slot 1 armed, queue synced");
    pin_issue_done(p1);
    exp_pulse[cyc] = 2;
    tick();
    ticks(5);
    pin_issue_done(p1);  // disarmed by its fire
    tick();
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    ticks(4);
    pin_fetch(p0);
    pin_issue_done(p1);  // fires and is re-armed
    exp_pulse[cyc] = 3;
    tick();
    ticks(6);
    pin_issue_done(p1);
    exp_pulse[cyc] = 2;
    tick();
    ticks(3);
    pin_issue_done(p1);
    tick();
    check_pulses(c, cyc - 1, 8'h2, "sequence, window 0, re-armed by a first step in its fire");
    // a first step while the second is disabled does not arm it
    wr(AddrSlotEnable, 1);
    c = cyc;
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    check_pulses(c, c, 8'h2, "first step with the second disabled");
    wr(AddrSlotEnable, 3);
    c = cyc;
    pin_issue_done(p1);
    tick();
    check_pulses(c, c, 8'h2, "second step enabled after its first step");
    // SLOT_ENABLE written in cycle e: a first step judged in e (slot still disabled) does not
    // arm it; one judged in e + 1 does
    wr(AddrSlotEnable, 1);
    wr_at(cyc + 6, AddrSlotEnable, 3);
    c = cyc;
    pin_fetch(p0);  // pins of e - 1: capture cycle e
    exp_pulse[cyc] = 1;
    tick();
    ticks(2);
    pin_issue_done(p1);
    tick();
    check_pulses(c, cyc - 1, 8'h2, "enable racing the arming (capture cycle of the write)");
    wr(AddrSlotEnable, 1);
    wr_at(cyc + 6, AddrSlotEnable, 3);
    tick();
    c = cyc;
    pin_fetch(p0);  // pins of e: capture cycle e + 1
    exp_pulse[cyc] = 1;
    tick();
    ticks(2);
    pin_issue_done(p1);
    exp_pulse[cyc] = 2;
    tick();
    check_pulses(c, cyc - 1, 8'h2, "enable racing the arming (capture cycle after the write)");
    // chain: slot 2 armed by slot 1's fire
    if (NUM_CMP >= 3) begin
      enables(0, 0);
      cfg_cmp(2, SrcFetch, ModeMaskedEq, 0, p2, XMask);
      cfg_slot(2, 0, 1, 1, 1, 0, 0);
      enables(7, 7);
      c = cyc;
      pin_fetch(p2);  // slot 2 not armed
      tick();
      pin_fetch(p0);
      exp_pulse[cyc] = 1;
      tick();
      pin_issue_done(p1);
      exp_pulse[cyc] = 2;
      tick();
      pin_fetch(p2);
      exp_pulse[cyc] = 4;
      tick();
      pin_fetch(p2);
      tick();
      check_pulses(c, cyc - 1, 8'h6, "three-step chain");
    end
  endtask

  // ---- COUNT: the Kth qualified hit fires, K = 0, 1 and 3; counts, enable and clear races
  task automatic dir_counts();
    longint c;
    bit [31:0] data;
    int ks[3] = '{0, 1, 3};
    dir_reset();
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, 0, 0);  // every fetch matches
    foreach (ks[n]) begin
      wr(AddrSlotEnable, 0);
      cfg_slot(0, 0, 0, 1, 0, ks[n], 0);
      enables(1, 1);
      c = cyc;
      for (int k = 1; k <= 6; k++) begin
        pin_fetch(PcBase + 'h100 + 4 * k);
        if (ks[n] == 0 || k == ks[n]) exp_pulse[cyc] = 1;
        tick();
      end
      check_pulses(c, cyc - 1, 8'h1, $sformatf("COUNT %0d", ks[n]));
      rd_expect(slot_addr(0, 12), 6, $sformatf("SLOT_STATE hits since enable, COUNT %0d", ks[n]));
    end
    rd_expect(slot_addr(0, 8), 18, "HIT_COUNT over the three enables");
    // disabled and enabled again: the count restarts
    wr(AddrSlotEnable, 0);
    rd_expect(slot_addr(0, 12), 0, "SLOT_STATE while disabled");
    wr(AddrSlotEnable, 1);
    c = cyc;
    for (int k = 1; k <= 4; k++) begin
      pin_fetch(PcBase + 'h100);
      if (k == 3) exp_pulse[cyc] = 1;
      tick();
    end
    check_pulses(c, cyc - 1, 8'h1, "COUNT 3 after a re-enable");
    // CLEAR_COUNTERS in the capture cycle of a qualified hit: HIT_COUNT reads 1
    wr_at(cyc + 6, AddrCtrl, 2);
    pin_fetch(PcBase + 'h100);
    tick();
    ticks(3);
    rd_expect(slot_addr(0, 8), 1, "HIT_COUNT cleared in the cycle of a hit");
    // SLOT_ENABLE written in cycle e with a hit in every cycle: the first fire is judged in
    // e + 1; disabled in cycle d: the last in d
    wr(AddrSlotEnable, 0);
    cfg_slot(0, 0, 0, 1, 0, 0, 0);
    c = cyc + 8;
    wr_at(c, AddrSlotEnable, 1);
    while (cyc < c + 12) begin
      if (cyc == c + 8) push_write(AddrSlotEnable, 0, 4'hF, 0);  // performed in c + 9
      pin_fetch(PcBase + 'h200);
      if (cyc >= c && cyc < c + 9) exp_pulse[cyc] = 1;
      tick();
    end
    check_pulses(c - 1, c + 11, 8'h1, "SLOT_ENABLE racing hits");
    // the same with CMP_ENABLE
    wr(AddrSlotEnable, 1);
    wr(AddrCmpEnable, 0);
    c = cyc + 8;
    wr_at(c, AddrCmpEnable, 1);
    while (cyc < c + 12) begin
      if (cyc == c + 8) push_write(AddrCmpEnable, 0, 4'hF, 0);
      pin_fetch(PcBase + 'h200);
      if (cyc >= c && cyc < c + 9) exp_pulse[cyc] = 1;
      tick();
    end
    check_pulses(c - 1, c + 11, 8'h1, "CMP_ENABLE racing hits");
    // the comparator reconfigured while disabled, then enabled: the new value judges from the
    // capture cycle after the enable's write
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, PcBase + 'h300, XMask);
    c = cyc + 8;
    wr_at(c, AddrCmpEnable, 1);
    while (cyc < c + 4) begin
      pin_fetch(PcBase + (cyc[0] ? 'h300 : 'h304));
      if (cyc >= c && !cyc[0]) exp_pulse[cyc] = 0;
      if (cyc >= c && cyc[0]) exp_pulse[cyc] = 1;
      tick();
    end
    check_pulses(c - 1, c + 3, 8'h1, "comparator reconfigured, then enabled");
  endtask

  // ---- the retire-PC queue: overflow against a same-cycle completion, the paused mode's
  // known and unknown heads, DMEM_WRITE on them, underrun, STICKY and IRQ_STATUS races
  task automatic dir_queue();
    longint c, q[$];
    int m = INFLIGHT_MAX;
    bit [31:0] data;
    dir_reset();
    cfg_cmp(0, SrcRetire, ModeMaskedEq, 0, 0, 0);
    cfg_slot(0, 0, 0, 1, 0, 0, 0);
    if (NUM_CMP >= 2) begin
      cfg_cmp(1, SrcDmemWrite, ModeMaskedEq, 0, 0, 0);
      cfg_slot(1, 0, 0, 0, 0, 0, 0);
      enables(3, 3);
    end else enables(1, 1);
    wr(AddrIrqEnable, 2);
    wr(AddrCtrl, 1);
    for (int k = 0; k < m + 8; k++) q.push_back(PcBase + 'h8000 + 4 * k);
    dp_pipe_empty_idle = 0;
    dp_pipe_empty = 0;
    c = cyc;
    // M issues, nothing completes: the queue is full
    for (int k = 0; k < m; k++) begin
      dp_decode_fire = 1;
      dp_decode_pc   = q[k];
      tick();
    end
    // an issue and a completion together: no overflow; q[0] retires
    dp_decode_fire = 1;
    dp_decode_pc   = q[m];
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 1;
    tick();
    // an issue alone: the overflowing issue; the next one is already paused
    dp_decode_fire = 1;
    dp_decode_pc   = q[m+1];
    tick();
    dp_decode_fire = 1;
    dp_decode_pc   = q[m+2];
    tick();
    tick();  // its capture cycle: counted at the end of it
    rd_expect(AddrStatus, 32'h3 | (32'(m + 2) << 8), "STATUS after the overflowing issue");
    rd_expect(AddrSticky, 1, "STICKY.OVERFLOW");
    rd_expect(AddrIrqStatus, 3, "IRQ_STATUS.OVERFLOW, and HIT by q[0]'s retire");
    // paused: an issue with a completion retires the oldest stored entry, q[1]
    dp_decode_fire = 1;
    dp_decode_pc   = q[m+3];
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 1;
    tick();
    // completions alone: the stored q[2] .. q[m] retire (a store by q[2]), then the unstored
    // q[m+1] .. q[m+3] are unknown heads (a store by one of them has no event)
    for (int k = 2; k <= m + 3; k++) begin
      dp_exec_fire = 1;
      if (k == 2 || k == m + 2) begin
        dp_dmem_valid = 1;
        dp_dmem_write = 1;
      end
      exp_pulse[cyc] = (k <= m) ? ((k == 2) ? 8'h3 : 8'h1) : 8'h0;
      tick();
      tick();
    end
    rd_expect(AddrStatus, 32'h1, "STATUS: the paused mode ends with nothing in flight");
    // out of the paused mode: an issue completing in its own cycle retires
    dp_decode_fire = 1;
    dp_decode_pc   = q[m+4];
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 1;
    tick();
    // a killed completion retires nothing
    dp_decode_fire = 1;
    dp_decode_pc   = q[m+5];
    tick();
    dp_exec_fire = 1;
    dp_exec_kill = 1;
    tick();
    // a completion with nothing in flight: underrun, with a STICKY clear in its capture cycle
    wr_at(cyc + 6, AddrSticky, 3);
    dp_exec_fire = 1;
    tick();
    ticks(3);
    check_pulses(c, cyc - 4, 8'h1, "queue overflow, paused mode, kill, underrun");
    rd_expect(AddrSticky, 2, "STICKY.UNDERRUN set in the cycle of its clear, OVERFLOW cleared");
    rd_expect(AddrCapPcLo, 32'(q[0]), "CAP_PC_LO: the first retire's pc");
    rd_expect(AddrCapPcHi, 32'(q[0] >> 32), "CAP_PC_HI");
    rd_expect(AddrCapInfo, 32'h8000_0801, "CAP_INFO: slot 0 with its pc");
    // the in-flight count saturates at 255 and then counts down from there
    wr(AddrCtrl, 1);
    for (int k = 0; k < 300; k++) begin
      dp_decode_fire = 1;
      dp_decode_pc   = q[0];
      tick();
    end
    rd_expect(AddrStatus, 32'h0000_FF03, "STATUS: in-flight count saturated");
    for (int k = 0; k < 255; k++) begin
      dp_exec_fire = 1;
      tick();
    end
    tick();
    rd_expect(AddrStatus, 32'h1, "STATUS: 255 completions after the saturation");
    dp_pipe_empty_idle = 1;
    wr(AddrSticky, 3);
    wr(AddrIrqStatus, 3);
  endtask

  // ---- sync cycles (doc/watch.rst, "Sync cycles"): after a completion the tap hid, after an
  // underrun, with entries held and in the paused mode, a pipe_empty cycle puts the queue right
  // again: RETIRE_PC and DMEM_WRITE match the instructions issued from it on
  task automatic dir_sync();
    longint c;
    int m = INFLIGHT_MAX;
    longint pu = PcBase + 'h9100;
    dir_reset();
    cfg_cmp(0, SrcRetire, ModeMaskedEq, 0, pu, XMask);
    cfg_slot(0, 0, 0, 1, 0, 0, 0);
    if (NUM_CMP >= 2) begin
      cfg_cmp(1, SrcDmemWrite, ModeMaskedEq, 0, pu, XMask);
      cfg_slot(1, 0, 0, 0, 0, 0, 0);
      enables(3, 3);
    end else enables(1, 1);
    wr(AddrSticky, 3);
    tick();  // a pipe_empty idle cycle: synced, nothing in flight
    dp_pipe_empty_idle = 0;
    dp_pipe_empty = 0;
    c = cyc;
    // a completion the tap hid: A and T issue, the core completes A unseen, then T, whose
    // completion retires A's pc; T's entry is left over, so a store now has T's pc
    dp_decode_fire = 1;
    dp_decode_pc = PcBase + 'h9000;
    tick();
    dp_decode_fire = 1;
    dp_decode_pc   = PcBase + 'h9004;
    tick();
    tick();
    dp_exec_fire = 1;
    tick();
    dp_dmem_valid = 1;
    dp_dmem_write = 1;
    tick();
    // the sync cycle drops T's entry; U issues into it, stores and retires with its own pc
    dp_pipe_empty  = 1;
    dp_decode_fire = 1;
    dp_decode_pc   = pu;
    tick();
    tick();  // its capture cycle: the state is read from the next one
    rd_expect(AddrStatus, 32'h0000_0101,
              "STATUS after a sync cycle with an issue: SYNCED, 1 in flight");
    dp_dmem_valid  = 1;
    dp_dmem_write  = 1;
    exp_pulse[cyc] = 8'h2;
    tick();
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 8'h1;
    tick();
    // entries held, then a sync cycle with a completion alone: an underrun, the entries
    // dropped; U then issues and retires with its own pc
    dp_decode_fire = 1;
    dp_decode_pc   = PcBase + 'h9200;
    tick();
    dp_decode_fire = 1;
    dp_decode_pc   = PcBase + 'h9204;
    tick();
    dp_pipe_empty = 1;
    dp_exec_fire  = 1;
    tick();
    tick();
    // (with INFLIGHT_MAX 1 the second issues above overflowed too)
    rd_expect(AddrSticky, (m < 2) ? 32'h3 : 32'h2,
              "STICKY.UNDERRUN by a completion alone in a sync cycle");
    rd_expect(AddrStatus, 32'h0000_0001, "STATUS after a sync cycle with an underrun: 0 in flight");
    dp_decode_fire = 1;
    dp_decode_pc   = pu;
    tick();
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 8'h1;
    tick();
    // a sync cycle with an issue and its completion (row "yes yes") while an entry is held
    dp_decode_fire = 1;
    dp_decode_pc   = PcBase + 'h9300;
    tick();
    dp_pipe_empty  = 1;
    dp_decode_fire = 1;
    dp_decode_pc   = pu;
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 8'h1;
    tick();
    // the paused mode ended by a sync cycle: M + 1 issues overflow the queue, the sync
    // cycle's issue is stored and its completion retires it
    for (int k = 0; k <= m; k++) begin
      dp_decode_fire = 1;
      dp_decode_pc   = PcBase + 'h9400 + 4 * k;
      tick();
    end
    tick();
    rd_expect(AddrStatus, 32'h3 | (32'(m + 1) << 8), "STATUS: paused after the overflowing issue");
    dp_pipe_empty  = 1;
    dp_decode_fire = 1;
    dp_decode_pc   = pu;
    tick();
    tick();  // its capture cycle: the state is read from the next one
    rd_expect(AddrStatus, 32'h0000_0101, "STATUS: the sync cycle ended the paused mode");
    dp_dmem_valid  = 1;
    dp_dmem_write  = 1;
    exp_pulse[cyc] = 8'h2;
    tick();
    dp_exec_fire   = 1;
    exp_pulse[cyc] = 8'h1;
    tick();
    dp_pipe_empty_idle = 1;
    check_pulses(c, cyc - 1, 8'h1,
                 "sync cycles after a hidden completion, an underrun, in the paused mode");
    rd_expect(AddrSticky, 32'h3, "STICKY: OVERFLOW and UNDERRUN");
    wr(AddrSticky, 3);
    wr(AddrIrqStatus, 3);
  endtask

  // ---- first-hit capture with slots firing together, a capture clear racing a hit, the pc
  // of a hit whose head is unknown, irq status cleared in the cycle of a hit
  task automatic dir_capture();
    longint c, fpc = PcBase + 'hA000, dpc = PcBase + 'hB004;
    bit [7:0] mask;
    dir_reset();
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, 0, 0);
    cfg_slot(0, 0, 0, NUM_CMP == 1, 0, 0, 0);
    if (NUM_CMP >= 2) begin
      cfg_cmp(1, SrcIssue, ModeMaskedEq, 0, 0, 0);
      cfg_slot(1, 0, 0, 1, 0, 0, 0);
    end
    if (NUM_CMP >= 3) begin
      cfg_cmp(2, SrcFetch, ModeMaskedEq, 0, 0, 0);
      cfg_slot(2, 0, 0, 1, 0, 0, 0);
    end
    // slots 0 .. 2 only: the others' reset configuration would hit on every fetch
    enables(all_slots() & 8'h7, all_slots() & 8'h7);
    wr(AddrIrqEnable, 1);
    // slot 0 fires without OUT_EN, 1 and 2 hit: the capture names 1 and 2, lowest 1, the
    // issue pc; with one comparator slot 0 hits alone
    mask = (NUM_CMP == 1) ? 8'h1 : (NUM_CMP == 2) ? 8'h2 : 8'h6;
    c = cyc;
    pin_fetch(fpc);
    pin_issue_done(dpc);
    tick();
    pin_fetch(fpc + 4);  // a later hit: the capture holds
    tick();
    ticks(3);
    rd_expect(AddrCapInfo, 32'h8000_0800 | 32'(mask) | ((NUM_CMP == 1) ? 32'h0 : 32'h100),
              "CAP_INFO of two slots hit together");
    rd_expect(AddrCapPcLo, (NUM_CMP == 1) ? 32'(fpc) : 32'(dpc), "CAP_PC_LO, the lowest slot's pc");
    rd_expect(AddrCapPcHi, (NUM_CMP == 1) ? 32'(fpc >> 32) : 32'(dpc >> 32), "CAP_PC_HI");
    rd_expect(AddrCapCycleLo, 32'(time_of(c + 1)), "CAP_CYCLE_LO: the event cycle");
    rd_expect(AddrCapCycleHi, 32'(time_of(c + 1) >> 32), "CAP_CYCLE_HI");
    // IRQ_STATUS written one in the capture cycle of a new hit: it stays set
    wr_at(cyc + 6, AddrIrqStatus, 1);
    pin_fetch(fpc);
    pin_issue_done(dpc);
    tick();
    ticks(3);
    rd_expect(AddrIrqStatus, 1, "IRQ_STATUS cleared in the cycle of a hit");
    wr(AddrIrqStatus, 1);
    rd_expect(AddrIrqStatus, 0, "IRQ_STATUS cleared");
    // CLEAR_CAPTURE in the capture cycle of a hit: not captured; the next hit is
    wr_at(cyc + 6, AddrCtrl, 1);
    pin_fetch(fpc);
    pin_issue_done(dpc);
    tick();
    ticks(3);
    rd_expect(AddrCapInfo, 0, "CAP_INFO after a clear in the cycle of a hit");
    rd_expect(AddrCapCycleLo, 0, "CAP_CYCLE_LO after the clear");
    c = cyc;
    pin_fetch(fpc + 8);
    pin_issue_done(dpc);
    tick();
    ticks(3);
    rd_expect(AddrCapCycleLo, 32'(time_of(c + 1)), "CAP_CYCLE_LO of the next hit");
    // a write-back hit with no known head: PC_VALID 0 and the pc reads 0
    if (NUM_CMP >= 2) begin
      enables(0, 0);
      cfg_cmp(1, SrcWbAny, ModeMaskedEq, 5, 0, 0);
      enables(2, 2);
      wr(AddrCtrl, 1);
      c = cyc;
      dp_wb_en = 1;
      dp_wb_rd = 5;
      dp_wb_data = 64'h1234;
      tick();
      ticks(3);
      rd_expect(AddrCapInfo, 32'h8000_0102, "CAP_INFO of a write-back hit without a pc");
      rd_expect(AddrCapPcLo, 0, "CAP_PC_LO without PC_VALID");
    end
  endtask

  // ---- every SLVERR case through the addresses' aliases, empty strobes, and writes paired
  // with reads in one cycle
  task automatic dir_bus();
    bit [31:0] data;
    int last = NUM_CMP - 1;
    dir_reset();
    cfg_cmp(0, SrcIssue, ModeInRange, 3, PcBase + 'h10, PcBase + 'h20);
    cfg_slot(0, 0, 0, 1, last, 5, 7);
    enables(1, 1);
    // configuration of an enabled comparator or slot, at every alias of each word
    for (int lo = 0; lo < 4; lo++) begin
      wr(cmp_addr(0, 0) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(cmp_addr(0, 4) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(cmp_addr(0, 12) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(cmp_addr(0, 8) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(cmp_addr(0, 16) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(slot_addr(0, 0) | 12'(lo), 32'h0000_0004, 4'hF, 1);
      wr(slot_addr(0, 4) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(slot_addr(0, 8) | 12'(lo), 32'h0000_0001, 4'hF, 1);
      wr(slot_addr(0, 12) | 12'(lo), 32'h0000_0001, 4'hF, 1);
    end
    // no strobe: still refused while enabled
    wr(cmp_addr(0, 0), 32'h0, 4'h0, 1);
    wr(slot_addr(0, 4), 32'h0, 4'h0, 1);
    rd_expect(cmp_addr(0, 0) | 12'h3, 32'h0000_0311, "CMP_CFG unchanged");
    rd_expect(cmp_addr(0, 4) | 12'h1, 32'(PcBase + 'h10), "CMP_A_LO unchanged");
    rd_expect(slot_addr(0, 0) | 12'h2, 32'h0005_0004 | (32'(last) << 4), "SLOT_CFG unchanged");
    rd_expect(slot_addr(0, 4) | 12'h3, 7, "SLOT_WINDOW unchanged");
    // the enables stay writable, through an alias too
    wr(AddrCmpEnable | 12'h1, 0, 4'hF, 0);
    wr(AddrSlotEnable | 12'h3, 0, 4'hF, 0);
    // disabled: no strobe is accepted and changes nothing; reserved codes as they would be
    // after the strobes
    wr(cmp_addr(0, 0), 32'hFFFF_FFFF, 4'h0, 0);
    wr(cmp_addr(0, 0) | 12'h2, 32'h0000_0007, 4'h1, 1);  // SRC 7
    wr(cmp_addr(0, 0) | 12'h1, 32'h0000_0031, 4'h1, 1);  // MODE 3
    wr(cmp_addr(0, 0), 32'h0000_0037, 4'h2, 0);  // byte 0 not strobed: RD := 0
    rd_expect(cmp_addr(0, 0), 32'h0000_0011, "CMP_CFG after the strobed writes");
    if (NUM_CMP < 8) begin
      wr(slot_addr(0, 0) | 12'h1, 32'(NUM_CMP) << 4, 4'h1, 1);
      wr(slot_addr(0, 0), (32'(NUM_CMP) << 4) | 32'h0009_0000, 4'h4, 0);
    end
    wr(slot_addr(0, 0), 32'h7 | 32'(last) << 4, 4'h1, 0);
    rd_expect(slot_addr(0, 0),
              32'h0000_0007 | (32'(last) << 4) | ((NUM_CMP < 8) ? 32'h0009_0000 : 32'h0005_0000),
              "SLOT_CFG after the strobed writes");
    // unmapped and read-only words, aliases included
    wr(cmp_addr(0, 20) | 12'h2, 1, 4'hF, 1);
    rd(cmp_addr(last, 28) | 12'h1, data, 1);
    rd(slot_addr(NUM_CMP, 0) | 12'h3, data, 1);
    rd(cmp_addr(0, 8) | 12'h3, data, XLEN == 32);
    rd(AddrCapPcHi | 12'h1, data, 0);
    wr(AddrCapPcHi | 12'h2, 0, 4'hF, 1);
    wr(AddrStatus | 12'h3, 0, 4'hF, 1);
    wr(12'h004 | 12'h1, 0, 4'h0, 1);
    rd_expect(AddrCtrl, 0, "CTRL reads 0");
    // a write and a read in one cycle: the read returns the value before the write
    pair_at(cyc + 6, cmp_addr(0, 0), 32'h0000_0002, cmp_addr(0, 0), data);
    n_dir_checks++;
    if (data !== 32'h0000_0011) dir_fail($sformatf("CMP_CFG read with its write: %h", data));
    rd_expect(cmp_addr(0, 0), 32'h0000_0002, "CMP_CFG after the paired write");
    pair_at(cyc + 6, AddrSlotEnable, 1, AddrSlotEnable, data);
    n_dir_checks++;
    if (data !== 0) dir_fail($sformatf("SLOT_ENABLE read with its write: %h", data));
    pair_at(cyc + 6, slot_addr(0, 4), 3, slot_addr(0, 4), data, 1);  // enabled: refused
    n_dir_checks++;
    if (data !== 7) dir_fail($sformatf("SLOT_WINDOW read with a refused write: %h", data));
    pair_at(cyc + 6, AddrIrqEnable, 3, AddrStatus, data);
    pair_at(cyc + 6, AddrCtrl, 3, AddrCapInfo, data);
  endtask

  // ---- long: COUNT 65535 and the hit count's saturation; a window of 65535 cycles
  task automatic dir_long();
    longint c, p0 = PcBase + 'h4000, p1 = PcBase + 'h5000;
    dir_reset();
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, 0, 0);
    cfg_slot(0, 0, 0, 1, 0, 65535, 0);
    enables(1, 1);
    c = cyc;
    for (int k = 1; k <= 65540; k++) begin
      pin_fetch(PcBase + 'h40);
      if (k == 65535) exp_pulse[cyc] = 1;
      tick();
    end
    check_pulses(c, cyc - 1, 8'h1, "COUNT 65535");
    rd_expect(slot_addr(0, 12), 32'h0000_FFFF, "SLOT_STATE: hits since enable saturated");
    rd_expect(slot_addr(0, 8), 65540, "HIT_COUNT");
    if (NUM_CMP < 2) return;
    enables(0, 0);
    cfg_cmp(0, SrcFetch, ModeMaskedEq, 0, p0, XMask);
    cfg_cmp(1, SrcIssue, ModeMaskedEq, 0, p1, XMask);
    cfg_slot(0, 0, 0, 0, 0, 0, 0);
    cfg_slot(1, 0, 1, 1, 0, 0, 65535);
    enables(3, 3);
    // armed in capture cycles t + 1 .. t + 65535: a second step judged in t + 65535 fires,
    // one judged in t + 65536 does not
    c = cyc;
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    until_cyc(c + 65535);
    pin_issue_done(p1);
    exp_pulse[cyc] = 2;
    tick();
    check_pulses(c, cyc - 1, 8'h2, "window 65535, its last cycle");
    c = cyc;
    pin_fetch(p0);
    exp_pulse[cyc] = 1;
    tick();
    until_cyc(c + 65536);
    pin_issue_done(p1);
    tick();
    check_pulses(c, cyc - 1, 8'h2, "window 65535, one cycle after it");
    rd_expect(slot_addr(1, 12), 32'h0000_0001, "SLOT_STATE of slot 1 after the window");
  endtask

  // ---- two writes outstanding, with the test's own write channel. The monitor's
  // specification, "Register map", protocol: AW and W each go into a holding register (AWREADY
  // high while no address is held, WREADY while no data is held); the write is performed in the
  // first cycle with both held and no response waiting, BVALID rises at the end of that cycle
  // and holds with BRESP until BREADY. AXI4-Lite lets the master give the second write's AW and
  // W while the first response waits: they are taken and held, and the write is performed in
  // the cycle after the first response is taken. Cycles count from the first after a reset;
  // BREADY is low until the first response is to be taken. w_first: the second write's W is
  // taken before its AW.

  // One cycle of the master: AW, W and BREADY of the cycle; then the cycle's AWREADY, WREADY and
  // BVALID (with BRESP OKAY) as the protocol gives them.
  task automatic tw_cycle(string step, bit awvalid, bit [11:0] awaddr, bit wvalid, bit [31:0] wdata,
                          bit bready, bit exp_awready, bit exp_wready, bit exp_bvalid);
    man_awvalid = awvalid;
    man_awaddr  = awaddr;
    man_wvalid  = wvalid;
    man_wdata   = wdata;
    man_wstrb   = 4'hF;
    man_bready  = bready;
    tick();
    $display(
        "two writes, cycle %0d after reset: AWVALID %b WVALID %b BREADY %b; AWREADY %b WREADY %b BVALID %b BRESP %b (%s)",
        cyc - 1 - reset_end_cyc, awvalid, wvalid, bready, man_obs_awready, man_obs_wready,
        man_obs_bvalid, man_obs_bresp, step);
    n_dir_checks++;
    if (man_obs_awready !== exp_awready || man_obs_wready !== exp_wready ||
        man_obs_bvalid !== exp_bvalid || (exp_bvalid && man_obs_bresp !== 2'b00))
      dir_fail($sformatf(
               "two writes, %s (cycle %0d after reset): AWREADY %b WREADY %b BVALID %b BRESP %b, expected %b %b %b%s",
               step,
               cyc - 1 - reset_end_cyc,
               man_obs_awready,
               man_obs_wready,
               man_obs_bvalid,
               man_obs_bresp,
               exp_awready,
               exp_wready,
               exp_bvalid,
               exp_bvalid ? " OKAY" : ""
               ));
  endtask

  // the reference performs this write in the next cycle
  task automatic tw_perform(bit [11:0] addr, bit [31:0] data);
    man_perform = 1'b1;
    man_wr_addr = addr;
    man_wr_data = data;
    man_wr_strb = 4'hF;
  endtask

  // The bus idle, the test's own write channel on with nothing offered, then a reset of three cycles:
  // the test's cycles count from the first after it.
  task automatic man_bus_reset(string what);
    while (!bus_idle() || wq.size() != 0 || rq.size() != 0 || in_reset) tick();
    man_bus = 1'b1;
    man_awvalid = 1'b0;
    man_wvalid = 1'b0;
    man_bready = 1'b0;
    man_perform = 1'b0;
    in_reset = 1'b1;
    reset_left = 3;
    ticks(3);
    if (in_reset) dir_fail({what, ": the reset did not end"});
  endtask

  task automatic dir_two_writes(bit w_first, bit [31:0] d_first, bit [31:0] d_second);
    int hold = 5;  // cycles with the second write held and the first response waiting
    bit [11:0] a_lo = cmp_addr(0, 4), b_lo = cmp_addr(0, 12);
    string order = w_first ? "W before AW" : "AW and W together";
    man_bus_reset("two writes");
    // first cycle after reset: nothing held, both halves of the first write taken
    tw_cycle({order, ", first write taken"}, 1, a_lo, 1, d_first, 0, 1, 1, 0);
    n_dir_checks++;
    if (reset_end_cyc != cyc - 1) dir_fail("two writes: the first write not in the first cycle");
    // both held: the first write is performed; the master offers the second, not taken
    tw_perform(a_lo, d_first);
    tw_cycle({order, ", first write performed"}, !w_first, b_lo, 1, d_second, 0, 0, 0, 0);
    // the holds free again, the first response waiting
    tw_cycle({order, ", second write offered"}, !w_first, b_lo, 1, d_second, 0, 1, 1, 1);
    if (w_first) begin
      // the data held, no address: the second write's AW taken
      tw_cycle({order, ", second AW taken"}, 1, b_lo, 0, 0, 0, 1, 0, 1);
    end
    // both halves held, a response waiting: nothing performed, BVALID and BRESP held
    for (int k = 0; k < hold; k++)
      tw_cycle($sformatf("%s, held %0d", order, k), 0, 0, 0, 0, 0, 0, 0, 1);
    // the first response taken at the end of this cycle
    tw_cycle({order, ", first response taken"}, 0, 0, 0, 0, 1, 0, 0, 1);
    // the first cycle with both held and no response waiting
    tw_perform(b_lo, d_second);
    tw_cycle({order, ", second write performed"}, 0, 0, 0, 0, 1, 0, 0, 0);
    tw_cycle({order, ", second response taken"}, 0, 0, 0, 0, 1, 1, 1, 1);
    tw_cycle({order, ", idle"}, 0, 0, 0, 0, 1, 1, 1, 0);
    man_bus = 1'b0;
    // comparator 0 is disabled after reset: both writes are OKAY and hold all 32 bits
    rd_expect(a_lo, d_first, {order, ": CMP_A_LO of comparator 0, the first write"});
    rd_expect(b_lo, d_second, {order, ": CMP_B_LO of comparator 0, the second write"});
    rd_expect(cmp_addr(0, 0), 0, {order, ": CMP_CFG of comparator 0 at its reset value"});
    if (XLEN == 64) begin
      rd_expect(cmp_addr(0, 8), 0, {order, ": CMP_A_HI of comparator 0 at its reset value"});
      rd_expect(cmp_addr(0, 16), 0, {order, ": CMP_B_HI of comparator 0 at its reset value"});
    end
  endtask

  // ---- a request taken in the cycle its predecessor's response is taken, with the test's own
  // write and read channels; cycles count from the first after a reset. Writes: a B waiting with
  // nothing held leaves AWREADY and WREADY high, so the next write's AW and W are taken in the
  // B handshake cycle; that response is gone at the end of it, so the new write is performed in
  // the next cycle and answered in the one after. Reads: ARREADY is high while no read response
  // waits, so a second read offered while the first response waits is taken in the cycle after
  // the R handshake (performed there), and its RVALID rises at the end of that cycle.

  // the reference performs this read in the next cycle, with the document's answer
  task automatic rr_perform(bit [11:0] addr, int expect_err);
    man_rperform = 1'b1;
    man_rd_addr = addr;
    man_rd_expect_err = expect_err;
  endtask

  // One cycle of the master's read channel: AR and RREADY of the cycle; then the cycle's ARREADY
  // and RVALID as the protocol gives them, and with RVALID the document's RDATA and RRESP, also
  // compared with the reference's answer for the read performed last.
  task automatic rr_cycle(string step, bit arvalid, bit [11:0] araddr, bit rready, bit exp_arready,
                          bit exp_rvalid, bit [31:0] exp_data = 0, bit [1:0] exp_resp = 2'b00);
    man_arvalid = arvalid;
    man_araddr  = araddr;
    man_rready  = rready;
    tick();
    $display(
        "reads, cycle %0d after reset: ARVALID %b RREADY %b; ARREADY %b RVALID %b RDATA %h RRESP %b (%s)",
        cyc - 1 - reset_end_cyc, arvalid, rready, man_obs_arready, man_obs_rvalid, man_obs_rdata,
        man_obs_rresp, step);
    n_dir_checks++;
    if (man_obs_arready !== exp_arready || man_obs_rvalid !== exp_rvalid ||
        (exp_rvalid && (man_obs_rdata !== exp_data || man_obs_rresp !== exp_resp)))
      dir_fail($sformatf(
               "reads, %s (cycle %0d after reset): ARREADY %b RVALID %b RDATA %h RRESP %b, expected %b %b%s",
               step,
               cyc - 1 - reset_end_cyc,
               man_obs_arready,
               man_obs_rvalid,
               man_obs_rdata,
               man_obs_rresp,
               exp_arready,
               exp_rvalid,
               exp_rvalid ? $sformatf(
                   " %h %b", exp_data, exp_resp
               ) : ""
               ));
    if (exp_rvalid && ((exp_data & exp_rcare) !== (exp_rdata & exp_rcare) ||
                       exp_resp !== (exp_rresp_err ? 2'b10 : 2'b00)))
      dir_fail($sformatf(
               "reads, %s: the document's RDATA %h RRESP %b, the reference's %h (care %h) %s",
               step,
               exp_data,
               exp_resp,
               exp_rdata,
               exp_rcare,
               exp_rresp_err ? "SLVERR" : "OKAY"
               ));
  endtask

  task automatic dir_with_responses(bit [31:0] d_a, bit [31:0] d_b, bit [31:0] d_w);
    bit [11:0] a_lo = cmp_addr(0, 4), b_lo = cmp_addr(0, 12), win = slot_addr(0, 4);
    bit [11:0] gap = 12'h00C;  // between PARAM and CTRL: unmapped
    // SLOT_WINDOW holds W in [15:0]; the bits above read 0
    bit [31:0] d_win = d_w & 32'h0000_FFFF;
    man_bus_reset("writes with a response");
    tw_cycle("write with B, first write taken", 1, a_lo, 1, d_a, 0, 1, 1, 0);
    n_dir_checks++;
    if (reset_end_cyc != cyc - 1)
      dir_fail("writes with a response: the first write not in the first cycle");
    tw_perform(a_lo, d_a);
    tw_cycle("write with B, first write performed", 0, 0, 0, 0, 0, 0, 0, 0);
    // the holds free, the first response waiting: the second write's AW and W taken in the
    // cycle BREADY takes that response
    tw_cycle("write with B, second AW and W taken with the first B", 1, b_lo, 1, d_b, 1, 1, 1, 1);
    // both held and the response taken: the second write performed, BVALID low
    tw_perform(b_lo, d_b);
    tw_cycle("write with B, second write performed", 0, 0, 0, 0, 1, 0, 0, 0);
    // the third write's AW alone taken with the second B, its W in the next cycle
    tw_cycle("write with B, third AW taken with the second B", 1, win, 0, 0, 1, 1, 1, 1);
    tw_cycle("write with B, third W taken", 0, 0, 1, d_w, 1, 0, 1, 0);
    tw_perform(win, d_w);
    tw_cycle("write with B, third write performed", 0, 0, 0, 0, 1, 0, 0, 0);
    tw_cycle("write with B, third response taken", 0, 0, 0, 0, 1, 1, 1, 1);
    tw_cycle("write with B, idle", 0, 0, 0, 0, 1, 1, 1, 0);
    man_bus = 1'b0;
    // comparator 0 and slot 0 are disabled after reset: all three writes are OKAY
    rd_expect(a_lo, d_a, "write with B: CMP_A_LO of comparator 0, the first write");
    rd_expect(b_lo, d_b, "write with B: CMP_B_LO of comparator 0, the second write");
    rd_expect(win, d_win, "write with B: SLOT_WINDOW of slot 0, the third write");
    // reads, each next one offered while the one before waits for RREADY
    while (!bus_idle() || wq.size() != 0 || rq.size() != 0) tick();
    man_rd = 1'b1;
    man_arvalid = 1'b0;
    man_rready = 1'b0;
    man_rperform = 1'b0;
    rr_perform(a_lo, 0);
    rr_cycle("first read taken", 1, a_lo, 0, 1, 0);
    rr_cycle("second read offered, first response held", 1, b_lo, 0, 0, 1, d_a);
    rr_cycle("second read offered, first response taken", 1, b_lo, 1, 0, 1, d_a);
    rr_perform(b_lo, 0);
    rr_cycle("second read taken", 1, b_lo, 1, 1, 0);
    // RREADY high throughout: a read every other cycle
    rr_cycle("third read offered, second response taken", 1, win, 1, 0, 1, d_b);
    rr_perform(win, 0);
    rr_cycle("third read taken", 1, win, 1, 1, 0);
    rr_cycle("fourth read offered, third response taken", 1, gap, 1, 0, 1, d_win);
    rr_perform(gap, 1);
    rr_cycle("fourth read taken", 1, gap, 1, 1, 0);
    // an unmapped address: SLVERR, read data zero, held until RREADY
    rr_cycle("fourth response held", 0, 0, 0, 0, 1, 0, 2'b10);
    rr_cycle("fourth response taken", 0, 0, 1, 0, 1, 0, 2'b10);
    rr_cycle("idle", 0, 0, 0, 1, 0);
    man_rd = 1'b0;
  endtask

  // random: a write and a read performed in the same cycle
  task automatic gen_pair();
    int i = int'(below(NUM_CMP));
    bit [31:0] cmp_en = wdpi_peek(32'(AddrCmpEnable));
    bit [31:0] slot_en = wdpi_peek(32'(AddrSlotEnable));
    bit [11:0] raddr[] = '{
        AddrStatus,
        AddrCapInfo,
        AddrIrqStatus,
        AddrSticky,
        AddrCapCycleLo,
        12'h050,
        slot_addr(i, 8),
        slot_addr(i, 12),
        cmp_addr(i, 0),
        slot_addr(i, 0)
    };
    bit [11:0] r = raddr[below(raddr.size())];
    case (below(
        7
    ))
      0: push_pair(AddrSlotEnable, slot_en ^ (32'd1 << i), 4'hF, r);
      1: push_pair(AddrCmpEnable, cmp_en ^ (32'd1 << i), 4'hF, r);
      2: push_pair(AddrIrqStatus, rnd(), 4'hF, AddrIrqStatus);
      3: push_pair(AddrSticky, rnd(), 4'hF, AddrSticky);
      4: push_pair(AddrCtrl, 32'(below(4)), 4'hF, r);
      5: push_pair(AddrIrqEnable, rnd(), 4'(rnd()), r);
      default: push_pair(slot_addr(i, 4), rnd() & 32'hF, 4'hF, slot_addr(i, 4));
    endcase
  endtask

  // ------------------------------------------------------------------ run

  initial begin
    if (!$value$plusargs("elf=%s", elf)) elf = "";
    if (!$value$plusargs("faults=%s", faults)) faults = "";
    if (!$value$plusargs("stages=%d", stages)) stages = 3;
    if (!$value$plusargs("mem_lat=%d", mem_lat)) mem_lat = 3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("passes=%d", passes)) passes = 1;
    if (!$value$plusargs("tail=%d", tail)) tail = 200;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;  // per 100,000 cycles
    if (!$value$plusargs("op_rate=%d", op_rate)) op_rate = 3;  // percent of idle bus cycles
    if (!$value$plusargs("bad_rate=%d", bad_rate)) bad_rate = 15;  // percent of operations
    if (!$value$plusargs("noise_rate=%d", noise_rate)) noise_rate = 0;  // per 10,000 cycles
    if (!$value$plusargs("min_fires=%d", min_fires)) min_fires = 1;
    directed = $test$plusargs("directed_bad");
    verbose  = $test$plusargs("verbose");
    if (!$value$plusargs("ready_rate=%d", ready_rate)) ready_rate = 100;
    if (!$value$plusargs("ts_base=%h", ts_base)) ts_base = 64'h0000_0000_0000_0100;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 300000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "program";
    // a test of the bus alone: the tap stays idle and no slot fires
    if (test_name == "two_writes" && !$test$plusargs("min_fires=")) min_fires = 0;
    if (!$value$plusargs("pair_rate=%d", pair_rate)) pair_rate = 0;
    dir_mode = test_name == "directed" || test_name == "long" || test_name == "two_writes";
    if (dir_mode) begin
      // no program, no random bus traffic: the directed tests drive both
      op_rate = 0;
      noise_rate = 0;
      reset_rate = 0;
      bus_exact = 1;
      ready_rate = 100;
      idle_pins();
    end
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    trace_len = wdpi_setup(elf, XLEN, stages, 4, mem_lat, seed, passes, faults, NUM_CMP,
                           INFLIGHT_MAX, EXT_TIMEBASE);
    if (trace_len < 0) begin
      $display("TEST FAILED: setup: %s", wdpi_error());
      $finish;
    end
    $display(
        "tb_watch: XLEN %0d NUM_CMP %0d INFLIGHT_MAX %0d EXT_TIMEBASE %0d, program %s (%0d cycles, %0d stages), seed %0d",
        XLEN, NUM_CMP, INFLIGHT_MAX, EXT_TIMEBASE, elf, trace_len, stages, seed);
    core_start = 40 + below(40);  // the first configurations are written before the program
    core_cycle = 0;
    in_reset = 1'b1;
    reset_left = 3 + int'(below(3));
    stepped = 1'b0;
    noise_left = 0;
    if (dir_mode) begin
      driver_on = 1;
      fork
        dir_driver();
      join_none
      if (test_name == "long") dir_long();
      else if (test_name == "two_writes") begin
        dir_two_writes(0, 32'h1111_1111, 32'h2222_2222);
        dir_two_writes(1, 32'h3333_3333, 32'h4444_4444);
        dir_with_responses(32'h5555_5555, 32'h6666_6666, 32'h7777_1234);
      end else begin
        dir_ranges();
        dir_sources();
        dir_sequences();
        dir_counts();
        dir_queue();
        dir_sync();
        dir_capture();
        dir_bus();
      end
      driver_on = 0;
      $display("tb_watch: directed: %0d checks of the expected values", n_dir_checks);
      if (n_dir_checks == 0) fail("no directed check ran");
    end else begin
      // an initial configuration of every comparator and slot
      for (int k = 0; k < NUM_CMP; k++) gen_reconfig(k == 0 && (NUM_CMP == 1 || chance(70)), k);
      if (directed) directed_bad();
      if (NUM_CMP > 1 && chance(50)) gen_sequence();
      push_write(AddrIrqEnable, 32'(below(4)));
      forever begin
        @(negedge clk);
        cycle_body();
        if (cyc > core_start + trace_len + tail && wq.size() == 0 && rq.size() == 0 && bus_idle() && !in_reset)
          break;
        if (cyc > max_cycles) begin
          fail("time-out: the run did not end");
          break;
        end
      end
    end
    // the final state over the bus
    read_everything();
    while (wq.size() != 0 || rq.size() != 0 || !bus_idle()) begin
      @(negedge clk);
      cycle_body();
    end
    repeat (3) begin
      @(negedge clk);
      cycle_body();
    end
    $display("tb_watch: %0d cycles, %0d reads, %0d writes, %0d SLVERR, %0d resets", cyc, n_reads,
             n_writes, n_slverr, n_resets);
    $display(
        "tb_watch: %0d comparator hits, %0d fires, %0d hits, %0d captures, %0d retires, %0d overflows, %0d underruns, %0d trig_out cycles, %0d irq cycles",
        n_cmp_hits, n_fires, n_hits, n_captures, n_retire, n_overflow, n_underrun, n_trig_out,
        n_irq);
    $display("tb_watch: %0d second-step fires, %0d windows run out", n_seq_fires, n_expiries);
    $display("tb_watch: %0d writes and reads performed in one cycle", n_pairs);
    if (pair_rate > 0 && n_pairs == 0) fail("no write and read were performed in one cycle");
    if (n_fires < min_fires)
      fail($sformatf("only %0d slot fires (at least %0d wanted)", n_fires, min_fires));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // One cycle, at the falling edge: compare the outputs of this cycle, drive its inputs and
  // step the reference with them.
  task automatic cycle_body();
    int wr_en = 0, rd_en = 0, wr_err, rd_err, rd_data, rd_care;
    bit [11:0] wr_addr = 0, rd_addr = 0;
    bit [31:0] wr_data = 0;
    bit [3:0] wr_strb = 0;
    bit do_reset;
    longint ts;

    // ---- outputs of this cycle
    if (dir_mode) begin
      obs_pulse[cyc] = 8'(trig_pulse);
      obs_out[cyc]   = trig_out;
    end
    if (man_bus) begin
      man_obs_awready = s_axil_awready;
      man_obs_wready  = s_axil_wready;
      man_obs_bvalid  = s_axil_bvalid;
      man_obs_bresp   = s_axil_bresp;
    end
    if (man_rd) begin
      man_obs_arready = s_axil_arready;
      man_obs_rvalid  = s_axil_rvalid;
      man_obs_rdata   = s_axil_rdata;
      man_obs_rresp   = s_axil_rresp;
    end
    if (stepped) begin
      if (trig_pulse !== NUM_CMP'(wdpi_trig_pulse()))
        fail($sformatf("trig_pulse %b, expected %b", trig_pulse, NUM_CMP'(wdpi_trig_pulse())));
      if (trig_out !== 1'(wdpi_trig_out()))
        fail($sformatf("trig_out %b, expected %0d", trig_out, wdpi_trig_out()));
      if (irq !== 1'(wdpi_irq())) fail($sformatf("irq %b, expected %0d", irq, wdpi_irq()));
      if (trig_out === 1'b1) n_trig_out++;
      if (irq === 1'b1) n_irq++;
      // write response (with the test's own write channel, judged by the test)
      if (!man_bus && wstate == W_WAIT_B) begin
        if (s_axil_bvalid !== 1'b1) fail($sformatf("no BVALID after the write of %h", wop.addr));
        else if (s_axil_bresp !== (exp_bresp_err ? 2'b10 : 2'b00))
          fail($sformatf(
               "write %h data %h strb %h: BRESP %b, expected %s",
               wop.addr,
               wop.data,
               wop.strb,
               s_axil_bresp,
               exp_bresp_err ? "SLVERR" : "OKAY"
               ));
      end else if (!man_bus && s_axil_bvalid !== 1'b0) fail("BVALID without a write");
      // read response
      if (r_waiting) begin
        if (s_axil_rvalid !== 1'b1) fail($sformatf("no RVALID after the read of %h", rop.addr));
        else begin
          if (s_axil_rresp !== (exp_rresp_err ? 2'b10 : 2'b00))
            fail($sformatf(
                 "read %h: RRESP %b, expected %s",
                 rop.addr,
                 s_axil_rresp,
                 exp_rresp_err ? "SLVERR" : "OKAY"
                 ));
          if ((s_axil_rdata & exp_rcare) !== (exp_rdata & exp_rcare))
            fail($sformatf("read %h: data %h, expected %h", rop.addr, s_axil_rdata, exp_rdata));
          read_log[read_cycle] = s_axil_rdata;
        end
      end else if (!man_rd && s_axil_rvalid !== 1'b0) fail("RVALID without a read");
      // ready rules of the slave
      if (!in_reset && !man_bus) begin
        if (s_axil_awready !== !(wstate == W_ACTIVE ? aw_done : wstate != W_IDLE && wstate != W_WAIT_B))
          fail($sformatf("AWREADY %b", s_axil_awready));
        if (s_axil_wready !== !(wstate == W_ACTIVE ? w_done : wstate != W_IDLE && wstate != W_WAIT_B))
          fail($sformatf("WREADY %b", s_axil_wready));
      end
      if (!in_reset && !man_rd && s_axil_arready !== !r_waiting)
        fail($sformatf("ARREADY %b", s_axil_arready));
    end

    // ---- ready of this cycle; a response taken ends its transaction
    s_axil_bready = chance(ready_rate) ? 1'b1 : 1'b0;
    s_axil_rready = chance(ready_rate) ? 1'b1 : 1'b0;
    if (man_bus) s_axil_bready = man_bready;
    if (man_rd) s_axil_rready = man_rready;
    if (wstate == W_WAIT_B && s_axil_bvalid === 1'b1 && s_axil_bready) begin
      wstate = W_IDLE;
      writes_done++;
    end
    if (r_waiting && s_axil_rvalid === 1'b1 && s_axil_rready) begin
      r_waiting = 1'b0;
      reads_done++;
    end
    // (the transaction ends at this cycle's edge: no new request in this cycle)

    // ---- reset in operation, between bus transactions
    do_reset = 1'b0;
    if (in_reset) begin
      do_reset = 1'b1;
      reset_left--;
      if (reset_left <= 0) in_reset = 1'b0;
    end else if (reset_rate > 0 && below(
            100000
        ) < reset_rate && wstate == W_IDLE && !r_waiting && !s_axil_bvalid && !s_axil_rvalid) begin
      do_reset   = 1'b1;
      in_reset   = 1'b1;
      reset_left = int'(below(3));
      if (reset_left == 0) in_reset = 1'b0;
      n_resets++;
      wq.delete();
      // the configuration is lost: configure again after the reset
      for (int k = 0; k < 1 + int'(below(NUM_CMP)); k++) gen_reconfig();
    end
    rst_n = !do_reset;
    if (!do_reset && prev_do_reset) reset_end_cyc = cyc;
    prev_do_reset = do_reset;

    // ---- new bus operations
    if (!do_reset && wq.size() == 0 && rq.size() == 0 && chance(op_rate)) begin
      int unsigned kind = (pair_rate > 0 && chance(
          pair_rate
      )) ? 4 : chance(
          bad_rate
      ) ? 3 : below(
          3
      );
      case (kind)
        4: gen_pair();
        0: begin
          if (NUM_CMP > 1 && chance(30)) gen_sequence();
          else gen_reconfig(chance(NUM_CMP == 1 ? 50 : 15));
        end
        1: gen_reads();
        2: begin
          if (chance(30)) push_write(AddrCtrl, 32'(below(4)));
          else gen_reads();
        end
        default: gen_bad();
      endcase
    end

    // ---- write channel
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_awaddr  = 12'(rnd());
    s_axil_wdata   = rnd();
    s_axil_wstrb   = 4'(rnd());
    s_axil_awprot  = 3'(rnd());
    s_axil_arprot  = 3'(rnd());
    if (man_bus) begin
      s_axil_awvalid = man_awvalid;
      s_axil_wvalid  = man_wvalid;
      if (man_awvalid) s_axil_awaddr = man_awaddr;
      if (man_wvalid) begin
        s_axil_wdata = man_wdata;
        s_axil_wstrb = man_wstrb;
      end
      if (man_perform && !do_reset) begin
        // the reference performs the write where the specification places it; the document's
        // answer for it is OKAY
        man_perform    = 1'b0;
        wr_en          = 1;
        wr_addr        = man_wr_addr;
        wr_data        = man_wr_data;
        wr_strb        = man_wr_strb;
        wop.addr       = man_wr_addr;
        wop.data       = man_wr_data;
        wop.strb       = man_wr_strb;
        wop.expect_err = 0;
        n_writes++;
      end
    end
    if (wstate == W_PERFORM) begin
      wr_en   = 1;
      wr_addr = wop.addr;
      wr_data = wop.data;
      wr_strb = wop.strb;
      wstate  = W_WAIT_B;
      n_writes++;
      if (verbose)
        $display("cycle %0d: write %h data %h strb %h", cyc, wop.addr, wop.data, wop.strb);
    end
    if (!do_reset && wstate == W_IDLE && wq.size() != 0 && !s_axil_bvalid) begin
      wop = wq.pop_front();
      wstate = W_ACTIVE;
      aw_done = 1'b0;
      w_done = 1'b0;
      aw_at = cyc + (chance(70) ? 0 : below(3));
      w_at = cyc + (chance(70) ? 0 : below(3));
      if (bus_exact) begin
        aw_at = cyc;
        w_at  = cyc;
      end
    end
    if (wstate == W_ACTIVE) begin
      if (!aw_done && cyc >= aw_at) begin
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = wop.addr;
      end
      if (!w_done && cyc >= w_at) begin
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = wop.data;
        s_axil_wstrb  = wop.strb;
      end
      if (s_axil_awvalid && s_axil_awready === 1'b1) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready === 1'b1) w_done = 1'b1;
      if (aw_done && w_done) wstate = W_PERFORM;
    end

    // ---- read channel: performed in the AR handshake cycle
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'(rnd());
    if (man_rd) begin
      s_axil_arvalid = man_arvalid;
      if (man_arvalid) s_axil_araddr = man_araddr;
      if (man_rperform && !do_reset) begin
        // the reference performs the read where the specification places it
        man_rperform   = 1'b0;
        rd_en          = 1;
        rd_addr        = man_rd_addr;
        rop.addr       = man_rd_addr;
        rop.expect_err = man_rd_expect_err;
        n_reads++;
      end
    end
    if (!man_rd && !do_reset && !r_waiting && rq.size() != 0 && !s_axil_rvalid &&
        (!rq[0].with_write || wr_en != 0)) begin
      if (rq[0].with_write) n_pairs++;
      read_cycle = cyc;
      rop = rq.pop_front();
      s_axil_arvalid = 1'b1;
      s_axil_araddr = rop.addr;
      if (s_axil_arready !== 1'b1) fail("ARREADY low with no read response waiting");
      rd_en = 1;
      rd_addr = rop.addr;
      r_waiting = 1'b1;
      n_reads++;
    end

    // ---- tap pins of this cycle
    if (cyc >= core_start) begin
      wdpi_load_pins(int'(core_cycle));
      core_cycle++;
    end else wdpi_load_pins(-1);
    if (noise_rate > 0 && noise_left == 0 && below(10000) < noise_rate)
      noise_left = 1 + int'(below(40));
    if (noise_left > 0) begin
      // bad tap input: random pins (underruns, overflows, completions with no known head)
      noise_left--;
      wdpi_set_pin(0, longint'(chance(50)));
      wdpi_set_pin(1, chance(20) ? longint'({rnd(), rnd()}) : pick_value(0) + edge_offset());
      wdpi_set_pin(3, longint'(chance(50)));
      wdpi_set_pin(4, chance(20) ? longint'({rnd(), rnd()}) : pick_value(1) + edge_offset());
      wdpi_set_pin(7, longint'(chance(50)));
      wdpi_set_pin(8, longint'(chance(30)));
      wdpi_set_pin(9, longint'(chance(30)));
      wdpi_set_pin(10, pick_value(3));
      wdpi_set_pin(11, longint'(chance(40)));
      wdpi_set_pin(12, longint'(chance(80) ? wdpi_pick(3, int'(rnd())) : below(32)));
      wdpi_set_pin(13, pick_value(4));
      wdpi_set_pin(14, longint'(chance(30)));
      wdpi_set_pin(15, longint'(chance(50)));
      wdpi_set_pin(16, longint'(chance(10)));
    end
    if (dir_mode) begin
      // the directed tests' own pins
      wdpi_set_pin(0, longint'(dp_fetch_valid));
      wdpi_set_pin(1, longint'(dp_fetch_pc));
      wdpi_set_pin(3, longint'(dp_decode_fire));
      wdpi_set_pin(4, longint'(dp_decode_pc));
      wdpi_set_pin(7, longint'(dp_exec_fire));
      wdpi_set_pin(8, longint'(dp_exec_kill));
      wdpi_set_pin(9, longint'(dp_exec_redirect));
      wdpi_set_pin(10, longint'(dp_exec_target));
      wdpi_set_pin(11, longint'(dp_wb_en));
      wdpi_set_pin(12, longint'(dp_wb_rd));
      wdpi_set_pin(13, longint'(dp_wb_data));
      wdpi_set_pin(14, longint'(dp_dmem_valid));
      wdpi_set_pin(15, longint'(dp_dmem_write));
      wdpi_set_pin(16, longint'(dp_pipe_empty));
    end
    tap_fetch_valid = 1'(wdpi_pin(0));
    tap_fetch_pc = XLEN'(wdpi_pin(1));
    tap_decode_fire = 1'(wdpi_pin(3));
    tap_decode_pc = XLEN'(wdpi_pin(4));
    tap_exec_fire = 1'(wdpi_pin(7));
    tap_exec_kill = 1'(wdpi_pin(8));
    tap_exec_redirect = 1'(wdpi_pin(9));
    tap_exec_target = XLEN'(wdpi_pin(10));
    tap_wb_en = 1'(wdpi_pin(11));
    tap_wb_rd = 5'(wdpi_pin(12));
    tap_wb_data = XLEN'(wdpi_pin(13));
    tap_dmem_valid = 1'(wdpi_pin(14));
    tap_dmem_write = 1'(wdpi_pin(15));
    tap_pipe_empty = 1'(wdpi_pin(16));
    // the shared time: one a cycle, with an occasional jump (the watch does not check it)
    ts = ts_base + cyc;
    if (chance(1) && !dir_mode) ts_base += longint'(below(1000)) - 500;
    ts_value = ts;

    // ---- the reference for this cycle (XLEN-wide pins as the DUT sees them)
    wdpi_set_pin(1, longint'(tap_fetch_pc));
    wdpi_set_pin(4, longint'(tap_decode_pc));
    wdpi_set_pin(10, longint'(tap_exec_target));
    wdpi_set_pin(12, longint'(tap_wb_rd));
    wdpi_set_pin(13, longint'(tap_wb_data));
    wdpi_step(int'(!do_reset), ts, wr_en, int'(wr_addr), int'(wr_data), int'(wr_strb), rd_en,
              int'(rd_addr), wr_err, rd_err, rd_data, rd_care);
    if (wr_en != 0 && wop.expect_err >= 0 && wr_err != wop.expect_err)
      fail($sformatf(
           "reference: write %h answered %0d, the document says %0d",
           wop.addr,
           wr_err,
           wop.expect_err
           ));
    if (rd_en != 0 && rop.expect_err >= 0 && rd_err != rop.expect_err)
      fail(
          $sformatf(
          "reference: read %h answered %0d, the document says %0d", rop.addr, rd_err, rop.expect_err
          ));
    if (wr_en != 0) begin
      exp_bresp_err = wr_err != 0;
      if (wr_err != 0) n_slverr++;
    end
    if (rd_en != 0) begin
      exp_rresp_err = rd_err != 0;
      exp_rdata = rd_data;
      exp_rcare = rd_care;
      if (rd_err != 0) n_slverr++;
    end
    if (do_reset) begin
      // the bus is reset with the unit
      wstate = W_IDLE;
      r_waiting = 1'b0;
    end else begin
      n_cmp_hits += $countones(wdpi_event(0));
      n_fires += $countones(wdpi_event(1));
      n_hits += $countones(wdpi_event(2));
      n_retire += wdpi_event(3);
      n_overflow += wdpi_event(5);
      n_underrun += wdpi_event(6);
      n_captures += wdpi_event(7);
      n_seq_fires += wdpi_event(8);
      n_expiries += wdpi_event(9);
    end
    stepped = 1'b1;
    cyc++;
  endtask

endmodule
