// Top-level test of apron_jtag: a bit-banged debugger at random TCK-to-clk ratios and phases, a
// real register block (apron_watch) behind the AXI4-Lite master with an error slave and random
// or held responses, a core that answers halt and resume after random latencies, and trig_in
// from the test. A reference written from the specification follows every TCK edge (IR, every
// DR capture and update, the CONTROL, BUS and RUNCTL views) and every clk cycle (the run
// control, the master's pins); where the specification gives a window (the crossings), a capture
// must be one of the values the window allows.
module tb_jtag;
  import jtag_tb_pkg::*;
  import jtag_tb_driver_pkg::*;
  import jtag_ref_pkg::*;

  parameter int ADDR_W = 32;
  parameter int NUM_TRIG = 4;
  parameter bit [31:0] IDCODE = 32'h10A70001;

  localparam int ClkHalf = 12_500;  // ps: clk at 40 MHz
  localparam int BusLength = BusHeaderLength + ADDR_W;
  localparam bit [31:0] WatchId = 32'h4150_5457;
  localparam bit [31:0] WatchVersion = 32'h0001_0100;
  localparam bit [31:0] WatchParam = 32'h0000_0088;  // XLEN 32, NUM_CMP 4, INFLIGHT_MAX 4
  localparam bit [31:0] ErrorSlaveData = 32'hDEAD_BEEF;

  // ------------------------------------------------------------------ clocks and pins
  logic clk = 1'b0;
  // clk_stop holds clk low from its next falling edge (the link then waits for it), on the same
  // grid of half periods
  bit   clk_stop = 1'b0;
  always #(ClkHalf) if (!clk_stop || clk) clk = ~clk;
  logic rst_n = 1'b0;

  jtag_tb_if pins ();
  wire tdo;
  wire tdo_en;
  assign pins.tdo = tdo;
  assign pins.tdo_en = tdo_en;

  wire m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready;
  wire [ADDR_W-1:0] m_awaddr, m_araddr;
  wire [2:0] m_awprot, m_arprot;
  wire [31:0] m_wdata;
  wire [ 3:0] m_wstrb;
  logic m_awready, m_wready, m_bvalid, m_arready, m_rvalid;
  logic [1:0] m_bresp, m_rresp;
  logic [31:0] m_rdata;
  wire halt_req, resume_req;
  wire core_halted, core_fire, core_kill;
  logic [NUM_TRIG-1:0] trig_in = '0;

  apron_jtag #(
      .ADDR_W  (ADDR_W),
      .NUM_TRIG(NUM_TRIG),
      .IDCODE  (IDCODE)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tck           (pins.tck),
      .trst_n        (pins.trst_n),
      .tms           (pins.tms),
      .tdi           (pins.tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .m_axil_awvalid(m_awvalid),
      .m_axil_awready(m_awready),
      .m_axil_awaddr (m_awaddr),
      .m_axil_awprot (m_awprot),
      .m_axil_wvalid (m_wvalid),
      .m_axil_wready (m_wready),
      .m_axil_wdata  (m_wdata),
      .m_axil_wstrb  (m_wstrb),
      .m_axil_bvalid (m_bvalid),
      .m_axil_bready (m_bready),
      .m_axil_bresp  (m_bresp),
      .m_axil_arvalid(m_arvalid),
      .m_axil_arready(m_arready),
      .m_axil_araddr (m_araddr),
      .m_axil_arprot (m_arprot),
      .m_axil_rvalid (m_rvalid),
      .m_axil_rready (m_rready),
      .m_axil_rdata  (m_rdata),
      .m_axil_rresp  (m_rresp),
      .halt_req      (halt_req),
      .resume_req    (resume_req),
      .halted        (core_halted),
      .tap_exec_fire (core_fire),
      .tap_exec_kill (core_kill),
      .trig_in       (trig_in)
  );

  // ------------------------------------------------------------------ the core
  int unsigned core_seed = 1, halt_lat_max = 6, resume_lat_max = 6, fire_percent = 50;
  int unsigned kill_percent = 10;
  jtag_tb_core u_core (
      .clk           (clk),
      .halt_req      (halt_req),
      .resume_req    (resume_req),
      .halted        (core_halted),
      .exec_fire     (core_fire),
      .exec_kill     (core_kill),
      .seed          (core_seed),
      .halt_lat_max  (halt_lat_max),
      .resume_lat_max(resume_lat_max),
      .fire_percent  (fire_percent),
      .kill_percent  (kill_percent)
  );

  // ------------------------------------------------------------------ the bus: watch unit and error slave
  // Addresses below 0x1000 go to apron_watch, all others to an error slave answering DECERR.
  // Every handshake can be delayed by a random number of cycles; `bus_hold` holds the responses.
  logic w_awvalid, w_awready, w_wvalid, w_wready, w_bvalid, w_bready, w_arvalid, w_arready;
  logic w_rvalid, w_rready;
  logic [1:0] w_bresp, w_rresp;
  logic [31:0] w_rdata;
  logic [ 3:0] watch_trig_pulse;
  logic watch_trig_out, watch_irq;

  apron_watch #(
      .XLEN        (32),
      .NUM_CMP     (4),
      .INFLIGHT_MAX(4),
      .EXT_TIMEBASE(0)
  ) u_watch (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (1'b0),
      .tap_fetch_pc     (32'h0),
      .tap_decode_fire  (1'b0),
      .tap_decode_pc    (32'h0),
      .tap_exec_fire    (1'b0),
      .tap_exec_kill    (1'b0),
      .tap_exec_redirect(1'b0),
      .tap_exec_target  (32'h0),
      .tap_wb_en        (1'b0),
      .tap_wb_rd        (5'h0),
      .tap_wb_data      (32'h0),
      .tap_dmem_valid   (1'b0),
      .tap_dmem_write   (1'b0),
      .tap_pipe_empty   (1'b1),
      .ts_value         (64'h0),
      .s_axil_awvalid   (w_awvalid),
      .s_axil_awready   (w_awready),
      .s_axil_awaddr    (m_awaddr[11:0]),
      .s_axil_awprot    (m_awprot),
      .s_axil_wvalid    (w_wvalid),
      .s_axil_wready    (w_wready),
      .s_axil_wdata     (m_wdata),
      .s_axil_wstrb     (m_wstrb),
      .s_axil_bvalid    (w_bvalid),
      .s_axil_bready    (w_bready),
      .s_axil_bresp     (w_bresp),
      .s_axil_arvalid   (w_arvalid),
      .s_axil_arready   (w_arready),
      .s_axil_araddr    (m_araddr[11:0]),
      .s_axil_arprot    (m_arprot),
      .s_axil_rvalid    (w_rvalid),
      .s_axil_rready    (w_rready),
      .s_axil_rdata     (w_rdata),
      .s_axil_rresp     (w_rresp),
      .trig_pulse       (watch_trig_pulse),
      .trig_out         (watch_trig_out),
      .irq              (watch_irq)
  );

  xorshift bus_rng;
  int unsigned bus_delay_max = 3;
  bit bus_hold = 1'b0;
  // per channel: cycles still to wait before the handshake is let through
  int aw_wait = -1, w_wait = -1, ar_wait = -1, b_wait = -1, r_wait = -1;
  bit wr_to_watch, rd_to_watch;
  bit wr_routed = 1'b0, rd_routed = 1'b0;
  // error slave state
  bit err_aw_done = 1'b0, err_w_done = 1'b0, err_bvalid = 1'b0, err_rvalid = 1'b0;

  function automatic bit is_watch(logic [ADDR_W-1:0] addr);
    return addr < ADDR_W'(32'h1000);
  endfunction

  wire aw_open = (aw_wait == 0), w_open = (w_wait == 0), ar_open = (ar_wait == 0);
  wire b_open = (b_wait == 0) && !bus_hold, r_open = (r_wait == 0) && !bus_hold;
  wire wr_watch_now = wr_routed ? wr_to_watch : is_watch(m_awaddr);
  wire rd_watch_now = rd_routed ? rd_to_watch : is_watch(m_araddr);

  always_comb begin
    w_awvalid = m_awvalid && aw_open && wr_watch_now;
    w_wvalid  = m_wvalid && w_open && wr_watch_now && (wr_routed || m_awvalid);
    w_arvalid = m_arvalid && ar_open && rd_watch_now;
    m_awready = aw_open && (wr_watch_now ? w_awready : !err_aw_done);
    m_wready  = w_open && (wr_routed || m_awvalid) && (wr_watch_now ? w_wready : !err_w_done);
    m_arready = ar_open && (rd_watch_now ? w_arready : !err_rvalid);
    w_bready  = m_bready && b_open && wr_watch_now;
    w_rready  = m_rready && r_open && rd_watch_now;
    m_bvalid  = b_open && (wr_watch_now ? w_bvalid : err_bvalid);
    m_bresp   = wr_watch_now ? w_bresp : RespDecerr;
    m_rvalid  = r_open && (rd_watch_now ? w_rvalid : err_rvalid);
    m_rresp   = rd_watch_now ? w_rresp : RespDecerr;
    m_rdata   = rd_watch_now ? w_rdata : ErrorSlaveData;
  end

  // The hold changes at a falling clk edge, before the reference samples the cycle, so that the
  // bench and the design see the same handshakes.
  task automatic set_hold(bit value);
    @(negedge clk);
    bus_hold = value;
  endtask

  function automatic int draw_delay();
    return bus_rng.chance(50) ? 0 : int'(bus_rng.range(0, bus_delay_max));
  endfunction

  // A channel's wait starts when its valid is first seen and counts down to 0 (open), which
  // it stays at until the handshake.
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= -1;
      w_wait <= -1;
      ar_wait <= -1;
      b_wait <= -1;
      r_wait <= -1;
      wr_routed <= 1'b0;
      rd_routed <= 1'b0;
      err_aw_done <= 1'b0;
      err_w_done <= 1'b0;
      err_bvalid <= 1'b0;
      err_rvalid <= 1'b0;
    end else begin
      if (m_awvalid && m_awready) aw_wait <= -1;
      else if (m_awvalid && aw_wait < 0) aw_wait <= draw_delay();
      else if (aw_wait > 0) aw_wait <= aw_wait - 1;
      if (m_wvalid && m_wready) w_wait <= -1;
      else if (m_wvalid && w_wait < 0) w_wait <= draw_delay();
      else if (w_wait > 0) w_wait <= w_wait - 1;
      if (m_arvalid && m_arready) ar_wait <= -1;
      else if (m_arvalid && ar_wait < 0) ar_wait <= draw_delay();
      else if (ar_wait > 0) ar_wait <= ar_wait - 1;
      if (m_bvalid && m_bready) b_wait <= -1;
      else if ((wr_watch_now ? w_bvalid : err_bvalid) && b_wait < 0) b_wait <= draw_delay();
      else if (b_wait > 0) b_wait <= b_wait - 1;
      if (m_rvalid && m_rready) r_wait <= -1;
      else if ((rd_watch_now ? w_rvalid : err_rvalid) && r_wait < 0) r_wait <= draw_delay();
      else if (r_wait > 0) r_wait <= r_wait - 1;
      // routing holds from the first address cycle to the response
      if (m_awvalid && !wr_routed) begin
        wr_routed   <= 1'b1;
        wr_to_watch <= is_watch(m_awaddr);
      end
      if (m_bvalid && m_bready) wr_routed <= 1'b0;
      if (m_arvalid && !rd_routed) begin
        rd_routed   <= 1'b1;
        rd_to_watch <= is_watch(m_araddr);
      end
      if (m_rvalid && m_rready) rd_routed <= 1'b0;
      // error slave: takes AW and W, then answers; takes AR, then answers
      if (!wr_watch_now) begin
        if (m_awvalid && m_awready) err_aw_done <= 1'b1;
        if (m_wvalid && m_wready) err_w_done <= 1'b1;
        if (err_aw_done && err_w_done && !err_bvalid) err_bvalid <= 1'b1;
        if (m_bvalid && m_bready) begin
          err_bvalid  <= 1'b0;
          err_aw_done <= 1'b0;
          err_w_done  <= 1'b0;
        end
      end
      if (!rd_watch_now) begin
        if (m_arvalid && m_arready) err_rvalid <= 1'b1;
        if (m_rvalid && m_rready) err_rvalid <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------ the watch unit's registers
  // The subset the tests use, from the watch unit's specification, "Register map".
  bit [3:0] watch_cmp_enable, watch_slot_enable;
  bit [1:0] watch_irq_enable;
  bit [31:0] watch_cmp_a[4], watch_cmp_b[4];
  bit [15:0] watch_slot_window[4];

  function automatic void watch_reset();
    watch_cmp_enable  = '0;
    watch_slot_enable = '0;
    watch_irq_enable  = '0;
    foreach (watch_cmp_a[index]) begin
      watch_cmp_a[index] = '0;
      watch_cmp_b[index] = '0;
      watch_slot_window[index] = '0;
    end
  endfunction

  // {mapped in this model, read-only}: the test only reads and writes addresses it models, and
  // the unmapped and read-only ones it names.
  function automatic bit [33:0] watch_read(bit [ADDR_W-1:0] addr);  // {resp, data}
    bit [11:0] offset;
    if (!is_watch(addr)) return {RespDecerr, 32'h0};
    offset = {addr[11:2], 2'b00};
    case (offset)
      12'h000: return {RespOkay, WatchId};
      12'h004: return {RespOkay, WatchVersion};
      12'h008: return {RespOkay, WatchParam};
      12'h014: return {RespOkay, 28'h0, watch_cmp_enable};
      12'h018: return {RespOkay, 28'h0, watch_slot_enable};
      12'h020: return {RespOkay, 30'h0, watch_irq_enable};
      12'h104, 12'h124, 12'h144, 12'h164: return {RespOkay, watch_cmp_a[offset[6:5]]};
      12'h10C, 12'h12C, 12'h14C, 12'h16C: return {RespOkay, watch_cmp_b[offset[6:5]]};
      12'h204, 12'h214, 12'h224, 12'h234: return {RespOkay, 16'h0, watch_slot_window[offset[5:4]]};
      default: return {RespSlverr, 32'h0};
    endcase
  endfunction

  function automatic bit [1:0] watch_write(bit [ADDR_W-1:0] addr, bit [31:0] data);
    bit [11:0] offset;
    if (!is_watch(addr)) return RespDecerr;
    offset = {addr[11:2], 2'b00};
    case (offset)
      12'h014: watch_cmp_enable = data[3:0];
      12'h018: watch_slot_enable = data[3:0];
      12'h020: watch_irq_enable = data[1:0];
      12'h104, 12'h124, 12'h144, 12'h164: begin
        if (watch_cmp_enable[offset[6:5]]) return RespSlverr;
        watch_cmp_a[offset[6:5]] = data;
      end
      12'h10C, 12'h12C, 12'h14C, 12'h16C: begin
        if (watch_cmp_enable[offset[6:5]]) return RespSlverr;
        watch_cmp_b[offset[6:5]] = data;
      end
      12'h204, 12'h214, 12'h224, 12'h234: begin
        if (watch_slot_enable[offset[5:4]]) return RespSlverr;
        watch_slot_window[offset[5:4]] = data[15:0];
      end
      default: return RespSlverr;  // read-only and unmapped
    endcase
    return RespOkay;
  endfunction

  // ------------------------------------------------------------------ shared bookkeeping
  jtag_driver drv;
  xorshift rng;
  int errors = 0;
  string test_name;
  bit debug = $test$plusargs("debug");
  int max_print = 40;
  bit no_busy = $test$plusargs("no_busy");  // leaves the held-response case out of random runs

  function automatic void fail(string what);
    errors++;
    if (errors <= max_print) $display("ERROR %0t: %s", $time, what);
  endfunction

  // every rising edge of each clock, by index
  time tck_times[$];
  time clk_times[$];
  // the number of rising edges of a clock at or before a time
  function automatic longint edges_until(ref time times[$], input time at);
    int low = 0, high = times.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (times[middle] <= at) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // ------------------------------------------------------------------ tck-side reference
  typedef struct {
    bit [1:0] op;
    bit [ADDR_W-1:0] addr;
    bit [31:0] data;
    time update_time;
    bit optional;  // a link reset came before the request was presented
    bit maybe;  // sent inside a refusal window: started only if it shows on the bus
    longint update_index;
  } access_t;

  typedef struct {
    command_t command;
    time update_time;
    bit optional;
    bit maybe;  // sent inside a refusal window: presented only if the pins show it
    longint update_index;
  } pending_command_t;

  tap_state_e ref_state = TLR;
  bit ref_known = 1'b0;
  bit [4:0] ref_ir = IrIdcode, ref_ir_shift = IrCapture;
  // the CONTROL bits
  bit ref_busy_sticky = 1'b0, ref_bus_err_sticky = 1'b0, ref_link_reset = 1'b1;
  // the BUS view
  bit ref_bus_done = 1'b0, ref_bus_error = 1'b0, ref_bus_busy = 1'b0;
  bit [1:0] ref_bus_resp = 2'b00;
  bit [31:0] ref_bus_data = '0;
  bit [ADDR_W-1:0] ref_bus_addr = '0;
  // the outstanding access's response once known: the tck edge count at its departure
  bit resp_known = 1'b0;
  longint resp_tck_index;
  bit [1:0] resp_value;
  bit [31:0] resp_data;
  bit access_outstanding_tck = 1'b0;  // the BUS view has an access whose response counts
  bit read_pending = 1'b0;
  bit busy_clear_pending = 1'b0;  // a clk-side reset clears BUSY within the link window
  // A clk-side reset after the response left the clk side and before it surely arrived: the
  // access is either cut or completed with that response, whichever the next BUS capture shows.
  bit race_pending = 1'b0;
  bit [1:0] race_resp;
  bit [31:0] race_data;
  // link windows: up to these tck edge counts the link may still be down, and the status view
  // may still be invalid
  longint link_settle_index = 0, status_settle_index = 0;
  // The first status snapshot reaches RUNCTL captures within 10 tck periods after the tck side
  // leaves the link reset ("Resets"), plus three edges of margin.
  localparam int StatusSettleEdges = 10 + 3;
  // status view: entries of the clk-side history already shown (snapshots arrive in order)
  int status_floor = 0;
  bit status_valid_seen = 1'b0;
  // the snapshots shown before the last clk-side reset, which captures may still show until the
  // tck side's link reset clears the view, and the first reset edge of that reset
  int status_old_floor = 0, status_old_end = 0;
  time status_cut_time = 0;
  // scan in progress
  bit [MaxScan-1:0] scan_in_bits, scan_out_bits;
  int scan_count;
  bit [4:0] scan_ir;
  longint capture_index;
  time capture_time;
  // the last captures, for the directed tests
  bit [MaxScan-1:0] last_capture;
  int last_capture_length;
  status_t last_status;
  bit last_status_valid;
  int n_scans = 0, n_ir_scans = 0, n_pause_scans = 0;
  int n_ir_code[32];
  int n_bus_busy_capture = 0, n_bus_not_started = 0, n_runctl_dropped = 0;
  int n_bus_unmatched = 0, n_runctl_unmatched = 0;
  bit in_pause_since_capture;
  bit capture_probe_busy;  // the design's BUSY at the capture edge

  // queues between the domains
  access_t access_queue[$];
  pending_command_t command_queue[$];

  function automatic int dr_length(bit [4:0] ir);
    case (ir)
      IrIdcode: return IdcodeLength;
      IrControl: return ControlLength;
      IrBus: return BusLength;
      IrRunctl: return RunctlLength;
      default: return 1;
    endcase
  endfunction

  function automatic bit link_sure_up(longint index);
    return rst_n && index > link_settle_index;
  endfunction

  function automatic bit [MaxScan-1:0] bus_capture(bit done, bit error, bit busy, bit [1:0] resp,
                                                   bit [31:0] data, bit [ADDR_W-1:0] addr);
    bit [MaxScan-1:0] bits = '0;
    bits[0] = done;
    bits[1] = error;
    bits[2] = busy;
    bits[4:3] = resp;
    bits[36:5] = data;
    bits[BusHeaderLength+:ADDR_W] = addr;
    return bits;
  endfunction

  // What a scan of `count` bits returns from a register of `length` bits that captured `value`,
  // and what the register holds after it.
  function automatic bit [MaxScan-1:0] scan_out_of(bit [MaxScan-1:0] value, int length,
                                                   bit [MaxScan-1:0] data_in, int count);
    bit [MaxScan-1:0] bits = '0;
    for (int index = 0; index < count; index++)
    bits[index] = (index < length) ? value[index] : data_in[index-length];
    return bits;
  endfunction
  function automatic bit [MaxScan-1:0] register_after(bit [MaxScan-1:0] value, int length,
                                                      bit [MaxScan-1:0] data_in, int count);
    bit [MaxScan-1:0] bits = '0;
    for (int index = 0; index < length; index++)
    bits[index] = (index + count < length) ? value[index+count] : data_in[index+count-length];
    return bits;
  endfunction
  function automatic bit [MaxScan-1:0] low_bits(bit [MaxScan-1:0] value, int count);
    bit [MaxScan-1:0] mask = '0;
    for (int index = 0; index < count; index++) mask[index] = 1'b1;
    return value & mask;
  endfunction

  // ---- refusal windows ("Handshake timing" and "Resets", handshakes after a link reset)
  // A BUS or RUNCTL update is judged refused, accepted, or either (inside a window the
  // specification gives as a range); an update that may go either way is resolved by what the
  // clk side shows (the access on the bus, the command on halt_req / resume_req), and BUSY_STICKY
  // must follow. The windows are timed from two edges the specification names: the tck side
  // leaving the link reset (LINK_UP) and BUSY falling; the reference takes those edges from the
  // design's link reset and BUSY, each sampled before every rising tck edge and checked against
  // the specification's bounds where it gives them.
  localparam int GateRefuse = 0;
  localparam int GateMaybe = 1;
  localparam int GateAccept = 2;
  localparam int SpecTckPeriod = 8 * ClkHalf;  // TCK at most clk / 4
  localparam int FastTckGuard = 20;  // edges: no window modelled at a faster TCK
  bit probe_link_reset = 1'b1, probe_busy = 1'b0, probe_busy_prev = 1'b0;
  longint link_out_edges = 0;  // edges in a row, this one included, out of the link reset
  longint link_left_index = -1;  // the edge after which the tck side left the link reset
  bit clk_left_first = 1'b0;
  time lr_clk_fall_time = 0, last_link_reset_time = 0, last_clk_reset_time = 0;
  longint last_busy_fall = -1;  // the edge at which BUSY fell
  longint resp_departure_index = -1, completion_resp_index = -1;
  bit completion_valid = 1'b0;
  // the last accepted send of each tck-side source, and whether a link reset came since
  longint last_start_index = -1, last_command_index = -1;
  bit start_link_reset = 1'b1, command_link_reset = 1'b1;
  bit bus_maybe_pending = 1'b0, runctl_maybe_pending = 1'b0;
  access_t bus_maybe_access;
  time window_resolve_time = 0;
  // the last update's judgement and outcome, for the window tests
  int last_gate = GateAccept;
  bit last_refused = 1'b0;
  int n_gate[2][3];  // [BUS, RUNCTL][refuse, maybe, accept]
  int n_maybe_refused[2], n_maybe_accepted[2];

  always @(negedge u_dut.lr_clk) lr_clk_fall_time = $time;

  // All periods of TCK from edge `from_index` to the present one are within the specification's
  // clk / 4.
  function automatic bit tck_slow_since(longint from_index);
    for (longint index = (from_index < 1) ? 1 : from_index; index < tck_times.size(); index++) begin
      if (tck_times[index] - tck_times[index-1] < SpecTckPeriod) return 1'b0;
    end
    return 1'b1;
  endfunction

  // "Handshakes after a link reset": a send is accepted from the third tck edge after the tck
  // side leaves the link reset when the clk side has left before it, from the fifth at the
  // latest; an update before that is refused (and with the link down, at all).
  function automatic int link_gate(longint index);
    if (probe_link_reset) return GateRefuse;
    if (!rst_n || last_clk_reset_time > last_link_reset_time) begin
      fail("test error: an update after a clk-side reset and before the tck side's link reset");
      return GateRefuse;
    end
    if (link_out_edges >= FastTckGuard) return GateAccept;
    if (!tck_slow_since(link_left_index)) begin
      fail("test error: an update near the link coming up at TCK faster than clk / 4");
      return GateAccept;
    end
    if (link_out_edges <= 2) return GateRefuse;
    if (link_out_edges <= 4) return clk_left_first ? GateAccept : GateMaybe;
    return GateAccept;
  endfunction

  // "Handshake timing": the next send of a source can happen from the sixth tck edge after the
  // previous one at the earliest (each phase three or four edges of the clock that sees it), and
  // is accepted within 10 tck periods at TCK at most clk / 4.
  function automatic int handshake_gate(longint index, longint previous, bit reset_since,
                                        output bit slow);
    longint since = index - previous;
    slow = 1'b1;
    if (previous < 0 || reset_since) return GateAccept;
    if (since <= 5) return GateRefuse;
    slow = tck_slow_since(previous);
    if (slow) return (since >= 10) ? GateAccept : GateMaybe;
    // faster than the specification's clk / 4: the tests keep sends further apart
    return (since >= FastTckGuard) ? GateAccept : GateMaybe;
  endfunction

  // The BUS start at edge `index`: BUSY before the edge, the request handshake, and the window
  // after BUSY falls (with a slave that answers at once, a start up to 5 tck edges after it can
  // find the request handshake still returning to zero).
  function automatic int bus_busy_gate(longint index);
    int handshake;
    bit slow;
    if (access_outstanding_tck) begin
      if (resp_known && index - resp_tck_index >= 5 && !probe_busy) begin
        // BUSY fell at the fourth edge after the response left: settle it now
        resp_tck_index = index - 6;
        settle_bus(index);
      end else begin
        if (!probe_busy) fail("BUSY fell before the fourth tck edge after the response left");
        return GateRefuse;
      end
    end
    if (ref_bus_busy) return GateRefuse;
    handshake = handshake_gate(index, last_start_index, start_link_reset, slow);
    if (handshake == GateRefuse) return GateRefuse;
    if (completion_valid && !start_link_reset) begin
      if (last_busy_fall != completion_resp_index + 4 && last_busy_fall != completion_resp_index + 5)
        fail($sformatf(
             "BUSY fell at tck edge %0d, the response left after edge %0d: expected the fourth or fifth edge after it",
             last_busy_fall,
             completion_resp_index
             ));
      // accepted from 10 periods after the previous send at TCK at most clk / 4
      if (index - last_busy_fall <= 5 && !(slow && handshake == GateAccept)) return GateMaybe;
    end
    return GateAccept;
  endfunction

  function automatic int runctl_gate(longint index);
    int gate = link_gate(index);
    int handshake;
    bit slow;
    if (gate == GateRefuse) return gate;
    handshake = handshake_gate(index, last_command_index, command_link_reset, slow);
    if (!slow && index - last_command_index < FastTckGuard)
      fail("test error: a RUNCTL update near the previous command at TCK faster than clk / 4");
    return (handshake < gate) ? handshake : gate;
  endfunction

  function automatic void bus_start_apply(access_t access);
    ref_bus_busy = 1'b1;
    ref_bus_done = 1'b0;
    ref_bus_resp = '0;
    ref_bus_error = 1'b0;
    ref_bus_addr = access.addr;
    ref_bus_data = (access.op == OpWrite) ? access.data : 32'h0;
    read_pending = (access.op == OpRead);
    access_outstanding_tck = 1'b1;
    resp_known = 1'b0;
    last_start_index = access.update_index;
    start_link_reset = 1'b0;
    completion_valid = 1'b0;
  endfunction

  // An update inside a window resolved by the clk side
  function automatic void resolve_bus(bit accepted, access_t access);
    bus_maybe_pending = 1'b0;
    window_resolve_time = $time;
    last_refused = !accepted;
    if (accepted) begin
      n_maybe_accepted[0]++;
      bus_start_apply(access);
    end else begin
      n_maybe_refused[0]++;
      ref_busy_sticky = 1'b1;
      n_bus_not_started++;
    end
  endfunction

  function automatic void resolve_runctl(bit accepted, longint index);
    runctl_maybe_pending = 1'b0;
    window_resolve_time = $time;
    last_refused = !accepted;
    if (accepted) begin
      n_maybe_accepted[1]++;
      last_command_index = index;
      command_link_reset = 1'b0;
    end else begin
      n_maybe_refused[1]++;
      ref_busy_sticky = 1'b1;
      n_runctl_dropped++;
    end
  endfunction

  // The probes, before each rising tck edge (edge `index`)
  function automatic void sample_probes(longint index);
    probe_link_reset = u_dut.lr_tck;
    probe_busy = u_dut.u_dr.outstanding_reg;
    if (probe_busy_prev && !probe_busy) last_busy_fall = index - 1;
    probe_busy_prev = probe_busy;
    if (probe_link_reset) begin
      link_out_edges = 0;
      last_link_reset_time = $time;
      start_link_reset = 1'b1;
      command_link_reset = 1'b1;
    end else begin
      if (link_out_edges == 0 && index >= 2) begin
        link_left_index = index - 1;
        clk_left_first  = !u_dut.lr_clk && lr_clk_fall_time < tck_times[index-2];
      end
      link_out_edges++;
    end
  endfunction

  // tck-domain reset at an edge (trst_n low or Test-Logic-Reset)
  function automatic void tck_reset(longint index);
    ref_ir = IrIdcode;
    ref_busy_sticky = 1'b0;
    ref_bus_err_sticky = 1'b0;
    ref_link_reset = 1'b1;
    ref_bus_done = 1'b0;
    ref_bus_error = 1'b0;
    ref_bus_busy = 1'b0;
    ref_bus_resp = '0;
    ref_bus_data = '0;
    ref_bus_addr = '0;
    access_outstanding_tck = 1'b0;
    resp_known = 1'b0;
    busy_clear_pending = 1'b0;
    race_pending = 1'b0;
    status_old_end = status_old_floor;
    link_settle_index = index + 17;
    status_settle_index = index + 17 + StatusSettleEdges;
    status_valid_seen = 1'b0;
    foreach (access_queue[entry]) access_queue[entry].optional = 1'b1;
    foreach (command_queue[entry]) command_queue[entry].optional = 1'b1;
  endfunction

  // A completion applies once it has surely reached the tck side before the edge `index`
  // (the fourth or fifth tck edge after the response left).
  function automatic void settle_bus(longint index);
    if (access_outstanding_tck && resp_known && index - resp_tck_index >= 6) begin
      ref_bus_busy  = 1'b0;
      ref_bus_done  = 1'b1;
      ref_bus_resp  = resp_value;
      ref_bus_error = resp_value[1];
      // a read takes its data (0 on an error); a write keeps its write data
      if (read_pending) ref_bus_data = resp_value[1] ? 32'h0 : resp_data;
      if (resp_value[1]) ref_bus_err_sticky = 1'b1;
      access_outstanding_tck = 1'b0;
      resp_known = 1'b0;
      completion_valid = 1'b1;
      completion_resp_index = resp_departure_index;
    end
    if (busy_clear_pending && index > link_settle_index) begin
      ref_bus_busy = 1'b0;
      busy_clear_pending = 1'b0;
    end
  endfunction
  // The BUS captures the window allows at edge `index`.
  function automatic void bus_candidates(longint index, output bit [MaxScan-1:0] first,
                                         output bit [MaxScan-1:0] second, output bit two,
                                         output bit [MaxScan-1:0] raced, output bit three);
    settle_bus(index);
    three = race_pending;
    raced = bus_capture(1'b1, race_resp[1], 1'b0, race_resp, race_data, ref_bus_addr);
    first = bus_capture(ref_bus_done, ref_bus_error, ref_bus_busy, ref_bus_resp, ref_bus_data,
                        ref_bus_addr);
    second = first;
    two = 1'b0;
    if (access_outstanding_tck && resp_known && index - resp_tck_index == 5) begin
      second = bus_capture(
          1'b1,
          resp_value[1],
          1'b0,
          resp_value,
          read_pending ? (resp_value[1] ? 32'h0 : resp_data) : ref_bus_data,
          ref_bus_addr
      );
      two = 1'b1;
    end else if (busy_clear_pending) begin
      second =
          bus_capture(ref_bus_done, ref_bus_error, 1'b0, ref_bus_resp, ref_bus_data, ref_bus_addr);
      two = 1'b1;
    end
  endfunction

  // The CONTROL capture at edge `index` and the bits the window leaves open.
  function automatic void control_capture(longint index, output bit [31:0] value,
                                          output bit [31:0] open_bits);
    settle_bus(index);
    value = '0;
    value[7:0] = 8'h01;
    value[15:8] = 8'(ADDR_W);
    value[19:16] = 4'(NUM_TRIG);
    value[CtlBusy] = ref_busy_sticky;
    value[CtlBusErr] = ref_bus_err_sticky;
    value[CtlLinkReset] = ref_link_reset;
    value[CtlLinkUp] = link_sure_up(index);
    open_bits = '0;
    if (!link_sure_up(index)) begin
      open_bits[CtlLinkUp] = 1'b1;
      open_bits[CtlLinkReset] = !ref_link_reset;
    end
    if (access_outstanding_tck && resp_known && resp_value[1] && index - resp_tck_index == 5)
      open_bits[CtlBusErr] = !ref_bus_err_sticky;
    if (race_pending && race_resp[1]) open_bits[CtlBusErr] = !ref_bus_err_sticky;
  endfunction

  // ------------------------------------------------------------------ clk-side history
  typedef struct {
    status_t status;
    time start;
  } status_entry_t;
  status_entry_t status_history[$];
  bit force_push = 1'b0;
  int
      n_trig_cycles = 0,
      n_unmasked_run_cycles = 0;  // the first cycle after a reset starts a new entry

  // Does the RUNCTL capture at edge `index` (time `at`) match a snapshot the window allows?
  // A change of the run-control state appears in captures within 16 tck periods ("Handshake
  // timing"), counted as tck edges, plus two edges of margin.
  localparam int StatusWindowEdges = 16 + 2;
  function automatic bit runctl_match(bit [MaxScan-1:0] captured, longint index, time at,
                                      output status_t matched, output bit valid);
    time oldest = (index >= StatusWindowEdges) ? tck_times[index-StatusWindowEdges] : 0;
    longint capture_edges, cut_edges;
    valid   = captured[3];
    matched = '0;
    if (!valid) begin
      // no snapshot since the link came out of reset: every field reads 0
      if (captured != '0) return 1'b0;
      return !status_valid_seen && (index <= status_settle_index || !link_sure_up(index));
    end
    for (int entry = status_floor; entry < status_history.size(); entry++) begin
      time entry_end = (entry + 1 < status_history.size()) ? status_history[entry+1].start : at;
      if (status_history[entry].start >= at) break;
      if (entry_end <= oldest) continue;
      if (low_bits(
              runctl_capture_bits(status_history[entry].status, 1'b1), RunctlLength
          ) == low_bits(
              captured, RunctlLength
          )) begin
        status_floor = entry;
        matched = status_history[entry].status;
        status_valid_seen = 1'b1;
        return 1'b1;
      end
    end
    // Up to the fourth tck edge after the first edge of a clk-side reset the view may still hold
    // a snapshot sent before it: the request flop is set at that edge and reaches the tck side's
    // link reset through one bit synchronizer (two or three tck edges), which clears the view at
    // the next edge.
    capture_edges = edges_until(tck_times, at);
    cut_edges = edges_until(tck_times, status_cut_time);
    if (capture_edges - cut_edges <= 4) begin
      for (int entry = status_old_floor; entry < status_old_end; entry++) begin
        time entry_end = (entry + 1 < status_history.size()) ? status_history[entry+1].start : at;
        if (entry_end <= oldest) continue;
        if (low_bits(
                runctl_capture_bits(status_history[entry].status, 1'b1), RunctlLength
            ) == low_bits(
                captured, RunctlLength
            )) begin
          matched = status_history[entry].status;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Every rising tck edge, on the reference.
  longint tck_count = 0;
  int tms_high_run = 0;
  always @(posedge pins.tck) begin
    bit reset_edge;
    tap_state_e next;
    tck_times.push_back($time);
    tck_count++;
    sample_probes(tck_count);
    reset_edge = !pins.trst_n || (ref_known && ref_state == TLR);
    if (!pins.trst_n) ref_known = 1'b1;
    tms_high_run = (pins.tms && pins.trst_n) ? tms_high_run + 1 : 0;
    if (ref_known) begin
      if (reset_edge) tck_reset(tck_count);
      else begin
        if (ref_state == SH_DR || ref_state == SH_IR) begin
          if (scan_count < MaxScan) begin
            scan_in_bits[scan_count]  = pins.tdi;
            scan_out_bits[scan_count] = pins.tdo;
          end
          scan_count++;
        end
        case (ref_state)
          CAP_DR, CAP_IR: begin
            scan_count = 0;
            scan_in_bits = '0;
            scan_out_bits = '0;
            scan_ir = ref_ir;
            capture_index = tck_count;
            capture_probe_busy = probe_busy;
            capture_time = $time;
            in_pause_since_capture = 1'b0;
          end
          PA_DR, PA_IR: in_pause_since_capture = 1'b1;
          UPD_IR: ir_update();
          UPD_DR: dr_update();
          default: ;
        endcase
      end
      next = pins.trst_n ? tap_next(ref_state, pins.tms) : TLR;
      ref_state = next;
    end else if (tms_high_run >= 5) begin
      // five TMS-high edges reach Test-Logic-Reset from any state
      ref_known = 1'b1;
      ref_state = TLR;
    end
  end

  task automatic ir_update();
    bit [MaxScan-1:0] want = scan_out_of(MaxScan'(IrCapture), IrLength, scan_in_bits, scan_count);
    n_ir_scans++;
    if (scan_count > MaxScan) fail("IR scan too long for the test");
    if (low_bits(scan_out_bits, scan_count) != low_bits(want, scan_count))
      fail($sformatf(
           "IR scan of %0d bits returned %h, expected %h",
           scan_count,
           low_bits(
               scan_out_bits, scan_count
           ),
           low_bits(
               want, scan_count
           )
           ));
    ref_ir = 5'(register_after(MaxScan'(IrCapture), IrLength, scan_in_bits, scan_count));
    n_ir_code[ref_ir]++;
  endtask

  // Check a DR scan against the capture the reference allows, then update.
  task automatic dr_update();
    int length = dr_length(scan_ir);
    bit [MaxScan-1:0] value = '0, second = '0, raced = '0, open_bits = '0, got, want, after;
    bit two = 1'b0, three = 1'b0;
    bit ok;
    n_scans++;
    if (in_pause_since_capture) n_pause_scans++;
    if ((scan_ir == IrControl || scan_ir == IrBus) &&
        (bus_maybe_pending || runctl_maybe_pending || capture_time < window_resolve_time))
      fail("test error: a CONTROL or BUS capture before a refusal window resolved");
    got = low_bits(scan_out_bits, scan_count);
    if (debug)
      $display(
          "%0t DR scan IR %h, %0d bits: out %h in %h",
          $time,
          scan_ir,
          scan_count,
          got,
          low_bits(
              scan_in_bits, scan_count
          )
      );
    case (scan_ir)
      IrIdcode: value = MaxScan'(IDCODE);
      IrControl: begin
        bit [31:0] control, open32;
        control_capture(capture_index, control, open32);
        value = MaxScan'(control);
        open_bits = MaxScan'(open32);
      end
      IrBus: begin
        // At the fifth edge after the response left, BUSY may have fallen at the fourth: the
        // design's BUSY at the capture edge tells which (a scan too short to show it, too).
        if (access_outstanding_tck && resp_known && capture_index - resp_tck_index == 5 &&
            !capture_probe_busy) begin
          resp_tck_index = capture_index - 6;
          settle_bus(capture_index);
        end
        bus_candidates(capture_index, value, second, two, raced, three);
      end
      IrRunctl: ;
      default:  value = '0;
    endcase
    if (scan_ir == IrRunctl) begin
      status_t matched;
      bit valid;
      bit [MaxScan-1:0] captured = '0;
      // the captured register is the first RunctlLength bits out (a shorter scan sees part)
      for (int index = 0; index < RunctlLength && index < scan_count; index++)
      captured[index] = scan_out_bits[index];
      if (scan_count < RunctlLength) begin
        // a short scan: judge it on the bits seen only
        ok = 1'b1;
        value = captured;
      end else begin
        ok = runctl_match(captured, capture_index, capture_time, matched, valid);
        if (!ok) begin
          n_runctl_unmatched++;
          fail($sformatf("RUNCTL capture %h matches no status of its window", captured[71:0]));
        end
        want = scan_out_of(captured, length, scan_in_bits, scan_count);
        if (got != low_bits(want, scan_count)) fail("RUNCTL scan: bits after the register wrong");
        value = captured;
        last_status = matched;
        last_status_valid = valid;
      end
    end else begin
      want = scan_out_of(value, length, scan_in_bits, scan_count);
      ok   = ((got ^ low_bits(want, scan_count)) & ~open_bits) == '0;
      if (!ok && two) begin
        bit [MaxScan-1:0] want2 = scan_out_of(second, length, scan_in_bits, scan_count);
        if (got == low_bits(want2, scan_count)) begin
          ok = 1'b1;
          value = second;
          // the completion or the clear had already happened: settle it
          if (access_outstanding_tck && resp_known) resp_tck_index = capture_index - 6;
          settle_bus(capture_index);
          if (busy_clear_pending) begin
            ref_bus_busy = 1'b0;
            busy_clear_pending = 1'b0;
          end
        end
      end
      if (!ok && three) begin
        bit [MaxScan-1:0] want3 = scan_out_of(raced, length, scan_in_bits, scan_count);
        if (got == low_bits(want3, scan_count)) begin
          // the response crossed before the tck side's link reset: the access completed
          ok = 1'b1;
          value = raced;
          ref_bus_busy = 1'b0;
          ref_bus_done = 1'b1;
          ref_bus_resp = race_resp;
          ref_bus_error = race_resp[1];
          ref_bus_data = race_data;
          if (race_resp[1]) ref_bus_err_sticky = 1'b1;
          busy_clear_pending = 1'b0;
          race_pending = 1'b0;
        end
      end
      // a capture with BUSY 0 and DONE 0 after the reset: the access was cut
      if (ok && scan_ir == IrBus && race_pending && !value[2]) race_pending = 1'b0;
      if (!ok && scan_ir == IrBus) n_bus_unmatched++;
      if (!ok)
        fail($sformatf(
             "DR scan (IR %h, %0d bits) returned %h, expected %h",
             scan_ir,
             scan_count,
             got,
             low_bits(
                 want, scan_count
             )
             ));
      // open bits take what was seen
      value = (value & ~open_bits) | (got & open_bits);
      if (scan_ir == IrBus && value[2]) n_bus_busy_capture++;
    end
    last_capture = value;
    last_capture_length = length;
    after = register_after(value, length, scan_in_bits, scan_count);
    case (scan_ir)
      IrControl: control_update(after[31:0]);
      IrBus: bus_update(after);
      IrRunctl: runctl_update(after);
      default: ;
    endcase
  endtask

  task automatic control_update(bit [31:0] bits);
    settle_bus(tck_count);
    if (bus_maybe_pending || runctl_maybe_pending)
      fail("test error: a CONTROL update before a refusal window resolved");
    if (bits[CtlBusy]) ref_busy_sticky = 1'b0;
    if (bits[CtlBusErr]) ref_bus_err_sticky = 1'b0;
    if (bits[CtlLinkReset]) begin
      if (!link_sure_up(tck_count)) fail("test error: LINK_RESET cleared inside the link window");
      ref_link_reset = 1'b0;
    end
  endtask

  task automatic bus_update(bit [MaxScan-1:0] bits);
    bit [1:0] op = bits[1:0];
    access_t access;
    int gate;
    settle_bus(tck_count);
    if (op != OpRead && op != OpWrite) return;
    if (bus_maybe_pending || runctl_maybe_pending)
      fail("test error: a BUS update before a refusal window resolved");
    if (busy_clear_pending) fail("test error: a BUS update inside the link window");
    gate = link_gate(tck_count);
    if (gate != GateRefuse) begin
      int busy_gate = bus_busy_gate(tck_count);
      if (busy_gate < gate) gate = busy_gate;
    end
    n_gate[0][gate]++;
    last_gate = gate;
    last_refused = (gate == GateRefuse);
    if (gate == GateRefuse) begin
      ref_busy_sticky = 1'b1;
      n_bus_not_started++;
      return;
    end
    if (race_pending) fail("test error: a BUS access started before the cut one was read");
    race_pending = 1'b0;
    access.op = op;
    access.addr = bits[BusHeaderLength+:ADDR_W];
    access.data = bits[36:5];
    access.update_time = $time;
    access.optional = 1'b0;
    access.maybe = (gate == GateMaybe);
    access.update_index = tck_count;
    if (access.maybe && access_queue.size() != 0)
      fail("test error: a BUS update in a refusal window with a request still queued");
    access_queue.push_back(access);
    if (access.maybe) begin
      bus_maybe_pending = 1'b1;
      bus_maybe_access  = access;
    end else bus_start_apply(access);
  endtask

  task automatic runctl_update(bit [MaxScan-1:0] bits);
    pending_command_t pending;
    int gate;
    if (bus_maybe_pending || runctl_maybe_pending)
      fail("test error: a RUNCTL update before a refusal window resolved");
    gate = runctl_gate(tck_count);
    n_gate[1][gate]++;
    last_gate = gate;
    last_refused = (gate == GateRefuse);
    if (gate == GateRefuse) begin
      ref_busy_sticky = 1'b1;
      n_runctl_dropped++;
      return;
    end
    pending.command.halt = bits[0];
    pending.command.resume = bits[1];
    pending.command.step = bits[2];
    pending.command.set_mask = bits[3];
    pending.command.clear = bits[4];
    pending.command.trig_mask = bits[23:16];
    pending.command.step_count = bits[39:24];
    pending.update_time = $time;
    pending.maybe = (gate == GateMaybe);
    pending.optional = pending.maybe;
    pending.update_index = tck_count;
    command_queue.push_back(pending);
    if (pending.maybe) runctl_maybe_pending = 1'b1;
    else begin
      last_command_index = tck_count;
      command_link_reset = 1'b0;
    end
  endtask

  // ------------------------------------------------------------------ clk-side reference
  runctl_model #(NUM_TRIG) model;
  runctl_model #(NUM_TRIG) tentative_model;
  bit tentative = 1'b0;
  command_t tentative_command;
  bit model_ready = 1'b0;
  // inputs of the previous cycle, for the model step at the next falling edge
  bit prev_halted, prev_fire, prev_kill;
  bit [NUM_TRIG-1:0] prev_trig;
  bit prev_in_reset = 1'b1;
  longint clk_count = 0;
  // halt-on-trigger latency figures, in clk cycles
  int trigger_latency_hist[8];
  int trigger_to_halted_max = 0;
  longint trigger_cycle = -1;
  bit awaiting_halt_req = 1'b0, awaiting_halted = 1'b0;
  int n_halts[8];
  int n_step_n = 0, n_step_1 = 0, n_commands = 0, n_cmd_dropped = 0;
  int n_accesses = 0, n_slverr = 0, n_decerr = 0, n_clk_resets = 0, n_tck_resets_busy = 0;
  int n_raced_resets = 0;
  // master pins of the previous cycle
  bit prev_awvalid = 1'b0, prev_wvalid = 1'b0, prev_arvalid = 1'b0;
  bit prev_aw_hs = 1'b0, prev_w_hs = 1'b0, prev_ar_hs = 1'b0;
  bit aw_done = 1'b0, w_done = 1'b0, ar_done = 1'b0;
  bit [ADDR_W-1:0] prev_awaddr, prev_araddr;
  bit [31:0] prev_wdata;
  bit bus_active = 1'b0;  // an access is on the bus
  access_t bus_access;
  bit bus_discard = 1'b0;
  longint resp_clk_index = -1;
  bit [1:0] bus_resp_expected;
  bit [31:0] bus_data_expected;

  bit rst_at_posedge = 1'b0;
  always @(posedge clk) begin
    clk_times.push_back($time);
    clk_count++;
    rst_at_posedge = !rst_n;
  end

  // The clk edge count at which a cycle of `offset` edges after `at` begins.
  function automatic longint offset_of(time at);
    return clk_count - edges_until(clk_times, at);
  endfunction

  function automatic void push_status(bit halted_pin);
    status_entry_t entry;
    entry.status = model.status(halted_pin);
    entry.start  = clk_times[clk_count-1];
    if (status_history.size() == 0 || status_history[$].status != entry.status || force_push)
      status_history.push_back(entry);
    force_push = 1'b0;
  endfunction

  // At each falling clk edge: step the model over the previous cycle (deciding from the pins
  // of this cycle whether a pending command was presented in it), check this cycle's pins.
  always @(negedge clk) begin
    // after every negedge driver of this cycle's inputs
    #2;
    if (!rst_n) begin
      // a response that left at the edge that began this cycle: its cycle is not stepped
      if (!rst_at_posedge && resp_clk_index >= 0 && clk_count == resp_clk_index + 2)
        response_departs();
      if (access_outstanding_tck && resp_known) begin
        // taken already if its fifth tck edge has passed, else it races the link reset
        settle_bus(edges_until(tck_times, $time) + 1);
        if (access_outstanding_tck) begin
          race_pending = 1'b1;
          race_resp = resp_value;
          race_data = read_pending ? (resp_value[1] ? 32'h0 : resp_data) : ref_bus_data;
          n_raced_resets++;
        end
      end
      if (bus_maybe_pending || runctl_maybe_pending)
        fail("test error: a clk-side reset before a refusal window resolved");
      if (!prev_in_reset) begin
        last_clk_reset_time = $time;
        n_clk_resets++;
        status_old_floor = status_floor;
        status_old_end   = status_history.size();
        status_cut_time  = $time + ClkHalf - 2;  // the next rising edge
      end
      prev_in_reset = 1'b1;
      model.reset();
      model_ready = 1'b1;
      watch_reset();
      bus_active = 1'b0;
      aw_done = 1'b0;
      w_done = 1'b0;
      ar_done = 1'b0;
      prev_awvalid = 1'b0;
      prev_wvalid = 1'b0;
      prev_arvalid = 1'b0;
      prev_aw_hs = 1'b0;
      prev_w_hs = 1'b0;
      prev_ar_hs = 1'b0;
      resp_clk_index = -1;
      awaiting_halt_req = 1'b0;
      awaiting_halted = 1'b0;
      foreach (command_queue[entry]) command_queue[entry].optional = 1'b1;
      foreach (access_queue[entry]) access_queue[entry].optional = 1'b1;
      // the tck side sees the link go down within its window
      link_settle_index = edges_until(tck_times, $time) + 17;
      status_settle_index = link_settle_index + StatusSettleEdges;
      status_valid_seen = 1'b0;
      status_floor = status_history.size();
      force_push = 1'b1;
      if (ref_bus_busy) busy_clear_pending = 1'b1;
      access_outstanding_tck = 1'b0;
      resp_known = 1'b0;
      ref_link_reset = 1'b1;
      if (rst_at_posedge && (m_awvalid || m_wvalid || m_arvalid || m_bready || m_rready))
        fail("AXI valid or ready high in a reset cycle");
      tentative = 1'b0;
    end else if (model_ready) begin
      clk_cycle();
      prev_in_reset = 1'b0;
      // an access sent is presented at the fourth or fifth clk edge after its update, so it
      // shows on the bus by the fifth: none by the sixth, the update was refused
      if (bus_maybe_pending && offset_of(bus_maybe_access.update_time) >= 6) begin
        void'(access_queue.pop_back());
        resolve_bus(1'b0, bus_maybe_access);
      end
    end
    if (trig_in != 0) n_trig_cycles++;
    if (rst_n && model.mask != '1 && model.state == StRun) n_unmasked_run_cycles++;
    prev_halted = core_halted;
    prev_fire   = core_fire;
    prev_kill   = core_kill;
    prev_trig   = trig_in;
  end

  task automatic clk_cycle();
    bit present = 1'b0;
    command_t command = '0;
    // ---- run control: the previous cycle, with or without the oldest pending command
    if (!prev_in_reset) begin
      if (tentative) begin
        // the command taken in the previous cycle might have come in this one instead
        runctl_model #(NUM_TRIG) taken_before = new();
        taken_before.copy_from(model);
        taken_before.step(prev_halted, prev_fire, prev_kill, prev_trig, 1'b0, '0);
        tentative_model.step(prev_halted, prev_fire, prev_kill, prev_trig, 1'b1, tentative_command);
        tentative = 1'b0;
        if (taken_before.halt_req() == halt_req && taken_before.resume_req() == resume_req)
          model.copy_from(taken_before);
        else model.copy_from(tentative_model);
        push_status(core_halted);
        check_pins();
        bus_cycle();
        return;
      end
      if (command_queue.size() != 0) begin
        longint offset = offset_of(
            command_queue[0].update_time
        ) - 1;  // edges to the prev cycle's start
        if (offset >= 3) begin
          runctl_model #(NUM_TRIG) with_cmd = new();
          runctl_model #(NUM_TRIG) without_cmd = new();
          bit match_with, match_without;
          with_cmd.copy_from(model);
          without_cmd.copy_from(model);
          with_cmd.step(prev_halted, prev_fire, prev_kill, prev_trig, 1'b1,
                        command_queue[0].command);
          without_cmd.step(prev_halted, prev_fire, prev_kill, prev_trig, 1'b0, '0);
          match_with = (with_cmd.halt_req() == halt_req) && (with_cmd.resume_req() == resume_req);
          match_without = (without_cmd.halt_req() == halt_req) && (without_cmd.resume_req() == resume_req);
          if (offset == 3 && match_with && match_without) begin
            // no pin tells yet: take it here, keep the other choice for one more cycle
            present   = 1'b1;
            tentative = 1'b1;
            tentative_model.copy_from(without_cmd);
            tentative_command = command_queue[0].command;
          end else if (offset == 3 && match_with) present = 1'b1;
          else if (offset == 3 && match_without) present = 1'b0;
          else if (offset == 4 && match_with) present = 1'b1;
          else if (command_queue[0].optional && match_without) begin
            pending_command_t dropped = command_queue.pop_front();
            if (dropped.maybe) resolve_runctl(1'b0, dropped.update_index);
            else n_cmd_dropped++;
          end else begin
            present = 1'b1;  // the pins will show the mismatch
            fail($sformatf(
                 "RUNCTL command %h not presented in its window (offset %0d)",
                 command_queue[0].command,
                 offset
                 ));
          end
          if (present) begin
            pending_command_t taken = command_queue.pop_front();
            command = taken.command;
            if (taken.maybe) resolve_runctl(1'b1, taken.update_index);
            n_commands++;
            if (command.step && command.step_count > 1 && model.state == StHalted) n_step_n++;
            if (command.step && command.step_count == 1 && model.state == StHalted) n_step_1++;
          end
        end
      end
      model.step(prev_halted, prev_fire, prev_kill, prev_trig, present, command);
      if (model.last_record_written) begin
        n_halts[model.last_reason]++;
        if (model.last_reason == CauseTrigger) begin
          trigger_cycle = clk_count - 1;
          awaiting_halt_req = 1'b1;
          awaiting_halted = 1'b1;
        end
      end
    end
    check_pins();
    push_status(core_halted);
    bus_cycle();
  endtask

  task automatic check_pins();
    if (halt_req !== model.halt_req() || resume_req !== model.resume_req())
      fail($sformatf(
           "halt_req %b resume_req %b, expected %b %b (state %s)",
           halt_req,
           resume_req,
           model.halt_req(),
           model.resume_req(),
           state_name(
               model.state
           )
           ));
    if (awaiting_halt_req && halt_req) begin
      longint latency = clk_count - trigger_cycle;
      awaiting_halt_req = 1'b0;
      trigger_latency_hist[(latency>7)?7 : latency]++;
    end
    if (awaiting_halted && core_halted) begin
      longint latency = clk_count - trigger_cycle;
      awaiting_halted = 1'b0;
      if (latency > trigger_to_halted_max) trigger_to_halted_max = int'(latency);
    end
  endtask

  function automatic void response_departs();
    if (!bus_discard && access_outstanding_tck && !resp_known) begin
      resp_known = 1'b1;
      resp_tck_index = edges_until(tck_times, clk_times[clk_count-1]);
      resp_departure_index = resp_tck_index;
      resp_value = bus_resp_expected;
      resp_data = bus_data_expected;
    end
    resp_clk_index = -1;
  endfunction

  // ---- the master's pins, the responses and the watch model
  task automatic bus_cycle();
    bit aw_hs = m_awvalid && m_awready;
    bit w_hs = m_wvalid && m_wready;
    bit ar_hs = m_arvalid && m_arready;
    bit b_hs = m_bvalid && m_bready;
    bit r_hs = m_rvalid && m_rready;
    // the response leaves the clk edge ending the cycle after the handshake: its tck count
    if (resp_clk_index >= 0 && clk_count == resp_clk_index + 2) response_departs();
    if (debug && (m_awvalid || m_wvalid || m_bvalid || m_bready || m_arvalid || m_rvalid || m_rready))
      $display(
          "%0t bus: aw %b%b w %b%b b %b%b ar %b%b r %b%b hold %b",
          $time,
          m_awvalid,
          m_awready,
          m_wvalid,
          m_wready,
          m_bvalid,
          m_bready,
          m_arvalid,
          m_arready,
          m_rvalid,
          m_rready,
          bus_hold
      );
    // valids stay high and their payload stable until the handshake
    if (prev_awvalid && !prev_aw_hs && (!m_awvalid || m_awaddr != prev_awaddr))
      fail("awvalid or awaddr changed before the handshake");
    if (prev_wvalid && !prev_w_hs && (!m_wvalid || m_wdata != prev_wdata))
      fail("wvalid or wdata changed before the handshake");
    if (prev_arvalid && !prev_ar_hs && (!m_arvalid || m_araddr != prev_araddr))
      fail("arvalid or araddr changed before the handshake");
    // a new access
    if (!bus_active && (m_awvalid || m_arvalid || m_wvalid)) begin
      access_t want;
      longint  offset;
      bus_active  = 1'b1;
      bus_discard = 1'b0;
      // a request dropped by a link reset before it was taken never shows on the bus
      while (access_queue.size() != 0 && access_queue[0].optional &&
             (access_queue[0].op == OpWrite) != m_awvalid)
      void'(access_queue.pop_front());
      if (access_queue.size() == 0) begin
        fail("an AXI access with no BUS update");
        want.op = m_awvalid ? OpWrite : OpRead;
        want.addr = m_awvalid ? m_awaddr : m_araddr;
        want.data = m_wdata;
        want.update_time = $time;
        want.optional = 1'b1;
      end else want = access_queue.pop_front();
      if (want.maybe) resolve_bus(1'b1, want);
      bus_access = want;
      bus_discard = want.optional;
      offset = offset_of(want.update_time);
      if (!want.optional && (offset < 4 || offset > 5))
        fail($sformatf("access valid %0d clk edges after its update, expected 4 or 5", offset));
      if (want.op == OpWrite) begin
        if (!m_awvalid || !m_wvalid || m_arvalid)
          fail("a write without awvalid and wvalid together");
        if (m_awaddr != want.addr || m_wdata != want.data || m_wstrb != 4'hF || m_awprot != 3'b001)
          fail($sformatf(
               "write %h <= %h strb %h prot %h, expected %h <= %h",
               m_awaddr,
               m_wdata,
               m_wstrb,
               m_awprot,
               want.addr,
               want.data
               ));
      end else begin
        if (!m_arvalid || m_awvalid || m_wvalid) fail("a read without arvalid alone");
        if (m_araddr != want.addr || m_arprot != 3'b001)
          fail($sformatf("read %h prot %h, expected %h", m_araddr, m_arprot, want.addr));
      end
      n_accesses++;
    end
    // ready timing: bready from the cycle after both AW and W, rready from the cycle after AR
    if (m_bready !== (aw_done && w_done)) begin
      fail($sformatf("bready %b with AW %b W %b done", m_bready, aw_done, w_done));
      // report once: follow the master from here
      aw_done = m_bready;
      w_done  = m_bready;
      if (!m_bready) bus_active = 1'b0;
    end
    if (m_rready !== ar_done) begin
      fail($sformatf("rready %b with AR %b done", m_rready, ar_done));
      ar_done = m_rready;
      if (!m_rready) bus_active = 1'b0;
    end
    // the slave performs a write once it has both its address and its data
    if (bus_active && bus_access.op == OpWrite && (aw_done || aw_hs) && (w_done || w_hs) &&
        !(aw_done && w_done)) begin
      bus_resp_expected = watch_write(bus_access.addr, bus_access.data);
      bus_data_expected = '0;
    end
    if (aw_hs) aw_done = 1'b1;
    if (w_hs) w_done = 1'b1;
    if (ar_hs) ar_done = 1'b1;
    if (b_hs || r_hs) begin
      bit [33:0] read_result;
      bit [ 1:0] write_result;
      if (b_hs) begin
        write_result = bus_resp_expected;
        if (m_bresp != write_result)
          fail($sformatf(
               "bus answered %0d to the write of %h, the watch unit's specification %0d",
               m_bresp,
               bus_access.addr,
               write_result
               ));
      end else begin
        read_result = watch_read(bus_access.addr);
        bus_resp_expected = read_result[33:32];
        bus_data_expected = read_result[33] ? 32'h0 : read_result[31:0];
        if (m_rresp != read_result[33:32] || (!read_result[33] && m_rdata != read_result[31:0]))
          fail($sformatf(
               "bus answered %0d %h to the read of %h, expected %0d %h",
               m_rresp,
               m_rdata,
               bus_access.addr,
               read_result[33:32],
               read_result[31:0]
               ));
      end
      if (bus_resp_expected == RespSlverr) n_slverr++;
      if (bus_resp_expected == RespDecerr) n_decerr++;
      resp_clk_index = clk_count;
      bus_active = 1'b0;
      aw_done = 1'b0;
      w_done = 1'b0;
      ar_done = 1'b0;
    end
    prev_awvalid = m_awvalid;
    prev_wvalid = m_wvalid;
    prev_arvalid = m_arvalid;
    prev_aw_hs = aw_hs;
    prev_w_hs = w_hs;
    prev_ar_hs = ar_hs;
    prev_awaddr = m_awaddr;
    prev_araddr = m_araddr;
    prev_wdata = m_wdata;
  endtask

  // ------------------------------------------------------------------ debugger operations
  function automatic bit [MaxScan-1:0] random_bits();
    bit [MaxScan-1:0] bits;
    for (int chunk = 0; chunk < MaxScan; chunk += 32) bits[chunk+:32] = rng.word();
    return bits;
  endfunction

  // pause excursions now and then
  function automatic bit [MaxScan-1:0] random_pauses(int length);
    bit [MaxScan-1:0] pauses = '0;
    if (rng.chance(30)) begin
      repeat (rng.range(1, 3)) pauses[rng.below(length)] = 1'b1;
    end
    return pauses;
  endfunction

  // The IR the next DR scan will use: sitting in Test-Logic-Reset, the next edge selects IDCODE.
  function automatic bit [4:0] ir_now();
    return (drv.state == TLR) ? IrIdcode : ref_ir;
  endfunction

  task automatic select_ir(bit [4:0] code);
    bit [MaxScan-1:0] out_bits;
    bit [MaxScan-1:0] data = random_bits();
    int extra = rng.chance(20) ? int'(rng.range(1, 6)) : 0;
    // the last five bits shifted are the code
    for (int index = 0; index < 5; index++) data[extra+index] = code[index];
    drv.scan(1'b1, data, 5 + extra, out_bits, random_pauses(5 + extra), rng.chance(15), rng.chance(
             80) ? RTI : SEL_DR);
  endtask

  // A DR scan whose register ends holding `update` (its last `length` bits in), with
  // `extra` bits before it.
  task automatic scan_dr(bit [MaxScan-1:0] update, int length, int extra = 0);
    bit [MaxScan-1:0] out_bits;
    bit [MaxScan-1:0] data = random_bits();
    for (int index = 0; index < length; index++) data[extra+index] = update[index];
    drv.scan(1'b0, data, length + extra, out_bits, random_pauses(length + extra), rng.chance(15),
             rng.chance(80) ? RTI : SEL_DR);
  endtask

  task automatic run_idle(int edges);
    drv.goto_state(RTI, edges);
  endtask

  // BUS: an operation (update) and polls with nop until DONE or the limit.
  task automatic bus_op(bit [1:0] op, bit [ADDR_W-1:0] addr, bit [31:0] data);
    bit [MaxScan-1:0] bits = '0;
    bits[1:0] = op;
    bits[36:5] = data;
    bits[BusHeaderLength+:ADDR_W] = addr;
    if (ir_now() != IrBus) select_ir(IrBus);
    scan_dr(bits, BusLength);
  endtask

  task automatic bus_poll(int limit = 20);
    bit [MaxScan-1:0] nop = random_bits();
    nop[1:0] = rng.chance(50) ? OpNop : 2'b11;
    if (ir_now() != IrBus) select_ir(IrBus);
    for (int attempt = 0; attempt < limit; attempt++) begin
      run_idle(rng.range(0, 12));
      // a walk out of Select-DR-Scan passes Update-IR, which selects IDCODE
      if (ir_now() != IrBus) select_ir(IrBus);
      scan_dr(nop, BusLength);
      if (last_capture[0] && !last_capture[2]) return;
    end
    fail("BUS access never completed");
  endtask

  task automatic bus_read_check(bit [ADDR_W-1:0] addr);
    bit [33:0] want = watch_read(addr);
    bus_op(OpRead, addr, rng.word());
    bus_poll();
    if (last_capture[4:3] != want[33:32] || (!want[33] && last_capture[36:5] != want[31:0]))
      fail($sformatf("BUS read of %h: resp %0d data %h", addr, last_capture[4:3], last_capture[36:5]
           ));
  endtask

  task automatic bus_write_check(bit [ADDR_W-1:0] addr, bit [31:0] data);
    bus_op(OpWrite, addr, data);
    bus_poll();
  endtask

  task automatic control_scan(bit clear_busy = 0, bit clear_err = 0, bit clear_link = 0);
    bit [MaxScan-1:0] bits = random_bits();
    bits[CtlBusy] = clear_busy;
    bits[CtlBusErr] = clear_err;
    bits[CtlLinkReset] = clear_link;
    if (ir_now() != IrControl) select_ir(IrControl);
    scan_dr(bits, ControlLength, rng.chance(20) ? int'(rng.range(1, 4)) : 0);
  endtask

  task automatic runctl_scan(command_t command);
    if (ir_now() != IrRunctl) select_ir(IrRunctl);
    scan_dr(runctl_update_bits(command), RunctlLength);
  endtask

  task automatic status_read();
    runctl_scan('0);
  endtask

  // Wait for the link after a reset: TCK running in Run-Test/Idle, then LINK_UP checked.
  task automatic wait_link();
    if (debug)
      $display(
          "%0t wait_link: tck %0d settle %0d status settle %0d link_reset %b tap %s",
          $time,
          tck_count,
          link_settle_index,
          status_settle_index,
          ref_link_reset,
          tap_name(
              ref_state
          )
      );
    while (tck_count <= status_settle_index + 2) run_idle(4);
    control_scan();
    if (!last_capture[CtlLinkUp]) fail("LINK_UP 0 after the link window");
    if (!last_capture[CtlLinkReset]) fail("LINK_RESET 0 after a reset");
    control_scan(0, 0, 1);
    control_scan();
    if (last_capture[CtlLinkReset]) fail("LINK_RESET not cleared");
  endtask

  // Wait until the run-control status shows a state (polling RUNCTL).
  task automatic wait_state(bit [1:0] state, int limit = 40);
    for (int attempt = 0; attempt < limit; attempt++) begin
      status_read();
      if (last_status_valid && last_status.state == state) return;
      run_idle(rng.range(4, 20));
    end
    fail($sformatf("run control never reached %s", state_name(state)));
  endtask

  // ------------------------------------------------------------------ triggers
  bit trig_enable = 1'b0;
  int pulse_left = 0;
  logic [NUM_TRIG-1:0] pulse_value = '0;
  int unsigned trig_rate = 0;  // per mille per cycle
  always @(negedge clk) begin
    bit quiet;
    quiet = 1'b0;
    // keep trig_in still around a command's presentation window (a SET_MASK changes the mask)
    foreach (command_queue[entry]) quiet = 1'b1;
    trig_in = '0;
    if (pulse_left > 0) begin
      trig_in = pulse_value;
      pulse_left--;
    end else if (trig_enable && !quiet && rng != null && rng.below(1000) < trig_rate)
      trig_in = NUM_TRIG'(1 << rng.below(NUM_TRIG)) | (rng.chance(10) ? NUM_TRIG'(rng.next()) : '0);
  end

  // A directed trigger: `cycles` cycles of one input, driven by the process above.
  task automatic pulse_trigger(int index, int cycles = 1);
    pulse_value = NUM_TRIG'(1 << index);
    pulse_left  = cycles;
    wait (pulse_left == 0);
    @(negedge clk);
  endtask

  // ------------------------------------------------------------------ test sequences
  task automatic reset_clk_side(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_idcode();
    bit [MaxScan-1:0] bits = random_bits();
    drv.goto_state(RTI, rng.range(0, 3));
    drv.scan(1'b0, bits, 32 + rng.range(0, 8), bits);
    if (last_capture[31:0] != IDCODE) fail("IDCODE not selected after the reset");
  endtask

  task automatic directed();
    command_t command;
    // power-up: clk side in reset, TAP reset by TMS, IDCODE without an IR scan
    reset_clk_side(5);
    drv.reset_by_tms();
    check_idcode();
    // every IR code, BYPASS for the unused ones, scans longer than the register
    for (int code = 0; code < 32; code++) begin
      bit [MaxScan-1:0] zeros = '0;
      select_ir(5'(code));
      if (ref_ir != 5'(code)) fail("IR not taken");
      scan_dr(zeros, dr_length(5'(code)), rng.range(0, 6));
    end
    // TAP reset by TMS from every state, and by trst_n from every state
    for (int state = 0; state < NumTapStates; state++) begin
      select_ir(IrBypass);
      drv.goto_state(tap_state_e'(state), rng.range(0, 2));
      if (rng.chance(50)) drv.reset_by_tms();
      else drv.reset_by_trst(rng.range(1, 2));
      check_idcode();
      select_ir(IrBypass);
      drv.goto_state(tap_state_e'(state));
      drv.reset_by_trst(1);
      check_idcode();
    end
    wait_link();
    // CONTROL, BUS reads and writes of the watch unit, bus errors
    bus_read_check(32'h000);
    bus_read_check(32'h004);
    bus_read_check(32'h008);
    bus_write_check(32'h104, 32'hCAFE_0001);
    bus_read_check(32'h104);
    bus_write_check(32'h12C, 32'h1234_5678);
    bus_read_check(32'h12C);
    bus_write_check(32'h014, 32'h3);
    bus_write_check(32'h104, 32'h5555_0000);  // refused: comparator 0 is enabled (SLVERR)
    bus_read_check(32'h104);
    bus_write_check(32'h014, 32'h0);
    bus_read_check(32'h00C);  // unmapped: SLVERR
    bus_write_check(32'h000, 32'h1);  // read-only: SLVERR
    bus_read_check(ADDR_W'(32'h0001_0000));  // no slave: DECERR
    bus_write_check(ADDR_W'(32'h8000_0004), 32'h77);
    control_scan();
    if (!last_capture[CtlBusErr]) fail("BUS_ERR_STICKY not set by the errors");
    control_scan(0, 1, 0);
    control_scan();
    if (last_capture[CtlBusErr]) fail("BUS_ERR_STICKY not cleared");
    // busy: the response held while a second access is asked for
    set_hold(1'b1);
    bus_op(OpRead, 32'h004, 0);
    run_idle(10);
    bus_op(OpWrite, 32'h204, 32'h99);  // not started: an access is outstanding
    if (!last_capture[2]) fail("BUSY not seen with the response held");
    set_hold(1'b0);
    bus_poll();
    if (last_capture[36:5] != WatchVersion) fail("the held read returned the wrong data");
    control_scan();
    if (!last_capture[CtlBusy]) fail("BUSY_STICKY not set by the refused update");
    control_scan(1, 0, 0);
    control_scan();
    if (last_capture[CtlBusy]) fail("BUSY_STICKY not cleared");
    bus_read_check(32'h204);  // the refused write did nothing
    // link down: with the clk side held in reset, BUS and RUNCTL updates are refused
    @(negedge clk);
    rst_n = 1'b0;
    run_idle(12);
    bus_op(OpRead, 32'h000, 0);
    command = '0;
    command.halt = 1'b1;
    runctl_scan(command);
    control_scan();
    if (last_capture[CtlLinkUp]) fail("LINK_UP 1 with the clk side in reset");
    if (!last_capture[CtlBusy]) fail("BUSY_STICKY not set by updates with the link down");
    @(negedge clk);
    rst_n = 1'b1;
    wait_link();
    control_scan(1, 0, 0);
    control_scan();
    if (last_capture[CtlBusy]) fail("BUSY_STICKY not cleared");
    // run control: halt, resume, step 1 and N, halt on each trigger
    wait_state(StRun);
    command = '0;
    command.halt = 1'b1;
    runctl_scan(command);
    wait_state(StHalted);
    if (last_status.cause != CauseDebugger) fail("halt cause not DEBUGGER");
    command = '0;
    command.step = 1'b1;
    command.step_count = 1;
    runctl_scan(command);
    run_idle(40);
    wait_state(StHalted);
    if (last_status.cause != CauseStep) fail("step 1: cause not STEP");
    for (int count = 2; count < 40; count += 9) begin
      command.step_count = 16'(count);
      runctl_scan(command);
      run_idle(20);
      wait_state(StHalted);
      if (last_status.cause != CauseStep) fail($sformatf("step %0d: cause not STEP", count));
    end
    command = '0;
    command.set_mask = 1'b1;
    command.trig_mask = 8'h00;
    command.resume = 1'b1;
    command.clear = 1'b1;
    runctl_scan(command);
    wait_state(StRun);
    if (last_status.cause != CauseNone || last_status.trig_mask != 0)
      fail("CLEAR or SET_MASK not seen");
    for (int index = 0; index < NUM_TRIG; index++) begin
      run_idle(rng.range(0, 20));
      pulse_trigger(index, rng.range(1, 3));
      wait_state(StHalted);
      if (last_status.cause != CauseTrigger || last_status.trig_index != 3'(index))
        fail($sformatf(
             "trigger %0d: cause %0d index %0d", index, last_status.cause, last_status.trig_index));
      command = '0;
      command.resume = 1'b1;
      runctl_scan(command);
      wait_state(StRun);
    end
    // masked trigger: no halt
    command = '0;
    command.set_mask = 1'b1;
    command.trig_mask = 8'hFE;
    runctl_scan(command);
    run_idle(20);
    pulse_trigger(1, 2);
    run_idle(20);
    status_read();
    if (last_status.state != StRun) fail("a masked trigger halted the core");
    // resets in operation: the clk side during a held access and a step; the TAP during an access
    command = '0;
    command.halt = 1'b1;
    runctl_scan(command);
    wait_state(StHalted);
    command = '0;
    command.step = 1'b1;
    command.step_count = 16'd200;
    runctl_scan(command);
    set_hold(1'b1);
    bus_op(OpWrite, 32'h104, 32'hABCD);
    run_idle(20);
    reset_clk_side(3);
    set_hold(1'b0);
    run_idle(10);
    wait_link();
    bus_read_check(32'h104);  // reset: 0
    // a core still halted when the clk side came out of reset is HALTED (cause CORE): resume it
    status_read();
    if (last_status.state == StHalted) begin
      command = '0;
      command.resume = 1'b1;
      runctl_scan(command);
    end
    wait_state(StRun);
    set_hold(1'b1);
    bus_op(OpWrite, 32'h10C, 32'h4321);
    run_idle(5);
    drv.reset_by_tms();
    n_tck_resets_busy++;
    set_hold(1'b0);
    check_idcode();
    wait_link();
    bus_read_check(32'h10C);  // the write was performed, its response discarded
  endtask

  // ------------------------------------------------------------------ clk-side resets near a crossing
  // TCK runs at a fixed half period from here on: a clk-side reset placed by clk cycle against a
  // response or snapshot on its way to the tck side. The specification allows either outcome of
  // such a race (the word dropped with the link reset, or taken before the link reset reached the
  // tck side); it never allows a word that the clk side did not send.
  localparam int SweepOffsets = 17;  // clk cycles 0 .. 16 after the response leaves
  localparam int SweepSettle = 24;  // tck periods from the end of the reset to the nop BUS scan
  bit sweep_reset_done;
  int n_sweep_cut[2][SweepOffsets], n_sweep_done[2][SweepOffsets], n_sweep_wrong[2][SweepOffsets];

  // rst_n low for two clk cycles, starting `offset` clk cycles after the edge at which the
  // response leaves (the edge that ends the cycle after the B or R handshake): low from the
  // falling edge in cycle L + offset, so the first reset edge is L + offset + 1.
  task automatic reset_after_response(int offset);
    int guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while (!((m_bvalid && m_bready) || (m_rvalid && m_rready)) && guard < 1000);
    if (guard >= 1000) fail("sweep: no B or R handshake");
    repeat (2) @(posedge clk);
    repeat (offset) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    sweep_reset_done = 1'b1;
  endtask

  // A scan that ends in Run-Test/Idle with no pause, so that its edges are known.
  task automatic plain_scan(bit is_ir, bit [MaxScan-1:0] bits, int length,
                            output bit [MaxScan-1:0] out_bits);
    drv.scan(is_ir, bits, length, out_bits);
  endtask

  // The IR set to `code` and Run-Test/Idle reached (a walk out of Select-DR-Scan to Run-Test/Idle
  // passes Update-IR), then TCK with its rising edge `phase_ps` after a rising clk edge.
  task automatic align_tck(bit [4:0] code, int unsigned phase_ps);
    bit [MaxScan-1:0] out_bits;
    drv.goto_state(RTI);
    if (ir_now() != code) plain_scan(1'b1, MaxScan'(code), IrLength, out_bits);
    @(posedge clk);
    drv.idle(phase_ps);
  endtask

  // One trial: (is_read) a read of a word written just before, answered OKAY, or a write to a
  // read-only register, refused with SLVERR; the clk-side reset `offset` cycles after the
  // response leaves; a nop BUS scan SweepSettle tck periods after the reset; CONTROL.
  task automatic bus_reset_trial(bit is_read, int offset, int unsigned phase_ps);
    bit [ADDR_W-1:0] addr = is_read ? ADDR_W'(32'h104) : ADDR_W'(32'h000);
    bit [31:0] word = rng.word() | 32'h0000_0100;  // never 0
    bit [1:0] want_resp = is_read ? RespOkay : RespSlverr;
    bit [MaxScan-1:0] bits = '0, out_bits, ctl_bits;
    bit done, busy, error;
    bit [1:0] resp;
    bit [31:0] data;
    int kind = is_read ? 0 : 1;
    int unmatched_before = n_bus_unmatched;
    string outcome;
    if (is_read) bus_write_check(addr, word);
    control_scan(1'b0, 1'b1, 1'b0);  // BUS_ERR_STICKY cleared
    align_tck(IrBus, phase_ps % (2 * ClkHalf));
    sweep_reset_done = 1'b0;
    fork
      reset_after_response(offset);
    join_none
    bits[1:0] = is_read ? OpRead : OpWrite;
    bits[36:5] = word;
    bits[BusHeaderLength+:ADDR_W] = addr;
    plain_scan(1'b0, bits, BusLength, out_bits);
    // the request crossing ties the response's departure to the TCK edges; a TCK period
    // stretched by the phase moves the edges that follow it against the departure
    drv.idle(phase_ps);
    while (!sweep_reset_done) run_idle(1);
    run_idle(SweepSettle);
    bits = '0;
    bits[BusHeaderLength+:ADDR_W] = addr;
    plain_scan(1'b0, bits, BusLength, out_bits);
    done  = out_bits[0];
    error = out_bits[1];
    busy  = out_bits[2];
    resp  = out_bits[4:3];
    data  = out_bits[36:5];
    if (!done && !busy) begin
      outcome = "cut";
      n_sweep_cut[kind][offset]++;
    end else if (done && !busy && resp == want_resp && error == want_resp[1] && data == word &&
                 out_bits[BusHeaderLength+:ADDR_W] == addr) begin
      outcome = "done";
      n_sweep_done[kind][offset]++;
    end else begin
      outcome = "WRONG";
      n_sweep_wrong[kind][offset]++;
      fail($sformatf(
           "%s reset %0d clk cycles after the response left (TCK half %0d ps, phase %0d ps): DONE %b BUSY %b ERROR %b RESP %0d DATA %h, the slave answered RESP %0d DATA %h",
           is_read ? "read" : "write",
           offset,
           drv.half_min_ps,
           phase_ps,
           done,
           busy,
           error,
           resp,
           data,
           want_resp,
           is_read ? word : 32'h0
           ));
    end
    // BUS_ERR_STICKY follows the reported response
    ctl_bits = '0;
    plain_scan(1'b1, MaxScan'(IrControl), IrLength, out_bits);
    plain_scan(1'b0, ctl_bits, ControlLength, ctl_bits);
    if (ctl_bits[CtlBusErr] != (outcome == "done" && want_resp[1]) && outcome != "WRONG")
      fail($sformatf(
           "%s reset %0d: BUS_ERR_STICKY %b after a %s access with RESP %0d",
           is_read ? "read" : "write",
           offset,
           ctl_bits[CtlBusErr],
           outcome,
           want_resp
           ));
    if (outcome == "WRONG" && ctl_bits[CtlBusErr] != error)
      fail($sformatf("BUS_ERR_STICKY %b with ERROR %b reported", ctl_bits[CtlBusErr], error));
    if (debug || outcome == "WRONG")
      $display(
          "sweep %s offset %0d phase %0d: %s%s",
          is_read ? "read" : "write",
          offset,
          phase_ps,
          outcome,
          (n_bus_unmatched != unmatched_before) ? " (reference mismatch)" : ""
      );
    wait_link();
  endtask

  task automatic bus_reset_sweep(int unsigned phases[$]);
    foreach (n_sweep_cut[kind, offset]) begin
      n_sweep_cut[kind][offset]   = 0;
      n_sweep_done[kind][offset]  = 0;
      n_sweep_wrong[kind][offset] = 0;
    end
    bus_delay_max = 0;  // the slave takes address and data at once and answers the next cycle
    foreach (phases[index]) begin
      for (int offset = 0; offset < SweepOffsets; offset++) begin
        bus_reset_trial(1'b1, offset, phases[index]);
        bus_reset_trial(1'b0, offset, phases[index]);
      end
    end
    for (int offset = 0; offset < SweepOffsets; offset++)
      $display(
          "reset %2d clk cycles after the response left: read cut %0d done %0d wrong %0d; write cut %0d done %0d wrong %0d",
          offset,
          n_sweep_cut[0][offset],
          n_sweep_done[0][offset],
          n_sweep_wrong[0][offset],
          n_sweep_cut[1][offset],
          n_sweep_done[1][offset],
          n_sweep_wrong[1][offset]
      );
    // the sweep must reach both sides of the race
    if (n_sweep_cut[0][0] == 0 || n_sweep_cut[1][0] == 0)
      fail("sweep: a reset right after the departure never cut the access");
    if (n_sweep_done[0][SweepOffsets-1] == 0 || n_sweep_done[1][SweepOffsets-1] == 0)
      fail("sweep: a reset 16 cycles after the departure never left the access completed");
  endtask

  // The status handshake: a RUNCTL capture at `capture_edge` tck edges after a reference edge,
  // a clk-side reset starting `offset` clk cycles after that edge. Every capture must show no
  // snapshot (STATUS_VALID 0) or one the clk side sent.
  int n_status_valid_near = 0, n_status_invalid_near = 0, n_status_wrong = 0;
  task automatic status_reset_trial(int offset, int capture_edge, int unsigned phase_ps);
    bit [MaxScan-1:0] bits = MaxScan'(runctl_update_bits('0)), out_bits;
    int unmatched_before = n_runctl_unmatched;
    align_tck(IrRunctl, phase_ps);
    run_idle(1);  // the reference edge
    sweep_reset_done = 1'b0;
    fork
      begin
        repeat (offset) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        sweep_reset_done = 1'b1;
      end
    join_none
    // Run-Test/Idle, Select-DR, Capture-DR: the capture at the edge that leaves Capture-DR
    run_idle(capture_edge);
    plain_scan(1'b0, bits, RunctlLength, out_bits);
    if (n_runctl_unmatched != unmatched_before) begin
      n_status_wrong++;
      $display(
          "status: reset %0d clk cycles after the reference edge, capture %0d tck edges after it (phase %0d ps): RUNCTL %h",
          offset, capture_edge + 3, phase_ps, out_bits[71:0]);
    end else if (out_bits[3]) n_status_valid_near++;
    else n_status_invalid_near++;
    while (!sweep_reset_done) run_idle(1);
    wait_link();
    // a snapshot again before the next trial
    wait_state(StRun);
  endtask

  task automatic status_reset_sweep(int unsigned phases[$]);
    bus_read_check(32'h000);
    foreach (phases[index]) begin
      for (int offset = 0; offset < 32; offset++) begin
        for (int capture_edge = 2; capture_edge <= 6; capture_edge += 2)
        status_reset_trial(offset, capture_edge, phases[index]);
      end
    end
    $display("status sweep: %0d captures with a snapshot, %0d without, %0d not sent",
             n_status_valid_near, n_status_invalid_near, n_status_wrong);
    if (n_status_valid_near == 0 || n_status_invalid_near == 0)
      fail("status sweep: the captures did not reach both sides of the reset");
  endtask

  // ------------------------------------------------------------------ refusal windows
  // TCK at one fixed half period, its rising edge placed `phase` ps after a rising clk edge.
  // Each trial places one update at a chosen tck edge against the edge the window is timed from;
  // the reference judges it (refused, accepted, or either inside the specification's range) and
  // the trial counts what the design did, by the offset the design's edges give.
  localparam int WindowEdges = 9;  // offsets 0 .. 8
  localparam int WindowRows = WindowEdges + 1;  // and one row for anything else
  int n_busy_window[WindowRows][2];  // [offset][accepted, refused]
  int n_link_window[2][2][WindowRows][2];  // [BUS, RUNCTL][clk-side, tck-side reset][offset][..]
  int n_window_gate[3];

  function automatic int window_row(longint offset);
    return (offset >= 0 && offset < WindowEdges) ? int'(offset) : WindowEdges;
  endfunction

  // clk held low from its next falling edge, and started again
  task automatic stop_clk();
    @(negedge clk);
    clk_stop = 1'b1;
  endtask

  task automatic start_clk();
    clk_stop = 1'b0;
    // "Duration": LINK_UP from 16 tck periods after the last reset edge with both clocks running
    if (link_settle_index < tck_count + 17) link_settle_index = tck_count + 17;
    if (status_settle_index < link_settle_index + StatusSettleEdges)
      status_settle_index = link_settle_index + StatusSettleEdges;
  endtask

  // After a trial: BUSY_STICKY read (the refusal) and cleared, an accepted access or command
  // finished, and the core running again.
  task automatic window_outcome(bit is_runctl, output bit refused);
    command_t command;
    run_idle(4);
    n_window_gate[last_gate]++;
    control_scan();
    refused = last_capture[CtlBusy];
    if (refused != last_refused)
      fail($sformatf(
           "BUSY_STICKY %b after an update the clk side shows %s",
           refused,
           last_refused ? "refused" : "accepted"
           ));
    if (refused) control_scan(1'b1, 1'b0, 1'b0);
    else if (!is_runctl) bus_poll();
    else begin
      wait_state(StHalted);
      command = '0;
      command.resume = 1'b1;
      runctl_scan(command);
      wait_state(StRun);
    end
  endtask

  // A read of the watch unit's ID (OKAY) started by a full BUS scan, then a second access
  // started `target` tck edges after the edge at which BUSY falls (planned from `lead`, the
  // edges from the first update to that fall in the previous trial at this phase). The second
  // scan captures just before its update. While BUSY is 1 it shifts one bit, so that
  // OP = {BUSY, ERROR} = write (to address 0, read-only: SLVERR), the update 3 edges after the
  // capture; once DONE is 1 it shifts none, so that OP = {ERROR, DONE} = read of address 0, the
  // update 2 edges after the capture.
  task automatic busy_trial(int target, int unsigned phase_ps, ref int lead);
    bit [MaxScan-1:0] bits = '0, out_bits;
    bit busy_now, unused_tdo, refused;
    longint first_index, update_index, first_fall;
    // edges from the first update to the capture: 2 at the least (Select-DR, Capture-DR)
    int capture_distance = lead + target - ((target <= 3) ? 3 : 2);
    if (capture_distance < 2) capture_distance = 2;
    bits[1:0] = OpRead;
    bits[36:5] = rng.word();
    bits[BusHeaderLength+:ADDR_W] = '0;
    align_tck(IrBus, phase_ps);
    drv.scan(1'b0, bits, BusLength, out_bits, '0, 1'b0, (capture_distance == 2) ? SEL_DR : RTI);
    first_index = tck_count;
    if (capture_distance > 2) begin
      repeat (capture_distance - 3) drv.step(1'b0);
      drv.step(1'b1);  // Run-Test/Idle -> Select-DR
    end
    drv.step(1'b0);  // Select-DR -> Capture-DR; the capture edge is next
    busy_now = u_dut.u_dr.outstanding_reg;
    if (busy_now) begin
      drv.clock(1'b0, 1'b0, unused_tdo);  // capture
      drv.clock(1'b1, 1'b0, unused_tdo);  // shift, to Exit1-DR
    end else begin
      drv.step(1'b1);  // capture, to Exit1-DR
    end
    drv.step(1'b1);  // Update-DR
    drv.step(1'b0);  // the update edge
    update_index = tck_count;
    if (update_index != first_index + capture_distance + (busy_now ? 3 : 2))
      fail("test error: the second update not at its planned edge");
    // the first access's BUSY falls by the update edge (else the update is refused) and an
    // accepted second access's no earlier than the fifth edge after it
    run_idle(2);
    first_fall = last_busy_fall;
    if (first_fall <= first_index) fail("test error: BUSY did not fall after the first update");
    window_outcome(1'b0, refused);
    lead = int'(first_fall - first_index);
    n_busy_window[window_row(update_index-first_fall)][refused]++;
    if (debug)
      $display(
          "busy window: %s %0d edges after BUSY fell (%0d after the first): %s",
          busy_now ? "write" : "read",
          update_index - first_fall,
          update_index - first_index,
          refused ? "refused" : "accepted"
      );
  endtask

  task automatic busy_window(int unsigned phases[$]);
    bus_delay_max = 0;  // the slave takes the address at once and answers the next cycle
    foreach (phases[index]) begin
      int lead = 6;
      busy_trial(WindowEdges - 1, phases[index], lead);  // measures the lead at this phase
      for (int target = 0; target < WindowEdges; target++) busy_trial(target, phases[index], lead);
    end
    $display("BUS update k tck edges after BUSY fell: accepted / refused");
    for (int row = 0; row < WindowRows; row++)
      $display(
          "  k %s: %0d / %0d",
          (row < WindowEdges) ? $sformatf(
              "%0d", row
          ) : "other",
          n_busy_window[row][0],
          n_busy_window[row][1]
      );
    $display("judged: refuse %0d, either %0d, accept %0d; of either: accepted %0d refused %0d",
             n_window_gate[GateRefuse], n_window_gate[GateMaybe], n_window_gate[GateAccept],
             n_maybe_accepted[0], n_maybe_refused[0]);
    // the range from the edge BUSY falls (refused) to 6 edges after it (accepted), every edge
    for (int row = 0; row < WindowEdges; row++)
      if (n_busy_window[row][0] + n_busy_window[row][1] == 0)
        fail($sformatf("busy window: no update %0d edges after BUSY fell", row));
  endtask

  // The tck side has left the link reset since edge `reference_index`.
  function automatic bit link_back(longint reference_index);
    return link_left_index >= reference_index && link_out_edges > 0;
  endfunction

  // An update `target` tck edges after the tck side leaves the link reset (from `lead`, the
  // edges from the reference edge to that one in the previous trial at this phase; -1 measures
  // it). The DR is shifted first and the TAP waits in Pause-DR. Clk-side reset: rst_n low for
  // two clk cycles with the link up. Tck-side reset: the TAP reset by TMS, then the IR and DR
  // scans, all with clk stopped (so that the link waits for them: after a TAP reset the IR is
  // IDCODE), clk started again at the reference edge.
  task automatic link_trial(bit is_runctl, bit tck_side, int target, int unsigned phase_ps,
                            ref int lead);
    bit [MaxScan-1:0] bits = '0, out_bits;
    bit [4:0] code = is_runctl ? IrRunctl : IrBus;
    int length = is_runctl ? RunctlLength : BusLength;
    command_t command = '0;
    longint reference_index, planned, update_index, offset;
    bit refused;
    int guard;
    command.halt = 1'b1;
    if (is_runctl) bits = MaxScan'(runctl_update_bits(command));
    else begin
      bits[1:0] = OpRead;
      bits[BusHeaderLength+:ADDR_W] = ADDR_W'(32'h004);
    end
    if (tck_side) begin
      align_tck(IrBypass, phase_ps);
      stop_clk();
      drv.reset_by_tms();
      plain_scan(1'b1, MaxScan'(code), IrLength, out_bits);
      drv.scan_to_pause(bits, length, out_bits);
      if (!probe_link_reset || !u_dut.lr_tck)
        fail("test error: the tck side left the link reset with clk stopped");
      start_clk();
    end else begin
      align_tck(code, phase_ps);
      drv.scan_to_pause(bits, length, out_bits);
      fork
        reset_clk_side(2);
      join_none
    end
    reference_index = tck_count;
    if (lead < 0) begin
      // measure: wait for the link, update well after it
      for (guard = 0; guard < 100 && !link_back(reference_index); guard++) drv.step(1'b0);
      planned = link_left_index + 10;
    end else planned = reference_index + lead + target;
    if (planned < tck_count + 3) planned = tck_count + 3;
    drv.update_from_pause(int'(planned - tck_count - 3));
    update_index = tck_count;
    for (guard = 0; guard < 100 && !link_back(reference_index); guard++) run_idle(1);
    if (guard >= 100) fail("the tck side never left the link reset");
    offset = update_index - link_left_index;
    lead   = int'(link_left_index - reference_index);
    // the specification's order of the two sides leaving
    if (!tck_side && !clk_left_first)
      fail("after a clk-side reset the clk side did not leave the link reset before the tck side");
    if (!clk_left_first) begin
      longint clk_fall_edges, tck_left_edges;
      int clk_after;
      wait (!u_dut.lr_clk);
      clk_fall_edges = edges_until(clk_times, lr_clk_fall_time);
      tck_left_edges = edges_until(clk_times, tck_times[link_left_index-1]);
      clk_after = int'(clk_fall_edges - tck_left_edges);
      if (clk_after > 3)
        fail($sformatf(
             "the clk side left the link reset %0d clk edges after the tck side", clk_after));
    end
    window_outcome(is_runctl, refused);
    n_link_window[is_runctl][tck_side][window_row(offset)][refused]++;
    if (debug)
      $display(
          "link window: %s update %0d edges after LINK_UP (%s reset, clk left %s): %s",
          is_runctl ? "RUNCTL" : "BUS",
          offset,
          tck_side ? "tck-side" : "clk-side",
          clk_left_first ? "first" : "after",
          refused ? "refused" : "accepted"
      );
    wait_link();
  endtask

  task automatic link_window(int unsigned phases[$]);
    bus_delay_max = 0;
    foreach (phases[index]) begin
      for (int kind = 0; kind < 4; kind++) begin
        bit is_runctl = kind[0];
        bit tck_side = kind[1];
        int lead = -1;
        link_trial(is_runctl, tck_side, 0, phases[index], lead);
        for (int target = 0; target < WindowEdges; target++)
        link_trial(is_runctl, tck_side, target, phases[index], lead);
      end
    end
    $display("update k tck edges after LINK_UP rose: accepted / refused");
    $display("  k: BUS clk-side, BUS tck-side, RUNCTL clk-side, RUNCTL tck-side reset");
    for (int row = 0; row < WindowRows; row++)
      $display(
          "  %s: %0d / %0d, %0d / %0d, %0d / %0d, %0d / %0d",
          (row < WindowEdges) ? $sformatf(
              "%0d", row
          ) : "other",
          n_link_window[0][0][row][0],
          n_link_window[0][0][row][1],
          n_link_window[0][1][row][0],
          n_link_window[0][1][row][1],
          n_link_window[1][0][row][0],
          n_link_window[1][0][row][1],
          n_link_window[1][1][row][0],
          n_link_window[1][1][row][1]
      );
    $display(
        "judged: refuse %0d, either %0d, accept %0d; of either: BUS accepted %0d refused %0d, RUNCTL accepted %0d refused %0d",
        n_window_gate[GateRefuse], n_window_gate[GateMaybe], n_window_gate[GateAccept],
        n_maybe_accepted[0], n_maybe_refused[0], n_maybe_accepted[1], n_maybe_refused[1]);
    for (int kind = 0; kind < 4; kind++)
      for (int row = 0; row < WindowEdges; row++)
        if (n_link_window[kind%2][kind/2][row][0] + n_link_window[kind%2][kind/2][row][1] == 0)
          fail($sformatf(
               "link window: no %s update %0d edges after LINK_UP (%s reset)",
               (kind % 2 == 1) ? "RUNCTL" : "BUS",
               row,
               (kind / 2 == 1) ? "tck-side" : "clk-side"
               ));
  endtask

  task automatic random_ops(int count);
    command_t command;
    for (int op = 0; op < count; op++) begin
      int kind = rng.below(100);
      // a new TCK speed now and then
      if (rng.chance(5)) begin
        int unsigned low = rng.range(2 * ClkHalf, 6 * ClkHalf);
        drv.set_half_range(low, low + rng.below(4 * ClkHalf));
      end
      if (kind < 25) begin
        bit [ADDR_W-1:0] addr;
        case (rng.below(
            8
        ))
          0: addr = ADDR_W'(rng.word()) | ADDR_W'(32'h1000);
          1: begin
            // unmapped in the watch unit (gaps, comparators and slots at or above NUM_CMP, the
            // high value halves at XLEN 32) and read-only identification registers
            bit [11:0] unmapped[14] = '{
                12'h00C,
                12'h02C,
                12'h048,
                12'h060,
                12'h0FC,
                12'h108,
                12'h110,
                12'h180,
                12'h1E4,
                12'h240,
                12'h800,
                12'hFFC,
                12'h000,
                12'h008
            };
            addr = ADDR_W'(unmapped[rng.below(14)]) | ADDR_W'(rng.below(4));
          end
          default:
          addr = ADDR_W'((rng.chance(50) ? 32'h100 + 32'h20 * rng.below(4) +
                          (rng.chance(50) ? 4 : 12) : 32'h200 + 32'h10 * rng.below(4) + 4));
        endcase
        if (rng.chance(50)) bus_read_check(addr);
        else bus_write_check(addr, rng.word());
      end else if (kind < 30) begin
        bus_write_check(rng.chance(50) ? 32'h014 : 32'h018, rng.word());
      end else if (kind < 50) begin
        command = '0;
        case (rng.below(
            6
        ))
          0: command.halt = 1'b1;
          1: command.resume = 1'b1;
          2: begin
            command.step = 1'b1;
            command.step_count = 16'(rng.range(0, 30));
          end
          3: begin
            command.set_mask = 1'b1;
            command.trig_mask = rng.chance(50) ? 8'h00 : 8'(rng.next());
            command.resume = rng.chance(50);
          end
          4: command = command_t'(rng.next());
          default: command.clear = 1'b1;
        endcase
        // CLEAR only while halted and not stepping (where no record is written)
        if (model.state != StHalted || model.stepping) command.clear = 1'b0;
        runctl_scan(command);
      end else if (kind < 65) begin
        status_read();
      end else if (kind < 72) begin
        control_scan(rng.chance(30), rng.chance(30), 1'b0);
      end else if (kind < 80) begin
        select_ir(5'(rng.next()));
        // nop updates: op 00 on BUS, no command bit on RUNCTL, no clear on CONTROL
        scan_dr(random_bits() & ~MaxScan'({4'hF, 20'h0, 5'h1F}), dr_length(ref_ir), rng.range(0, 3
                ));
      end else if (kind < 86) begin
        run_idle(rng.range(1, 60));
        drv.idle(rng.range(1, 200) * 1000);
      end else if (kind < 90 && no_busy) begin
        status_read();
      end else if (kind < 90) begin
        // busy: a held response and an update refused
        set_hold(1'b1);
        bus_op(OpRead, 32'h000, 0);
        run_idle(rng.range(1, 10));
        bus_op(rng.chance(50) ? OpRead : OpWrite, 32'h004, rng.word());
        set_hold(1'b0);
        bus_poll();
      end else if (kind < 94) begin
        // a reset of either side, in operation
        if (rng.chance(50)) begin
          reset_clk_side(rng.range(1, 4));
        end else begin
          select_ir(IrBypass);
          drv.goto_state(tap_state_e'(rng.below(NumTapStates)));
          if (rng.chance(50)) drv.reset_by_tms();
          else drv.reset_by_trst(rng.range(1, 3));
        end
        wait_link();
      end else begin
        select_ir(IrBypass);
        drv.goto_state(tap_state_e'(rng.below(NumTapStates)), rng.range(0, 3));
        if (ref_state == TLR || !(ref_state inside {RTI, SEL_DR, SEL_IR})) begin
          drv.reset_by_tms();
          wait_link();
        end
      end
      // a pending command must be presented before the next one can be judged
      run_idle(2);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned half_min, half_max;
    int ops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("tck_half_min=%d", half_min)) half_min = 2 * ClkHalf;
    if (!$value$plusargs("tck_half_max=%d", half_max)) half_max = half_min;
    if (!$value$plusargs("ops=%d", ops)) ops = 300;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 40;
    if (!$value$plusargs("halt_lat=%d", halt_lat_max)) halt_lat_max = 6;
    resume_lat_max = halt_lat_max;
    core_seed = seed * 3 + 1;
    rng = new(seed);
    bus_rng = new(seed * 5 + 2);
    model = new();
    tentative_model = new();
    foreach (trigger_latency_hist[index]) trigger_latency_hist[index] = 0;
    foreach (n_halts[index]) n_halts[index] = 0;
    foreach (n_ir_code[index]) n_ir_code[index] = 0;
    foreach (n_gate[source, gate]) n_gate[source][gate] = 0;
    foreach (n_maybe_refused[source]) begin
      n_maybe_refused[source]  = 0;
      n_maybe_accepted[source] = 0;
    end
    foreach (n_window_gate[gate]) n_window_gate[gate] = 0;
    foreach (n_busy_window[row, outcome]) n_busy_window[row][outcome] = 0;
    foreach (n_link_window[source, side, row, outcome])
    n_link_window[source][side][row][outcome] = 0;
    drv = new(pins, seed * 7 + 3);
    drv.set_half_range(half_min, half_max);
    drv.init_pins();
    // random phase of TCK against clk
    #(rng.range(0, 4 * ClkHalf));
    if (test_name == "directed") begin
      directed();
    end else if (test_name == "busy_window" || test_name == "link_window" ||
                 test_name == "bus_reset_sweep" || test_name == "status_reset_sweep") begin
      int unsigned phases[$];
      int unsigned phase;
      // TCK at one half period, the phases of its rising edge after a rising clk edge
      for (int index = 0; $value$plusargs($sformatf("phase%0d=%%d", index), phase); index++)
      phases.push_back(phase);
      if (phases.size() == 0) phases.push_back(ClkHalf / 2);
      drv.set_half_range(half_min, half_min);
      reset_clk_side(3);
      drv.reset_by_tms();
      check_idcode();
      wait_link();
      case (test_name)
        "busy_window": busy_window(phases);
        "link_window": link_window(phases);
        "bus_reset_sweep": bus_reset_sweep(phases);
        default: status_reset_sweep(phases);
      endcase
    end else begin
      reset_clk_side(rng.range(2, 6));
      if (rng.chance(50)) drv.reset_by_tms();
      else drv.reset_by_trst(2);
      check_idcode();
      wait_link();
      trig_enable = 1'b1;
      trig_rate   = 3;
      random_ops(ops);
      trig_enable = 1'b0;
    end
    run_idle(40);
    errors += drv.errors;
    $display("%0d TCK edges, %0d clk edges; DR scans %0d (%0d through Pause), IR scans %0d",
             tck_count, clk_count, n_scans, n_pause_scans, n_ir_scans);
    $display("bus: %0d accesses, %0d SLVERR, %0d DECERR, %0d BUSY captures, %0d updates refused",
             n_accesses, n_slverr, n_decerr, n_bus_busy_capture, n_bus_not_started);
    $display(
        "run control: %0d commands (%0d dropped), halts debugger %0d step %0d trigger %0d core %0d, step 1 %0d, step N %0d",
        n_commands, n_cmd_dropped, n_halts[CauseDebugger], n_halts[CauseStep],
        n_halts[CauseTrigger], n_halts[CauseCore], n_step_1, n_step_n);
    $display(
        "halt-on-trigger latency to halt_req in clk cycles: 1: %0d, 2: %0d, other: %0d; to halted at most %0d",
        trigger_latency_hist[1], trigger_latency_hist[2],
        trigger_latency_hist[0] + trigger_latency_hist[3] + trigger_latency_hist[4] + trigger_latency_hist[5] + trigger_latency_hist[6] + trigger_latency_hist[7],
        trigger_to_halted_max);
    $display("RUNCTL updates dropped with the link down: %0d", n_runctl_dropped);
    $display("resets: clk side %0d; trig_in cycles %0d, running cycles with a trigger unmasked %0d",
             n_clk_resets, n_trig_cycles, n_unmasked_run_cycles);
    if ((test_name == "directed" && trigger_latency_hist[1] == 0) || trigger_latency_hist[0] + trigger_latency_hist[2] +
        trigger_latency_hist[3] + trigger_latency_hist[4] + trigger_latency_hist[5] +
        trigger_latency_hist[6] + trigger_latency_hist[7] != 0)
      fail("halt on trigger not always one clk cycle");
    if (n_scans == 0 || n_accesses == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    time limit_ps;
    if (!$value$plusargs("time_limit_us=%d", limit_ps)) limit_ps = 200_000;
    #(limit_ps * 1_000_000);
    $display("ERROR: time limit");
    $display("TEST FAILED");
    $finish;
  end
endmodule
