// System test: three apron_trace monitors (EXT_TIMEBASE = 1), each on a core model running its
// own program from its own start cycle, through one apron_funnel whose ts_value drives every
// monitor. The merged stream is split by tid, each source's delta chain is rebuilt, and every
// RETIRE record's time must be the funnel time at which its core drove the completion pins.
// With +funnel_reset=C the funnel alone is reset once, at an empty moment from cycle C: the
// shared time jumps, the monitors report it (TS_STEP), records offered meanwhile are held off,
// and each source's first record after it (no START: FIRST) leaves as MALFORMED, type 15 with
// every other bit kept, so its chain is rebuilt from the type the monitor sent.
module tb_funnel_system;

  localparam int NCores = 3;
  localparam int W = 128;
  localparam int XLEN = 32;
  localparam int MaxCycles = 400000;
  localparam bit [11:0] MonCtrl = 12'h010;
  localparam bit [11:0] MonStatus = 12'h018;
  localparam bit [11:0] MonRetiredLo = 12'h088;
  localparam bit [11:0] MonDroppedLo = 12'h090;

  import "DPI-C" function int sys_load_core(
    input int index,
    input string elf,
    input int xlen,
    input int stages,
    input int sb_size,
    input int mem_lat,
    input int seed
  );
  import "DPI-C" function string sys_error();
  import "DPI-C" function longint sys_pin(
    input int index,
    input int cycle,
    input int pin
  );
  import "DPI-C" function longint sys_core_retired(input int index);

  logic clk = 1'b0;
  logic rst_n = 1'b0;  // the monitors' reset
  logic funnel_rst_n = 1'b0;  // the funnel's: with rst_n, and alone once with +funnel_reset
  always #5 clk = ~clk;

  // tap pins per core
  logic [NCores-1:0] tap_fetch_valid, tap_decode_fire, tap_exec_fire, tap_exec_kill;
  logic [NCores-1:0] tap_exec_redirect, tap_wb_en, tap_dmem_valid, tap_dmem_write, tap_pipe_empty;
  logic [XLEN-1:0] tap_fetch_pc[NCores], tap_decode_pc[NCores], tap_exec_target[NCores];
  logic [XLEN-1:0] tap_wb_data[NCores];
  logic [31:0] tap_decode_instr[NCores];
  logic [4:0] tap_wb_rd[NCores];
  logic tap_fetch_epoch[NCores], tap_decode_epoch[NCores];

  // monitor buses (one simple master each)
  logic [NCores-1:0] mon_awvalid, mon_wvalid, mon_arvalid;
  wire [NCores-1:0] mon_awready, mon_wready, mon_bvalid, mon_arready, mon_rvalid;
  logic [11:0] mon_addr [NCores];
  logic [31:0] mon_wdata[NCores];
  wire [1:0] mon_bresp[NCores], mon_rresp[NCores];
  wire [31:0] mon_rdata[NCores];

  // monitor streams into the funnel
  wire [NCores-1:0] s_tvalid, s_tready, s_tlast;
  wire [NCores*W-1:0] s_tdata;
  wire [63:0] ts_value;
  wire m_axis_tvalid;
  logic m_axis_tready;
  wire [W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [2:0] m_axis_tid;
  wire funnel_irq;
  wire funnel_awready, funnel_wready, funnel_bvalid, funnel_arready, funnel_rvalid;
  wire [1:0] funnel_bresp, funnel_rresp;
  wire [31:0] funnel_rdata;

  genvar g;
  generate
    for (g = 0; g < NCores; g++) begin : g_mon
      wire [7:0] violation_pulse;
      wire irq, trigger;
      apron_trace #(
          .XLEN        (XLEN),
          .SB_SIZE     (2),
          .TDATA_WIDTH (W),
          .FIFO_DEPTH  (16),
          .EXT_TIMEBASE(1)
      ) u_mon (
          .clk              (clk),
          .rst_n            (rst_n),
          .tap_fetch_valid  (tap_fetch_valid[g]),
          .tap_fetch_pc     (tap_fetch_pc[g]),
          .tap_fetch_epoch  (tap_fetch_epoch[g]),
          .tap_decode_fire  (tap_decode_fire[g]),
          .tap_decode_pc    (tap_decode_pc[g]),
          .tap_decode_instr (tap_decode_instr[g]),
          .tap_decode_epoch (tap_decode_epoch[g]),
          .tap_exec_fire    (tap_exec_fire[g]),
          .tap_exec_kill    (tap_exec_kill[g]),
          .tap_exec_redirect(tap_exec_redirect[g]),
          .tap_exec_target  (tap_exec_target[g]),
          .tap_wb_en        (tap_wb_en[g]),
          .tap_wb_rd        (tap_wb_rd[g]),
          .tap_wb_data      (tap_wb_data[g]),
          .tap_dmem_valid   (tap_dmem_valid[g]),
          .tap_dmem_write   (tap_dmem_write[g]),
          .tap_pipe_empty   (tap_pipe_empty[g]),
          .ts_value         (ts_value),
          .trig_in          (1'b0),
          .s_axil_awvalid   (mon_awvalid[g]),
          .s_axil_awready   (mon_awready[g]),
          .s_axil_awaddr    (mon_addr[g]),
          .s_axil_awprot    (3'b000),
          .s_axil_wvalid    (mon_wvalid[g]),
          .s_axil_wready    (mon_wready[g]),
          .s_axil_wdata     (mon_wdata[g]),
          .s_axil_wstrb     (4'hF),
          .s_axil_bvalid    (mon_bvalid[g]),
          .s_axil_bready    (1'b1),
          .s_axil_bresp     (mon_bresp[g]),
          .s_axil_arvalid   (mon_arvalid[g]),
          .s_axil_arready   (mon_arready[g]),
          .s_axil_araddr    (mon_addr[g]),
          .s_axil_arprot    (3'b000),
          .s_axil_rvalid    (mon_rvalid[g]),
          .s_axil_rready    (1'b1),
          .s_axil_rdata     (mon_rdata[g]),
          .s_axil_rresp     (mon_rresp[g]),
          .m_axis_tvalid    (s_tvalid[g]),
          .m_axis_tready    (s_tready[g]),
          .m_axis_tdata     (s_tdata[g*W+:W]),
          .m_axis_tlast     (s_tlast[g]),
          .violation_pulse  (violation_pulse),
          .irq              (irq),
          .trigger          (trigger)
      );
    end
  endgenerate

  apron_funnel #(
      .NUM_SOURCES(NCores),
      .TDATA_WIDTH(W),
      .IN_DEPTH   (4)
  ) u_funnel (
      .clk           (clk),
      .rst_n         (funnel_rst_n),
      .s_axis_tvalid (s_tvalid),
      .s_axis_tready (s_tready),
      .s_axis_tdata  (s_tdata),
      .s_axis_tlast  (s_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .ts_value      (ts_value),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(funnel_awready),
      .s_axil_awaddr (12'h0),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (funnel_wready),
      .s_axil_wdata  (32'h0),
      .s_axil_wstrb  (4'h0),
      .s_axil_bvalid (funnel_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (funnel_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(funnel_arready),
      .s_axil_araddr (12'h0),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (funnel_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (funnel_rdata),
      .s_axil_rresp  (funnel_rresp),
      .irq           (funnel_irq)
  );

  // ------------------------------------------------------------------ stimulus and history
  int unsigned rng_state;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  int offset[NCores];  // bench cycle in which each core's cycle 0 is driven
  int length[NCores];
  longint cycle;  // bench cycle, 0 = first cycle with rst_n high
  bit running;
  int tready_pm;
  // expected completions without kill per core: funnel time at the pins and the pc
  longint exp_time[NCores][$];
  longint exp_pc[NCores][$];
  longint issue_pc[NCores][$];
  bit empty_at[NCores][longint];  // funnel times at which the pins had pipe_empty
  // rebuilt per source
  bit in_session[NCores];
  longint chain[NCores];
  longint matched[NCores];
  longint marker_dropped[NCores];
  longint marker_covered[NCores];
  longint ends_seen[NCores];
  longint starts_seen[NCores];
  longint beats_of[NCores];
  longint source_beats;
  // the funnel reset alone: the bench cycle of the funnel's cycle 0, the records taken per
  // input (equal to beats_of when nothing is queued), the reset itself
  longint ts_base;
  longint taken[NCores];
  // the type of every record the funnel took from each monitor, oldest first, and the records
  // that left as MALFORMED
  bit [3:0] taken_type[NCores][$];
  int malformed_seen[NCores];
  bit funnel_reset_wanted;
  longint funnel_reset_at;  // the first cycle it may start (+funnel_reset)
  int funnel_reset_len;  // reset cycles
  int funnel_reset_left;
  bit funnel_reset_done;
  longint funnel_reset_cycle;  // its first reset cycle
  longint last_time_before;  // the funnel time in the cycle before it
  longint held_off[NCores];  // reset cycles with a monitor's record offered
  longint matched_after[NCores];  // RETIRE records whose pins came after the jump

  task automatic fail(string what);
    $fatal(1, "cycle %0d (funnel time %0d): %s", cycle, ts_value, what);
  endtask

  // The funnel time in the current bench cycle, all ones in a funnel reset cycle.
  function automatic longint funnel_time();
    return funnel_rst_n ? cycle - ts_base : -1;
  endfunction

  // Nothing taken is still in the funnel: every input's FIFO and the output slice are empty.
  function automatic bit funnel_empty();
    if (m_axis_tvalid) return 0;
    for (int k = 0; k < NCores; k++) if (taken[k] != beats_of[k]) return 0;
    return 1;
  endfunction

  function automatic bit all_started();
    for (int k = 0; k < NCores; k++) if (starts_seen[k] == 0) return 0;
    return 1;
  endfunction

  task automatic drive_core(int k);
    int c = int'(cycle) - offset[k];
    tap_fetch_valid[k]   = 1'(sys_pin(k, c, 0));
    tap_fetch_pc[k]      = XLEN'(sys_pin(k, c, 1));
    tap_fetch_epoch[k]   = 1'(sys_pin(k, c, 2));
    tap_decode_fire[k]   = 1'(sys_pin(k, c, 3));
    tap_decode_pc[k]     = XLEN'(sys_pin(k, c, 4));
    tap_decode_instr[k]  = 32'(sys_pin(k, c, 5));
    tap_decode_epoch[k]  = 1'(sys_pin(k, c, 6));
    tap_exec_fire[k]     = 1'(sys_pin(k, c, 7));
    tap_exec_kill[k]     = 1'(sys_pin(k, c, 8));
    tap_exec_redirect[k] = 1'(sys_pin(k, c, 9));
    tap_exec_target[k]   = XLEN'(sys_pin(k, c, 10));
    tap_wb_en[k]         = 1'(sys_pin(k, c, 11));
    tap_wb_rd[k]         = 5'(sys_pin(k, c, 12));
    tap_wb_data[k]       = XLEN'(sys_pin(k, c, 13));
    tap_dmem_valid[k]    = 1'(sys_pin(k, c, 14));
    tap_dmem_write[k]    = 1'(sys_pin(k, c, 15));
    tap_pipe_empty[k]    = 1'(sys_pin(k, c, 16));
  endtask

  // The pins as driven in this cycle: the ground truth. A core's cycle c is driven in bench
  // cycle offset + c. Up to a funnel reset that is the funnel time then (ts_value is checked
  // against the bench cycle every cycle); a monitor's delta chain counts its own cycles from
  // its START, so the expected time of a completion is the bench cycle, across a jump too.
  task automatic note_pins(int k);
    longint pin_time = longint'(offset[k]) + (cycle - longint'(offset[k]));
    if (tap_pipe_empty[k] && !funnel_reset_done) empty_at[k][funnel_time()] = 1;
    if (tap_decode_fire[k]) issue_pc[k].push_back(longint'(tap_decode_pc[k]));
    if (tap_exec_fire[k]) begin
      longint pc = -1;
      if (issue_pc[k].size() > 0) pc = issue_pc[k].pop_front();
      if (!tap_exec_kill[k]) begin
        exp_time[k].push_back(pin_time);
        exp_pc[k].push_back(pc);
      end
    end
  endtask

  // One beat of the merged stream: split by tid and rebuild that source's chain.
  task automatic take_beat();
    int k = int'(m_axis_tid);
    bit [3:0] rtype = m_axis_tdata[3:0];
    longint delta = longint'(m_axis_tdata[31:16]);
    longint wide = longint'(m_axis_tdata[127:64]);
    if (k >= NCores) fail($sformatf("tid %0d", k));
    if (rtype == 4'd8) begin
      source_beats++;
      // SOURCE TIME: the funnel time of its emission, one cycle before it is on m_axis at the
      // earliest
      if (wide >= longint'(ts_value)) fail("SOURCE record time not before its beat");
      return;
    end
    beats_of[k]++;
    begin
      bit [3:0] sent;
      sent = (taken_type[k].size() > 0) ? taken_type[k].pop_front() : 4'd0;
      if (rtype == 4'd15) begin
        // only the first record of a source after the funnel reset is malformed (FIRST)
        malformed_seen[k]++;
        if (!funnel_reset_done || malformed_seen[k] > 1 || sent == 4'd1)
          fail($sformatf("source %0d: a MALFORMED record (sent as type %0d)", k, sent));
        rtype = sent;
      end else if (rtype != sent) begin
        fail($sformatf("source %0d: record type %0d left as %0d", k, sent, rtype));
      end
    end
    case (rtype)
      4'd1: begin
        // the arming cycle's pins had pipe_empty at that funnel time; every START comes before
        // the funnel reset (it is only requested then), so its time is also a bench cycle
        if (funnel_reset_done) fail($sformatf("source %0d: START after the funnel reset", k));
        if (!empty_at[k].exists(wide))
          fail($sformatf(
               "source %0d: START at time %0d without pipe_empty on its pins then", k, wide));
        in_session[k] = 1;
        chain[k] = wide;
        starts_seen[k]++;
      end
      4'd2, 4'd3, 4'd4, 4'd5: begin
        if (!in_session[k])
          fail($sformatf("source %0d: record type %0d outside a session", k, rtype));
        chain[k] += delta;
        if (rtype == 4'd2) begin
          longint pc = longint'(m_axis_tdata[64+:XLEN]);
          if (exp_time[k].size() == 0)
            fail($sformatf("source %0d: RETIRE at time %0d with no completion left", k, chain[k]));
          if (exp_time[k][0] != chain[k] || (!m_axis_tdata[14] && exp_pc[k][0] != pc))
            fail($sformatf(
                 "source %0d: RETIRE rebuilt at time %0d pc %08h, the core completed at time %0d pc %08h",
                 k,
                 chain[k],
                 pc,
                 exp_time[k][0],
                 exp_pc[k][0]
                 ));
          if (funnel_reset_done && exp_time[k][0] >= ts_base) matched_after[k]++;
          void'(exp_time[k].pop_front());
          void'(exp_pc[k].pop_front());
          matched[k]++;
        end
      end
      4'd6: begin
        longint count = longint'(m_axis_tdata[63:32]);
        longint covered = 0;
        if (!in_session[k]) fail($sformatf("source %0d: MARKER outside a session", k));
        chain[k] += wide;
        // the dropped records are those of the event cycles up to the marker's own
        while (exp_time[k].size() > 0 && exp_time[k][0] <= chain[k]) begin
          void'(exp_time[k].pop_front());
          void'(exp_pc[k].pop_front());
          covered++;
        end
        if (covered > count)
          fail($sformatf(
               "source %0d: marker counts %0d drops but %0d completions are missing",
               k,
               count,
               covered
               ));
        marker_dropped[k] += count;
        marker_covered[k] += covered;
      end
      4'd7: begin
        if (!in_session[k]) fail($sformatf("source %0d: END outside a session", k));
        chain[k] += wide;
        in_session[k] = 0;
        ends_seen[k]++;
      end
      default: fail($sformatf("source %0d: record type %0d", k, rtype));
    endcase
  endtask

  // The funnel reset alone: requested by the sequence, started in the first cycle from
  // funnel_reset_at in which nothing taken is left in the funnel (a record taken before is
  // cleared with the FIFO, which no monitor could count), released after funnel_reset_len
  // cycles; the funnel's cycle 0 is then the release cycle.
  task automatic funnel_reset_step();
    if (!funnel_rst_n) begin
      funnel_reset_left--;
      if (funnel_reset_left == 0) begin
        funnel_rst_n = 1;
        ts_base = cycle;
        funnel_reset_done = 1;
      end
    end else if (funnel_reset_wanted && cycle >= funnel_reset_at && funnel_empty()) begin
      funnel_reset_wanted = 0;
      funnel_reset_cycle = cycle;
      last_time_before = cycle - 1 - ts_base;
      funnel_rst_n = 0;
      funnel_reset_left = funnel_reset_len;
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      #1;
      for (int k = 0; k < NCores; k++) drive_core(k);
      m_axis_tready = int'(rnd() % 1000) < tready_pm;
      funnel_reset_step();
      #2;
      if (rst_n && !funnel_rst_n) begin
        // a funnel reset cycle, the first included: nothing is taken, a record offered is
        // held off by its monitor; the slice was empty and stays so
        if (ts_value !== 64'hFFFF_FFFF_FFFF_FFFF)
          fail($sformatf("ts_value %h in a funnel reset cycle", ts_value));
        if (s_tready !== '0) fail($sformatf("s_axis_tready %b in a funnel reset cycle", s_tready));
        if (m_axis_tvalid) fail("m_axis_tvalid high in a funnel reset cycle");
        for (int k = 0; k < NCores; k++) begin
          if (s_tvalid[k]) held_off[k]++;
          note_pins(k);
        end
        cycle++;
      end else if (rst_n) begin
        if (ts_value !== 64'(cycle - ts_base))
          fail($sformatf(
               "ts_value %0d in bench cycle %0d (funnel cycle 0 at bench cycle %0d)",
               ts_value,
               cycle,
               ts_base
               ));
        for (int k = 0; k < NCores; k++) begin
          note_pins(k);
          if (s_tvalid[k] && s_tready[k]) begin
            taken[k]++;
            taken_type[k].push_back(s_tdata[k*W+:4]);
          end
        end
        if (m_axis_tvalid && m_axis_tready) take_beat();
        cycle++;
      end
    end
  end

  // ------------------------------------------------------------------ monitor bus
  task automatic mon_write(int k, bit [11:0] addr, bit [31:0] data);
    @(negedge clk);
    mon_addr[k] = addr;
    mon_wdata[k] = data;
    mon_awvalid[k] = 1;
    mon_wvalid[k] = 1;
    fork
      begin
        @(posedge clk);
        while (!mon_awready[k]) @(posedge clk);
        #1 mon_awvalid[k] = 0;
      end
      begin
        @(posedge clk);
        while (!mon_wready[k]) @(posedge clk);
        #1 mon_wvalid[k] = 0;
      end
    join
    while (!mon_bvalid[k]) @(posedge clk);
    if (mon_bresp[k] != 2'b00) fail($sformatf("monitor %0d: write 0x%03h refused", k, addr));
    @(negedge clk);
  endtask

  task automatic mon_read(int k, bit [11:0] addr, output bit [31:0] data);
    @(negedge clk);
    mon_addr[k] = addr;
    mon_arvalid[k] = 1;
    @(posedge clk);
    while (!mon_arready[k]) @(posedge clk);
    #1 mon_arvalid[k] = 0;
    while (!mon_rvalid[k]) @(posedge clk);
    data = mon_rdata[k];
    if (mon_rresp[k] != 2'b00) fail($sformatf("monitor %0d: read 0x%03h refused", k, addr));
    @(negedge clk);
  endtask

  // ------------------------------------------------------------------ sequence
  initial begin
    string elf[NCores];
    int stages[NCores];
    int seed;
    bit [31:0] value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tready=%d", tready_pm)) tready_pm = 900;
    funnel_reset_wanted = $value$plusargs("funnel_reset=%d", funnel_reset_at);
    if (!$value$plusargs("funnel_reset_len=%d", funnel_reset_len)) funnel_reset_len = 4;
    rng_state = 32'(seed) * 32'd2654435761 + 32'h1b873593;
    for (int k = 0; k < NCores; k++) begin
      string key;
      key = $sformatf("elf%0d=%%s", k);
      if (!$value$plusargs(key, elf[k])) $fatal(1, "no +elf%0d= given", k);
      stages[k] = 2 + (k % 2);
      length[k] = sys_load_core(k, elf[k], XLEN, stages[k], 2, 1 + k, seed + k);
      if (length[k] < 0) $fatal(1, "%s", sys_error());
      offset[k] = 3 + 41 * k + int'(rnd() % 20);
      $display("core %0d: %s, %0d stages, %0d cycles from bench cycle %0d, %0d retired", k, elf[k],
               stages[k], length[k], offset[k], sys_core_retired(k));
    end
    mon_awvalid = 0;
    mon_wvalid  = 0;
    mon_arvalid = 0;
    for (int k = 0; k < NCores; k++) begin
      mon_addr[k]   = 0;
      mon_wdata[k]  = 0;
      in_session[k] = 0;
    end
    m_axis_tready = 0;
    // random initial state, then monitors and funnel reset together
    running = 0;
    cycle = -1000000;
    for (int k = 0; k < NCores; k++) drive_core(k);
    repeat (4) @(posedge clk);
    #1;
    rst_n = 0;
    funnel_rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    // this is cycle 0, the first with rst_n high; the cycle loop runs from cycle 1 (the cores
    // start later, so their pins are idle until then)
    rst_n = 1;
    funnel_rst_n = 1;
    ts_base = 0;
    #2;
    if (ts_value !== 64'h0) fail($sformatf("ts_value %0d in cycle 0", ts_value));
    for (int k = 0; k < NCores; k++) if (tap_pipe_empty[k]) empty_at[k][0] = 1;
    cycle   = 1;
    running = 1;
    // run every program to its end, then let the streams drain
    begin
      int last_end;
      last_end = 0;
      for (int k = 0; k < NCores; k++)
      if (offset[k] + length[k] > last_end) last_end = offset[k] + length[k];
      if (funnel_reset_wanted) begin
        // the reset is requested once every source's START is out and no TS_STEP is set yet
        funnel_reset_wanted = 0;
        while (cycle < funnel_reset_at || !all_started()) @(negedge clk);
        for (int k = 0; k < NCores; k++) begin
          mon_read(k, MonStatus, value);
          if (value[6]) fail($sformatf("monitor %0d: TS_STEP set before the funnel reset", k));
        end
        funnel_reset_at = cycle;
        funnel_reset_wanted = 1;
        while (!funnel_reset_done && cycle < last_end) @(negedge clk);
        if (!funnel_reset_done)
          fail("the funnel was never empty for its reset while the cores ran");
        $display(
            "funnel reset alone in bench cycles %0d .. %0d (asked from %0d): funnel time %0d before it, 0 from bench cycle %0d",
            funnel_reset_cycle, ts_base - 1, funnel_reset_at, last_time_before, ts_base);
      end
      while (cycle < last_end + 200) @(negedge clk);
    end
    if (cycle > MaxCycles) fail("programs too long");
    // end every session: disable each monitor (END record, reason disable)
    for (int k = 0; k < NCores; k++) mon_write(k, MonCtrl, 32'h0);
    tready_pm = 1000;
    repeat (200) @(negedge clk);
    for (int k = 0; k < NCores; k++) begin
      bit [31:0] retired, dropped;
      mon_read(k, MonStatus, value);
      // the shared time jumps only at the funnel reset, and every monitor sees the jump
      if (value[6] !== funnel_reset_done)
        fail($sformatf("monitor %0d: TS_STEP %0b, funnel reset %0b", k, value[6], funnel_reset_done
             ));
      mon_read(k, MonRetiredLo, retired);
      mon_read(k, MonDroppedLo, dropped);
      $display(
          "source %0d: %0d RETIRE records rebuilt on the funnel's time axis, %0d completions dropped (markers count %0d drops), %0d START, %0d END, %0d beats; monitor RETIRED %0d DROPPED %0d",
          k, matched[k], marker_covered[k], marker_dropped[k], starts_seen[k], ends_seen[k],
          beats_of[k], retired, dropped);
      if (exp_time[k].size() != 0)
        fail($sformatf(
             "source %0d: %0d completions neither traced nor marked dropped", k, exp_time[k].size()
             ));
      if (ends_seen[k] != 1 || starts_seen[k] != 1)
        fail($sformatf("source %0d: %0d START and %0d END records", k, starts_seen[k], ends_seen[k]
             ));
      if (matched[k] == 0) fail($sformatf("source %0d: no RETIRE record", k));
      if (funnel_reset_done)
        $display(
            "source %0d: %0d record(s) after the funnel reset left as MALFORMED",
            k,
            malformed_seen[k]
        );
      if (funnel_reset_done)
        $display(
            "source %0d: %0d reset cycles with a record held off; %0d RETIRE records after the jump, on the chain %0d cycles ahead of the funnel time",
            k,
            held_off[k],
            matched_after[k],
            ts_base
        );
      if (longint'(retired) != matched[k] + marker_covered[k])
        fail($sformatf(
             "source %0d: monitor RETIRED %0d, traced and dropped %0d",
             k,
             retired,
             matched[k] + marker_covered[k]
             ));
    end
    if (funnel_reset_done) begin
      longint held;
      held = 0;
      for (int k = 0; k < NCores; k++) held += held_off[k];
      if (held == 0) fail("no monitor offered a record during the funnel reset");
    end
    $display("%0d SOURCE records in %0d cycles", source_beats, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
