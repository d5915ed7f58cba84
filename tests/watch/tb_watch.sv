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
    wq.push_back(op);
  endtask

  task automatic push_read(input bit [11:0] addr, input int expect_err = -1);
    bus_op_t op;
    op.write = 1'b0;
    op.addr = addr;
    op.data = 0;
    op.strb = 0;
    op.expect_err = expect_err;
    rq.push_back(op);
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

  // ------------------------------------------------------------------ run
  string elf, faults;
  int stages, mem_lat, seed, passes, trace_len, tail, reset_rate, op_rate, bad_rate, noise_rate;
  int min_fires, ready_rate;
  longint ts_base, core_cycle, core_start, max_cycles;
  bit in_reset;
  bit directed;
  bit verbose;
  int reset_left;
  bit stepped;
  int noise_left;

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
    if (stepped) begin
      if (trig_pulse !== NUM_CMP'(wdpi_trig_pulse()))
        fail($sformatf("trig_pulse %b, expected %b", trig_pulse, NUM_CMP'(wdpi_trig_pulse())));
      if (trig_out !== 1'(wdpi_trig_out()))
        fail($sformatf("trig_out %b, expected %0d", trig_out, wdpi_trig_out()));
      if (irq !== 1'(wdpi_irq())) fail($sformatf("irq %b, expected %0d", irq, wdpi_irq()));
      if (trig_out === 1'b1) n_trig_out++;
      if (irq === 1'b1) n_irq++;
      // write response
      if (wstate == W_WAIT_B) begin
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
      end else if (s_axil_bvalid !== 1'b0) fail("BVALID without a write");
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
        end
      end else if (s_axil_rvalid !== 1'b0) fail("RVALID without a read");
      // ready rules of the slave
      if (!in_reset) begin
        if (s_axil_awready !== !(wstate == W_ACTIVE ? aw_done : wstate != W_IDLE && wstate != W_WAIT_B))
          fail($sformatf("AWREADY %b", s_axil_awready));
        if (s_axil_wready !== !(wstate == W_ACTIVE ? w_done : wstate != W_IDLE && wstate != W_WAIT_B))
          fail($sformatf("WREADY %b", s_axil_wready));
        if (s_axil_arready !== !r_waiting) fail($sformatf("ARREADY %b", s_axil_arready));
      end
    end

    // ---- ready of this cycle; a response taken ends its transaction
    s_axil_bready = chance(ready_rate) ? 1'b1 : 1'b0;
    s_axil_rready = chance(ready_rate) ? 1'b1 : 1'b0;
    if (wstate == W_WAIT_B && s_axil_bvalid === 1'b1 && s_axil_bready) wstate = W_IDLE;
    if (r_waiting && s_axil_rvalid === 1'b1 && s_axil_rready) r_waiting = 1'b0;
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

    // ---- new bus operations
    if (!do_reset && wq.size() == 0 && rq.size() == 0 && chance(op_rate)) begin
      int unsigned kind = chance(bad_rate) ? 3 : below(3);
      case (kind)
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
    if (!do_reset && !r_waiting && rq.size() != 0 && !s_axil_rvalid) begin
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
    if (chance(1)) ts_base += longint'(below(1000)) - 500;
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
