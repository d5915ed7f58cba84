// Directed and random test of apron_watch's comparator value registers (CMP_A and CMP_B, both
// halves) under byte strobes: each write merges only its strobed bytes, an enabled comparator
// or an unmapped half refuses it with SLVERR and no side effect, and a reset in operation
// returns every value to 0. Expected values follow doc/watch.rst, "Register map"; the tap is idle.
module tb_watch_strobes;
  parameter int XLEN = 64;
  parameter int NUM_CMP = 2;
  parameter int INFLIGHT_MAX = 2;
  parameter int EXT_TIMEBASE = 0;

  localparam bit [11:0] AddrCmpEnable = 12'h014;
  localparam bit [11:0] CmpBase = 12'h100;
  localparam int CmpStride = 'h20;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam int NumWords = 4;  // A_LO, A_HI, B_LO, B_HI
  localparam int BusWaitMax = 50;  // cycles a handshake may take before the test gives up
  localparam int NumOps = 800;
  localparam int ResetAtOp = 400;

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
  logic s_axil_bready = 1'b0;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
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

  // ------------------------------------------------------------------ expected state
  // The value words of every comparator and the enables, as the register map defines them.
  bit [31:0] exp_word[NUM_CMP][NumWords];
  bit [NUM_CMP-1:0] exp_enable;
  int n_writes = 0, n_reads = 0, n_refused = 0, n_partial = 0;

  function automatic bit [11:0] word_addr(int index, int word);
    return CmpBase + 12'(CmpStride * index) + 12'(4 * (word + 1));
  endfunction
  // A_HI and B_HI (words 1 and 3) exist at XLEN 64 only.
  function automatic bit word_mapped(int word);
    return (word % 2 == 0) || (XLEN == 64);
  endfunction
  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction
  function automatic string word_name(int word);
    case (word)
      0: return "A_LO";
      1: return "A_HI";
      2: return "B_LO";
      default: return "B_HI";
    endcase
  endfunction

  // ------------------------------------------------------------------ bus master
  // Inputs change at the falling edge. AWREADY, WREADY and ARREADY depend on held state only
  // and BVALID and RVALID are registered, so the values read at the falling edge are those the
  // next rising edge samples.
  task automatic bus_timeout(string what);
    $error("bus time-out: %s not answered in %0d cycles", what, BusWaitMax);
    $finish;
  endtask

  task automatic bus_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    bit aw_done = 0, w_done = 0, b_done = 0;
    int waited = 0;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_awprot  = 3'(rnd());
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    while (!(aw_done && w_done)) begin
      bit aw_now = s_axil_awvalid && s_axil_awready;
      bit w_now = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (aw_now) begin
        aw_done = 1;
        s_axil_awvalid = 1'b0;
      end
      if (w_now) begin
        w_done = 1;
        s_axil_wvalid = 1'b0;
      end
      if (++waited > BusWaitMax) bus_timeout($sformatf("write of 0x%03h", addr));
    end
    s_axil_bready = 1'b1;
    while (!b_done) begin
      if (s_axil_bvalid) begin
        resp   = s_axil_bresp;
        b_done = 1;
      end
      @(negedge clk);
      if (++waited > BusWaitMax) bus_timeout($sformatf("response to the write of 0x%03h", addr));
    end
    s_axil_bready = 1'b0;
    n_writes++;
  endtask

  task automatic bus_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit ar_done = 0, r_done = 0;
    int waited = 0;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_arprot  = 3'(rnd());
    while (!ar_done) begin
      bit ar_now = s_axil_arready;
      @(negedge clk);
      if (ar_now) begin
        ar_done = 1;
        s_axil_arvalid = 1'b0;
      end
      if (++waited > BusWaitMax) bus_timeout($sformatf("read of 0x%03h", addr));
    end
    s_axil_rready = 1'b1;
    while (!r_done) begin
      if (s_axil_rvalid) begin
        data   = s_axil_rdata;
        resp   = s_axil_rresp;
        r_done = 1;
      end
      @(negedge clk);
      if (++waited > BusWaitMax) bus_timeout($sformatf("read data of 0x%03h", addr));
    end
    s_axil_rready = 1'b0;
    n_reads++;
  endtask

  // ------------------------------------------------------------------ checked accesses
  task automatic check_word(int index, int word, string context_text);
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] want = word_mapped(word) ? exp_word[index][word] : 32'd0;
    bit [1:0] want_resp = word_mapped(word) ? RespOkay : RespSlverr;
    string where = $sformatf("%s: comparator %0d %s", context_text, index, word_name(word));
    bus_read(word_addr(index, word) | 12'(below(4)), data, resp);
    if (resp !== want_resp || data !== want)
      $error("%s read %h resp %b, expected %h resp %b", where, data, resp, want, want_resp);
  endtask

  task automatic check_comparator(int index, string context_text);
    for (int word = 0; word < NumWords; word++) check_word(index, word, context_text);
  endtask

  task automatic check_all(string context_text);
    bit [31:0] data;
    bit [ 1:0] resp;
    bus_read(AddrCmpEnable, data, resp);
    if (resp !== RespOkay || data !== 32'(exp_enable))
      $error("%s: CMP_ENABLE read %h resp %b, expected %h", context_text, data, resp, exp_enable);
    for (int index = 0; index < NUM_CMP; index++) check_comparator(index, context_text);
  endtask

  // An enable write is always taken (byte 0 holds the bits) and is read back.
  task automatic write_enable(bit [31:0] data, bit [3:0] strb);
    bit [31:0] got;
    bit [ 1:0] resp;
    bus_write(AddrCmpEnable, data, strb, resp);
    if (resp !== RespOkay) $error("CMP_ENABLE write %h strb %h: resp %b", data, strb, resp);
    if (strb[0]) exp_enable = data[NUM_CMP-1:0];
    bus_read(AddrCmpEnable, got, resp);
    if (resp !== RespOkay || got !== 32'(exp_enable))
      $error(
          "CMP_ENABLE read %h resp %b after the write of %h strb %h, expected %h",
          got,
          resp,
          data,
          strb,
          exp_enable
      );
  endtask

  // One write to a value word; an accepted one is read back with the rest of its comparator,
  // so that a byte landing in the wrong word or from the wrong register shows.
  task automatic write_word(int index, int word, bit [31:0] data, bit [3:0] strb);
    bit [1:0] resp;
    bit accepted = word_mapped(word) && !exp_enable[index];
    bit [1:0] want_resp = accepted ? RespOkay : RespSlverr;
    string where = $sformatf("comparator %0d %s", index, word_name(word));
    bus_write(word_addr(index, word) | 12'(below(4)), data, strb, resp);
    if (resp !== want_resp)
      $error(
          "%s write %h strb %h (enable %b): resp %b, expected %b",
          where,
          data,
          strb,
          exp_enable,
          resp,
          want_resp
      );
    if (accepted) begin
      bit [31:0] mask = strobe_mask(strb);
      exp_word[index][word] = (exp_word[index][word] & ~mask) | (data & mask);
      if (strb != 4'hF && strb != 4'h0) n_partial++;
    end else n_refused++;
    check_comparator(index, $sformatf("after the %s write", word_name(word)));
  endtask

  task automatic do_reset(int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
    exp_enable = '0;
    for (int index = 0; index < NUM_CMP; index++) begin
      for (int word = 0; word < NumWords; word++) exp_word[index][word] = 32'd0;
    end
  endtask

  // ------------------------------------------------------------------ the test
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'(seed) * 32'd2654435761 + 32'h6b43a9b5;
    if (rng_state == 0) rng_state = 1;
    $display("tb_watch_strobes: XLEN %0d NUM_CMP %0d seed %0d", XLEN, NUM_CMP, seed);
    do_reset(3);
    repeat (2) @(negedge clk);
    check_all("after reset");

    // Directed: every word byte by byte in both orders, then each single byte over a full
    // word of another value, with the other words of the comparator holding distinct values.
    for (int index = 0; index < NUM_CMP; index++) begin
      for (int word = 0; word < NumWords; word++) begin
        automatic bit [31:0] value = rnd();
        for (int lane = 0; lane < 4; lane++) write_word(index, word, value, 4'(1 << lane));
        for (int lane = 3; lane >= 0; lane--) write_word(index, word, ~value, 4'(1 << lane));
      end
      for (int word = 0; word < NumWords; word++) begin
        write_word(index, word, 32'h0102_0304 * (word + 1), 4'hF);
        for (int lane = 0; lane < 4; lane++) write_word(index, word, 32'hFFFF_FFFF, 4'(1 << lane));
        write_word(index, word, 32'h0000_0000, 4'h0);
      end
    end
    // Directed: an enabled comparator refuses every value write, the others take theirs.
    write_enable(32'h1, 4'hF);
    for (int word = 0; word < NumWords; word++) write_word(0, word, rnd(), 4'hF);
    if (NUM_CMP > 1) for (int word = 0; word < NumWords; word++) write_word(1, word, rnd(), 4'h5);
    write_enable(32'h0, 4'h1);
    check_all("directed part");

    // Random: writes with random strobes, enable changes and reads; a reset halfway.
    for (int op = 0; op < NumOps; op++) begin
      automatic int pick = int'(below(100));
      automatic int index = int'(below(NUM_CMP));
      automatic int word = int'(below(NumWords));
      if (op == ResetAtOp) begin
        do_reset(1 + int'(below(3)));
        check_all("after the reset in operation");
      end
      if (pick < 8) write_enable(chance(70) ? 32'd0 : rnd(), chance(80) ? 4'hF : 4'(rnd()));
      else if (pick < 85) write_word(index, word, rnd(), chance(20) ? 4'hF : 4'(rnd()));
      else check_word(index, word, "random read");
    end
    check_all("end");
    $display("tb_watch_strobes: %0d writes (%0d with a partial strobe, %0d refused), %0d reads",
             n_writes, n_partial, n_refused, n_reads);
    if (n_partial == 0 || n_refused == 0) $error("no partial strobe or no refused write was made");
    $display("TEST PASSED");
    $finish;
  end

endmodule
