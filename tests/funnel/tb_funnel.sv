// Top-level testbench of apron_funnel: random monitor sessions on every input, random tvalid
// gaps and m_axis_tready, bus traffic, enable changes, HOLD changes and resets, with every
// output beat, tready, ts_value, irq and bus response compared with the reference model.
module tb_funnel #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
);
  import funnel_ref_pkg::*;

  localparam int N = NUM_SOURCES;
  localparam int W = TDATA_WIDTH;
  localparam longint WatchdogCycles = 2_000_000;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic [  N-1:0] s_axis_tvalid;
  wire  [  N-1:0] s_axis_tready;
  logic [N*W-1:0] s_axis_tdata;
  logic [  N-1:0] s_axis_tlast;
  wire            m_axis_tvalid;
  logic           m_axis_tready;
  wire  [  W-1:0] m_axis_tdata;
  wire            m_axis_tlast;
  wire  [    2:0] m_axis_tid;
  wire  [   63:0] ts_value;
  logic           s_axil_awvalid;
  wire            s_axil_awready;
  logic [   11:0] s_axil_awaddr;
  logic [    2:0] s_axil_awprot;
  logic           s_axil_wvalid;
  wire            s_axil_wready;
  logic [   31:0] s_axil_wdata;
  logic [    3:0] s_axil_wstrb;
  wire            s_axil_bvalid;
  logic           s_axil_bready;
  wire  [    1:0] s_axil_bresp;
  logic           s_axil_arvalid;
  wire            s_axil_arready;
  logic [   11:0] s_axil_araddr;
  logic [    2:0] s_axil_arprot;
  wire            s_axil_rvalid;
  logic           s_axil_rready;
  wire  [   31:0] s_axil_rdata;
  wire  [    1:0] s_axil_rresp;
  wire            irq;

  apron_funnel #(
      .NUM_SOURCES(NUM_SOURCES),
      .TDATA_WIDTH(TDATA_WIDTH),
      .IN_DEPTH   (IN_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .ts_value      (ts_value),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  always #5 clk = ~clk;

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
  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction
  function automatic bit chance(int per_mille);
    return int'(rnd() % 1000) < per_mille;
  endfunction

  // ------------------------------------------------------------------ test controls
  string test_name;
  int seed;
  longint run_cycles;
  int malformed_pm;  // per mille of records made malformed
  int busy_pm[N];  // per mille: a source with nothing presented offers a record
  int tready_mode;  // 0 high, 1 random, 2 bursts
  bit enable_ops;
  bit hold_ops;
  bit reset_ops;
  bit read_ops;
  bit long_sessions;  // no packets inside a session (tlast on END only)
  int verbose;

  funnel_model model;
  longint cycle;  // bench cycle
  longint since_reset;  // cycles since the last reset ended (cycle 0 is the first with rst_n high)
  bit reset_seen;  // at least one clock edge with rst_n low
  bit prev_in_reset;  // the previous cycle had rst_n low: registers hold reset values
  bit stim_rst_n;

  // ------------------------------------------------------------------ sources
  // A source writes well-formed monitor sessions (START, then RETIRE, KILLED, VIOLATION,
  // EXTENSION and MARKER records, END with tlast), with injected malformed records.
  bit src_presenting[N];
  record_t src_data[N];
  bit src_last[N];
  bit src_in_session[N];
  int src_packet_log2[N];
  int src_count[N];
  int src_session_len[N];
  bit src_stop;  // no new records offered (drain)
  longint src_offered[N];

  function automatic record_t random_payload();
    record_t r;
    for (int i = 0; i < RecBits; i += 32) r[i+:32] = rnd();
    if (W < RecBits) r[RecBits-1:W] = '0;
    return r;
  endfunction

  task automatic next_record(int i);
    record_t r = random_payload();
    bit [3:0] rtype;
    bit last = 0;
    if (!src_in_session[i]) begin
      rtype = RecStart;
      src_in_session[i] = 1;
      src_count[i] = 0;
      src_packet_log2[i] = long_sessions ? 0 : (chance(500) ? 0 : rnd_range(1, 3));
      src_session_len[i] = long_sessions ? rnd_range(200, 2000) : rnd_range(1, 40);
    end else if (src_count[i] >= src_session_len[i]) begin
      rtype = RecEnd;
      src_in_session[i] = 0;
    end else begin
      int pick = rnd_range(0, 99);
      rtype = pick < 60 ? 4'd2 : pick < 72 ? 4'd3 : pick < 80 ? 4'd4 : pick < 90 ? 4'd5 : 4'd6;
    end
    if (src_packet_log2[i] > 0 && ((src_count[i] + 1) % (1 << src_packet_log2[i])) == 0) last = 1;
    if (rtype == RecEnd) last = 1;
    src_count[i]++;
    // injected bad input: a type outside the table, an END without tlast, a lost START
    if (malformed_pm > 0 && chance(malformed_pm)) begin
      case (rnd_range(
          0, 3
      ))
        0: rtype = chance(200) ? 4'd0 : 4'(rnd_range(8, 15));
        1: begin
          rtype = RecEnd;
          last = 0;
          src_in_session[i] = 0;
        end
        2: src_in_session[i] = chance(500);  // START or END lost: the next is out of order
        default: last = !last;
      endcase
    end
    r[3:0] = rtype;
    src_data[i] = r;
    src_last[i] = last;
  endtask

  // A monitor reset: its stream ends without tlast and starts again with START.
  task automatic source_restart(int i);
    src_in_session[i] = 0;
  endtask

  // ------------------------------------------------------------------ AXI4-Lite driver
  typedef struct {
    bit        is_write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        id;
  } bus_op_t;

  bus_op_t bus_queue[$];
  bus_op_t cur_op;
  bit bus_busy;
  bit aw_sent, w_sent, ar_sent;
  int aw_delay, w_delay, ar_delay;
  bit aw_held, w_held, b_waiting, r_waiting;
  bit [11:0] held_addr;
  bit [31:0] held_data;
  bit [ 3:0] held_strb;
  bit [1:0] expected_bresp, expected_rresp;
  bit [31:0] expected_rdata;
  bit [33:0] bus_result[int];
  int bus_next_id;
  longint bus_ops_done;
  longint slverr_seen;

  function automatic bit bus_idle();
    return bus_queue.size() == 0 && !bus_busy && !aw_held && !w_held && !b_waiting && !r_waiting;
  endfunction

  function automatic int bus_post(bit is_write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bus_op_t o;
    o.is_write = is_write;
    o.addr = addr;
    o.data = data;
    o.strb = strb;
    o.id = ++bus_next_id;
    bus_queue.push_back(o);
    return o.id;
  endfunction

  task automatic bus_wait(int id, output bit [31:0] data, output bit [1:0] resp);
    while (!bus_result.exists(id)) @(negedge clk);
    data = bus_result[id][31:0];
    resp = bus_result[id][33:32];
    bus_result.delete(id);
  endtask

  task automatic axil_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                            output bit [1:0] resp);
    bit [31:0] unused;
    bus_wait(bus_post(1, addr, data, strb), unused, resp);
  endtask

  task automatic axil_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bus_wait(bus_post(0, addr, 0, 0), data, resp);
  endtask

  task automatic fail(string what);
    $fatal(1, "cycle %0d (funnel time %0d): %s", cycle, model.count, what);
  endtask

  // The slave's protocol (the monitor's apron_axil_slave) checked, accesses handed to the model.
  task automatic bus_check_and_perform();
    bit aw_hs = s_axil_awvalid && s_axil_awready;
    bit w_hs = s_axil_wvalid && s_axil_wready;
    bit b_hs = s_axil_bvalid && s_axil_bready;
    bit ar_hs = s_axil_arvalid && s_axil_arready;
    bit r_hs = s_axil_rvalid && s_axil_rready;
    if (s_axil_awready !== !aw_held) fail($sformatf("s_axil_awready expected %0b", !aw_held));
    if (s_axil_wready !== !w_held) fail($sformatf("s_axil_wready expected %0b", !w_held));
    if (s_axil_bvalid !== b_waiting) fail($sformatf("s_axil_bvalid expected %0b", b_waiting));
    if (s_axil_arready !== !r_waiting) fail($sformatf("s_axil_arready expected %0b", !r_waiting));
    if (s_axil_rvalid !== r_waiting) fail($sformatf("s_axil_rvalid expected %0b", r_waiting));
    if (b_waiting && s_axil_bresp !== expected_bresp)
      fail($sformatf(
           "s_axil_bresp (write 0x%03h) expected %b got %b",
           cur_op.addr,
           expected_bresp,
           s_axil_bresp
           ));
    if (r_waiting && (s_axil_rresp !== expected_rresp || s_axil_rdata !== expected_rdata))
      fail($sformatf(
           "read 0x%03h: rresp/rdata expected %b/%08h got %b/%08h",
           cur_op.addr,
           expected_rresp,
           expected_rdata,
           s_axil_rresp,
           s_axil_rdata
           ));
    if (ar_hs) begin
      expected_rresp = model.read(s_axil_araddr, expected_rdata);
      if (verbose > 0)
        $display(
            "cycle %0d: read 0x%03h expect %08h resp %b",
            cycle,
            s_axil_araddr,
            expected_rdata,
            expected_rresp
        );
    end
    if (aw_held && w_held && !b_waiting) begin
      expected_bresp = model.write(held_addr, held_data, held_strb);
      if (verbose > 0)
        $display(
            "cycle %0d: write 0x%03h <= %08h strb %b resp %b",
            cycle,
            held_addr,
            held_data,
            held_strb,
            expected_bresp
        );
      aw_held   = 0;
      w_held    = 0;
      b_waiting = 1;
    end
    if (b_hs) begin
      b_waiting = 0;
      bus_result[cur_op.id] = {s_axil_bresp, 32'h0};
      if (s_axil_bresp == RespSlverr) slverr_seen++;
      bus_busy = 0;
      bus_ops_done++;
    end
    if (r_hs) begin
      r_waiting = 0;
      bus_result[cur_op.id] = {s_axil_rresp, s_axil_rdata};
      if (s_axil_rresp == RespSlverr) slverr_seen++;
      bus_busy = 0;
      bus_ops_done++;
    end
    if (ar_hs) begin
      r_waiting = 1;
      ar_sent   = 1;
    end
    if (aw_hs) begin
      aw_held   = 1;
      held_addr = s_axil_awaddr;
      aw_sent   = 1;
    end
    if (w_hs) begin
      w_held = 1;
      held_data = s_axil_wdata;
      held_strb = s_axil_wstrb;
      w_sent = 1;
    end
  endtask

  task automatic bus_drive();
    if (!bus_busy && bus_queue.size() > 0) begin
      cur_op   = bus_queue.pop_front();
      bus_busy = 1;
      aw_sent  = 0;
      w_sent   = 0;
      ar_sent  = 0;
      aw_delay = rnd_range(0, 3);
      w_delay  = rnd_range(0, 3);
      ar_delay = rnd_range(0, 3);
    end
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 0;
    if (bus_busy && cur_op.is_write) begin
      s_axil_awvalid = !aw_sent && aw_delay == 0;
      s_axil_wvalid  = !w_sent && w_delay == 0;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
    end
    if (bus_busy && !cur_op.is_write) begin
      s_axil_arvalid = !ar_sent && ar_delay == 0;
      if (ar_delay > 0) ar_delay--;
    end
    s_axil_awaddr = cur_op.addr;
    s_axil_araddr = cur_op.addr;
    s_axil_wdata  = cur_op.data;
    s_axil_wstrb  = cur_op.strb;
    s_axil_bready = chance(600);
    s_axil_rready = chance(600);
    s_axil_awprot = 3'(rnd());
    s_axil_arprot = 3'(rnd());
  endtask

  // ------------------------------------------------------------------ measurement
  bit     measuring;
  longint meas_cycles;
  longint meas_record_beats;
  longint meas_source_beats;
  longint sink_beats;
  longint sink_source_beats;
  longint closing_beats;
  longint runs_seen;
  longint held_in_reset;  // input cycles with a record offered while rst_n is low

  // ------------------------------------------------------------------ one cycle
  task automatic drive_inputs();
    rst_n = stim_rst_n;
    for (int i = 0; i < N; i++) begin
      if (!src_presenting[i] && !src_stop && chance(busy_pm[i])) begin
        next_record(i);
        src_presenting[i] = 1;
        src_offered[i]++;
      end
      s_axis_tvalid[i] = src_presenting[i];
      // the payload of an idle input is random, as a monitor's may be
      s_axis_tdata[i*W+:W] = src_presenting[i] ? src_data[i][W-1:0] : random_payload();
      s_axis_tlast[i] = src_presenting[i] ? src_last[i] : chance(500);
    end
    case (tready_mode)
      0: m_axis_tready = 1;
      1: m_axis_tready = chance(600);
      default: m_axis_tready = ((cycle / 37) % 3 == 0) ? 1'b0 : chance(900);
    endcase
    bus_drive();
  endtask

  task automatic compare_and_commit();
    record_t s_data[MaxSources];
    bit [7:0] tv = 0, tl = 0;
    for (int i = 0; i < MaxSources; i++) s_data[i] = '0;
    for (int i = 0; i < N; i++) begin
      tv[i] = s_axis_tvalid[i];
      tl[i] = s_axis_tlast[i];
      s_data[i][W-1:0] = s_axis_tdata[i*W+:W];
    end
    if (!stim_rst_n) begin
      // ts_value and every tready follow rst_n in each reset cycle, the first included; the
      // other registers hold their reset values from the second reset cycle (synchronous reset)
      model.reset_cycle();
      if (ts_value !== model.ts_value())
        fail($sformatf("ts_value in reset expected %h got %h", model.ts_value(), ts_value));
      for (int i = 0; i < N; i++)
      if (s_axis_tready[i] !== model.tready(i))
        fail($sformatf(
             "s_axis_tready[%0d] in reset expected %0b got %b (%s reset cycle)",
             i,
             model.tready(
                 i
             ),
             s_axis_tready[i],
             prev_in_reset ? "a later" : "the first"
             ));
      if (prev_in_reset) begin
        if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid high in reset");
        if (irq !== 1'b0) fail("irq high in reset");
      end
      for (int i = 0; i < N; i++) if (s_axis_tvalid[i]) held_in_reset++;
      reset_seen = 1;
      prev_in_reset = 1;
      since_reset = 0;
      aw_held = 0;
      w_held = 0;
      b_waiting = 0;
      r_waiting = 0;
      return;
    end
    prev_in_reset = 0;
    model.evaluate(tv, s_data, tl, m_axis_tready);
    if (verbose > 1)
      $display(
          "cycle %0d t%0d: tv %b tr %b/%b | out %0b/%0b tr %b tid %0d/%0d last %b/%b data %h/%h",
          cycle,
          model.count,
          tv[N-1:0],
          s_axis_tready,
          N'(get_treadys()),
          m_axis_tvalid,
          model.m_tvalid,
          m_axis_tready,
          m_axis_tid,
          model.m_tid,
          m_axis_tlast,
          model.m_tlast,
          m_axis_tdata,
          model.m_tdata[W-1:0]
      );
    if (ts_value !== model.ts_value())
      fail($sformatf("ts_value expected %0d got %0d", model.ts_value(), ts_value));
    for (int i = 0; i < N; i++)
      if (s_axis_tready[i] !== model.tready(i))
        fail($sformatf(
             "s_axis_tready[%0d] expected %0b got %b (level %0d enable %0b)",
             i,
             model.tready(
                 i
             ),
             s_axis_tready[i],
             model.inputs[i].level(),
             model.enable[i]
             ));
    if (m_axis_tvalid !== model.m_tvalid)
      fail($sformatf("m_axis_tvalid expected %0b got %b", model.m_tvalid, m_axis_tvalid));
    if (model.m_tvalid) begin
      if (m_axis_tdata !== model.m_tdata[W-1:0])
        fail($sformatf(
             "m_axis_tdata expected %h got %h (tid %0d)",
             model.m_tdata[W-1:0],
             m_axis_tdata,
             model.m_tid
             ));
      if (m_axis_tlast !== model.m_tlast)
        fail(
            $sformatf(
            "m_axis_tlast expected %0b got %b (tdata %h)", model.m_tlast, m_axis_tlast, m_axis_tdata
            ));
      if (m_axis_tid !== 3'(model.m_tid))
        fail($sformatf("m_axis_tid expected %0d got %0d", model.m_tid, m_axis_tid));
    end
    if (irq !== model.irq) fail($sformatf("irq expected %0b got %b", model.irq, irq));
    if (m_axis_tvalid && m_axis_tready) begin
      sink_beats++;
      if (m_axis_tdata[3:0] == RecSource) begin
        sink_source_beats++;
        if (m_axis_tdata[8]) closing_beats++;
        else runs_seen++;
      end
    end
    bus_check_and_perform();
    begin
      int emitted = model.commit(m_axis_tready);
      if (measuring) begin
        meas_cycles++;
        if (emitted == 1) meas_record_beats++;
        if (emitted == 0) meas_source_beats++;
      end
    end
    since_reset++;
  endtask

  function automatic bit [7:0] get_treadys();
    bit [7:0] t = 0;
    for (int i = 0; i < N; i++) t[i] = model.tready(i);
    return t;
  endfunction

  task automatic sources_after_cycle();
    for (int i = 0; i < N; i++) if (s_axis_tvalid[i] && s_axis_tready[i]) src_presenting[i] = 0;
  endtask

  // The cycle loop: inputs change just after the edge, outputs are compared before the next.
  initial begin
    s_axis_tvalid  = '0;
    s_axis_tdata   = '0;
    s_axis_tlast   = '0;
    m_axis_tready  = 0;
    s_axil_awvalid = 0;
    s_axil_awaddr  = 0;
    s_axil_awprot  = 0;
    s_axil_wvalid  = 0;
    s_axil_wdata   = 0;
    s_axil_wstrb   = 0;
    s_axil_bready  = 0;
    s_axil_arvalid = 0;
    s_axil_araddr  = 0;
    s_axil_arprot  = 0;
    s_axil_rready  = 0;
  end

  // The very first cycle, before any clock edge: registers hold random values, rst_n is low.
  initial begin
    #3;
    if (s_axis_tready !== '0)
      fail($sformatf("s_axis_tready before the first clock edge expected 0 got %b", s_axis_tready));
  end

  bit loop_started;
  always @(posedge clk) begin
    if (loop_started) begin
      #1;
      drive_inputs();
      #2;
      compare_and_commit();
      sources_after_cycle();
      cycle++;
      if (cycle > WatchdogCycles) fail("watchdog");
    end
  end

  task automatic wait_cycles(longint count);
    repeat (count) @(negedge clk);
  endtask

  // ------------------------------------------------------------------ sequences
  task automatic read_check(bit [11:0] addr);
    bit [31:0] data;
    bit [ 1:0] resp;
    axil_read(addr, data, resp);  // the value is compared with the model in the read cycle
  endtask

  task automatic read_all_registers();
    bit [11:0] regs[] = '{
        RegId,
        RegVersion,
        RegParam,
        RegCtrl,
        RegHold,
        RegStatus,
        RegIrqEnable,
        RegIrqStatus,
        RegErrSticky,
        RegTimeLo,
        RegTimeHi
    };
    foreach (regs[k]) read_check(regs[k]);
    for (int i = 0; i < N; i++) for (int k = 0; k < 4; k++) read_check(12'(256 + 16 * i + 4 * k));
  endtask

  task automatic write_resp(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [1:0] resp;
    axil_write(addr, data, strb, resp);
  endtask

  // The reset starts with no bus access in flight: one whose address or data went in before
  // the reset would never be answered. An access posted meanwhile starts in the reset and is
  // taken after it.
  bit reset_pending;
  task automatic do_reset(int cycles_low);
    reset_pending = 1;
    while (!bus_idle()) @(negedge clk);
    stim_rst_n = 0;
    for (int i = 0; i < N; i++) if (chance(500)) source_restart(i);
    wait_cycles(cycles_low);
    stim_rst_n = 1;
    reset_pending = 0;
  endtask

  // Background register traffic while the streams run.
  bit bg_run;
  task automatic background_bus();
    while (bg_run) begin
      int pick = rnd_range(0, 99);
      wait_cycles(rnd_range(1, 30));
      if (!bg_run || !stim_rst_n || reset_pending) continue;
      if (pick < 50 && read_ops) begin
        int i = rnd_range(0, N - 1);
        case (rnd_range(
            0, 5
        ))
          0: read_check(RegStatus);
          1: read_check(RegTimeLo);
          2: read_check(RegTimeHi);
          3: read_check(RegErrSticky);
          4: read_check(RegIrqStatus);
          default: read_check(12'(256 + 16 * i + 4 * rnd_range(0, 3)));
        endcase
      end else if (pick < 62 && enable_ops) begin
        bit [31:0] value = rnd();
        if (chance(500)) value[7:0] = 8'hFF;
        value[8] = chance(100);
        write_resp(RegCtrl, value, chance(900) ? 4'hF : 4'(rnd()));
      end else if (pick < 70 && hold_ops) begin
        bit [31:0] value;
        case (rnd_range(
            0, 4
        ))
          0: value = 0;
          1: value = 1;
          2: value = 2;
          3: value = 16;
          default: value = rnd() & 32'h1F;
        endcase
        write_resp(RegHold, value, 4'hF);
      end else if (pick < 80 && malformed_pm > 0) begin
        write_resp(RegErrSticky, rnd(), 4'(rnd()));
        if (chance(500)) write_resp(RegIrqStatus, 1, 4'hF);
        if (chance(300)) write_resp(RegIrqEnable, chance(700), 4'hF);
      end else if (pick < 85 && read_ops) begin
        write_resp(RegCtrl, {23'h0, 1'b1, 8'hFF}, 4'h3);  // clear counters, everything enabled
      end
    end
  endtask

  // Bad bus input: every unmapped word of the low window and of the input blocks, writes
  // to every read-only register, each with no side effect (checked by later reads).
  task automatic bus_bad_sweep();
    bit [1:0] resp;
    bit [31:0] data;
    bit read_only;
    for (int a = 0; a < 12'h200; a += 4) begin
      bit mapped = model.register_mapped(12'(a), read_only);
      axil_read(12'(a), data, resp);
      if (!mapped && resp !== RespSlverr) fail($sformatf("read of unmapped 0x%03h not SLVERR", a));
      if (!mapped || read_only) begin
        axil_write(12'(a | rnd_range(0, 3)), rnd(), 4'(rnd()), resp);
        if (resp !== RespSlverr) fail($sformatf("write of 0x%03h not SLVERR", a));
      end
    end
    for (int k = 0; k < 16; k++) begin
      bit [11:0] a = 12'(rnd_range(12'h200, 12'hFFF));
      axil_read(a, data, resp);
      axil_write(a, rnd(), 4'hF, resp);
    end
    // strobes: a write without strobes is performed but changes nothing
    write_resp(RegHold, 32'h0000_0005, 4'h0);
    write_resp(RegHold, 32'h0000_0305, 4'h2);
    read_check(RegHold);
    write_resp(RegCtrl, 32'h0000_0100, 4'h1);  // CLEAR_COUNTERS without its byte: no clear
    read_all_registers();
    write_resp(RegHold, 32'h0000_0010, 4'hF);
  endtask

  task automatic drain();
    longint limit = cycle + 20000;
    src_stop = 1;
    // every source finishes its presented record; disabled inputs drain by themselves
    while (cycle < limit) begin
      bit busy = 0;
      for (int i = 0; i < N; i++) if (src_presenting[i] || model.inputs[i].q_valid()) busy = 1;
      if (model.m_tvalid || !bus_idle()) busy = 1;
      if (!busy) break;
      if (tready_mode != 0 && cycle > limit - 10000) tready_mode = 0;
      @(negedge clk);
    end
    if (cycle >= limit) fail("the funnel did not drain");
    wait_cycles(4);
  endtask

  initial begin
    longint measured_records;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("malformed=%d", malformed_pm)) malformed_pm = 0;
    if (!$value$plusargs("tready=%d", tready_mode)) tready_mode = 1;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    enable_ops = $test$plusargs("enable_ops");
    hold_ops = $test$plusargs("hold_ops");
    reset_ops = $test$plusargs("reset_ops");
    read_ops = !$test$plusargs("no_reads");
    long_sessions = $test$plusargs("long_sessions");
    rng_state = 32'(seed) * 32'd2654435761 + 32'h6b43a9b5;
    if (rng_state == 0) rng_state = 1;
    model = new(N, W, IN_DEPTH);
    for (int i = 0; i < N; i++) begin
      busy_pm[i] = rnd_range(100, 1000);
      src_presenting[i] = 0;
      src_in_session[i] = 0;
      src_offered[i] = 0;
    end
    src_stop   = 0;
    stim_rst_n = 0;
    $display("tb_funnel: test %s seed %0d NUM_SOURCES %0d TDATA_WIDTH %0d IN_DEPTH %0d", test_name,
             seed, N, W, IN_DEPTH);
    loop_started = 1;
    wait_cycles(rnd_range(2, 5));
    stim_rst_n = 1;
    wait_cycles(2);
    read_all_registers();
    case (test_name)
      "random": begin
        bg_run = 1;
        fork
          background_bus();
        join_none
        for (longint t = 0; t < run_cycles; t += 1000) begin
          wait_cycles(1000);
          if (chance(150)) for (int i = 0; i < N; i++) busy_pm[i] = rnd_range(0, 1000);
          if (chance(200)) tready_mode = rnd_range(0, 2);
          if (reset_ops && chance(250)) do_reset(rnd_range(1, 4));
        end
        bg_run = 0;
        while (!bus_idle()) @(negedge clk);
        write_resp(RegCtrl, 32'hFF, 4'h1);
      end
      "bus_bad": begin
        bg_run = 1;
        fork
          background_bus();
        join_none
        wait_cycles(500);
        bg_run = 0;
        while (!bus_idle()) @(negedge clk);
        bus_bad_sweep();
        if (slverr_seen == 0) fail("no SLVERR seen");
      end
      "measure_one": begin
        // one busy source at full rate, the others idle, tready high, long sessions
        for (int i = 0; i < N; i++) busy_pm[i] = (i == 0) ? 1000 : 0;
        tready_mode = 0;
        wait_cycles(1000);
        measuring = 1;
        wait_cycles(run_cycles);
        measuring = 0;
        $display(
            "FIGURE records per cycle, one busy source of %0d, IN_DEPTH %0d: %0.4f (%0d records in %0d cycles)",
            N, IN_DEPTH, real'(meas_record_beats) / real'(meas_cycles), meas_record_beats,
            meas_cycles);
        if (meas_record_beats * 1000 < meas_cycles * 999)
          fail("one busy source: below one record per cycle");
      end
      "measure_all": begin
        string session_kind;
        if (long_sessions) session_kind = "sessions of 200 to 2000 records";
        else session_kind = "sessions of 1 to 40 records, packets";
        for (int i = 0; i < N; i++) busy_pm[i] = 1000;
        tready_mode = 0;
        wait_cycles(1000);
        measuring = 1;
        wait_cycles(run_cycles);
        measuring = 0;
        $display(
            "FIGURE SOURCE share of output beats, %0d busy sources, HOLD 16, %s: %0.2f%% (%0d of %0d beats in %0d cycles)",
            N, session_kind,
            100.0 * real'(meas_source_beats) / real'(meas_source_beats + meas_record_beats),
            meas_source_beats, meas_source_beats + meas_record_beats, meas_cycles);
        if (meas_source_beats + meas_record_beats != meas_cycles)
          fail("all sources busy with tready high: not one beat per cycle");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    read_all_registers();
    while (!bus_idle()) @(negedge clk);
    measured_records = 0;
    for (int i = 0; i < N; i++) measured_records += src_offered[i];
    $display(
        "tb_funnel: %0d cycles, %0d beats out (%0d SOURCE: %0d runs, %0d closing), %0d records offered, %0d bus accesses (%0d SLVERR)",
        cycle, sink_beats, sink_source_beats, runs_seen, closing_beats, measured_records,
        bus_ops_done, slverr_seen);
    $display("tb_funnel: %0d input cycles with a record held off by a reset", held_in_reset);
    if (sink_beats == 0) fail("no beat came out");
    if (reset_ops && held_in_reset == 0) fail("no record was offered in a reset cycle");
    $display("TEST PASSED");
    $finish;
  end

endmodule
