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
  bit pair_ops;  // background writes with a read performed in the same cycle
  bit hold_wide;  // background HOLD writes of any 16-bit value, with byte strobes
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

  // ------------------------------------------------------------------ scripted stimulus
  // The directed tests queue each source's records themselves (a tag in bits [63:32]:
  // source x 1000 + number) or let a source stream one record a cycle, and set
  // m_axis_tready; the sink keeps every beat taken for their checks.
  typedef struct {
    record_t data;
    bit      last;
    longint  not_before;
  } scr_rec_t;
  scr_rec_t scr_q[N][$];
  bit scripted;
  bit sink_ready;
  int scr_stream_next[N];  // next tag number of a streaming source
  bit scr_streaming[N];  // the source offers a record in every cycle it is free
  int src_stall;  // m_axis_tready low for this many cycles on every SOURCE beat (0: off)
  int src_stall_cycles;
  longint source_stall_cycles;  // cycles with a SOURCE beat held by tready low
  typedef struct {
    int      tid;
    record_t data;
    bit      last;
    longint  at;
  } beat_t;
  beat_t sink_log[$];
  int sink_mark;
  int n_idle_closes = 0;
  int type8_records = 0;
  // A monitor reset alone: for mon_reset_left cycles its source offers nothing; the bus keeps
  // the withdrawn record's payload (src_keep_data) or carries another.
  int mon_reset_left[N];
  bit src_keep_data[N];
  record_t withdrawn_data[$];
  int withdrawn_tid[$];
  // The AXI4-Stream source rule on the bench's own sources: a record offered and not taken is
  // offered again in the next cycle with the same payload and tlast; the one exception is a
  // monitor reset (mon_in_reset: the cycle is one of its monitor's reset cycles), which drives
  // tvalid low and so withdraws the record.
  bit mon_in_reset[N];
  bit src_waiting[N];  // offered and not taken in the previous cycle
  bit [W-1:0] src_held_tdata[N];
  bit src_held_tlast[N];

  function automatic record_t tag_record(int i, int num, bit [3:0] rtype);
    record_t r = random_payload();
    r[3:0]   = rtype;
    r[63:32] = 32'(i * 1000 + num);
    return r;
  endfunction

  // Source i offers a record from cycle 'at' on, after the ones queued before it.
  task automatic offer(int i, int num, bit [3:0] rtype, bit last, longint at);
    scr_rec_t r;
    r.data = tag_record(i, num, rtype);
    r.last = last;
    r.not_before = at;
    if (i < N) scr_q[i].push_back(r);
  endtask

  task automatic scripted_source(int i);
    if (mon_reset_left[i] > 0) begin
      mon_reset_left[i]--;
      return;
    end
    if (src_presenting[i]) return;
    if (scr_q[i].size() > 0 && scr_q[i][0].not_before <= cycle) begin
      scr_rec_t r = scr_q[i].pop_front();
      src_data[i] = r.data;
      src_last[i] = r.last;
      src_presenting[i] = 1;
      src_keep_data[i] = 0;
      src_offered[i]++;
    end else if (scr_q[i].size() == 0 && scr_streaming[i]) begin
      src_data[i] = tag_record(i, scr_stream_next[i], scr_stream_next[i] == 1 ? RecStart : 4'd2);
      src_last[i] = 0;
      scr_stream_next[i]++;
      src_presenting[i] = 1;
      src_keep_data[i]  = 0;
      src_offered[i]++;
    end
  endtask

  // The monitor of input i is reset alone for len cycles from cycle 'at' while its record
  // waits for tready: s_axis_tvalid falls without a handshake (the funnel input has its own
  // reset), the bus keeps the withdrawn record's payload (keep) or carries random values, and
  // the next queued record is offered after the reset.
  task automatic monitor_reset_at(int i, longint at, int len, bit keep);
    if (cycle > at) fail($sformatf("monitor reset of input %0d for cycle %0d is late", i, at));
    until_cycle(at);
    if (!src_presenting[i] || s_axis_tready[i] !== 1'b0)
      fail($sformatf("monitor reset of input %0d: no record waiting for tready", i));
    withdrawn_data.push_back(src_data[i]);
    withdrawn_tid.push_back(i);
    src_presenting[i] = 0;
    src_keep_data[i]  = keep;
    mon_reset_left[i] = len;
  endtask

  // ------------------------------------------------------------------ AXI4-Lite driver
  // A paired write also reads pair_addr, its AR handshake in the write's perform cycle.
  typedef struct {
    bit        is_write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        id;
    bit        pair;
    bit [11:0] pair_addr;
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
  bit bus_exact;  // no channel delays, BREADY and RREADY high: accesses at known cycles
  bit pair_b_done, pair_r_done;
  bit [33:0] pair_read_result;
  bit [1:0] pair_write_resp[int];
  longint pairs_done;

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
    o.pair = 0;
    o.pair_addr = 0;
    bus_queue.push_back(o);
    return o.id;
  endfunction

  function automatic int bus_post_pair(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                       bit [11:0] read_addr);
    int id = bus_post(1, addr, data, strb);
    bus_queue[bus_queue.size()-1].pair = 1;
    bus_queue[bus_queue.size()-1].pair_addr = read_addr;
    return id;
  endfunction

  // A write and a read performed in the same cycle; the read returns the state before the write.
  task automatic axil_pair(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit [11:0] read_addr,
                           output bit [1:0] wresp, output bit [31:0] rdata, output bit [1:0] rresp);
    int id = bus_post_pair(addr, data, strb, read_addr);
    bus_wait(id, rdata, rresp);
    wresp = pair_write_resp[id];
    pair_write_resp.delete(id);
  endtask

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
    if (ar_hs && cur_op.pair && !(aw_held && w_held && !b_waiting))
      fail("paired read not in the cycle of its write");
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
      if (s_axil_bresp == RespSlverr) slverr_seen++;
      if (cur_op.pair) begin
        pair_write_resp[cur_op.id] = s_axil_bresp;
        pair_b_done = 1;
      end else begin
        bus_result[cur_op.id] = {s_axil_bresp, 32'h0};
        bus_busy = 0;
        bus_ops_done++;
      end
    end
    if (r_hs) begin
      r_waiting = 0;
      if (s_axil_rresp == RespSlverr) slverr_seen++;
      if (cur_op.pair) begin
        pair_read_result = {s_axil_rresp, s_axil_rdata};
        pair_r_done = 1;
      end else begin
        bus_result[cur_op.id] = {s_axil_rresp, s_axil_rdata};
        bus_busy = 0;
        bus_ops_done++;
      end
    end
    if (bus_busy && cur_op.pair && pair_b_done && pair_r_done) begin
      bus_result[cur_op.id] = pair_read_result;
      bus_busy = 0;
      bus_ops_done++;
      pairs_done++;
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
      cur_op = bus_queue.pop_front();
      bus_busy = 1;
      aw_sent = 0;
      w_sent = 0;
      ar_sent = 0;
      aw_delay = rnd_range(0, 3);
      w_delay = rnd_range(0, 3);
      ar_delay = rnd_range(0, 3);
      pair_b_done = 0;
      pair_r_done = 0;
      if (bus_exact) begin
        aw_delay = 0;
        w_delay  = 0;
        ar_delay = 0;
      end
    end
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 0;
    if (bus_busy && cur_op.is_write) begin
      s_axil_awvalid = !aw_sent && aw_delay == 0;
      s_axil_wvalid  = !w_sent && w_delay == 0;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      // the paired read: AR in the cycle after both AW and W went in, the write's perform cycle
      if (cur_op.pair) s_axil_arvalid = !ar_sent && aw_sent && w_sent;
    end
    if (bus_busy && !cur_op.is_write) begin
      s_axil_arvalid = !ar_sent && ar_delay == 0;
      if (ar_delay > 0) ar_delay--;
    end
    s_axil_awaddr = cur_op.addr;
    s_axil_araddr = cur_op.pair ? cur_op.pair_addr : cur_op.addr;
    s_axil_wdata  = cur_op.data;
    s_axil_wstrb  = cur_op.strb;
    s_axil_bready = chance(600) || bus_exact;
    s_axil_rready = chance(600) || bus_exact;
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
  task automatic check_source_rule(int i);
    if (mon_in_reset[i] && s_axis_tvalid[i] !== 1'b0)
      fail($sformatf("bench source %0d: tvalid high in a reset cycle of its monitor", i));
    if (src_waiting[i] && !mon_in_reset[i] &&
        (s_axis_tvalid[i] !== 1'b1 || s_axis_tdata[i*W+:W] !== src_held_tdata[i] ||
         s_axis_tlast[i] !== src_held_tlast[i]))
      fail($sformatf(
           "bench source %0d: a record not taken was not held (tvalid %b, tdata %h, tlast %b; held %h, %b)",
           i,
           s_axis_tvalid[i],
           s_axis_tdata[i*W+:W],
           s_axis_tlast[i],
           src_held_tdata[i],
           src_held_tlast[i]
           ));
  endtask

  task automatic drive_inputs();
    rst_n = stim_rst_n;
    for (int i = 0; i < N; i++) begin
      mon_in_reset[i] = mon_reset_left[i] > 0;
      if (scripted) scripted_source(i);
      else if (!src_presenting[i] && !src_stop && chance(busy_pm[i])) begin
        next_record(i);
        src_presenting[i] = 1;
        src_offered[i]++;
      end
      s_axis_tvalid[i] = src_presenting[i];
      // the payload of an idle input is random, as a monitor's may be, or still the record
      // its monitor withdrew
      if (src_presenting[i] || src_keep_data[i]) begin
        s_axis_tdata[i*W+:W] = src_data[i][W-1:0];
        s_axis_tlast[i] = src_last[i];
      end else begin
        s_axis_tdata[i*W+:W] = random_payload();
        s_axis_tlast[i] = chance(500);
      end
      check_source_rule(i);
    end
    case (tready_mode)
      0: m_axis_tready = 1;
      1: m_axis_tready = chance(600);
      2: m_axis_tready = ((cycle / 37) % 3 == 0) ? 1'b0 : chance(900);
      3: m_axis_tready = chance(800);
      default: m_axis_tready = sink_ready;
    endcase
    // tready low exactly while a SOURCE beat is on m_axis, for src_stall cycles of each
    if (src_stall > 0 && m_axis_tvalid === 1'b1 && m_axis_tdata[3:0] == RecSource &&
        src_stall_cycles < src_stall) begin
      m_axis_tready = 0;
      src_stall_cycles++;
      source_stall_cycles++;
    end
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
      beat_t beat;
      beat.tid = int'(m_axis_tid);
      beat.data = '0;
      beat.data[W-1:0] = m_axis_tdata;
      beat.last = m_axis_tlast;
      beat.at = cycle;
      if (scripted) sink_log.push_back(beat);
      src_stall_cycles = 0;
      sink_beats++;
      if (m_axis_tdata[3:0] == RecSource && m_axis_tdata[63:9] != 0) begin
        type8_records++;
        fail($sformatf("an input record left as type 8: %h", m_axis_tdata));
      end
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
    for (int i = 0; i < N; i++) begin
      if (s_axis_tvalid[i] && s_axis_tready[i]) src_presenting[i] = 0;
      src_waiting[i] = s_axis_tvalid[i] && s_axis_tready[i] !== 1'b1;
      src_held_tdata[i] = s_axis_tdata[i*W+:W];
      src_held_tlast[i] = s_axis_tlast[i];
    end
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
        RegRunIdle,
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
  longint reset_end_cycle;  // the bench cycle of funnel time 0 after the last reset
  task automatic do_reset(int cycles_low);
    reset_pending = 1;
    while (!bus_idle()) @(negedge clk);
    stim_rst_n = 0;
    for (int i = 0; i < N; i++) if (chance(500)) source_restart(i);
    wait_cycles(cycles_low);
    stim_rst_n = 1;
    reset_end_cycle = cycle;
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
        if (hold_wide) begin
          bit [3:0] strb = chance(700) ? 4'hF : 4'(rnd());
          case (rnd_range(
              0, 5
          ))
            0: value = 32'h0000_00FF;
            1: value = 32'h0000_0100;
            2: value = 32'h0000_FFFF;
            3: value = rnd();
            default: ;
          endcase
          write_resp(RegHold, value, strb);
        end else write_resp(RegHold, value, 4'hF);
      end else if (pick < 80 && malformed_pm > 0) begin
        write_resp(RegErrSticky, rnd(), 4'(rnd()));
        if (chance(500)) write_resp(RegIrqStatus, 1, 4'hF);
        if (chance(300)) write_resp(RegIrqEnable, chance(700), 4'hF);
      end else if (pick < 85 && read_ops) begin
        write_resp(RegCtrl, {23'h0, 1'b1, 8'hFF}, 4'h3);  // clear counters, everything enabled
      end else if (pair_ops) begin
        // a write and a read in one cycle
        bit [11:0] waddr, raddr;
        bit [31:0] value = rnd();
        bit [31:0] rdata;
        bit [1:0] wresp, rresp;
        int i = rnd_range(0, N - 1);
        case (rnd_range(
            0, 5
        ))
          0: begin
            waddr = RegCtrl;
            value[7:0] = chance(600) ? 8'hFF : value[7:0];
            value[8] = chance(300);
          end
          1: begin
            waddr = RegHold;
            value = value & 32'h1F;
          end
          2: waddr = RegIrqStatus;
          3: waddr = RegErrSticky;
          4: waddr = RegIrqEnable;
          default: waddr = 12'(rnd_range(0, 15) * 4);
        endcase
        case (rnd_range(
            0, 3
        ))
          0: raddr = waddr;
          1: raddr = RegStatus;
          2: raddr = RegTimeLo;
          default: raddr = counter_addr(i, rnd_range(0, 3));
        endcase
        axil_pair(waddr, value, chance(800) ? 4'hF : 4'(rnd()), raddr, wresp, rdata, rresp);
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
    // every writable register answers OKAY: written with the value it holds (the W1C ones
    // with zeros), so the traffic's configuration is kept
    begin
      bit [11:0] writable[] = '{
          RegCtrl,
          RegHold,
          RegRunIdle,
          RegIrqEnable,
          RegIrqStatus,
          RegErrSticky
      };
      foreach (writable[k]) begin
        bit w1c = writable[k] == RegIrqStatus || writable[k] == RegErrSticky;
        axil_read(writable[k], data, resp);
        axil_write(writable[k], w1c ? 32'd0 : data, 4'hF, resp);
        if (resp !== RespOkay) fail($sformatf("write of 0x%03h not OKAY", writable[k]));
      end
    end
    // strobes: a write without strobes is performed but changes nothing
    write_resp(RegHold, 32'h0000_0005, 4'h0);
    write_resp(RegHold, 32'h0000_0305, 4'h2);
    read_check(RegHold);
    write_resp(RegCtrl, 32'h0000_0100, 4'h1);  // CLEAR_COUNTERS without its byte: no clear
    read_all_registers();
    write_resp(RegHold, 32'h0000_0010, 4'hF);
  endtask

  // ------------------------------------------------------------------ directed tests
  // Each scenario states the beats it expects, derived from doc/funnel.rst by hand, as a
  // list of tokens: S<i> and C<i> an opening and a closing SOURCE record on tid i (the
  // closing one with tlast), <i>.<n> record n of source i, an L suffix for tlast. The
  // reference checks every cycle besides.
  task automatic until_cycle(longint c);
    while (cycle < c) @(negedge clk);
  endtask

  task automatic bus_settle();
    while (!bus_idle()) @(negedge clk);
  endtask

  // A write performed in cycle c (bus_exact: AW and W in c - 1).
  task automatic write_at(longint c, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bus_settle();
    if (cycle > c - 1) fail($sformatf("directed: write of 0x%03h for cycle %0d is late", addr, c));
    until_cycle(c - 1);
    void'(bus_post(1, addr, data, strb));
  endtask

  // A read performed in cycle c (its AR handshake); returns the data.
  task automatic read_at(longint c, bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    int id;
    bus_settle();
    if (cycle > c) fail($sformatf("directed: read of 0x%03h for cycle %0d is late", addr, c));
    until_cycle(c);
    id = bus_post(0, addr, 0, 0);
    bus_wait(id, data, resp);
  endtask

  task automatic read_expect(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    bit [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== RespOkay || data !== value)
      fail($sformatf(
           "%s: read 0x%03h expected %08h OKAY, got %08h resp %b", what, addr, value, data, resp));
  endtask

  task automatic expect_value(bit [31:0] got, bit [31:0] value, string what);
    if (got !== value) fail($sformatf("%s: expected %08h got %08h", what, value, got));
  endtask

  function automatic bit [11:0] counter_addr(int i, int k);
    return 12'(256 + 16 * i + 4 * k);
  endfunction

  // Compares the next beats of the sink with the tokens of exp.
  task automatic expect_beats(string what, string exp);
    string toks[$];
    string tok;
    longint limit = cycle + 4000;
    tok = "";
    for (int k = 0; k <= exp.len(); k++) begin
      if (k == exp.len() || exp.getc(k) == 8'd32) begin
        if (tok.len() > 0) toks.push_back(tok);
        tok = "";
      end else tok = {tok, string'(exp.getc(k))};
    end
    while (sink_log.size() - sink_mark < toks.size() && cycle < limit) @(negedge clk);
    foreach (toks[k]) begin
      string t = toks[k];
      bit last = 0, is_source = 0, close = 0;
      int src, num = 0, dot = -1;
      beat_t b;
      string got;
      if (sink_mark + k >= sink_log.size()) begin
        fail($sformatf("%s: beat %0d (%s) never came (expected: %s)", what, k, t, exp));
        return;
      end
      b = sink_log[sink_mark+k];
      if (b.data[3:0] == RecSource && b.data[63:9] == 0 && b.data[8])
        got = $sformatf("C%0d%s", b.tid, b.last ? "" : " without tlast");
      else if (b.data[3:0] == RecSource && b.data[63:9] == 0)
        got = $sformatf("S%0d%s", b.tid, b.last ? "L" : "");
      else got = $sformatf("%0d.%0d%s", b.tid, int'(b.data[63:32]) % 1000, b.last ? "L" : "");
      if (t.getc(t.len() - 1) == 8'd76) begin  // L
        last = 1;
        t = t.substr(0, t.len() - 2);
      end
      if (t.getc(0) == 8'd83 || t.getc(0) == 8'd67) begin  // S, C
        is_source = 1;
        close = t.getc(0) == 8'd67;
        if (close) last = 1;  // a closing SOURCE record always carries tlast
        src = t.substr(1, t.len() - 1).atoi();
      end else begin
        for (int c = 0; c < t.len(); c++) if (t.getc(c) == 8'd46) dot = c;
        src = t.substr(0, dot - 1).atoi();
        num = t.substr(dot + 1, t.len() - 1).atoi();
      end
      // (a SOURCE record's TIME is checked by the reference in its emission cycle)
      if (b.tid != src || b.last != last ||
          (is_source && (b.data[3:0] != RecSource || b.data[6:4] != 3'(src) || b.data[8] != close ||
           b.data[63:9] != 0)) ||
          (!is_source && b.data[63:32] != 32'(src * 1000 + num)))
        fail($sformatf(
             "%s: beat %0d (m_axis cycle %0d) expected %s got %s (expected: %s)",
             what,
             k,
             b.at,
             toks[k],
             got,
             exp
             ));
    end
    sink_mark += toks.size();
    if (verbose > 0) $display("cycle %0d: %s: %s", cycle, what, exp);
  endtask

  // The record types of the last n beats checked (tokens of exp), their other bits as offered:
  // a tagged record keeps its tag (bits 63:32, checked by expect_beats) and its payload.
  task automatic expect_types(string what, string exp, int n);
    int types[$];
    int value = 0;
    bit in_number = 0;
    for (int k = 0; k <= exp.len(); k++) begin
      if (k < exp.len() && exp.getc(k) >= 8'd48 && exp.getc(k) <= 8'd57) begin
        value = value * 10 + int'(exp.getc(k) - 8'd48);
        in_number = 1;
      end else if (in_number) begin
        types.push_back(value);
        value = 0;
        in_number = 0;
      end
    end
    foreach (types[k]) begin
      beat_t b = sink_log[sink_mark-n+k];
      if (int'(b.data[3:0]) != types[k])
        fail($sformatf(
             "%s: beat %0d (m_axis cycle %0d) type %0d, expected %0d",
             what,
             k,
             b.at,
             b.data[3:0],
             types[k]
             ));
    end
  endtask

  // No beat beyond the ones checked.
  task automatic expect_quiet(string what, int cycles_quiet);
    wait_cycles(cycles_quiet);
    if (sink_log.size() != sink_mark) begin
      beat_t b = sink_log[sink_mark];
      fail($sformatf(
           "%s: unexpected beat tid %0d data %h last %0b at cycle %0d",
           what,
           b.tid,
           b.data[W-1:0],
           b.last,
           b.at
           ));
    end
  endtask

  task automatic sources_idle();
    bit busy = 1;
    while (busy) begin
      busy = 0;
      for (int i = 0; i < N; i++) if (src_presenting[i] || scr_q[i].size() > 0) busy = 1;
      if (busy) @(negedge clk);
    end
  endtask

  task automatic scenario_reset();
    sources_idle();
    bus_settle();
    sink_ready = 1;
    src_stall  = 0;
    do_reset(2);
    wait_cycles(3);
    sink_mark = sink_log.size();
  endtask

  // The run framing's corners, one after the other; each scenario starts from the state the
  // previous one left (named in its comment).
  task automatic directed_framing();
    string exp;
    longint x;
    bit [7:0] mask = model.source_mask();
    // ---- every source starts in the same cycle: round-robin from input 0 after reset; the
    // last run has no other input waiting at its last record, so it stays open without tlast
    scenario_reset();
    x = cycle + 1;
    for (int i = 0; i < N; i++) begin
      offer(i, 1, RecStart, 0, x);
      offer(i, 2, 4'd2, 0, x);
    end
    exp = "";
    for (int i = 0; i < N; i++)
      exp = {exp, $sformatf("S%0d %0d.1 %0d.2%s ", i, i, i, (i < N - 1) ? "L" : "")};
    expect_beats("every source starts in one cycle", exp);
    expect_quiet("every source starts in one cycle", 10);
    read_expect(RegStatus, 32'(N - 1) | 32'h8 | (32'(mask) << 8), "STATUS, last run left open");
    for (int i = 0; i < N; i++) read_expect(counter_addr(i, 0), 2, "PASSED after the start");
    if (N < 2) return;
    // ---- run open on N-1, empty. The run-end decision in the cycle its input's last record
    // is emitted: a record written into that input in the same cycle means it is not final
    x = cycle + 1;
    offer(0, 3, 4'd2, 0, x);
    offer(1, 3, 4'd2, 0, x + 1);
    offer(0, 4, 4'd2, 0, x + 3);  // taken in the cycle 0.3 is emitted
    expect_beats("same-cycle write: not final", $sformatf("C%0d S0 0.3 0.4L S1 1.3", N - 1));
    expect_quiet("same-cycle write: not final", 10);
    // ---- run open on 1, empty. The same without the write: 0.5 is final and ends the run
    x = cycle + 1;
    offer(0, 5, 4'd2, 0, x);
    offer(1, 4, 4'd2, 0, x + 1);
    expect_beats("final record with another waiting", "C1 S0 0.5L S1 1.4");
    expect_quiet("final record with another waiting", 10);
    // ---- run open on 1, empty. Back-to-back tlast on two sources: every run ends at its tlast
    // while the other waits; the last record's tlast is not passed on (no other input waits)
    x = cycle + 1;
    offer(0, 6, 4'd2, 1, x);
    offer(0, 7, 4'd2, 1, x);
    offer(1, 5, 4'd2, 1, x);
    offer(1, 6, 4'd2, 1, x);
    expect_beats("back-to-back tlast", "1.5L S0 0.6L S1 1.6L S0 0.7");
    expect_quiet("back-to-back tlast", 10);
    // ---- run open on 0, empty. m_axis_tready low exactly on the SOURCE beats (closing and
    // opening), the inputs loaded while the output stalls, so no record is written behind
    // the head of a run and the framing does not depend on the stall
    x = cycle;
    sink_ready = 0;
    offer(0, 8, 4'd2, 0, x);
    offer(0, 9, 4'd2, 0, x);
    offer(1, 7, 4'd2, 0, x);
    offer(1, 8, 4'd2, 0, x);
    wait_cycles(8);
    source_stall_cycles = 0;
    src_stall = 2;
    sink_ready = 1;
    expect_beats("tready low on SOURCE beats", "0.8 0.9L S1 1.7 1.8");
    wait_cycles(4);
    offer(0, 10, 4'd2, 0, cycle);
    expect_beats("tready low on closing and opening SOURCE beats", "C1 S0 0.10");
    expect_quiet("tready low on SOURCE beats", 10);
    if (source_stall_cycles != 6)
      fail($sformatf("SOURCE beats held %0d cycles, 6 expected", source_stall_cycles));
    src_stall = 0;
  endtask

  // Malformed records as the first and the last record of a run; the check's counters,
  // sticky bits and session state.
  task automatic directed_malformed();
    longint x;
    bit [31:0] sticky;
    scenario_reset();
    write_resp(RegIrqEnable, 1, 4'hF);
    x = cycle + 1;
    offer(0, 1, 4'd2, 0, x);  // FIRST: no START at the session's start
    offer(0, 2, RecEnd, 0, x);  // END_NO_LAST
    offer(1, 1, 4'd9, 0, x);  // TYPE
    offer(1, 2, RecStart, 1, x);
    if (N > 1) expect_beats("malformed first and last of a run", "S0 0.1 0.2L S1 1.1 1.2");
    else expect_beats("malformed first and last of a run", "S0 0.1 0.2");
    // each kind leaves as MALFORMED (type 15) with every other bit as offered
    if (N > 1) expect_types("malformed first and last of a run", "15 15 8 15 1", 5);
    else expect_types("malformed first and last of a run", "15 15", 2);
    expect_quiet("malformed first and last of a run", 10);
    sticky = (N > 1) ? 32'h0001_0102 : 32'h0001_0100;
    read_expect(RegErrSticky, sticky, "ERR_STICKY: FIRST and END_NO_LAST on 0, TYPE on 1");
    read_expect(counter_addr(0, 3), 2, "MALFORMED_0");
    if (N > 1) read_expect(counter_addr(1, 3), 1, "MALFORMED_1");
    read_expect(RegIrqStatus, 1, "IRQ_STATUS.MALFORMED");
    read_expect(RegStatus, (N > 1) ? 32'h0000_0209 : 32'h0000_0008,
                "STATUS: session 0 closed by its END, session 1 opened by START");
    // ---- run open on 1 (on 0 with one source), empty: a type-8 record with tlast is the last
    // record of a run, and leaves as MALFORMED: no input record leaves as type 8
    x = cycle + 1;
    offer(0, 3, 4'd8, 1, x);
    offer(1, 3, 4'd2, 0, x + 1);
    if (N > 1) begin
      expect_beats("type-8 record ends a run", "C1 S0 0.3L S1 1.3");
      expect_types("type-8 record ends a run", "15 8 2", 3);
    end else begin
      expect_beats("type-8 record ends a run", "0.3");
      expect_types("type-8 record ends a run", "15", 1);
    end
    expect_quiet("type-8 record ends a run", 10);
    read_expect(RegErrSticky, sticky | 32'h1, "ERR_STICKY: TYPE on 0");
    read_expect(counter_addr(0, 3), 3, "MALFORMED_0 after the type-8 record");
  endtask

  // Disables: a run whose input is disabled with records queued, or empty; a record stalled
  // by a full input when the input is disabled; disable and enable in a handshake cycle.
  task automatic directed_disable();
    longint x, p, q;
    bit [7:0] mask = model.source_mask();
    int s = (N > 1) ? 1 : 0;  // the input of the first two cases
    bit [31:0] data;
    scenario_reset();
    offer(s, 1, RecStart, 0, cycle);
    if (N > 1) offer(0, 1, RecStart, 0, cycle);
    expect_beats("disable: set-up", (N > 1) ? "S0 0.1L S1 1.1" : "S0 0.1");
    // ---- run open on s, empty: output stalled with one record of s in the slice and one
    // queued, then s disabled: its last queued record ends the run with tlast, though no
    // other input waits
    x = cycle;
    sink_ready = 0;
    offer(s, 4, 4'd2, 0, x);
    offer(s, 5, 4'd2, 0, x);
    wait_cycles(5);
    write_resp(RegCtrl, 32'(mask & ~(8'd1 << s)), 4'h1);
    wait_cycles(3);
    sink_ready = 1;
    expect_beats("disabled input's last queued record", $sformatf("%0d.4 %0d.5L", s, s));
    expect_quiet("disabled input's last queued record", 10);
    // run closed on s; session: input 0's START (s > 0), s's cleared by the disable
    read_expect(RegStatus, 32'(s) | ((N > 1) ? 32'h100 : 32'h0), "STATUS after the run ended");
    // ---- s disabled: a record is discarded, not checked; enabled again, the session starts
    // anew (FIRST); a run on it, then the disable closes it with a closing SOURCE record
    offer(s, 6, 4'd2, 0, cycle);
    expect_quiet("record of a disabled input", 10);
    read_expect(counter_addr(s, 1), 1, "DISCARDED of the disabled input");
    write_resp(RegCtrl, 32'(mask), 4'h1);
    offer(s, 7, 4'd2, 0, cycle + 2);
    expect_beats("record after re-enable", $sformatf("S%0d %0d.7", s, s));
    read_expect(counter_addr(s, 3), 1, "MALFORMED (FIRST) after re-enable");
    write_resp(RegCtrl, 32'(mask & ~(8'd1 << s)), 4'h1);
    expect_beats("disable of an open, empty run", $sformatf("C%0d", s));
    expect_quiet("disable of an open, empty run", 10);
    write_resp(RegCtrl, 32'(mask), 4'h1);
    // ---- run closed. Input 0 full and a further record stalled (tready low) when it is
    // disabled: the stalled record is taken and discarded, the queued ones go out, the last
    // with tlast
    write_resp(RegCtrl, 32'h100 | 32'(mask), 4'h3);  // clear the counters
    x = cycle;
    sink_ready = 0;
    for (int k = 0; k <= IN_DEPTH; k++) offer(0, 10 + k, k == 0 ? RecStart : 4'd2, 0, x);
    wait_cycles(IN_DEPTH + 6);
    if (!src_presenting[0] || s_axis_tready[0] !== 1'b0)
      fail("disable while stalled: the last record is not stalled");
    read_at(cycle, counter_addr(0, 0), data);
    expect_value(data, 32'(IN_DEPTH), "PASSED_0 with the input full");
    write_resp(RegCtrl, 32'(mask & ~8'd1), 4'h1);
    wait_cycles(3);
    if (src_presenting[0]) fail("disable while stalled: the stalled record was not taken");
    read_expect(counter_addr(0, 1), 1, "DISCARDED_0: the stalled record");
    read_expect(counter_addr(0, 0), 32'(IN_DEPTH), "PASSED_0 after the disable");
    sink_ready = 1;
    begin
      string exp = "S0";
      for (int k = 0; k < IN_DEPTH; k++)
      exp = {exp, $sformatf(" 0.%0d%s", 10 + k, k == IN_DEPTH - 1 ? "L" : "")};
      expect_beats("disable while a record is stalled", exp);
    end
    expect_quiet("disable while a record is stalled", 10);
    write_resp(RegCtrl, 32'h100 | 32'(mask), 4'h3);
    // ---- run closed on 0. Disabled in the cycle a record is taken: that record is written
    // (enable is still 1 in that cycle), the next one discarded
    p = cycle + 6;
    offer(0, 50, RecStart, 0, p);
    offer(0, 51, 4'd2, 0, p + 1);
    write_at(p, RegCtrl, 32'(mask & ~8'd1), 4'h1);
    expect_beats("disable in a handshake cycle", "S0 0.50L");
    expect_quiet("disable in a handshake cycle", 10);
    // ---- enabled in the cycle a record is taken: that one is discarded, the next written
    // with a session state of 0 (the input was disabled in the cycle before)
    q = cycle + 6;
    offer(0, 52, RecStart, 0, q);
    offer(0, 53, RecStart, 0, q + 1);
    write_at(q, RegCtrl, 32'(mask), 4'h1);
    expect_beats("enable in a handshake cycle", "S0 0.53");
    expect_quiet("enable in a handshake cycle", 10);
    read_expect(counter_addr(0, 0), 2, "PASSED_0: 0.50 and 0.53");
    read_expect(counter_addr(0, 1), 2, "DISCARDED_0: 0.51 and 0.52");
    read_expect(counter_addr(0, 3), 0, "MALFORMED_0: 0.53 is a START");
  endtask

  // The runs after a HOLD write: n complete runs opened after cycle 'after', each of exactly
  // len records, the last with tlast, alternating between the two streaming sources.
  task automatic expect_runs(string what, longint after, int n, int len);
    int k = sink_mark;
    int prev_tid = -1;
    longint limit = (after > cycle ? after : cycle) + 4 * (n + 1) * (len + 2) + 200;
    for (int r = 0; r < n; r++) begin
      int tid;
      // the next opening SOURCE beat after 'after'
      forever begin
        while (k >= sink_log.size() && cycle < limit) @(negedge clk);
        if (k >= sink_log.size()) begin
          fail($sformatf("%s: run %0d never opened", what, r));
          return;
        end
        if (sink_log[k].at > after && sink_log[k].data[3:0] == RecSource &&
            sink_log[k].data[63:9] == 0 && !sink_log[k].data[8])
          break;
        k++;
      end
      tid = sink_log[k].tid;
      if (tid == prev_tid) fail($sformatf("%s: two runs of source %0d in a row", what, tid));
      prev_tid = tid;
      k++;
      for (int j = 0; j < len; j++) begin
        while (k >= sink_log.size() && cycle < limit) @(negedge clk);
        if (k >= sink_log.size()) begin
          fail($sformatf("%s: run %0d ended after %0d records", what, r, j));
          return;
        end
        if (sink_log[k].tid != tid || sink_log[k].data[3:0] == RecSource ||
            sink_log[k].last != (j == len - 1))
          fail($sformatf(
               "%s: run %0d of source %0d, record %0d of %0d: tid %0d type %0d tlast %0b",
               what,
               r,
               tid,
               j + 1,
               len,
               sink_log[k].tid,
               sink_log[k].data[3:0],
               sink_log[k].last
               ));
        k++;
      end
      after = sink_log[k-1].at;
    end
    sink_mark = k;
  endtask

  // The first beat with tlast after mark: returns its m_axis cycle and tid.
  task automatic next_tlast(output longint at, output int tid);
    longint limit = cycle + 1000;
    int k = sink_mark;
    at  = -1;
    tid = -1;
    forever begin
      while (k >= sink_log.size() && cycle < limit) @(negedge clk);
      if (k >= sink_log.size()) return;
      if (sink_log[k].last) begin
        at = sink_log[k].at;
        tid = sink_log[k].tid;
        sink_mark = k + 1;
        return;
      end
      k++;
    end
  endtask

  // HOLD written during runs: lowered below the run's count (the run ends at the next
  // emission), byte strobes, 1 and 0. Two sources stream one record a cycle.
  task automatic directed_hold();
    longint p, at;
    int tid;
    scenario_reset();
    write_resp(RegHold, 0, 4'hF);
    scr_stream_next[0] = 1;
    scr_stream_next[1] = 1;
    scr_streaming[0]   = 1;
    scr_streaming[1]   = 1;
    // HOLD 0: the run on 0 goes on while both inputs stream
    wait_cycles(40);
    for (int k = sink_mark; k < sink_log.size(); k++)
      if (sink_log[k].last) fail("HOLD 0: a run ended while its input streams");
    // HOLD 5 written at p, the run's count far above it: the emission in p still sees HOLD 0,
    // the one in p + 1 ends the run (on m_axis in p + 2)
    p = cycle + 4;
    write_at(p, RegHold, 5, 4'hF);
    next_tlast(at, tid);
    if (at != p + 2 || tid != 0)
      fail($sformatf(
           "HOLD lowered mid-run at cycle %0d: tlast at cycle %0d on tid %0d, expected %0d on 0",
           p,
           at,
           tid,
           p + 2
           ));
    expect_runs("HOLD 5", p, 4, 5);
    // byte 1 alone: HOLD 0x0105
    p = cycle + 4;
    write_at(p, RegHold, 32'hFFFF_0100, 4'h2);
    expect_runs("HOLD 0x0105 by byte 1", p + 300, 2, 261);
    // byte 0 alone: HOLD 0x0100
    p = cycle + 4;
    write_at(p, RegHold, 32'h0000_FF00, 4'h1);
    expect_runs("HOLD 0x0100 by byte 0", p + 300, 2, 256);
    read_expect(RegHold, 32'h0000_0100, "HOLD after the strobed writes");
    p = cycle + 4;
    write_at(p, RegHold, 1, 4'hF);
    expect_runs("HOLD 1", p + 300, 4, 1);
    scr_streaming[0] = 0;
    scr_streaming[1] = 0;
    sources_idle();
    wait_cycles(20);
    sink_mark = sink_log.size();
  endtask

  // One source: HOLD has no effect, the run lasts until the input is disabled.
  task automatic directed_single();
    string exp = "S0";
    scenario_reset();
    write_resp(RegHold, 1, 4'hF);
    for (int k = 1; k <= 30; k++) begin
      offer(0, k, k == 1 ? RecStart : 4'd2, k % 7 == 0, cycle + 2 * k);
      exp = {exp, $sformatf(" 0.%0d", k)};
    end
    expect_beats("one source, HOLD 1, tlast on some records", exp);
    expect_quiet("one source", 10);
    write_resp(RegCtrl, 0, 4'h1);
    expect_beats("one source disabled", "C0");
    write_resp(RegCtrl, 1, 4'h1);
  endtask

  // The idle close (doc/funnel.rst, "Idle close"): one active input gets packets framed by
  // RUN_IDLE at its reset value, at 1 and at 65535; RUN_IDLE 0 never closes and a lower value
  // closes an idle run at once; a record taken in the idle_reached cycle opens a new run, one
  // taken the cycle before continues it; HOLD does not close; another input waiting and a
  // disable close whatever the count; the register's reset value and byte strobes.
  task automatic directed_idle();
    longint t_last, e;
    int s = (N > 1) ? 1 : 0;
    bit [7:0] mask = model.source_mask();
    scenario_reset();
    read_expect(RegRunIdle, 32'd256, "RUN_IDLE reset value");
    // ---- RUN_IDLE 256: the close comes RUN_IDLE cycles after the run's last record
    offer(0, 1, RecStart, 0, cycle + 1);
    offer(0, 2, 4'd2, 0, cycle + 1);
    offer(0, 3, 4'd2, 0, cycle + 1);
    expect_beats("one active input", "S0 0.1 0.2 0.3");
    t_last = sink_log[sink_mark-1].at;
    expect_beats("one active input, RUN_IDLE 256", "C0");
    expect_value(32'(sink_log[sink_mark-1].at - t_last), 32'd256,
                 "idle close 256 cycles after the last record");
    n_idle_closes++;
    // ---- RUN_IDLE 1: the run closes as soon as its input is empty
    write_resp(RegRunIdle, 1, 4'h3);
    offer(0, 4, 4'd2, 0, cycle + 1);
    expect_beats("RUN_IDLE 1", "S0 0.4 C0");
    expect_value(32'(sink_log[sink_mark-1].at - sink_log[sink_mark-2].at), 32'd1,
                 "idle close 1 cycle after the last record");
    n_idle_closes++;
    // ---- RUN_IDLE 0 never closes; writing 3 below the idle count closes at once
    write_resp(RegRunIdle, 0, 4'h3);
    offer(0, 5, 4'd2, 0, cycle + 1);
    expect_beats("RUN_IDLE 0", "S0 0.5");
    expect_quiet("RUN_IDLE 0: no close", 600);
    write_resp(RegRunIdle, 3, 4'h3);
    expect_beats("RUN_IDLE lowered below the idle count", "C0");
    n_idle_closes++;
    // ---- RUN_IDLE 5: a record taken in the idle_reached cycle (emission e + 5) does not save
    // the run; one taken in the cycle before does
    write_resp(RegRunIdle, 5, 4'h3);
    offer(0, 6, 4'd2, 0, cycle + 1);
    expect_beats("RUN_IDLE 5", "S0 0.6");
    e = sink_log[sink_mark-1].at - 1;  // the emission cycle: one before m_axis
    offer(0, 7, 4'd2, 0, e + 5);
    expect_beats("a record racing the idle close", "C0 S0 0.7");
    n_idle_closes++;
    e = sink_log[sink_mark-1].at - 1;
    offer(0, 8, 4'd2, 0, e + 4);
    expect_beats("a record one cycle before the idle close", "0.8 C0");
    n_idle_closes++;
    // ---- HOLD 2 with no other input waiting: the run goes on past HOLD, RUN_IDLE closes it
    write_resp(RegHold, 2, 4'h3);
    for (int k = 9; k <= 12; k++) offer(0, k, 4'd2, 0, cycle + 1);
    expect_beats("HOLD 2, one active input", "S0 0.9 0.10 0.11 0.12 C0");
    n_idle_closes++;
    write_resp(RegHold, 16, 4'h3);
    // ---- RUN_IDLE 0: another input waiting closes the idle run at the first free slot
    write_resp(RegRunIdle, 0, 4'h3);
    if (N > 1) begin
      offer(0, 13, 4'd2, 0, cycle + 1);
      expect_beats("RUN_IDLE 0, run on 0", "S0 0.13");
      wait_cycles(20);
      offer(1, 1, RecStart, 0, cycle + 1);
      expect_beats("another input waiting", "C0 S1 1.1");
    end else begin
      offer(0, 13, 4'd2, 0, cycle + 1);
      expect_beats("RUN_IDLE 0, run on 0", "S0 0.13");
    end
    // ---- the run's input disabled: closed at the first free slot
    wait_cycles(20);
    write_resp(RegCtrl, 32'(mask) & ~(32'd1 << s), 4'h1);
    expect_beats("the run's input disabled", $sformatf("C%0d", s));
    write_resp(RegCtrl, 32'(mask), 4'h1);
    // ---- RUN_IDLE 65535
    write_resp(RegRunIdle, 32'hFFFF, 4'h3);
    offer(0, 14, 4'd2, 0, cycle + 1);
    expect_beats("RUN_IDLE 65535", "S0 0.14");
    t_last = sink_log[sink_mark-1].at;
    wait_cycles(65500);
    expect_quiet("RUN_IDLE 65535: no close before", 1);
    expect_beats("RUN_IDLE 65535", "C0");
    expect_value(32'(sink_log[sink_mark-1].at - t_last), 32'd65535,
                 "idle close 65535 cycles after the last record");
    n_idle_closes++;
    // ---- byte strobes: RUN_IDLE is bytes 0 and 1, the upper bytes ignored
    write_resp(RegRunIdle, 32'h1234_5678, 4'h1);
    read_expect(RegRunIdle, 32'h0000_FF78, "RUN_IDLE byte 0 written");
    write_resp(RegRunIdle, 32'h1234_5678, 4'h2);
    read_expect(RegRunIdle, 32'h0000_5678, "RUN_IDLE byte 1 written");
    write_resp(RegRunIdle, 32'hFFFF_0000, 4'hC);
    read_expect(RegRunIdle, 32'h0000_5678, "RUN_IDLE upper bytes ignored");
    write_resp(RegRunIdle, 256, 4'h3);
  endtask

  // Register accesses racing the events they count or clear.
  task automatic directed_races();
    longint p;
    bit [31:0] data, rdata;
    bit [1:0] wresp, rresp;
    bit [7:0] mask = model.source_mask();
    scenario_reset();
    // CLEAR_COUNTERS in the cycle a record is taken: PASSED reads 1
    offer(0, 1, RecStart, 0, cycle + 1);
    wait_cycles(4);
    p = cycle + 6;
    offer(0, 2, 4'd2, 0, p);
    write_at(p, RegCtrl, 32'h100 | 32'(mask), 4'h3);
    wait_cycles(4);
    read_expect(counter_addr(0, 0), 1, "PASSED_0 cleared in the cycle of a take");
    // a read of PASSED in the cycle of a take returns the count before it
    p = cycle + 6;
    offer(0, 3, 4'd2, 0, p);
    read_at(p, counter_addr(0, 0), data);
    expect_value(data, 1, "PASSED_0 read in the cycle of a take");
    read_expect(counter_addr(0, 0), 2, "PASSED_0 after the take");
    // MALFORMED read in the cycle of a malformed take, then CLEAR_COUNTERS in such a cycle
    p = cycle + 6;
    offer(0, 4, 4'd0, 0, p);
    read_at(p, counter_addr(0, 3), data);
    expect_value(data, 0, "MALFORMED_0 read in the cycle of a malformed take");
    read_expect(counter_addr(0, 3), 1, "MALFORMED_0 after it");
    p = cycle + 6;
    offer(0, 5, 4'd12, 0, p);
    write_at(p, RegCtrl, 32'h100 | 32'(mask), 4'h3);
    wait_cycles(4);
    read_expect(counter_addr(0, 3), 1, "MALFORMED_0 cleared in the cycle of a malformed take");
    // ERR_STICKY and IRQ_STATUS cleared in the cycle of a new malformed take: they stay set
    p = cycle + 6;
    offer(0, 6, 4'd15, 0, p);
    write_at(p, RegErrSticky, 32'h00FF_FFFF, 4'hF);
    wait_cycles(4);
    read_expect(RegErrSticky, 32'h1, "ERR_STICKY cleared in the cycle of a TYPE error");
    p = cycle + 6;
    offer(0, 7, 4'd9, 0, p);
    write_at(p, RegIrqStatus, 1, 4'hF);
    wait_cycles(4);
    read_expect(RegIrqStatus, 1, "IRQ_STATUS cleared in the cycle of a malformed take");
    write_resp(RegIrqStatus, 1, 4'hF);
    read_expect(RegIrqStatus, 0, "IRQ_STATUS cleared");
    // STALLED read while the input stalls; TIME_LO and the TIME_HI snapshot at known cycles
    sink_ready = 0;
    for (int k = 0; k <= IN_DEPTH + 1; k++) offer(0, 10 + k, 4'd2, 0, cycle);
    wait_cycles(IN_DEPTH + 8);
    p = cycle + 2;
    read_at(p, counter_addr(0, 2), data);
    read_at(p + 3, counter_addr(0, 2), rdata);
    expect_value(rdata - data, 3, "STALLED_0 counts every stalled cycle");
    sink_ready = 1;
    sources_idle();
    p = cycle + 2;
    read_at(p, RegTimeLo, data);
    expect_value(data, 32'(p - reset_end_cycle), "TIME_LO: the read cycle's time");
    read_expect(RegTimeHi, 0, "TIME_HI snapshot");
    // a write and a read in the same cycle: the read returns the value before the write
    axil_pair(RegHold, 7, 4'hF, RegHold, wresp, rdata, rresp);
    expect_value(rdata, 16, "HOLD read in the cycle of its write");
    read_expect(RegHold, 7, "HOLD after the paired write");
    axil_pair(RegCtrl, 32'(mask & ~8'd1), 4'h1, RegCtrl, wresp, rdata, rresp);
    expect_value(rdata, 32'(mask), "CTRL read in the cycle of its write");
    read_expect(RegCtrl, 32'(mask & ~8'd1), "CTRL after the paired write");
    axil_pair(RegCtrl, 32'(mask), 4'h1, RegStatus, wresp, rdata, rresp);
    axil_pair(RegIrqEnable, 1, 4'hF, RegIrqEnable, wresp, rdata, rresp);
    expect_value(rdata, 0, "IRQ_ENABLE read in the cycle of its write");
    offer(0, 30, 4'd0, 0, cycle);
    wait_cycles(4);
    axil_pair(RegErrSticky, 32'hFF_FFFF, 4'hF, RegErrSticky, wresp, rdata, rresp);
    expect_value(rdata, 1, "ERR_STICKY read in the cycle of its clear");
    read_expect(RegErrSticky, 0, "ERR_STICKY after the paired clear");
    axil_pair(RegIrqStatus, 1, 4'hF, RegIrqStatus, wresp, rdata, rresp);
    expect_value(rdata, 1, "IRQ_STATUS read in the cycle of its clear");
    read_expect(RegIrqStatus, 0, "IRQ_STATUS after the paired clear");
    axil_pair(RegCtrl, 32'h100 | 32'(mask), 4'h3, counter_addr(0, 0), wresp, rdata, rresp);
    expect_value(rdata, 32'(IN_DEPTH + 6), "PASSED_0 read in the cycle of CLEAR_COUNTERS");
    read_expect(counter_addr(0, 0), 0, "PASSED_0 after the paired clear");
    axil_pair(RegTimeHi, 0, 4'hF, RegTimeLo, wresp, rdata, rresp);
    expect_value(32'(wresp), 32'(RespSlverr), "write of TIME_HI paired with a TIME_LO read");
    axil_pair(12'h00C, 32'hFFFF_FFFF, 4'hF, 12'h02C, wresp, rdata, rresp);
    expect_value(32'(rresp), 32'(RespSlverr), "read of 0x02C paired with a write of 0x00C");
    expect_value(32'(wresp), 32'(RespSlverr), "write of 0x00C paired with a read of 0x02C");
    // RUN_IDLE at 0x01C is mapped: a write and a read of it in one cycle, the read before it
    axil_pair(RegRunIdle, 32'h0000_0123, 4'h3, RegRunIdle, wresp, rdata, rresp);
    expect_value(32'(wresp), 32'(RespOkay), "write of RUN_IDLE");
    expect_value(32'(rresp), 32'(RespOkay), "read of RUN_IDLE paired with its write");
    expect_value(rdata, 32'd256, "RUN_IDLE read in the cycle of its write");
    read_expect(RegRunIdle, 32'h0000_0123, "RUN_IDLE after the paired write");
    write_resp(RegRunIdle, 256, 4'h3);
    write_resp(RegHold, 16, 4'hF);
  endtask

  // Resets against the input handshake: a record offered in the first reset cycle is held
  // off and taken after the reset; one taken in the cycle before the reset is cleared with
  // the FIFO.
  task automatic directed_reset();
    scenario_reset();
    offer(0, 1, RecStart, 0, cycle);
    do_reset(2);
    wait_cycles(4);
    sink_mark = 0;
    while (sink_mark < sink_log.size() && sink_log[sink_mark].at < reset_end_cycle) sink_mark++;
    expect_beats("record held off by a reset", "S0 0.1");
    offer(0, 2, RecStart, 0, cycle);
    wait_cycles(1);
    do_reset(1);
    wait_cycles(3);
    sink_mark = 0;
    while (sink_mark < sink_log.size() && sink_log[sink_mark].at < reset_end_cycle) sink_mark++;
    expect_quiet("record taken in the cycle before a reset", 10);
    read_expect(counter_addr(0, 0), 0, "PASSED_0 after the reset");
    offer(0, 3, RecStart, 0, cycle);
    expect_beats("first record after the reset", "S0 0.3");
  endtask

  // m_axis_tready high in cycle c alone (scripted sink): the beat in the output slice leaves and
  // the arbiter emits one beat, popping its input if it is a record.
  task automatic sink_pulse(longint c);
    if (cycle > c) fail($sformatf("m_axis_tready pulse for cycle %0d is late", c));
    until_cycle(c);
    sink_ready = 1;
    until_cycle(c + 1);
    sink_ready = 0;
  endtask

  // Nothing of a withdrawn record left the funnel: neither its tag nor its payload on any beat
  // from first_beat on; count records were withdrawn in all.
  task automatic expect_withdrawn_absent(string what, int first_beat, int count);
    for (int k = first_beat; k < sink_log.size(); k++)
      foreach (withdrawn_data[j])
        if (sink_log[k].data[63:32] == withdrawn_data[j][63:32] ||
        sink_log[k].data[W-1:0] == withdrawn_data[j][W-1:0])
          fail($sformatf(
               "%s: withdrawn record %0d.%0d on m_axis at cycle %0d",
               what,
               withdrawn_tid[j],
               int'(withdrawn_data[j][63:32]) % 1000,
               sink_log[k].at
               ));
    if (withdrawn_data.size() != count)
      fail($sformatf("%s: %0d records withdrawn, %0d expected", what, withdrawn_data.size(), count
           ));
  endtask

  // A monitor reset alone while its record waits for tready: the record is withdrawn (tvalid
  // falls without a handshake) and never taken; the monitor starts again with START, which
  // the check accepts inside the funnel's session. With m_axis_tready low from the reset on,
  // inputs 0 and 2 fill their FIFOs and then withdraw three records each (a RETIRE, then two
  // STARTs; monitor resets of 1, 2 and 3 cycles, the payload kept or not) while inputs 1 and 3
  // have records queued and input 1 one more waiting; then the output drains. Then three
  // withdrawals in the very cycle the input's tready rises, each in the first cycle of its
  // monitor's reset: twice on input 0 after a pop made room in its FIFO, once on input 2 after
  // a CTRL write disabled it while its record waited. Times of the first part are funnel times
  // (cycle 0 the first with rst_n high), of the second bench cycles; d is IN_DEPTH.
  task automatic directed_monitor_reset();
    longint d = IN_DEPTH;
    longint t0, p, q, c, c2, w, r;
    int first_beat;
    string exp;
    bit [31:0] data;
    bit [7:0] mask = model.source_mask();
    bus_settle();
    sink_ready = 0;
    do_reset(2);
    t0 = reset_end_cycle;
    first_beat = sink_log.size();
    sink_mark = first_beat;
    // input 0 from cycle 1: START, RETIREs taken 1 .. d, 0.11 offered from d + 1 and waiting
    for (int k = 1; k <= int'(d); k++) offer(0, k, k == 1 ? RecStart : 4'd2, 0, t0 + 1);
    offer(0, 11, 4'd2, 0, t0 + 1);
    offer(0, 12, RecStart, 0, t0 + 1);
    offer(0, 13, RecStart, 0, t0 + 1);
    offer(0, 14, RecStart, 0, t0 + 1);
    offer(0, 15, 4'd2, 0, t0 + 1);
    // input 2 from cycle 3: taken 3 .. d + 2, 2.11 (with tlast) waiting from d + 3
    for (int k = 1; k <= int'(d); k++) offer(2, k, k == 1 ? RecStart : 4'd2, 0, t0 + 3);
    offer(2, 11, 4'd2, 1, t0 + 3);
    offer(2, 12, RecStart, 0, t0 + 3);
    offer(2, 13, RecStart, 1, t0 + 3);
    offer(2, 14, RecStart, 0, t0 + 3);
    offer(2, 15, 4'd2, 0, t0 + 3);
    // input 1: full, and 1.(d + 1) waiting until the drain (taken, not withdrawn); input 3: a
    // START and a RETIRE with tlast
    for (int k = 1; k <= int'(d) + 1; k++) offer(1, k, k == 1 ? RecStart : 4'd2, 0, t0 + 1);
    offer(3, 1, RecStart, 0, t0 + 1);
    offer(3, 2, 4'd2, 1, t0 + 1);
    // the withdrawals, in time order: 0.11 waits 1 cycle, reset 1 (new payload); 0.12 waits 3,
    // reset 2 (payload kept); 2.11 waits 4, reset 3 (kept); 0.13 waits 2, reset 3 (new); 2.12
    // waits 1, reset 1 (new); 2.13 waits 2, reset 2 (kept)
    monitor_reset_at(0, t0 + d + 2, 1, 0);
    monitor_reset_at(0, t0 + d + 6, 2, 1);
    monitor_reset_at(2, t0 + d + 7, 3, 1);
    monitor_reset_at(0, t0 + d + 10, 3, 0);
    monitor_reset_at(2, t0 + d + 11, 1, 0);
    monitor_reset_at(2, t0 + d + 14, 2, 1);
    // 0.14 waits from d + 13, 2.14 from d + 16; the funnel saw no reset: every session open,
    // nothing malformed, the run on 0 open with its opening SOURCE record in the output slice
    until_cycle(t0 + d + 20);
    if (!src_presenting[0] || src_data[0][63:32] != 14 || !src_presenting[2] ||
        src_data[2][63:32] != 2014)
      fail("monitor reset: the STARTs after the resets are not waiting");
    read_expect(RegStatus, 32'h8 | (32'hF << 8) | (32'hF << 16),
                "STATUS: run open on 0, sessions and queues of inputs 0 .. 3");
    for (int i = 0; i < 4; i++) begin
      read_expect(counter_addr(i, 0), (i == 3) ? 2 : 32'(d), "PASSED before the drain");
      read_expect(counter_addr(i, 1), 0, "DISCARDED before the drain");
      read_expect(counter_addr(i, 3), 0, "MALFORMED before the drain");
    end
    read_expect(RegErrSticky, 0, "ERR_STICKY before the drain");
    read_expect(RegIrqStatus, 0, "IRQ_STATUS before the drain");
    // STALLED counts the cycles each record waited, withdrawn ones included, and no reset cycle
    p = cycle + 2;
    read_at(p, counter_addr(0, 2), data);
    expect_value(data, 32'(p - t0 - d - 7), "STALLED_0 before the drain");
    p = cycle + 2;
    read_at(p, counter_addr(1, 2), data);
    expect_value(data, 32'(p - t0 - d - 1), "STALLED_1 before the drain");
    p = cycle + 2;
    read_at(p, counter_addr(2, 2), data);
    expect_value(data, 32'(p - t0 - d - 9), "STALLED_2 before the drain");
    read_expect(counter_addr(3, 2), 0, "STALLED_3 before the drain");
    // the drain from q: each run opens in round-robin order, its input's last record ends it
    // while another input waits; the STARTs after the resets follow their sessions' records;
    // the last run stays open and closes RUN_IDLE cycles after its last record
    bus_settle();
    q = cycle + 2;
    until_cycle(q);
    sink_ready = 1;
    exp = "S0";
    for (int k = 1; k <= int'(d); k++) exp = {exp, $sformatf(" 0.%0d", k)};
    exp = {exp, " 0.14 0.15L S1"};
    for (int k = 1; k <= int'(d) + 1; k++)
      exp = {exp, $sformatf(" 1.%0d%s", k, (k == int'(d) + 1) ? "L" : "")};
    exp = {exp, " S2"};
    for (int k = 1; k <= int'(d); k++) exp = {exp, $sformatf(" 2.%0d", k)};
    exp = {exp, " 2.14 2.15L S3 3.1 3.2 C3"};
    expect_beats("monitor reset: drain", exp);
    expect_quiet("monitor reset: drain", 10);
    expect_withdrawn_absent("monitor reset", first_beat, 6);
    // counters after the drain (q - t0 is the drain's first cycle)
    read_expect(RegStatus, 32'h3 | (32'hF << 8), "STATUS after the drain: sessions still open");
    for (int i = 0; i < 4; i++) begin
      read_expect(counter_addr(i, 0), (i == 3) ? 2 : (i == 1) ? 32'(d + 1) : 32'(d + 2),
                  "PASSED after the drain");
      read_expect(counter_addr(i, 1), 0, "DISCARDED after the drain");
      read_expect(counter_addr(i, 3), 0, "MALFORMED after the drain");
    end
    read_expect(counter_addr(0, 2), 32'(q - t0 - d - 6), "STALLED_0 after the drain");
    read_expect(counter_addr(1, 2), 32'(q - t0 + 3), "STALLED_1 after the drain");
    read_expect(counter_addr(2, 2), 32'(q - t0 + d - 3), "STALLED_2 after the drain");
    read_expect(counter_addr(3, 2), 0, "STALLED_3 after the drain");
    read_expect(RegErrSticky, 0, "ERR_STICKY after the drain");
    read_expect(RegIrqStatus, 0, "IRQ_STATUS after the drain");
    // ---- withdrawals as tready rises. No run open (the last was on 3), every FIFO empty,
    // sessions open on 0 .. 3. Counters cleared and m_axis_tready held low from p on: inputs 0
    // and 2 each take d records (tags 21 ..) in p .. p + d - 1, the run on 0 opens in p + 1 and
    // its SOURCE record fills the output slice, 0.30 and 2.30 wait from p + d (tready low).
    bus_settle();
    sink_ready = 0;
    write_resp(RegCtrl, 32'h100 | 32'(mask), 4'h3);
    sink_mark = sink_log.size();
    p = cycle + 2;
    for (int k = 1; k <= int'(d); k++) begin
      offer(0, 20 + k, 4'd2, 0, p);
      offer(2, 20 + k, 4'd2, 0, p);
    end
    offer(0, 30, 4'd2, 0, p);
    offer(0, 31, RecStart, 0, p);
    offer(0, 32, 4'd2, 1, p);
    offer(0, 33, RecStart, 0, p);
    offer(0, 34, 4'd2, 1, p);
    offer(2, 30, 4'd2, 0, p);
    offer(2, 31, RecStart, 0, p);
    // c: one beat out, 0.21 emitted and popped (input 2 queued but 0.21 neither last nor final):
    // input 0's tready rises in c + 1, the first cycle of its monitor's reset (1 cycle, payload
    // kept): 0.30, waiting c - p - d + 1 = 4 cycles, is withdrawn with room in the FIFO; the
    // START 0.31 after the reset is taken in c + 2 and fills the FIFO again; 0.32 (tlast) waits
    // from c + 3
    c = p + d + 3;
    sink_pulse(c);
    monitor_reset_at(0, c + 1, 1, 1);
    // c2: the same with 0.22 popped and 0.32 withdrawn after 4 cycles (reset 2 cycles, new
    // payload); the START 0.33 taken in c2 + 3, 0.34 (tlast) waits from c2 + 4
    c2 = c + 6;
    sink_pulse(c2);
    monitor_reset_at(0, c2 + 1, 2, 0);
    // w: a CTRL write disables input 2 while 2.30 waits (stalled p + d .. w); its tready rises
    // in w + 1, the first cycle of its monitor's reset (2 cycles, payload kept): 2.30 is neither
    // taken nor counted, the START 2.31 after the reset is taken in w + 3 and discarded
    w = c2 + 8;
    write_at(w, RegCtrl, 32'(mask & 8'hFB), 4'h1);
    monitor_reset_at(2, w + 1, 2, 1);
    until_cycle(w + 6);
    if (!src_presenting[0] || src_data[0][63:32] != 34 || src_presenting[2] || scr_q[2].size() != 0)
      fail("monitor reset as tready rises: 0.34 not waiting or 2.31 not taken");
    // input 2 disabled: its session cleared, its records still queued; the run on 0 open
    read_expect(RegStatus, 32'h8 | (32'hB << 8) | (32'h5 << 16),
                "STATUS: run open on 0, input 2 disabled, inputs 0 and 2 queued");
    for (int i = 0; i < N; i++) begin
      read_expect(counter_addr(i, 0), (i == 0) ? 32'(d + 2) : (i == 2) ? 32'(d) : 0,
                  "PASSED before the second drain: no withdrawn record taken");
      read_expect(counter_addr(i, 1), (i == 2) ? 1 : 0,
                  "DISCARDED before the second drain: 2.31 alone");
      read_expect(counter_addr(i, 3), 0, "MALFORMED before the second drain");
    end
    read_expect(counter_addr(2, 2), 32'(w - p - d + 1), "STALLED_2: 2.30 until the disable");
    r = cycle + 2;
    read_at(r, counter_addr(0, 2), data);
    expect_value(data, 32'(8 + r - c2 - 4), "STALLED_0: 0.30, 0.32 and 0.34 waiting");
    // the drain from q: 0.34 taken in q + 1 (0.23 popped in q); the run on 0 goes on while its
    // FIFO holds more than one record and ends at 0.34 (tlast, final, input 2 queued); the run
    // on 2 ends at its last queued record (final, disabled) with tlast
    bus_settle();
    q = cycle + 2;
    until_cycle(q);
    sink_ready = 1;
    exp = "S0";
    for (int k = 1; k <= int'(d); k++) exp = {exp, $sformatf(" 0.%0d", 20 + k)};
    exp = {exp, " 0.31 0.33 0.34L S2"};
    for (int k = 1; k <= int'(d); k++)
      exp = {exp, $sformatf(" 2.%0d%s", 20 + k, (k == int'(d)) ? "L" : "")};
    expect_beats("monitor reset as tready rises: drain", exp);
    expect_quiet("monitor reset as tready rises: drain", 10);
    // input 2 enabled again: its monitor's START is the first record of a new session; the run
    // closes RUN_IDLE cycles after it
    write_resp(RegCtrl, 32'(mask), 4'h1);
    offer(2, 32, RecStart, 0, cycle);
    expect_beats("re-enabled input after its monitor reset", "S2 2.32 C2");
    expect_quiet("re-enabled input after its monitor reset", 10);
    expect_withdrawn_absent("monitor reset as tready rises", first_beat, 9);
    $display("tb_funnel: %0d records withdrawn by a monitor reset, none on m_axis",
             withdrawn_data.size());
    read_expect(RegStatus, 32'h2 | (32'hF << 8), "STATUS after the second drain");
    for (int i = 0; i < N; i++) begin
      read_expect(counter_addr(i, 0), (i == 0) ? 32'(d + 3) : (i == 2) ? 32'(d + 1) : 0,
                  "PASSED after the second drain");
      read_expect(counter_addr(i, 1), (i == 2) ? 1 : 0, "DISCARDED after the second drain");
      read_expect(counter_addr(i, 2),
                  (i == 0) ? 32'(q - c2 + 5) : (i == 2) ? 32'(w - p - d + 1) : 0,
                  "STALLED after the second drain");
      read_expect(counter_addr(i, 3), 0, "MALFORMED after the second drain");
    end
    read_expect(RegErrSticky, 0, "ERR_STICKY after the second drain");
    read_expect(RegIrqStatus, 0, "IRQ_STATUS after the second drain");
  endtask

  // run_count saturation: a run of exactly HOLD = 65535 records, then a run of more than
  // 65536 records at HOLD 0 ended by a write of HOLD 65535.
  task automatic directed_long_run();
    longint p, at;
    int tid;
    scenario_reset();
    write_resp(RegHold, 32'hFFFF, 4'hF);
    scr_stream_next[0] = 1;
    scr_streaming[0]   = 1;
    wait_cycles(4);
    offer(1, 1, RecStart, 0, cycle);
    expect_runs("HOLD 65535", 0, 1, 65535);
    expect_beats("the waiting source", "S1 1.1L");
    write_resp(RegHold, 0, 4'hF);
    offer(1, 2, 4'd2, 0, cycle);
    wait_cycles(70000);
    for (int k = sink_mark; k < sink_log.size(); k++)
      if (sink_log[k].last) fail("HOLD 0: the long run ended");
    p = cycle + 4;
    write_at(p, RegHold, 32'hFFFF, 4'hF);
    next_tlast(at, tid);
    if (at != p + 2 || tid != 0)
      fail($sformatf(
           "HOLD 65535 after %0d records: tlast at cycle %0d on tid %0d, expected %0d on 0",
           sink_log.size(),
           at,
           tid,
           p + 2
           ));
    expect_beats("the waiting source after the long run", "S1 1.2L");
    scr_streaming[0] = 0;
    sources_idle();
    wait_cycles(10);
    sink_mark = sink_log.size();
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
    pair_ops = $test$plusargs("pair_ops");
    hold_wide = $test$plusargs("hold_wide");
    if (!$value$plusargs("src_stall=%d", src_stall)) src_stall = 0;
    // the directed tests script the sources, the sink and the bus timing from the start
    scripted = test_name == "directed" || test_name == "long_run" || test_name == "monitor_reset";
    if (scripted) begin
      bus_exact   = 1;
      tready_mode = 4;
      sink_ready  = 1;
    end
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
      "directed": begin
        directed_framing();
        directed_malformed();
        directed_disable();
        if (N > 1) directed_hold();
        else directed_single();
        directed_races();
        directed_idle();
        directed_reset();
      end
      "long_run": begin
        if (N < 2) fail("long_run needs two sources");
        directed_long_run();
      end
      "monitor_reset": begin
        if (N < 4) fail("monitor_reset needs four sources");
        directed_monitor_reset();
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
    $display("tb_funnel: %0d paired write and read accesses, %0d cycles of a SOURCE beat stalled",
             pairs_done, source_stall_cycles);
    $display("tb_funnel: %0d directed idle closes, %0d input records of type 8 on m_axis",
             n_idle_closes, type8_records);
    if (test_name == "directed" && n_idle_closes < 7) fail("the idle close cases were not all run");
    if (pair_ops && pairs_done == 0) fail("no paired access was made");
    if (src_stall > 0 && source_stall_cycles == 0) fail("no SOURCE beat was stalled");
    if (sink_beats == 0) fail("no beat came out");
    if (reset_ops && held_in_reset == 0) fail("no record was offered in a reset cycle");
    $display("TEST PASSED");
    $finish;
  end

endmodule
