// System test: apron_watch's trig_out drives apron_trace's trig_in, both on one core model tap.
// The watch reference predicts every watch output; the monitor, set up with TRIG_IN_EN and
// FREEZE_EN, must freeze POST_COUNT active cycles after the cross-trigger cycle (two cycles
// after the watch's capture cycle): STATUS.STATE reads ARMED in the last active cycle and
// FROZEN after it, and the END record (reason freeze) carries the end cycle exactly.
module tb_watch_system;
  localparam int XLEN = 32;
  localparam int NUM_CMP = 4;
  localparam int INFLIGHT_MAX = 4;
  localparam int W = 128;
  localparam bit [11:0] MonCtrl = 12'h010;
  localparam bit [11:0] MonMode = 12'h014;
  localparam bit [11:0] MonStatus = 12'h018;
  localparam bit [11:0] MonIrqEnable = 12'h020;
  localparam bit [11:0] MonIrqStatus = 12'h024;
  localparam bit [11:0] MonCapValid = 12'h018;
  localparam bit [3:0] RecStart = 4'd1;
  localparam bit [3:0] RecRetire = 4'd2;
  localparam bit [3:0] RecKilled = 4'd3;
  localparam bit [3:0] RecViolation = 4'd4;
  localparam bit [3:0] RecExtension = 4'd5;
  localparam bit [3:0] RecEnd = 4'd7;
  localparam int StateArmed = 2;
  localparam int StateFrozen = 3;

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
  import "DPI-C" function longint wdpi_pin(input int pin);
  import "DPI-C" function longint wdpi_pick(
    input int kind,
    input int r
  );
  import "DPI-C" function int wdpi_pick_count(input int kind);
  import "DPI-C" function int wdpi_issue_count(input longint pc);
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
  import "DPI-C" function longint wdpi_cap_cycle();

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b0;

  // ------------------------------------------------------------------ the shared tap
  logic tap_fetch_valid = 1'b0, tap_decode_fire = 1'b0, tap_exec_fire = 1'b0, tap_exec_kill = 1'b0;
  logic tap_exec_redirect = 1'b0, tap_wb_en = 1'b0, tap_dmem_valid = 1'b0, tap_dmem_write = 1'b0;
  logic tap_pipe_empty = 1'b1;
  logic [XLEN-1:0] tap_fetch_pc = '0, tap_decode_pc = '0, tap_exec_target = '0, tap_wb_data = '0;
  logic [31:0] tap_decode_instr = '0;
  logic [ 4:0] tap_wb_rd = '0;
  logic tap_fetch_epoch = 1'b0, tap_decode_epoch = 1'b0;

  // ------------------------------------------------------------------ two bus masters
  logic w_awvalid = 1'b0, w_wvalid = 1'b0, w_arvalid = 1'b0;
  logic [11:0] w_awaddr = '0, w_araddr = '0;
  logic [31:0] w_wdata = '0;
  wire w_awready, w_wready, w_bvalid, w_arready, w_rvalid;
  wire [1:0] w_bresp, w_rresp;
  wire [31:0] w_rdata;
  logic m_awvalid = 1'b0, m_wvalid = 1'b0, m_arvalid = 1'b0;
  logic [11:0] m_awaddr = '0, m_araddr = '0;
  logic [31:0] m_wdata = '0;
  wire m_awready, m_wready, m_bvalid, m_arready, m_rvalid;
  wire [1:0] m_bresp, m_rresp;
  wire [31:0] m_rdata;

  wire [NUM_CMP-1:0] trig_pulse;
  wire trig_out;
  wire watch_irq;
  wire m_axis_tvalid;
  wire [W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [7:0] violation_pulse;
  wire mon_irq, mon_trigger;

  apron_watch #(
      .XLEN        (XLEN),
      .NUM_CMP     (NUM_CMP),
      .INFLIGHT_MAX(INFLIGHT_MAX),
      .EXT_TIMEBASE(0)
  ) u_watch (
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
      .ts_value         (64'd0),
      .s_axil_awvalid   (w_awvalid),
      .s_axil_awready   (w_awready),
      .s_axil_awaddr    (w_awaddr),
      .s_axil_awprot    (3'b000),
      .s_axil_wvalid    (w_wvalid),
      .s_axil_wready    (w_wready),
      .s_axil_wdata     (w_wdata),
      .s_axil_wstrb     (4'hF),
      .s_axil_bvalid    (w_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (w_bresp),
      .s_axil_arvalid   (w_arvalid),
      .s_axil_arready   (w_arready),
      .s_axil_araddr    (w_araddr),
      .s_axil_arprot    (3'b000),
      .s_axil_rvalid    (w_rvalid),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (w_rdata),
      .s_axil_rresp     (w_rresp),
      .trig_pulse       (trig_pulse),
      .trig_out         (trig_out),
      .irq              (watch_irq)
  );

  apron_trace #(
      .XLEN        (XLEN),
      .SB_SIZE     (4),
      .TDATA_WIDTH (W),
      .FIFO_DEPTH  (16),
      .EXT_TIMEBASE(0)
  ) u_mon (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (tap_fetch_valid),
      .tap_fetch_pc     (tap_fetch_pc),
      .tap_fetch_epoch  (tap_fetch_epoch),
      .tap_decode_fire  (tap_decode_fire),
      .tap_decode_pc    (tap_decode_pc),
      .tap_decode_instr (tap_decode_instr),
      .tap_decode_epoch (tap_decode_epoch),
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
      .ts_value         (64'd0),
      .trig_in          (trig_out),
      .s_axil_awvalid   (m_awvalid),
      .s_axil_awready   (m_awready),
      .s_axil_awaddr    (m_awaddr),
      .s_axil_awprot    (3'b000),
      .s_axil_wvalid    (m_wvalid),
      .s_axil_wready    (m_wready),
      .s_axil_wdata     (m_wdata),
      .s_axil_wstrb     (4'hF),
      .s_axil_bvalid    (m_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (m_bresp),
      .s_axil_arvalid   (m_arvalid),
      .s_axil_arready   (m_arready),
      .s_axil_araddr    (m_araddr),
      .s_axil_arprot    (3'b000),
      .s_axil_rvalid    (m_rvalid),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (m_rdata),
      .s_axil_rresp     (m_rresp),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (1'b1),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .violation_pulse  (violation_pulse),
      .irq              (mon_irq),
      .trigger          (mon_trigger)
  );

  // ------------------------------------------------------------------ bookkeeping
  int errors = 0;
  longint cyc = 0;  // cycles since the end of reset (the units' own cycle count)
  bit out_of_reset = 1'b0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, what);
    if (errors >= 20) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // one write or read at a time per bus: the cycle it is performed and its answer
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
  } op_t;
  op_t wq[$], mq[$];
  int w_phase = 0, m_phase = 0;  // 0 idle, 1 request, 2 perform (writes), 3 response
  op_t w_op, m_op;
  bit w_exp_err;
  logic [31:0] w_exp_data;
  logic [31:0] m_read_data[longint];  // monitor reads by the cycle performed
  longint m_read_cycle;

  // watch reference bus activity of this cycle
  int ref_wr_en, ref_rd_en;
  bit [11:0] ref_wr_addr, ref_rd_addr;
  bit [31:0] ref_wr_data;

  // Drives one bus master for this cycle; returns what the watch reference must see.
  task automatic watch_bus();
    ref_wr_en = 0;
    ref_rd_en = 0;
    w_awvalid = 1'b0;
    w_wvalid  = 1'b0;
    w_arvalid = 1'b0;
    case (w_phase)
      1: begin  // the write was taken last cycle: performed now
        ref_wr_en = 1;
        ref_wr_addr = w_op.addr;
        ref_wr_data = w_op.data;
        w_phase = 3;
      end
      3: begin
        if (w_op.write) begin
          if (w_bvalid !== 1'b1 || w_bresp !== (w_exp_err ? 2'b10 : 2'b00))
            fail($sformatf("watch write %h: BVALID %b BRESP %b", w_op.addr, w_bvalid, w_bresp));
        end else if (w_rvalid !== 1'b1 || w_rdata !== w_exp_data || w_rresp !== (w_exp_err ? 2'b10 : 2'b00))
          fail($sformatf("watch read %h: %h, expected %h", w_op.addr, w_rdata, w_exp_data));
        w_phase = 0;
      end
      default: ;
    endcase
    if (w_phase == 0 && wq.size() != 0 && w_bvalid !== 1'b1 && w_rvalid !== 1'b1) begin
      w_op = wq.pop_front();
      if (w_op.write) begin
        w_awvalid = 1'b1;
        w_wvalid  = 1'b1;
        w_awaddr  = w_op.addr;
        w_wdata   = w_op.data;
        if (w_awready !== 1'b1 || w_wready !== 1'b1) fail("watch bus not ready");
        w_phase = 1;
      end else begin
        w_arvalid = 1'b1;
        w_araddr  = w_op.addr;
        if (w_arready !== 1'b1) fail("watch bus ARREADY low");
        ref_rd_en = 1;
        ref_rd_addr = w_op.addr;
        w_phase = 3;
      end
    end
  endtask

  task automatic monitor_bus();
    m_awvalid = 1'b0;
    m_wvalid  = 1'b0;
    m_arvalid = 1'b0;
    case (m_phase)
      1: m_phase = 2;
      2: begin
        if (m_bvalid !== 1'b1 || m_bresp !== 2'b00)
          fail($sformatf("monitor write %h: BVALID %b BRESP %b", m_op.addr, m_bvalid, m_bresp));
        m_phase = 0;
      end
      3: begin
        if (m_rvalid !== 1'b1 || m_rresp !== 2'b00)
          fail($sformatf("monitor read %h failed", m_op.addr));
        m_read_data[m_read_cycle] = m_rdata;
        m_phase = 0;
      end
      default: ;
    endcase
    if (m_phase == 0 && mq.size() != 0 && m_bvalid !== 1'b1 && m_rvalid !== 1'b1) begin
      m_op = mq.pop_front();
      if (m_op.write) begin
        m_awvalid = 1'b1;
        m_wvalid  = 1'b1;
        m_awaddr  = m_op.addr;
        m_wdata   = m_op.data;
        m_phase   = 1;
      end else begin
        m_arvalid = 1'b1;
        m_araddr = m_op.addr;
        m_read_cycle = cyc;
        m_phase = 3;
      end
    end
  endtask

  function automatic op_t op(bit write, bit [11:0] addr, bit [31:0] data = 0);
    op_t o;
    o.write = write;
    o.addr  = addr;
    o.data  = data;
    return o;
  endfunction

  longint core_start, first_trig_out, predicted_end, hit_cycle;

  // ------------------------------------------------------------------ stream
  bit have_start = 1'b0, have_end = 1'b0;
  longint event_cycle, end_cycle, last_record_cycle;
  int end_reason, records, sessions;

  task automatic take_record();
    bit [3:0] kind = m_axis_tdata[3:0];
    longint delta = longint'(m_axis_tdata[31:16]);
    longint wide = longint'(m_axis_tdata[127:64]);
    records++;
    // sessions: the one armed out of reset ends by the disable before MODE is written
    if (kind == RecStart) begin
      if (have_start) fail("START record inside a session");
      have_start  = 1'b1;
      event_cycle = wide;
      return;
    end
    if (!have_start) fail($sformatf("record of type %0d outside a session", kind));
    if (have_end) fail($sformatf("record of type %0d after the freeze END record", kind));
    case (kind)
      RecRetire, RecKilled, RecViolation, RecExtension: begin
        event_cycle += delta;
        last_record_cycle = event_cycle;
      end
      RecEnd: begin
        have_start = 1'b0;
        end_reason = int'(m_axis_tdata[7:4]);
        end_cycle  = event_cycle + wide;
        sessions++;
        if (end_reason == 2) have_end = 1'b1;
        else if (first_trig_out >= 0) fail($sformatf("END reason %0d after trig_out", end_reason));
      end
      default: fail($sformatf("unexpected record type %0d: %h", kind, m_axis_tdata));
    endcase
  endtask

  // ------------------------------------------------------------------ run
  string elf;
  int stages, seed, post_count, trace_len, wr_err, rd_err, rd_data, rd_care;
  longint status_read_at[2];
  logic [31:0] irq_status_read;
  int unsigned rng_state;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  task automatic tick(input bit in_reset = 1'b0);
    @(negedge clk);
    if (out_of_reset) begin
      if (trig_pulse !== NUM_CMP'(wdpi_trig_pulse()) || trig_out !== 1'(wdpi_trig_out()) ||
          watch_irq !== 1'(wdpi_irq()))
        fail($sformatf(
             "watch outputs pulse %b out %b irq %b, expected %b %0d %0d",
             trig_pulse,
             trig_out,
             watch_irq,
             NUM_CMP'(wdpi_trig_pulse()),
             wdpi_trig_out(),
             wdpi_irq()
             ));
      if (trig_out === 1'b1 && first_trig_out < 0) first_trig_out = cyc;
      if (mon_trigger !== 1'b0)
        fail("the monitor's trigger output pulsed (no violation is enabled)");
      if (m_axis_tvalid === 1'b1) take_record();
    end
    rst_n = !in_reset;
    if (rst_n) begin
      watch_bus();
      monitor_bus();
    end
    if (cyc >= core_start && rst_n) wdpi_load_pins(int'(cyc - core_start));
    else wdpi_load_pins(-1);
    tap_fetch_valid = 1'(wdpi_pin(0));
    tap_fetch_pc = XLEN'(wdpi_pin(1));
    tap_fetch_epoch = 1'(wdpi_pin(2));
    tap_decode_fire = 1'(wdpi_pin(3));
    tap_decode_pc = XLEN'(wdpi_pin(4));
    tap_decode_instr = 32'(wdpi_pin(5));
    tap_decode_epoch = 1'(wdpi_pin(6));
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
    wdpi_step(int'(rst_n), 0, ref_wr_en, int'(ref_wr_addr), int'(ref_wr_data), 4'hF, ref_rd_en,
              int'(ref_rd_addr), wr_err, rd_err, rd_data, rd_care);
    if (ref_wr_en != 0) w_exp_err = wr_err != 0;
    if (ref_rd_en != 0) begin
      w_exp_err  = rd_err != 0;
      w_exp_data = rd_data;
    end
    if (rst_n) begin
      out_of_reset = 1'b1;
      cyc++;
    end
  endtask

  initial begin
    longint pc;
    int count;
    if (!$value$plusargs("elf=%s", elf)) elf = "";
    if (!$value$plusargs("stages=%d", stages)) stages = 3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("post_count=%d", post_count)) post_count = 5;
    rng_state = 32'hA5A5_0000 ^ seed;
    trace_len = wdpi_setup(elf, XLEN, stages, 4, 3, seed, 1, "", NUM_CMP, INFLIGHT_MAX, 0);
    if (trace_len <= 0) begin
      $display("TEST FAILED: setup: %s", wdpi_error());
      $finish;
    end
    first_trig_out = -1;
    core_start = 80;
    ref_wr_en = 0;
    ref_rd_en = 0;
    // reset both units together
    repeat (4) tick(1'b1);
    // the monitor: disable, MODE = TRIG_IN_EN | FREEZE_EN | POST_COUNT, no class enabled, enable
    mq.push_back(op(1, MonCtrl, 32'h0));
    mq.push_back(op(1, MonMode, (32'(post_count) << 16) | 32'h0C00));
    mq.push_back(op(1, MonIrqEnable, 32'hC));
    mq.push_back(op(1, MonCtrl, 32'h1));
    // the watch: comparator 0 on an issue PC of the program, counted; comparator 1 on a
    // retire PC in a range, the second step of a sequence armed by slot 0 (no OUT_EN)
    // a pc the program issues at least twice when there is one, counted to its last issue at most
    for (int k = 0; k < 50; k++) begin
      pc = wdpi_pick(0, int'(rnd()));
      if (wdpi_issue_count(pc) >= 2) break;
    end
    count = 1 + int'(rnd() % (wdpi_issue_count(pc) < 3 ? wdpi_issue_count(pc) : 3));
    wq.push_back(op(1, 12'h100, 32'h1));  // ISSUE_PC, MASKED_EQ
    wq.push_back(op(1, 12'h104, pc[31:0]));
    wq.push_back(op(1, 12'h10C, 32'hFFFF_FFFF));
    wq.push_back(op(1, 12'h200, (32'(count) << 16) | 32'h4));
    wq.push_back(op(1, 12'h120, 32'h12));  // RETIRE_PC, IN_RANGE
    wq.push_back(op(1, 12'h124, 32'h0));
    wq.push_back(op(1, 12'h12C, 32'hFFFF_FFFF));
    wq.push_back(op(1, 12'h210, 32'h2));  // SEQ_EN, ARM_SLOT 0, no OUT_EN
    wq.push_back(op(1, 12'h214, 32'h8));
    wq.push_back(op(1, 12'h020, 32'h1));
    wq.push_back(op(1, 12'h014, 32'h3));
    wq.push_back(op(1, 12'h018, 32'h3));
    $display(
        "tb_watch_system: %s, %0d stages, %0d cycles; watch on issue pc %h, hit %0d; POST_COUNT %0d",
        elf, stages, trace_len, pc, count, post_count);
    while (cyc < core_start + trace_len + post_count + 400 && !(have_end && cyc > end_cycle + 20)) begin
      tick();
      // two STATUS reads: the last active cycle and the cycle after the first FROZEN one
      if (first_trig_out >= 0 && mq.size() == 0 && m_phase == 0 && !m_read_data.exists(-1)) begin
        hit_cycle = wdpi_cap_cycle();
        predicted_end = hit_cycle + 2 + post_count + 1;
        status_read_at[0] = predicted_end - 1;
        status_read_at[1] = predicted_end + 1;
        m_read_data[-1] = 0;
      end
      if (m_read_data.exists(
              -1
          ) && mq.size() == 0 && m_phase == 0 &&
              (cyc == status_read_at[0] || cyc == status_read_at[1]))
        mq.push_back(op(0, MonStatus));
    end
    // the final state
    wq.push_back(op(0, 12'h040));
    wq.push_back(op(0, 12'h030));
    while (mq.size() != 0 || m_phase != 0) tick();
    mq.push_back(op(0, MonIrqStatus));
    repeat (10) tick();
    irq_status_read = m_read_data[m_read_cycle];

    if (first_trig_out < 0) fail("the watch never raised trig_out");
    else begin
      $display(
          "tb_watch_system: watch capture cycle %0d, trig_out from %0d, predicted end cycle %0d",
          hit_cycle, first_trig_out, predicted_end);
      if (first_trig_out != hit_cycle + 1)
        fail($sformatf("trig_out first high in %0d, capture cycle %0d", first_trig_out, hit_cycle));
      if (!have_end) fail("no END record");
      else begin
        $display(
            "tb_watch_system: END record reason %0d for cycle %0d, last record before it %0d, %0d records, %0d sessions",
            end_reason, end_cycle, last_record_cycle, records, sessions);
        if (end_reason != 2) fail($sformatf("END reason %0d, expected 2 (freeze)", end_reason));
        if (end_cycle != predicted_end)
          fail($sformatf("END record for cycle %0d, predicted %0d", end_cycle, predicted_end));
        if (last_record_cycle >= predicted_end) fail("a record after the last active cycle");
      end
      for (int k = 0; k < 2; k++) begin
        if (!m_read_data.exists(status_read_at[k]))
          fail($sformatf("no STATUS read at %0d", status_read_at[k]));
        else if (int'(m_read_data[status_read_at[k]][1:0]) != (k == 0 ? StateArmed : StateFrozen))
          fail($sformatf(
               "STATUS.STATE %0d in cycle %0d, expected %0d",
               m_read_data[status_read_at[k]][1:0],
               status_read_at[k],
               k == 0 ? StateArmed : StateFrozen
               ));
      end
      if ((irq_status_read & 32'hC) != 32'hC)
        fail($sformatf("monitor IRQ_STATUS %h: TRIG_IN and FROZEN expected", irq_status_read));
      if (mon_irq !== 1'b1) fail("monitor irq low with FROZEN and TRIG_IN enabled");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
