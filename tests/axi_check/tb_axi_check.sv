// Top-level testbench of apron_axi_check: an AXI4 master and slave drive legal random traffic
// (or directed faults, or corrupted traffic) into the checker's pins, an AXI4-Lite master reads
// and writes its registers, and the reference of doc/axi_check.rst predicts error_pulse,
// trigger and irq every cycle and every bus response and read value.
module tb_axi_check;
  import axi_rules_pkg::*;
  import axi_traffic_pkg::*;
  import axi_check_ref_pkg::*;

  parameter int ADDR_W = 32;
  parameter int DATA_W = 64;
  parameter int ID_W = 4;
  parameter int MAX_WRITES = 4;
  parameter int MAX_READS = 4;
  localparam int DataBytes = DATA_W / 8;
  localparam int MaxErrors = 20;
  // STATUS bits of both directions' modes: W_PAUSED, R_PAUSED, W_SYNC_WAIT, R_SYNC_WAIT
  localparam bit [31:0] ModeBits = 32'h0000_0033;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b0;

  // ------------------------------------------------------------------ the checker's pins
  logic port_aresetn = 1'b0;
  logic [ID_W-1:0] axi_awid = '0;
  logic [ADDR_W-1:0] axi_awaddr = '0;
  logic [7:0] axi_awlen = '0;
  logic [2:0] axi_awsize = '0;
  logic [1:0] axi_awburst = '0;
  logic axi_awlock = 1'b0;
  logic [3:0] axi_awcache = '0;
  logic [2:0] axi_awprot = '0;
  logic [3:0] axi_awqos = '0;
  logic [3:0] axi_awregion = '0;
  logic axi_awvalid = 1'b0;
  logic axi_awready = 1'b0;
  logic [DATA_W-1:0] axi_wdata = '0;
  logic [DataBytes-1:0] axi_wstrb = '0;
  logic axi_wlast = 1'b0;
  logic axi_wvalid = 1'b0;
  logic axi_wready = 1'b0;
  logic [ID_W-1:0] axi_bid = '0;
  logic [1:0] axi_bresp = '0;
  logic axi_bvalid = 1'b0;
  logic axi_bready = 1'b0;
  logic [ID_W-1:0] axi_arid = '0;
  logic [ADDR_W-1:0] axi_araddr = '0;
  logic [7:0] axi_arlen = '0;
  logic [2:0] axi_arsize = '0;
  logic [1:0] axi_arburst = '0;
  logic axi_arlock = 1'b0;
  logic [3:0] axi_arcache = '0;
  logic [2:0] axi_arprot = '0;
  logic [3:0] axi_arqos = '0;
  logic [3:0] axi_arregion = '0;
  logic axi_arvalid = 1'b0;
  logic axi_arready = 1'b0;
  logic [ID_W-1:0] axi_rid = '0;
  logic [DATA_W-1:0] axi_rdata = '0;
  logic [1:0] axi_rresp = '0;
  logic axi_rlast = 1'b0;
  logic axi_rvalid = 1'b0;
  logic axi_rready = 1'b0;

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
  wire error_pulse;
  wire trigger;
  wire irq;

  apron_axi_check #(
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .ID_W      (ID_W),
      .MAX_WRITES(MAX_WRITES),
      .MAX_READS (MAX_READS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_aresetn  (port_aresetn),
      .axi_awid      (axi_awid),
      .axi_awaddr    (axi_awaddr),
      .axi_awlen     (axi_awlen),
      .axi_awsize    (axi_awsize),
      .axi_awburst   (axi_awburst),
      .axi_awlock    (axi_awlock),
      .axi_awcache   (axi_awcache),
      .axi_awprot    (axi_awprot),
      .axi_awqos     (axi_awqos),
      .axi_awregion  (axi_awregion),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_wdata     (axi_wdata),
      .axi_wstrb     (axi_wstrb),
      .axi_wlast     (axi_wlast),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_bid       (axi_bid),
      .axi_bresp     (axi_bresp),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_arid      (axi_arid),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_arsize    (axi_arsize),
      .axi_arburst   (axi_arburst),
      .axi_arlock    (axi_arlock),
      .axi_arcache   (axi_arcache),
      .axi_arprot    (axi_arprot),
      .axi_arqos     (axi_arqos),
      .axi_arregion  (axi_arregion),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_rid       (axi_rid),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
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
      .error_pulse   (error_pulse),
      .trigger       (trigger),
      .irq           (irq)
  );

  // ------------------------------------------------------------------ bench state
  string test_name;
  int unsigned seed;
  longint cyc = 0;
  int errors = 0;
  int checks = 0;
  rng_c rng;
  shape_t shape;
  master_c master;
  slave_c slave;
  lite_master_c lite;
  axi_check_ref_c ref_model;
  pins_t p;  // the traffic models' pins
  pins_t pd;  // the pins the checker sees this cycle
  lite_pins_t lp;
  bit models_on = 1'b1;  // the traffic models drive the pins (else a directed sequence)
  pins_t directed_pins;
  bit port_reset_req = 1'b0;
  int port_reset_left = 0;
  int quiet_after_reset = 0;
  int rst_left = 0;
  // expected AXI4-Lite answers, in order
  bit exp_b_err[$];
  bit [31:0] exp_r_data[$];
  bit exp_r_err[$];
  bit [31:0] read_value[int];  // tag -> data returned
  int next_tag = 1;
  // counts
  longint n_error_pulses = 0, n_triggers = 0, n_irq = 0, n_slverr = 0, n_port_resets = 0;
  longint n_checker_resets = 0, n_reg_reads = 0, n_reg_writes = 0;
  longint rule_seen[NumRules];
  longint n_w_paused = 0, n_r_paused = 0, n_w_drain = 0, n_r_drain = 0;
  longint n_w_sync_quiet = 0, n_r_sync_quiet = 0, n_w_pending_out = 0, n_r_pending_out = 0;
  int alone_rate = 0;  // percent of the legal runs' checker resets that leave the port running
  // corruption of the pins (fuzz runs): percent per cycle, times ten
  int corrupt_rate = 0;
  int reset_rate = 0;   // resets per 10,000 cycles
  int reg_rate = 3;     // percent of idle bus cycles that start a register access
  bit ref_only = 1'b0;  // the reference alone (a bench check without the checker's answers)
  longint first_pulse = -1;
  bit last_wr_err, last_rd_err;
  pins_t sched_pins[longint];  // directed pins planned for a bench cycle, taken before directed_pins
  longint rd_cycle[int];  // tag -> the cycle in which the register read was performed
  longint n_sync_apart = 0;  // cycles in which one direction alone left the sync wait

  function automatic void fail(input string what, input string detail = "");
    errors++;
    $display("ERROR cycle %0d: %s%s", cyc, what, detail);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endfunction

  // ------------------------------------------------------------------ pins
  function automatic void apply_pins(pins_t q);
    port_aresetn = q.port_aresetn;
    axi_awid = q.aw.id[ID_W-1:0];
    axi_awaddr = q.aw.addr[ADDR_W-1:0];
    axi_awlen = q.aw.len;
    axi_awsize = q.aw.size;
    axi_awburst = q.aw.burst;
    axi_awlock = q.aw.lock;
    axi_awcache = q.aw.cache;
    axi_awprot = q.aw.prot;
    axi_awqos = q.aw.qos;
    axi_awregion = q.aw.region;
    axi_awvalid = q.awvalid;
    axi_awready = q.awready;
    axi_wdata = q.wdata[DATA_W-1:0];
    axi_wstrb = q.wstrb[DataBytes-1:0];
    axi_wlast = q.wlast;
    axi_wvalid = q.wvalid;
    axi_wready = q.wready;
    axi_bid = q.bid[ID_W-1:0];
    axi_bresp = q.bresp;
    axi_bvalid = q.bvalid;
    axi_bready = q.bready;
    axi_arid = q.ar.id[ID_W-1:0];
    axi_araddr = q.ar.addr[ADDR_W-1:0];
    axi_arlen = q.ar.len;
    axi_arsize = q.ar.size;
    axi_arburst = q.ar.burst;
    axi_arlock = q.ar.lock;
    axi_arcache = q.ar.cache;
    axi_arprot = q.ar.prot;
    axi_arqos = q.ar.qos;
    axi_arregion = q.ar.region;
    axi_arvalid = q.arvalid;
    axi_arready = q.arready;
    axi_rid = q.rid[ID_W-1:0];
    axi_rdata = q.rdata[DATA_W-1:0];
    axi_rresp = q.rresp;
    axi_rlast = q.rlast;
    axi_rvalid = q.rvalid;
    axi_rready = q.rready;
  endfunction

  // the pins as the checker sees them, at its widths
  function automatic pins_t trim(pins_t q);
    pins_t t = q;
    t.aw.id = 8'(q.aw.id[ID_W-1:0]);
    t.ar.id = 8'(q.ar.id[ID_W-1:0]);
    t.bid = 8'(q.bid[ID_W-1:0]);
    t.rid = 8'(q.rid[ID_W-1:0]);
    t.aw.addr = mask_addr(q.aw.addr, ADDR_W);
    t.ar.addr = mask_addr(q.ar.addr, ADDR_W);
    t.wdata = MaxDataW'(q.wdata[DATA_W-1:0]);
    t.rdata = MaxDataW'(q.rdata[DATA_W-1:0]);
    t.wstrb = MaxDataBytes'(q.wstrb[DataBytes-1:0]);
    return t;
  endfunction

  function automatic pins_t idle_pins(bit aresetn);
    pins_t q = '{default: 0};
    q.port_aresetn = aresetn;
    return q;
  endfunction

  // ------------------------------------------------------------------ corruption (fuzz)
  function automatic void corrupt(ref pins_t q);
    case (rng.below(
        16
    ))
      0: q.awvalid = !q.awvalid;
      1: q.wvalid = !q.wvalid;
      2: q.bvalid = !q.bvalid;
      3: q.arvalid = !q.arvalid;
      4: q.rvalid = !q.rvalid;
      5: q.aw.addr ^= addr_t'(1) << rng.below(ADDR_W);
      6: q.wlast = !q.wlast;
      7: q.rlast = !q.rlast;
      8: q.wstrb ^= MaxDataBytes'(1) << rng.below(DataBytes);
      9: q.bresp = 2'(rng.next());
      10: q.rresp = 2'(rng.next());
      11: q.bid ^= 8'(1 << rng.below(ID_W));
      12: q.rid ^= 8'(1 << rng.below(ID_W));
      13: begin
        q.aw.burst = 2'(rng.next());
        q.aw.len   = 8'(rng.next());
        q.aw.size  = 3'(rng.next());
        q.aw.cache = 4'(rng.next());
        q.aw.lock  = 1'(rng.next());
      end
      14: begin
        q.ar.burst = 2'(rng.next());
        q.ar.len   = 8'(rng.next());
        q.ar.size  = 3'(rng.next());
        q.ar.cache = 4'(rng.next());
        q.ar.lock  = 1'(rng.next());
      end
      default: q.port_aresetn = 1'b0;
    endcase
  endfunction

  // ------------------------------------------------------------------ one cycle
  // At the falling edge: compare the checker's outputs of this cycle with the reference,
  // drive this cycle's pins and register accesses, and step the reference with them. One
  // process runs it (the test's tasks wait for tick_done), so that it is built once.
  event   tick_done;
  // for the messages only: the checker's rule vector of the capture cycle before
  rules_t dut_rules_seen;
  always @(posedge clk) dut_rules_seen <= u_dut.rules;
  always @(negedge clk) begin
    cycle_body();
    ->tick_done;
  end

  function automatic void cycle_body();
    lite_events_t ev;
    bit wr_err, rd_err;
    bit [31:0] rd_data;
    bit rst_now;
    cyc++;
    // outputs of this cycle
    if (error_pulse !== ref_model.error_pulse && !ref_only)
      fail($sformatf(
           "error_pulse %b, expected %b (reference's rules %h, the checker's %h)",
           error_pulse,
           ref_model.error_pulse,
           ref_model.last.rules,
           dut_rules_seen
           ), $sformatf(
           " judged pins: aresetn %b AW %b%b AR %b%b W %b%b B %b%b R %b%b; AR len %0d size %0d burst %0d",
           ref_model.prev.port_aresetn,
           ref_model.prev.awvalid,
           ref_model.prev.awready,
           ref_model.prev.arvalid,
           ref_model.prev.arready,
           ref_model.prev.wvalid,
           ref_model.prev.wready,
           ref_model.prev.bvalid,
           ref_model.prev.bready,
           ref_model.prev.rvalid,
           ref_model.prev.rready,
           ref_model.prev.ar.len,
           ref_model.prev.ar.size,
           ref_model.prev.ar.burst
           ));
    if (trigger !== ref_model.trigger && !ref_only)
      fail($sformatf("trigger %b, expected %b", trigger, ref_model.trigger));
    if (irq !== ref_model.irq && !ref_only)
      fail($sformatf("irq %b, expected %b", irq, ref_model.irq));
    checks++;
    if ((ref_only ? ref_model.error_pulse : error_pulse) === 1'b1 && first_pulse < 0)
      first_pulse = cyc;
    if ((ref_only ? ref_model.error_pulse : error_pulse) === 1'b1) n_error_pulses++;
    if (trigger === 1'b1) n_triggers++;
    if (irq === 1'b1) n_irq++;
    // the traffic
    rst_now = rst_left > 0;
    if (rst_left > 0) rst_left--;
    if (models_on) begin
      master.observe(p);
      slave.observe(p);
      if (port_reset_left > 0) begin
        port_reset_left--;
        master.reset();
        slave.reset();
        p = idle_pins(1'b0);
        p.aw = master.scramble_req(p.aw);
        if (port_reset_left == 0) quiet_after_reset = 1;
      end else if (quiet_after_reset > 0) begin
        // the first cycle after ARESETn rises: VALIDs stay low
        quiet_after_reset--;
        p = idle_pins(1'b1);
      end else begin
        p.port_aresetn = 1'b1;
        master.drive(p);
        slave.drive(p);
      end
      if (master.error != "") fail(master.error);
      if (slave.error != "") fail(slave.error);
      master.error = "";
      slave.error = "";
      pd = p;
      if (corrupt_rate > 0 && rng.below(1000) < corrupt_rate) corrupt(pd);
    end else if (sched_pins.exists(cyc)) begin
      // pins planned for this very cycle (the sync-wait tests' exact edges)
      pd = sched_pins[cyc];
      sched_pins.delete(cyc);
    end else pd = directed_pins;
    pd = trim(pd);
    apply_pins(pd);
    // the register bus
    lp.awready = s_axil_awready;
    lp.wready  = s_axil_wready;
    lp.bvalid  = s_axil_bvalid;
    lp.bresp   = s_axil_bresp;
    lp.arready = s_axil_arready;
    lp.rvalid  = s_axil_rvalid;
    lp.rdata   = s_axil_rdata;
    lp.rresp   = s_axil_rresp;
    lite.step(lp, ev);
    if (lite.error != "") begin
      if (!ref_only) fail(lite.error);
      lite.error = "";
    end
    s_axil_awvalid = lp.awvalid;
    s_axil_awaddr  = lp.awaddr;
    s_axil_awprot  = lp.awprot;
    s_axil_wvalid  = lp.wvalid;
    s_axil_wdata   = lp.wdata;
    s_axil_wstrb   = lp.wstrb;
    s_axil_bready  = lp.bready;
    s_axil_arvalid = lp.arvalid;
    s_axil_araddr  = lp.araddr;
    s_axil_arprot  = lp.arprot;
    s_axil_rready  = lp.rready;
    if (ev.b_taken) begin
      bit e = exp_b_err.size() ? exp_b_err.pop_front() : 1'b0;
      checks++;
      if (ev.b_resp !== (e ? RespSlverr : RespOkay) && !ref_only)
        fail($sformatf(
             "register write (tag %0d): BRESP %b, expected %b",
             ev.b_tag,
             ev.b_resp,
             e ? RespSlverr : RespOkay
             ));
      if (e) n_slverr++;
    end
    if (ev.r_taken) begin
      bit e = exp_r_err.size() ? exp_r_err.pop_front() : 1'b0;
      bit [31:0] d = exp_r_data.size() ? exp_r_data.pop_front() : 32'h0;
      checks++;
      if ((ev.r_resp !== (e ? RespSlverr : RespOkay) || ev.r_data !== d) && !ref_only)
        fail($sformatf(
             "register read (tag %0d): RRESP %b RDATA %h, expected %b %h",
             ev.r_tag,
             ev.r_resp,
             ev.r_data,
             e ? RespSlverr : RespOkay,
             d
             ));
      read_value[ev.r_tag] = ref_only ? d : ev.r_data;
      if (e) n_slverr++;
    end
    // the reference: this cycle's rst_n, pins and performed accesses
    rst_n = !rst_now;
    ref_model.step(!rst_now, pd, ev, wr_err, rd_data, rd_err);
    if (ev.wr_perform) last_wr_err = wr_err;
    if (ev.rd_perform) last_rd_err = rd_err;
    if (ev.rd_perform) rd_cycle[ev.rd_tag] = cyc;
    if (!rst_now) begin
      if (ev.wr_perform) begin
        exp_b_err.push_back(wr_err);
        n_reg_writes++;
      end
      if (ev.rd_perform) begin
        exp_r_data.push_back(rd_data);
        exp_r_err.push_back(rd_err);
        n_reg_reads++;
      end
      for (int k = 0; k < NumRules; k++) if (ref_model.last.enabled[k]) rule_seen[k]++;
      if (ref_model.last.w_paused_start) n_w_paused++;
      if (ref_model.last.r_paused_start) n_r_paused++;
      if (ref_model.last.w_drain) n_w_drain++;
      if (ref_model.last.r_drain) n_r_drain++;
      if (ref_model.last.w_sync_quiet) n_w_sync_quiet++;
      if (ref_model.last.r_sync_quiet) n_r_sync_quiet++;
      if (ref_model.last.w_pending_out) n_w_pending_out++;
      if (ref_model.last.r_pending_out) n_r_pending_out++;
      if (ref_model.last.w_sync_end != ref_model.last.r_sync_end) n_sync_apart++;
    end else begin
      // the checker's reset takes its bus slave too
      lite.reset();
      exp_b_err.delete();
      exp_r_data.delete();
      exp_r_err.delete();
      lp = '{default: 0};
      s_axil_awvalid = 0;
      s_axil_wvalid = 0;
      s_axil_arvalid = 0;
    end
  endfunction

  task automatic tick(int count = 1);
    repeat (count) @(tick_done);
  endtask

  // ------------------------------------------------------------------ register access
  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int tag = next_tag++;
    lite.push_write(addr, data, strb, tag);
    while (!lite.idle() || exp_b_err.size() != 0) tick();
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    int tag = next_tag++;
    lite.push_read(addr, tag);
    while (!lite.idle()) tick();
    data = read_value.exists(tag) ? read_value[tag] : 32'hDEAD_BEEF;
  endtask

  // queued accesses, answered by the reference while the traffic runs
  function automatic void reg_write_nb(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    lite.push_write(addr, data, strb, next_tag++);
  endfunction
  function automatic void reg_read_nb(bit [11:0] addr);
    lite.push_read(addr, next_tag++);
  endfunction

  task automatic reg_wait_idle();
    while (!lite.idle() || exp_b_err.size() != 0 || exp_r_data.size() != 0) tick();
  endtask

  // A random register access: mostly reads of live values, some clears and some refused
  // writes (configuration while enabled, read-only, unmapped).
  function automatic void random_reg_access(bit may_disable);
    int pick = int'(rng.below(100));
    bit [11:0] a;
    if (pick < 55) begin
      a = MappedRegs[rng.below($size(MappedRegs))];
      if (a == RegRuleCount) a = 12'(RegRuleCount + 4 * rng.below(NumRules));
      reg_read_nb(a);
      // a pair's high half after its low half
      if (a == RegCycleLo || a == RegWLatSumLo || a == RegRLatSumLo || a == RegCapCycleLo || a == RegCapAddrLo)
        reg_read_nb(a + 4);
    end else if (pick < 62)
      reg_write_nb(RegCtrl, {28'd0, 1'(rng.next()), 1'(rng.next()), 1'(rng.next()), 1'b1});
    else if (pick < 68)
      reg_write_nb(RegStickyLo + 4 * 12'(rng.below(2)), rng.next(), 4'(rng.next()));
    else if (pick < 72) reg_write_nb(RegIrqStatus, 32'h1);
    else if (pick < 76) reg_write_nb(RegIrqEnable, 32'(rng.below(2)));
    else if (pick < 82) begin
      // refused while enabled
      a = RegReadyTimeout + 4 * 12'(rng.below(4));
      reg_write_nb(a, rng.next(), 4'hF);
    end else if (pick < 88) begin
      // read-only
      reg_write_nb(12'(RegRuleCount + 4 * rng.below(NumRules)), rng.next());
    end else if (pick < 94) begin
      // unmapped
      bit [11:0] gaps[8] = '{
          12'h00C,
          12'h038,
          12'h03C,
          12'h068,
          12'h07C,
          12'h094,
          12'h0B4,
          12'h1C4
      };
      a = rng.chance(70) ? gaps[rng.below(8)] : 12'(12'h1C4 + 4 * rng.below('h3C0 / 4 + 250));
      if (rng.chance(50)) reg_read_nb(a);
      else reg_write_nb(a, rng.next());
    end else if (may_disable) begin
      // a configuration change: disable, write, enable
      reg_write_nb(RegCtrl, 32'h0);
      reg_write_nb(RegRuleEnLo, rng.chance(80) ? 32'hFFFF_FFFF : rng.next());
      reg_write_nb(RegRuleEnHi, rng.chance(80) ? 32'h0001_FFFF : rng.next());
      reg_write_nb(RegCtrl, 32'h1);
    end else reg_read_nb(RegStatus);
  endfunction

  // ------------------------------------------------------------------ resets
  // The checker's reset, by default with the port's (a system reset); alone, the port runs on
  // and the checker meets its transactions half done.
  task automatic checker_reset(int cycles = 3, bit with_port = 1'b1);
    reg_wait_idle();
    rst_left = cycles;
    if (with_port) port_reset_left = cycles + 1 + int'(rng.below(3));
    n_checker_resets++;
    tick(cycles);
  endtask

  task automatic port_reset(int cycles);
    port_reset_left = cycles;
    n_port_resets++;
  endtask

  task automatic configure(bit [15:0] ready_to, bit [15:0] resp_to, bit irq_en);
    reg_write_nb(RegCtrl, 32'h0);
    reg_write_nb(RegReadyTimeout, {16'd0, ready_to});
    reg_write_nb(RegRespTimeout, {16'd0, resp_to});
    reg_write_nb(RegIrqEnable, {31'd0, irq_en});
    reg_write_nb(RegCtrl, 32'h1);
    reg_wait_idle();
  endtask

  // Every register read once and compared with the reference.
  task automatic read_everything();
    bit [31:0] d;
    foreach (MappedRegs[k]) begin
      if (MappedRegs[k] == RegRuleCount) begin
        for (int r = 0; r < NumRules; r++) reg_read(12'(RegRuleCount + 4 * r), d);
      end else reg_read(MappedRegs[k], d);
    end
  endtask

  task automatic drain();
    longint limit = cyc + 20000;
    master.stop_new = 1;
    while ((master.outstanding() != 0 || p.awvalid || p.wvalid || p.arvalid || p.bvalid || p.rvalid
            || port_reset_left > 0) && cyc < limit)
      tick();
    if (cyc >= limit) fail("the traffic did not drain");
  endtask

  // ------------------------------------------------------------------ legal traffic
  task automatic run_legal(longint txns);
    longint start_done = master.n_writes_done + master.n_reads_done;
    longint limit = cyc + txns * 60 + 20000;
    // time-outs off or far beyond the slowest legal handshake and response of these runs
    bit [15:0] ready_to = rng.chance(50) ? 16'd0 : 16'd30000;
    bit [15:0] resp_to = rng.chance(50) ? 16'd0 : 16'd65000;
    configure(ready_to, resp_to, 1'(rng.below(2)));
    while (master.n_writes_done + master.n_reads_done - start_done < txns && cyc < limit) begin
      if (lite.idle() && exp_b_err.size() == 0 && rng.chance(reg_rate)) random_reg_access(1'b0);
      if (reset_rate > 0 && rng.below(10000) < reset_rate && port_reset_left == 0) begin
        if (rng.chance(50)) port_reset(1 + int'(rng.below(4)));
        else begin
          // alone, the checker synchronises by a quiet run or the next port reset
          bit with_port = alone_rate == 0 || !rng.chance(alone_rate);
          checker_reset(1 + int'(rng.below(3)), with_port);
          configure(ready_to, resp_to, 1'(rng.below(2)));
        end
      end
      tick();
    end
    if (cyc >= limit) fail("the legal run did not reach its transaction count");
    drain();
    reg_wait_idle();
    tick(4);
    read_everything();
  endtask

  // ------------------------------------------------------------------ directed sequences
  // The traffic models are drained and stopped; each call drives the checker's pins for
  // one cycle.

  function automatic req_t plain_req(bit [7:0] id, addr_t addr, bit [7:0] len, bit [2:0] size,
                                     bit [1:0] burst);
    req_t r;
    r.id = id;
    r.addr = addr;
    r.len = len;
    r.size = size;
    r.burst = burst;
    r.lock = 0;
    r.cache = 4'b0011;
    r.prot = 0;
    r.qos = 0;
    r.region = 0;
    return r;
  endfunction

  int fault_delay[NumRules];
  int fault_rule[NumRules];
  longint fault_pins_cycle;


  // The pins of the fault of rule `code`, one entry a cycle, from an idle port with empty
  // trackers; fault_at is the cycle whose pins make the rule fire.
  pins_t fault_seq[$];
  int fault_at;
  function automatic void dpins(pins_t q);
    fault_seq.push_back(q);
  endfunction
  function automatic void fault_pins(pins_t q);
    fault_at = fault_seq.size();
    fault_seq.push_back(q);
  endfunction

  function automatic void build_fault(int code);
    pins_t q = idle_pins(1'b1);
    int dbb = DataBytes;
    int max_size = log2_bytes(DataBytes);
    int x;
    // a random page and ID, so that the capture's ADDR and ID name this fault's request
    addr_t base = mask_addr(rng.next64() & ~addr_t'(64'hFFF), ADDR_W);
    bit [7:0] fid = 8'(rng.below(1 << ID_W));
    req_t r = plain_req(fid, base, 8'd0, 3'(max_size), BurstIncr);
    if (code < 5) begin
      // a VALID while the port is in reset
      q = idle_pins(1'b0);
      dpins(q);
      set_valid(q, code, 1'b1);
      fault_pins(q);
      dpins(idle_pins(1'b0));
    end else if (code < 15) begin
      x = code < 10 ? code - 5 : code - 10;
      q.aw = r;
      q.ar = r;
      q.bid = fid;
      q.rid = fid;
      q.rlast = 1;
      q.wlast = 1;
      q.wstrb = MaxDataBytes'((1 << dbb) - 1);
      set_valid(q, x, 1'b1);
      dpins(q);
      if (code < 10) set_valid(q, x, 1'b0);
      else begin
        case (x)
          0: q.aw.addr ^= 64'h40;
          1: q.wdata ^= 1;
          2: q.bresp ^= 2'b10;
          3: q.ar.addr ^= 64'h40;
          default: q.rdata ^= 1;
        endcase
      end
      fault_pins(q);
      dpins(q);
    end else if (code < 20) begin
      // VALID waiting READY_TIMEOUT cycles; the time-out was set to 5
      x = code - 15;
      q.aw = r;
      q.ar = r;
      q.wlast = 1;
      set_valid(q, x, 1'b1);
      repeat (4) dpins(q);
      fault_pins(q);
      dpins(q);
    end else if (code < 36) begin
      bit is_ar = code >= 28;
      int a = is_ar ? code - 28 : code - 20;
      case (a)
        0: r.burst = BurstReserved;
        1: begin
          r.burst = BurstWrap;
          r.len   = 2;
        end
        2: begin
          r.burst = BurstWrap;
          r.len   = 3;
          r.size  = 3'd1;
          r.addr  = base + 1;
        end
        3: begin
          r.burst = BurstFixed;
          r.len   = 16;
        end
        4: r.size = 3'(max_size + 1);
        5: begin
          r.len  = 1;
          r.addr = base + 64'h1000 - (64'd1 << max_size);
        end
        6: begin
          r.lock = 1;
          r.len  = 2;
          r.size = 0;
        end
        default: r.cache = 4'b0100;
      endcase
      if (is_ar) begin
        q.ar = r;
        q.arvalid = 1;
        q.arready = 1;
      end else begin
        q.aw = r;
        q.awvalid = 1;
        q.awready = 1;
      end
      fault_pins(q);
      dpins(idle_pins(1'b1));
    end else begin
      case (code)
        RWLastLead: begin
          // two beats of data first, then an address of one beat
          q.wvalid = 1;
          q.wready = 1;
          q.wstrb  = 1;
          q.wlast  = 0;
          dpins(q);
          q.wlast = 1;
          dpins(q);
          q = idle_pins(1'b1);
          q.aw = r;
          q.awvalid = 1;
          q.awready = 1;
          fault_pins(q);
        end
        RWNoBurst: begin
          q.wvalid = 1;
          q.wready = 1;
          q.wstrb  = 1;
          q.wlast  = 1;
          repeat (MAX_WRITES) dpins(q);
          fault_pins(q);
        end
        RWLast: begin
          // WLAST on the second beat of three
          r.len = 2;
          q.aw = r;
          q.awvalid = 1;
          q.awready = 1;
          dpins(q);
          q = idle_pins(1'b1);
          q.wvalid = 1;
          q.wready = 1;
          q.wstrb = 1;
          q.wlast = 0;
          dpins(q);
          q.wlast = 1;
          fault_pins(q);
        end
        RWStrb: begin
          r.size = 0;
          r.addr = base;
          q.aw = r;
          q.awvalid = 1;
          q.awready = 1;
          dpins(q);
          q = idle_pins(1'b1);
          q.wvalid = 1;
          q.wready = 1;
          q.wstrb = 2;
          q.wlast = 1;
          fault_pins(q);
        end
        RBNoWrite: begin
          q.bvalid = 1;
          q.bready = 1;
          q.bid = fid;
          fault_pins(q);
        end
        RBExokay, RWRespTimeout: begin
          q.aw = r;
          q.awvalid = 1;
          q.awready = 1;
          q.wvalid = 1;
          q.wready = 1;
          q.wlast = 1;
          q.wstrb = MaxDataBytes'((1 << dbb) - 1);
          dpins(q);
          q = idle_pins(1'b1);
          if (code == RBExokay) begin
            q.bvalid = 1;
            q.bready = 1;
            q.bid = fid;
            q.bresp = RespExokay;
            fault_pins(q);
          end else begin
            // RESP_TIMEOUT is 8: the age reaches it in the eighth capture cycle after the AW's
            repeat (7) dpins(q);
            fault_pins(q);
          end
        end
        RRNoRead: begin
          q.rvalid = 1;
          q.rready = 1;
          q.rid = fid;
          q.rlast = 1;
          fault_pins(q);
        end
        RRLast, RRExokay, RRRespTimeout: begin
          r.len = code == RRLast ? 8'd2 : 8'd0;
          q.ar = r;
          q.arvalid = 1;
          q.arready = 1;
          dpins(q);
          q = idle_pins(1'b1);
          if (code == RRRespTimeout) begin
            repeat (7) dpins(q);
            fault_pins(q);
          end else begin
            q.rvalid = 1;
            q.rready = 1;
            q.rid = fid;
            if (code == RRLast) begin
              // RLAST on the second beat of three
              q.rlast = 0;
              dpins(q);
            end
            q.rlast = 1;
            q.rresp = code == RRExokay ? RespExokay : RespOkay;
            fault_pins(q);
          end
        end
        RWOverflow: begin
          for (int k = 0; k < MAX_WRITES; k++) begin
            r.id = 8'(k);
            q.aw = r;
            q.awvalid = 1;
            q.awready = 1;
            dpins(q);
          end
          r.id = 8'(MAX_WRITES);
          q.aw = r;
          fault_pins(q);
        end
        default: begin  // RROverflow
          for (int k = 0; k < MAX_READS; k++) begin
            r.id = 8'(k);
            q.ar = r;
            q.arvalid = 1;
            q.arready = 1;
            dpins(q);
          end
          r.id = 8'(MAX_READS);
          q.ar = r;
          fault_pins(q);
        end
      endcase
      dpins(idle_pins(1'b1));
    end
  endfunction

  task automatic inject(int code);
    fault_seq.delete();
    fault_at = -1;
    build_fault(code);
    foreach (fault_seq[k]) begin
      if (k == fault_at) fault_pins_cycle = cyc + 1;
      directed_pins = fault_seq[k];
      tick();
    end
    directed_pins = idle_pins(1'b1);
  endtask

  function automatic void set_valid(ref pins_t q, input int channel, input bit value);
    case (channel)
      0: q.awvalid = value;
      1: q.wvalid = value;
      2: q.bvalid = value;
      3: q.arvalid = value;
      default: q.rvalid = value;
    endcase
  endfunction

  // One injected fault of every rule, each after legal traffic: flagged with its rule (the
  // captured RULE) by error_pulse within two cycles of the pins.
  task automatic run_faults();
    int flagged = 0;
    bit [31:0] info, rules_lo, rules_hi;
    for (int code = 0; code < NumRules; code++) begin
      longint pulse_at = -1;
      master.stop_new = 0;
      checker_reset(2);
      configure(code >= 15 && code < 20 ? 16'd5 : 16'd0,
                code == RWRespTimeout || code == RRRespTimeout ? 16'd8 : 16'd0, 1'b1);
      // legal traffic first, then a quiet port
      run_traffic_cycles(100 + int'(rng.below(300)));
      drain();
      reg_wait_idle();
      port_reset(2);
      while (port_reset_left > 0 || quiet_after_reset > 0) tick();
      tick();
      reg_write_nb(RegCtrl, 32'h3);  // clear the capture: the fault's is the first
      reg_write_nb(RegStickyLo, 32'hFFFF_FFFF);
      reg_write_nb(RegStickyHi, 32'h0001_FFFF);
      reg_wait_idle();
      models_on = 0;
      directed_pins = idle_pins(1'b1);
      tick(2);
      first_pulse = -1;
      inject(code);
      tick(4);
      pulse_at = first_pulse;
      reg_read_nb(RegCapInfo);
      reg_read_nb(RegCapRulesLo);
      reg_read_nb(RegCapRulesHi);
      reg_wait_idle();
      info = read_value[next_tag-3];
      rules_lo = read_value[next_tag-2];
      rules_hi = read_value[next_tag-1];
      // the rest of the capture, the sticky bits and the rule's counter (the reference checks)
      reg_read_nb(RegCapCycleLo);
      reg_read_nb(RegCapCycleHi);
      reg_read_nb(RegCapAddrLo);
      reg_read_nb(RegCapAddrHi);
      reg_read_nb(RegCapBeat);
      reg_read_nb(RegStickyLo);
      reg_read_nb(RegStickyHi);
      reg_read_nb(12'(RegRuleCount + 4 * code));
      reg_wait_idle();
      fault_rule[code]  = info[31] ? int'(info[5:0]) : -1;
      fault_delay[code] = pulse_at < 0 ? -1 : int'(pulse_at - fault_pins_cycle);
      if (fault_rule[code] == code && fault_delay[code] >= 0 && fault_delay[code] <= 2) flagged++;
      else
        fail($sformatf(
             "fault %0d %s: captured rule %0d (valid %0b), error_pulse %0d cycles after the pins",
             code,
             rule_name(
                 code
             ),
             int'(info[5:0]),
             info[31],
             fault_delay[code]
             ));
      $display(
          "tb_axi_check: figure: fault %0d %s flagged in %0d cycles as rule %0d %s (rules %h_%h)",
          code, rule_name(code), fault_delay[code], fault_rule[code],
          fault_rule[code] >= 0 ? rule_name(fault_rule[code]) : "none", rules_hi[16:0], rules_lo);
      models_on = 1;
      p = idle_pins(1'b0);
      checker_reset(2);
    end
    $display("tb_axi_check: figure: faults flagged with their rule within two cycles: %0d of %0d",
             flagged, NumRules);
  endtask

  task automatic run_traffic_cycles(int count);
    repeat (count) begin
      if (lite.idle() && exp_b_err.size() == 0 && rng.chance(reg_rate)) random_reg_access(1'b0);
      tick();
    end
  endtask


  // ------------------------------------------------------------------ registers
  bit [31:0] rd_value;

  // A read whose value the document fixes, beside the reference's answer.
  task automatic expect_reg(bit [11:0] addr, bit [31:0] value, string what);
    reg_read(addr, rd_value);
    checks++;
    if (rd_value !== value)
      fail($sformatf(
           "%s: read %h returned %h, the document's value is %h", what, addr, rd_value, value));
  endtask

  // An access whose response the document fixes (SLVERR or OKAY).
  task automatic expect_resp(bit write, bit [11:0] addr, bit err, bit [31:0] data = 32'hFFFF_FFFF,
                             bit [3:0] strb = 4'hF);
    bit e;
    if (write) reg_write_nb(addr, data, strb);
    else reg_read_nb(addr);
    while (!lite.idle()) tick();
    // the reference's answer was queued when the access was performed; the bench checked
    // the checker's against it; here the reference is checked against the document
    if (write) e = last_wr_err;
    else e = last_rd_err;
    checks++;
    if (e !== err)
      fail($sformatf(
           "%s of %h: the reference answers %s, the document %s",
           write ? "write" : "read",
           addr,
           e ? "SLVERR" : "OKAY",
           err ? "SLVERR" : "OKAY"
           ));
    reg_wait_idle();
  endtask

  // A register write performed in the capture cycle of a fault's pins: both in one cycle.
  task automatic race(bit [11:0] addr, bit [31:0] data, pins_t fault);
    int keep = lite.valid_rate;
    reg_wait_idle();
    lite.valid_rate = 100;
    reg_write_nb(addr, data);
    directed_pins = fault;
    tick();
    directed_pins = idle_pins(1'b1);
    reg_wait_idle();
    tick(3);
    lite.valid_rate = keep;
  endtask

  task automatic run_registers();
    bit [31:0] param = 0;
    bit [11:0] gaps[$];
    bit [11:0] ro[$];
    pins_t q;
    req_t r = plain_req(8'h1, addr_t'(64'hFFFF_FFF0_0000_1000), 8'd0, 3'd0, BurstReserved);
    param[0] = ADDR_W == 64;
    param[2:1] = DATA_W == 32 ? 2'd0 : DATA_W == 64 ? 2'd1 : 2'd2;
    param[7:4] = 4'(ID_W);
    param[12:8] = 5'(MAX_WRITES);
    param[20:16] = 5'(MAX_READS);
    param[31:24] = 8'd49;
    // a quiet port
    models_on = 0;
    directed_pins = idle_pins(1'b1);
    // reset values of the register map
    expect_reg(RegId, 32'h4150_4143, "ID");
    expect_reg(RegVersion, 32'h0001_0000, "VERSION");
    expect_reg(RegParam, param, "PARAM");
    expect_reg(RegCtrl, 32'h1, "CTRL");
    expect_reg(RegReadyTimeout, 0, "READY_TIMEOUT");
    expect_reg(RegRespTimeout, 0, "RESP_TIMEOUT");
    expect_reg(RegIrqEnable, 0, "IRQ_ENABLE");
    expect_reg(RegIrqStatus, 0, "IRQ_STATUS");
    expect_reg(RegRuleEnLo, 32'hFFFF_FFFF, "RULE_EN_LO");
    expect_reg(RegRuleEnHi, 32'h0001_FFFF, "RULE_EN_HI");
    expect_reg(RegStickyLo, 0, "STICKY_LO");
    expect_reg(RegCapInfo, 0, "CAP_INFO");
    expect_reg(RegWCompleted, 0, "W_COMPLETED");
    expect_reg(RegRuleCount + 4 * 48, 0, "RULE_COUNT 48");
    // every gap and the words above the map: SLVERR, read and write
    for (int a = 'h00C; a < 'h010; a += 4) gaps.push_back(12'(a));
    for (int a = 'h038; a < 'h040; a += 4) gaps.push_back(12'(a));
    for (int a = 'h068; a < 'h080; a += 4) gaps.push_back(12'(a));
    for (int a = 'h094; a < 'h0A0; a += 4) gaps.push_back(12'(a));
    for (int a = 'h0B4; a < 'h100; a += 4) gaps.push_back(12'(a));
    for (int a = 'h1C4; a < 'h200; a += 4) gaps.push_back(12'(a));
    for (int k = 0; k < 24; k++) gaps.push_back(12'('h200 + 4 * rng.below('h380)));
    gaps.push_back(12'hFFC);
    foreach (gaps[k]) begin
      expect_resp(0, gaps[k], 1);
      expect_resp(1, gaps[k], 1);
    end
    // read-only registers refuse writes; the configuration refuses them while enabled
    ro = '{
        RegId,
        RegVersion,
        RegParam,
        RegStatus,
        RegCapCycleLo,
        RegCapCycleHi,
        RegCapAddrLo,
        RegCapAddrHi,
        RegCapInfo,
        RegCapBeat,
        RegCapRulesLo,
        RegCapRulesHi,
        RegCycleLo,
        RegCycleHi,
        RegWCompleted,
        RegWLatMax,
        RegWLatSumLo,
        RegWLatSumHi,
        RegWHighWater,
        RegRCompleted,
        RegRLatMax,
        RegRLatSumLo,
        RegRLatSumHi,
        RegRHighWater
    };
    for (int k = 0; k < NumRules; k++) ro.push_back(12'(RegRuleCount + 4 * k));
    foreach (ro[k]) expect_resp(1, ro[k], 1);
    expect_resp(1, RegReadyTimeout, 1, 32'h7);
    expect_resp(1, RegRespTimeout, 1, 32'h7);
    expect_resp(1, RegRuleEnLo, 1, 32'h0);
    expect_resp(1, RegRuleEnHi, 1, 32'h0);
    expect_resp(1, RegReadyTimeout, 1, 32'h7, 4'h0);  // refused with no strobe too
    expect_resp(1, RegIrqEnable, 0, 32'h1);
    expect_resp(1, RegCtrl, 0, 32'h0);
    expect_resp(1, RegReadyTimeout, 0, 32'hABCD_1234, 4'h1);  // one byte
    expect_reg(RegReadyTimeout, 32'h0000_0034, "READY_TIMEOUT after a strobed byte");
    expect_resp(1, RegReadyTimeout, 0, 32'hABCD_5634, 4'h2);
    expect_reg(RegReadyTimeout, 32'h0000_5634, "READY_TIMEOUT after its second byte");
    expect_resp(1, RegReadyTimeout, 0, 32'h0, 4'h0);  // no strobe: no change
    expect_reg(RegReadyTimeout, 32'h0000_5634, "READY_TIMEOUT after a write with no strobe");
    expect_resp(1, RegRespTimeout, 0, 32'hFFFF_FFFF);
    expect_reg(RegRespTimeout, 32'h0000_FFFF, "RESP_TIMEOUT, 16 bits");
    expect_resp(1, RegRuleEnHi, 0, 32'hFFFF_FFFF);
    expect_reg(RegRuleEnHi, 32'h0001_FFFF, "RULE_EN_HI, 17 bits");
    expect_reg(RegCtrl, 32'h0, "CTRL disabled");
    expect_reg(12'h013, 32'h0, "CTRL with addr[1:0] set");
    expect_resp(1, RegReadyTimeout, 0, 32'h0);
    expect_resp(1, RegRespTimeout, 0, 32'h0);
    expect_resp(1, RegCtrl, 0, 32'h1);
    expect_resp(1, RegIrqEnable, 0, 32'h1);
    // a capture with a high address, the snapshots of the 64-bit pairs
    tick(2);
    q = idle_pins(1'b1);
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    directed_pins = q;
    tick();
    directed_pins = idle_pins(1'b1);
    tick(4);
    expect_reg(RegCapInfo, 32'h8000_0000 | (32'(r.id & 8'((1 << ID_W) - 1)) << 16) | 32'd20,
               "CAP_INFO of AW_BURST_RESERVED");
    expect_reg(RegCapAddrLo, 32'h0000_1000, "CAP_ADDR_LO");
    expect_reg(RegCapAddrHi, ADDR_W == 64 ? 32'hFFFF_FFF0 : 32'h0, "CAP_ADDR_HI");
    reg_read(RegCycleLo, rd_value);
    reg_read(RegCycleHi, rd_value);
    reg_read(RegCapCycleLo, rd_value);
    reg_read(RegCapCycleHi, rd_value);
    expect_reg(RegIrqStatus, 32'h1, "IRQ_STATUS after an error");
    expect_reg(RegStickyLo, 32'h0010_0000, "STICKY_LO after AW_BURST_RESERVED");
    expect_reg(RegRuleCount + 4 * 20, 32'h1, "RULE_COUNT 20");
    // clears in the cycle of an error: the capture is cleared and takes nothing, the
    // sticky bit, the interrupt status and the counter keep the event
    q.aw.burst = BurstReserved;
    race(RegCtrl, 32'h3, q);
    expect_reg(RegCapInfo, 32'h0, "CAP_INFO after CLEAR_CAPTURE in the cycle of an error");
    race(RegCtrl, 32'h5, q);
    expect_reg(RegRuleCount + 4 * 20, 32'h1, "RULE_COUNT 20 after CLEAR_COUNTERS with an error");
    race(RegStickyLo, 32'hFFFF_FFFF, q);
    expect_reg(RegStickyLo, 32'h0010_0000, "STICKY_LO cleared in the cycle of an error");
    race(RegIrqStatus, 32'h1, q);
    expect_reg(RegIrqStatus, 32'h1, "IRQ_STATUS cleared in the cycle of an error");
    // an error in the cycle after the clear is captured
    race(RegCtrl, 32'h3, idle_pins(1'b1));
    directed_pins = q;
    tick();
    directed_pins = idle_pins(1'b1);
    tick(4);
    reg_read(RegCapInfo, rd_value);
    checks++;
    if (!rd_value[31] && !ref_only) fail("no capture after CLEAR_CAPTURE");
    // a disabled rule: no pulse, no sticky bit, no count; then the checker disabled
    reg_write(RegCtrl, 32'h0);
    reg_write(RegRuleEnLo, 32'hFFEF_FFFF);
    reg_write(RegCtrl, 32'h3);
    reg_write(RegStickyLo, 32'hFFFF_FFFF);
    directed_pins = q;
    tick();
    directed_pins = idle_pins(1'b1);
    tick(4);
    expect_reg(RegStickyLo, 32'h0, "STICKY_LO with the rule disabled");
    expect_reg(RegCapInfo, 32'h0, "CAP_INFO with the rule disabled");
    reg_write(RegRuleEnLo, 32'hFFFF_FFFF);  // refused: enabled
    reg_write(RegCtrl, 32'h0);
    reg_write(RegRuleEnLo, 32'hFFFF_FFFF);
    directed_pins = q;
    tick();
    directed_pins = idle_pins(1'b1);
    tick(4);
    expect_reg(RegCapInfo, 32'h0, "CAP_INFO with CTRL.ENABLE 0");
    reg_write(RegCtrl, 32'h1);
    // statistics cleared in the cycle of a completion
    q = idle_pins(1'b1);
    q.ar = plain_req(8'h0, 64'h40, 8'd0, 3'd0, BurstIncr);
    q.arvalid = 1;
    q.arready = 1;
    directed_pins = q;
    tick();
    directed_pins = idle_pins(1'b1);
    tick(3);
    q = idle_pins(1'b1);
    q.rvalid = 1;
    q.rready = 1;
    q.rlast = 1;
    q.rid = 0;
    race(RegCtrl, 32'h9, q);
    expect_reg(RegRCompleted, 32'h1, "R_COMPLETED cleared in the cycle of a completion");
    reg_read(RegRLatSumLo, rd_value);
    reg_read(RegRLatSumHi, rd_value);
    reg_read(RegRLatMax, rd_value);
    reg_read(RegRHighWater, rd_value);
    reg_read(RegStatus, rd_value);
    // then random accesses of every kind with traffic and resets
    models_on = 1;
    p = idle_pins(1'b0);
    checker_reset(2);
    reg_rate = 30;
    for (int k = 0; k < 3000; k++) begin
      if (lite.idle() && exp_b_err.size() == 0 && rng.chance(reg_rate)) random_reg_access(1'b1);
      tick();
    end
    drain();
    reg_wait_idle();
    read_everything();
  endtask

  // ------------------------------------------------------------------ stress
  // More requests in flight than the checker tracks (the paused modes and their drains),
  // corrupted pins, time-outs, configuration changes, port and checker resets.
  task automatic run_stress(longint cycles);
    configure(16'(3 + rng.below(30)), 16'(10 + rng.below(200)), 1'b1);
    reg_rate = 8;
    for (longint k = 0; k < cycles; k++) begin
      if (lite.idle() && exp_b_err.size() == 0 && rng.chance(reg_rate)) random_reg_access(1'b1);
      if (k % 4000 == 3999) begin
        configure(16'(rng.chance(20) ? 0 : 3 + rng.below(30)), 16'(rng.chance(20
                  ) ? 0 : 10 + rng.below(200)), 1'(rng.below(2)));
      end
      if (reset_rate > 0 && rng.below(10000) < reset_rate && port_reset_left == 0) begin
        if (rng.chance(60)) port_reset(1 + int'(rng.below(3)));
        else begin
          checker_reset(1 + int'(rng.below(3)), rng.chance(50));
          configure(16'(3 + rng.below(30)), 16'(10 + rng.below(200)), 1'b1);
        end
      end
      tick();
    end
    corrupt_rate = 0;
    drain();
    reg_wait_idle();
    tick(4);
    read_everything();
  endtask


  // ------------------------------------------------------------------ limits
  // The counts' ends on a quiet port: beat counts past 511, ages and wait counts past 65,535
  // (time-outs of 65,535 fire once), the paused counts at their range ends and beyond.
  pins_t limit_seq[$];
  int limit_rep[$];
  int limit_status[$];  // a STATUS read's mode bits from the document, or -1
  function automatic void lpins(pins_t q, int count = 1);
    limit_seq.push_back(q);
    limit_rep.push_back(count);
    limit_status.push_back(-1);
  endfunction

  // MAX_WRITES + 1 AW beats from an empty list: the write direction pauses with
  // ADDR_PENDING and DATA_PENDING MAX_WRITES + 1.
  function automatic void lpaused_write();
    pins_t q = idle_pins(1'b1);
    lpins(idle_pins(1'b0), 2);
    lpins(idle_pins(1'b1), 2);
    lstatus();
    q.aw = plain_req(8'h0, addr_t'(64'h2000), 8'd0, 3'd0, BurstIncr);
    q.awvalid = 1;
    q.awready = 1;
    lpins(q, MAX_WRITES + 1);
  endfunction

  // A read of STATUS (an entry of no cycles): the paused flags and tracked counts; with
  // `modes`, the W_PAUSED, R_PAUSED, W_SYNC_WAIT and R_SYNC_WAIT bits it must show.
  function automatic void lstatus(int modes = -1);
    // two quiet cycles first, so that the last beats have been judged when STATUS is read
    lpins(idle_pins(1'b1), 2);
    lpins(idle_pins(1'b1), 0);
    limit_status[limit_status.size()-1] = modes;
  endfunction

  // A B beat after two quiet cycles: B_NO_WRITE when the write direction is tracked again.
  function automatic void lprobe_b();
    pins_t q = idle_pins(1'b1);
    lpins(q, 2);
    q.bvalid = 1;
    q.bready = 1;
    q.bid = 8'h1;
    lpins(q);
    lpins(idle_pins(1'b1), 2);
  endfunction

  function automatic void build_limits();
    pins_t q = idle_pins(1'b1);
    req_t  r = plain_req(8'h0, addr_t'(64'h2000), 8'd255, 3'd0, BurstIncr);
    // a write and a read of 256 beats that run on past 511 beats
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    q.ar = r;
    q.arvalid = 1;
    q.arready = 1;
    lpins(q);
    q = idle_pins(1'b1);
    q.wvalid = 1;
    q.wready = 1;
    q.wstrb = 0;
    q.wlast = 0;
    q.rvalid = 1;
    q.rready = 1;
    q.rid = 0;
    q.rlast = 0;
    lpins(q, 520);
    q.wlast = 1;
    q.rlast = 1;
    lpins(q);
    q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bready = 1;
    q.bid = 0;
    lpins(q);
    // a write and a read waiting 65,540 cycles for their responses, B waiting as long for
    // BREADY
    r.len = 0;
    q = idle_pins(1'b1);
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    q.ar = r;
    q.arvalid = 1;
    q.arready = 1;
    q.wvalid = 1;
    q.wready = 1;
    q.wlast = 1;
    q.wstrb = 1;
    lpins(q);
    q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bid = 0;
    lpins(q, 65540);
    q.bready = 1;
    q.rvalid = 1;
    q.rready = 1;
    q.rid = 0;
    q.rlast = 1;
    lpins(q);
    lpins(idle_pins(1'b1), 2);
    // the paused counts at their range ends. ADDR_PENDING below 0: M + 2 B beats for M + 1
    // writes take it out of range, and the direction waits for a quiet run (a B beat then is
    // not judged)
    lpaused_write();
    lstatus(32'h01);
    q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bready = 1;
    lpins(q, MAX_WRITES + 1);
    lstatus(32'h01);
    lpins(q);
    lstatus(32'h10);
    q = idle_pins(1'b1);
    q.wvalid = 1;
    q.wready = 1;
    q.wlast = 1;
    q.wstrb = 1;
    lpins(q, MAX_WRITES + 1);
    lprobe_b();
    lstatus(32'h10);
    // DATA_PENDING at -255 stays paused; one more data burst takes it out of range
    lpaused_write();
    q = idle_pins(1'b1);
    q.wvalid = 1;
    q.wready = 1;
    q.wlast = 1;
    q.wstrb = 1;
    lpins(q, MAX_WRITES + 1 + 255);
    lstatus(32'h01);
    lpins(q);
    lstatus(32'h10);
    // ADDR_PENDING and DATA_PENDING at 255 stay paused, and drain from there: 255 B beats and
    // 255 data bursts; a B beat with no write is judged again
    lpaused_write();
    q = idle_pins(1'b1);
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    lpins(q, 255 - (MAX_WRITES + 1));
    lstatus(32'h01);
    q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bready = 1;
    lpins(q, 255);
    lstatus(32'h01);
    q = idle_pins(1'b1);
    q.wvalid = 1;
    q.wready = 1;
    q.wlast = 1;
    q.wstrb = 1;
    lpins(q, 255);
    lstatus(32'h00);
    lprobe_b();
    // ADDR_PENDING alone above 255 (AW beats each with its data burst)
    lpaused_write();
    q = idle_pins(1'b1);
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    q.wvalid = 1;
    q.wready = 1;
    q.wlast = 1;
    q.wstrb = 1;
    lpins(q, 255 - (MAX_WRITES + 1));
    lstatus(32'h01);
    lpins(q);
    lstatus(32'h10);
    lprobe_b();
    // DATA_PENDING alone above 255 (AW beats each with a B beat)
    lpaused_write();
    q = idle_pins(1'b1);
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    q.bvalid = 1;
    q.bready = 1;
    lpins(q, 255 - (MAX_WRITES + 1));
    lstatus(32'h01);
    lpins(q);
    lstatus(32'h10);
    // READ_PENDING at 255 stays paused, at 256 it is out of range; its R beats are not judged
    lpins(idle_pins(1'b0), 2);
    lpins(idle_pins(1'b1), 2);
    q = idle_pins(1'b1);
    q.ar = r;
    q.arvalid = 1;
    q.arready = 1;
    lpins(q, 255);
    lstatus(32'h02);
    lpins(q);
    lstatus(32'h20);
    q = idle_pins(1'b1);
    q.rvalid = 1;
    q.rready = 1;
    q.rlast = 1;
    lpins(q, 256);
    lstatus(32'h20);
    // a port reset synchronises both directions; READ_PENDING drains from MAX_READS + 1, and an
    // R beat with no read is judged again
    lpins(idle_pins(1'b0), 2);
    lpins(idle_pins(1'b1), 2);
    lstatus(32'h00);
    q = idle_pins(1'b1);
    q.ar = r;
    q.arvalid = 1;
    q.arready = 1;
    lpins(q, MAX_READS + 1);
    lstatus(32'h02);
    q = idle_pins(1'b1);
    q.rvalid = 1;
    q.rready = 1;
    q.rlast = 1;
    lpins(q, MAX_READS + 2);
    lstatus(32'h00);
    lpins(idle_pins(1'b1), 4);
  endfunction

  task automatic run_limits();
    bit [31:0] d;
    models_on = 0;
    directed_pins = idle_pins(1'b1);
    tick(2);
    configure(16'hFFFF, 16'hFFFF, 1'b1);
    limit_seq.delete();
    limit_rep.delete();
    limit_status.delete();
    build_limits();
    foreach (limit_seq[k]) begin
      directed_pins = limit_seq[k];
      if (limit_rep[k] == 0) begin
        reg_read(RegStatus, d);
        $display("tb_axi_check: limits: STATUS %h at cycle %0d", d, cyc);
        checks++;
        if (limit_status[k] >= 0 && (d & ModeBits) !== 32'(limit_status[k]))
          fail($sformatf("limits: STATUS %h, the document's mode bits are %h", d, limit_status[k]));
      end
      tick(limit_rep[k]);
      if (k == 3) begin
        directed_pins = idle_pins(1'b1);
        read_everything();
      end
    end
    directed_pins = idle_pins(1'b1);
    tick(2);
    read_everything();
    expect_reg(RegWLatMax, 32'hFFFF, "W_LAT_MAX after a response 65,540 cycles late");
    expect_reg(RegRLatMax, 32'hFFFF, "R_LAT_MAX after a response 65,540 cycles late");
    expect_reg(RegRuleCount + 4 * RWRespTimeout, 32'h1, "W_RESP_TIMEOUT at 65,535: once");
    expect_reg(RegRuleCount + 4 * RRRespTimeout, 32'h1, "R_RESP_TIMEOUT at 65,535: once");
    expect_reg(RegRuleCount + 4 * (RReadyTimeout + ChB), 32'h1, "B_READY_TIMEOUT at 65,535: once");
    reg_read(RegStatus, d);
  endtask

  // ------------------------------------------------------------------ synchronisation
  // Directed pins of one cycle: a B beat and an R beat that no tracked transaction owns,
  // B_NO_WRITE and R_NO_READ wherever their direction is tracked.
  function automatic pins_t probe_pins();
    pins_t q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bready = 1;
    q.bid = 8'(rng.below(1 << ID_W));
    q.rvalid = 1;
    q.rready = 1;
    q.rid = 8'(rng.below(1 << ID_W));
    q.rlast = 1;
    q.rresp = RespOkay;
    return q;
  endfunction

  // One cycle of directed pins, then idle ones; returns the error pulses the checker gave
  // for it (its error_pulse comes two cycles after the pins).
  task automatic directed_beat(pins_t q, output longint pulses);
    longint pulses_before = n_error_pulses;
    directed_pins = q;
    tick();
    directed_pins = idle_pins(1'b1);
    tick(2);
    pulses = n_error_pulses - pulses_before;
  endtask

  task automatic expect_status(bit [31:0] mask, bit [31:0] value, string what);
    reg_read(RegStatus, rd_value);
    checks++;
    if ((rd_value & mask) !== value)
      fail($sformatf(
           "%s: STATUS %h, the document's bits (mask %h) are %h", what, rd_value, mask, value));
  endtask

  // The rule counters of the document's expectation: `expected` holds the rules that fired,
  // each once; every other counter reads 0.
  task automatic expect_rule_counts(rules_t expected, string what);
    for (int k = 0; k < NumRules; k++) begin
      reg_read(12'(RegRuleCount + 4 * k), rd_value);
      checks++;
      if (rd_value !== (expected[k] ? 32'd1 : 32'd0))
        fail($sformatf(
             "%s: RULE_COUNT %0d (%s) reads %0d, expected %0d",
             what,
             k,
             rule_name(
                 k
             ),
             rd_value,
             expected[k]
             ));
    end
  endtask

  // Probes of a direction in the sync wait at an exact quiet-run length: the checker's reset
  // alone on an idle port; a probe beat (ignored) restarts both quiet counts; after QUIET - 1
  // quiet cycles a probe is still ignored and restarts them; after QUIET it is judged.
  task automatic quiet_run_edges(bit [15:0] resp_to);
    int quiet = resp_to != 0 ? int'(resp_to) : 256;
    longint pulses;
    models_on = 0;
    directed_pins = idle_pins(1'b1);
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    configure(16'd0, resp_to, 1'b1);
    directed_beat(probe_pins(), pulses);
    checks++;
    if (pulses != 0) fail("a probe beat in the sync wait after the checker's reset was judged");
    // the probe's cycle and its two idle cycles are part of the next quiet run
    reg_read_nb(RegStatus);
    tick(quiet - 1 - 2);
    checks++;
    if ((read_value[next_tag-1] & ModeBits) !== 32'h30)
      fail(
          $sformatf(
          "STATUS %h in the sync wait, expected W_SYNC_WAIT and R_SYNC_WAIT", read_value[next_tag-1]
          ));
    directed_beat(probe_pins(), pulses);
    checks++;
    if (pulses != 0)
      fail($sformatf("a probe beat after %0d quiet cycles (QUIET - 1) was judged", quiet - 1));
    tick(quiet - 2);
    directed_beat(probe_pins(), pulses);
    checks++;
    if (pulses != 1)
      fail(
          $sformatf(
          "a probe beat after %0d quiet cycles (QUIET): %0d error pulses, expected 1", quiet, pulses
          ));
    expect_status(ModeBits, 32'h0, "after a quiet run of QUIET cycles");
    reg_read(RegCapInfo, rd_value);
    checks++;
    if ((rd_value[31] !== 1'b1 || rd_value[5:0] !== 6'(RBNoWrite)))
      fail($sformatf("CAP_INFO %h after the judged probe, expected rule B_NO_WRITE", rd_value));
    reg_read(RegCapRulesHi, rd_value);
    checks++;
    if (rd_value[16:0] !== 17'((1 << (RBNoWrite - 32)) | (1 << (RRNoRead - 32))))
      fail($sformatf(
           "CAP_RULES_HI %h after the judged probe, expected B_NO_WRITE and R_NO_READ", rd_value));
    // RESP_TIMEOUT lowered below the quiet count during a run: the run completes at once
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    configure(16'd0, 16'd1000, 1'b1);
    tick(500);
    expect_status(ModeBits, 32'h30, "500 quiet cycles with RESP_TIMEOUT 1000");
    configure(16'd0, 16'd100, 1'b1);
    directed_beat(probe_pins(), pulses);
    checks++;
    if (pulses != 1)
      fail($sformatf(
           "a probe beat after RESP_TIMEOUT was lowered below the quiet count: %0d error pulses",
           pulses
           ));
    // a port-reset cycle synchronises at once
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    directed_pins = idle_pins(1'b0);
    tick(2);
    directed_pins = idle_pins(1'b1);
    tick(2);
    expect_status(ModeBits, 32'h0, "a port reset after the checker's reset");
    directed_beat(probe_pins(), pulses);
    checks++;
    if (pulses != 1)
      fail($sformatf("a probe beat after a port reset: %0d error pulses, expected 1", pulses));
  endtask

  // The checker's reset alone amid legal traffic with writes and reads in flight: no error on
  // the legal traffic; once the port is idle for QUIET cycles neither direction is paused or in
  // the sync wait, and tracking has resumed (planted beats flagged, a legal write and read
  // completed and counted).
  task automatic run_sync_reset(int rst_cycles, bit [15:0] resp_to, int pre_cycles,
                                int post_cycles);
    int quiet = resp_to != 0 ? int'(resp_to) : 256;
    longint limit;
    longint pulses;
    bit [31:0] w_done, r_done;
    bit mid_bursts = 0;
    pins_t q;
    configure(16'd0, resp_to, 1'b1);
    run_traffic_cycles(pre_cycles);
    checks++;
    if (n_error_pulses != 0)
      fail($sformatf("%0d error pulses on tracked legal traffic before the reset", n_error_pulses));
    // a moment with a write burst and a read burst under way, and no register access
    reg_wait_idle();
    limit = cyc + 3000;
    while (cyc < limit) begin
      bit w_mid = 0, r_mid = 0;
      foreach (master.writes[k])
      if (master.writes[k].w_beats > 0 && !master.writes[k].w_complete()) w_mid = 1;
      foreach (master.reads[k]) if (master.reads[k].beats > 0) r_mid = 1;
      if (w_mid && r_mid && master.writes_started() > (MAX_WRITES > 1 ? 1 : 0)) begin
        mid_bursts = 1;
        break;
      end
      tick();
    end
    while (master.writes_started() == 0 || master.reads.size() == 0) tick();
    $display(
        "tb_axi_check: checker reset of %0d cycles at cycle %0d with %0d writes and %0d reads in flight%s",
        rst_cycles, cyc, master.writes_started(), master.reads.size(),
        mid_bursts ? ", a W burst and an R burst under way" : "");
    rst_left = rst_cycles;
    n_checker_resets++;
    tick(rst_cycles);
    configure(16'd0, resp_to, 1'b1);
    run_traffic_cycles(post_cycles);
    drain();
    reg_wait_idle();
    checks++;
    if (n_error_pulses != 0)
      fail($sformatf("%0d error pulses on legal traffic across the checker's reset", n_error_pulses
           ));
    // the port idle for QUIET cycles and more
    models_on = 0;
    directed_pins = idle_pins(1'b1);
    tick(quiet + 4);
    expect_status(ModeBits, 32'h0, "the port idle for QUIET cycles after the checker's reset");
    expect_reg(RegStickyLo, 32'h0, "STICKY_LO after legal traffic across the checker's reset");
    expect_reg(RegStickyHi, 32'h0, "STICKY_HI after legal traffic across the checker's reset");
    reg_read(RegCapInfo, rd_value);
    checks++;
    if (rd_value[31] !== 1'b0) fail($sformatf("CAP_INFO %h: a capture on legal traffic", rd_value));
    // tracking resumed: a legal write and read complete and count, then planted beats are flagged
    reg_read(RegWCompleted, w_done);
    reg_read(RegRCompleted, r_done);
    q = idle_pins(1'b1);
    q.aw = plain_req(8'h1, addr_t'(64'h3000), 8'd1, 3'd0, BurstIncr);
    q.awvalid = 1;
    q.awready = 1;
    q.ar = q.aw;
    q.arvalid = 1;
    q.arready = 1;
    q.wvalid = 1;
    q.wready = 1;
    q.wstrb = 1;
    q.wlast = 0;
    directed_pins = q;
    tick();
    q = idle_pins(1'b1);
    q.wvalid = 1;
    q.wready = 1;
    q.wstrb = 2;
    q.wlast = 1;
    q.rvalid = 1;
    q.rready = 1;
    q.rid = 8'h1;
    q.rlast = 0;
    directed_pins = q;
    tick();
    q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bready = 1;
    q.bid = 8'h1;
    q.rvalid = 1;
    q.rready = 1;
    q.rid = 8'h1;
    q.rlast = 1;
    directed_beat(q, pulses);
    checks++;
    if (pulses != 0) fail("a legal write and read after synchronisation flagged");
    expect_reg(RegWCompleted, w_done + 1, "W_COMPLETED after a write once synchronised");
    expect_reg(RegRCompleted, r_done + 1, "R_COMPLETED after a read once synchronised");
    first_pulse = -1;
    fault_pins_cycle = cyc + 1;
    directed_beat(probe_pins(), pulses);
    checks++;
    if ((pulses != 1 || first_pulse - fault_pins_cycle > 2))
      fail("planted B and R beats without a transaction after synchronisation: not flagged");
    reg_read(RegCapInfo, rd_value);
    checks++;
    if ((rd_value[31] !== 1'b1 || rd_value[5:0] !== 6'(RBNoWrite)))
      fail($sformatf("CAP_INFO %h after the planted beats, expected rule B_NO_WRITE", rd_value));
    expect_reg(RegStickyHi, 32'((1 << (RBNoWrite - 32)) | (1 << (RRNoRead - 32))),
               "STICKY_HI after the planted beats");
    // the quiet run's exact length, on an idle port
    quiet_run_edges(resp_to);
    read_everything();
  endtask

  // More outstanding transactions than a pending count holds (300 reads, then 300 writes,
  // each of one beat): each direction reports its capacity rule once, flags no legal beat
  // while its count is out of range, and is tracked again after a quiet run.
  task automatic run_paused_counts();
    longint pulses;
    pins_t  q;
    rules_t expected = '0;
    addr_t  base = addr_t'(64'h10_0000);
    models_on = 0;
    directed_pins = idle_pins(1'b1);
    tick(2);
    expect_status(ModeBits, 32'h0, "tracked after the system reset");
    for (int k = 0; k < 300; k++) begin
      q = idle_pins(1'b1);
      q.ar = plain_req(8'h5, base + addr_t'(64 * k), 8'd0, 3'(log2_bytes(DataBytes)), BurstIncr);
      q.arvalid = 1;
      q.arready = 1;
      directed_pins = q;
      tick();
    end
    // the count left its range: the read direction waits for a quiet run
    reg_read_nb(RegStatus);
    for (int k = 0; k < 300; k++) begin
      q = idle_pins(1'b1);
      q.rvalid = 1;
      q.rready = 1;
      q.rid = 8'h5;
      q.rlast = 1;
      q.rdata = MaxDataW'(k);
      directed_pins = q;
      tick();
    end
    checks++;
    if ((read_value[next_tag-1] & ModeBits) !== 32'h20)
      fail($sformatf("STATUS %h after 300 reads, expected R_SYNC_WAIT alone", read_value[next_tag-1]
           ));
    for (int k = 0; k < 300; k++) begin
      q = idle_pins(1'b1);
      q.aw = plain_req(8'h6, base + addr_t'(64 * k), 8'd0, 3'(log2_bytes(DataBytes)), BurstIncr);
      q.awvalid = 1;
      q.awready = 1;
      q.wvalid = 1;
      q.wready = 1;
      q.wlast = 1;
      q.wstrb = MaxDataBytes'((1 << DataBytes) - 1);
      directed_pins = q;
      tick();
    end
    // the read direction quiet for 300 cycles: tracked; the write direction waits
    reg_read_nb(RegStatus);
    for (int k = 0; k < 300; k++) begin
      q = idle_pins(1'b1);
      q.bvalid = 1;
      q.bready = 1;
      q.bid = 8'h6;
      directed_pins = q;
      tick();
    end
    checks++;
    if ((read_value[next_tag-1] & ModeBits) !== 32'h10)
      fail($sformatf(
           "STATUS %h after 300 writes, expected W_SYNC_WAIT alone", read_value[next_tag-1]));
    directed_pins = idle_pins(1'b1);
    tick(260);
    checks++;
    if (n_error_pulses != 2)
      fail($sformatf("%0d error pulses, expected 2 (R_OVERFLOW and W_OVERFLOW)", n_error_pulses));
    expected[RWOverflow] = 1;
    expected[RROverflow] = 1;
    expect_rule_counts(expected, "300 reads then 300 writes");
    expect_reg(RegStickyLo, 32'h0, "STICKY_LO after 300 reads then 300 writes");
    expect_reg(RegStickyHi, 32'((1 << (RWOverflow - 32)) | (1 << (RROverflow - 32))),
               "STICKY_HI after 300 reads then 300 writes");
    expect_status(ModeBits, 32'h0, "both directions quiet for QUIET cycles");
    // tracked again: beats without a transaction are flagged
    directed_beat(probe_pins(), pulses);
    checks++;
    if (pulses != 1) fail("planted B and R beats after the quiet run: not flagged");
    expected[RBNoWrite] = 1;
    expected[RRNoRead]  = 1;
    expect_rule_counts(expected, "planted beats after the quiet run");
    read_everything();
  endtask

  // ------------------------------------------------------------------ sync wait: corner cases
  // Directed edges of the sync wait: pins planned for exact bench cycles (pins driven in bench
  // cycle n are judged in capture cycle n + 1; a register read performed in cycle n returns the
  // values at the start of capture cycle n). After a VALID in the pins of cycle last_valid, a quiet run of
  // QUIET completes in capture cycle last_valid + 1 + QUIET, so the pins of last_valid + QUIET still restart it and
  // those of last_valid + 1 + QUIET are the first judged.
  int sync_expect[NumRules];  // the document's rule counts of the running sub-test
  bit sweep_hit_last, sweep_hit_first;

  function automatic void plan(longint at, pins_t q);
    if (at <= cyc) fail($sformatf("bench: pins planned for cycle %0d in cycle %0d", at, cyc));
    sched_pins[at] = q;
  endfunction

  task automatic run_until(longint at);
    while (cyc < at) tick();
  endtask

  function automatic bit [7:0] id_at_width(bit [7:0] id);
    return 8'(int'(id) & ((1 << ID_W) - 1));
  endfunction

  function automatic req_t full_req(bit [7:0] id, addr_t addr, bit [7:0] len);
    return plain_req(id, addr, len, 3'(log2_bytes(DataBytes)), BurstIncr);
  endfunction

  function automatic pins_t with_aw(pins_t q, req_t r);
    q.aw = r;
    q.awvalid = 1;
    q.awready = 1;
    return q;
  endfunction

  function automatic pins_t with_w(pins_t q, bit last);
    q.wvalid = 1;
    q.wready = 1;
    q.wlast  = last;
    q.wstrb  = MaxDataBytes'((1 << DataBytes) - 1);
    q.wdata  = MaxDataW'(rng.next());
    return q;
  endfunction

  function automatic pins_t with_b(pins_t q, bit [7:0] id);
    q.bvalid = 1;
    q.bready = 1;
    q.bid = id;
    q.bresp = RespOkay;
    return q;
  endfunction

  function automatic pins_t with_ar(pins_t q, req_t r);
    q.ar = r;
    q.arvalid = 1;
    q.arready = 1;
    return q;
  endfunction

  function automatic pins_t with_r(pins_t q, bit [7:0] id, bit last);
    q.rvalid = 1;
    q.rready = 1;
    q.rid = id;
    q.rlast = last;
    q.rresp = RespOkay;
    q.rdata = MaxDataW'(rng.next());
    return q;
  endfunction

  function automatic void set_ready(ref pins_t q, input int channel, input bit value);
    case (channel)
      0: q.awready = value;
      1: q.wready = value;
      2: q.bready = value;
      3: q.arready = value;
      default: q.rready = value;
    endcase
  endfunction

  // One cycle with an AW beat of one beat, its W beat (WLAST) and an AR beat.
  function automatic pins_t write_read(bit [7:0] aw_id, addr_t aw_addr, bit [7:0] ar_id,
                                       addr_t ar_addr, bit [7:0] ar_len);
    pins_t q = with_aw(idle_pins(1'b1), full_req(aw_id, aw_addr, 8'd0));
    return with_ar(with_w(q, 1'b1), full_req(ar_id, ar_addr, ar_len));
  endfunction

  // A beat (or VALID alone) on channel x only, with ID 1 and a fixed address.
  function automatic pins_t chan_pins(int x, bit ready);
    pins_t q = idle_pins(1'b1);
    case (x)
      ChAw: q = with_aw(q, full_req(8'h1, addr_t'(64'h4000), 8'd0));
      ChW: q = with_w(q, 1'b1);
      ChB: q = with_b(q, 8'h1);
      ChAr: q = with_ar(q, full_req(8'h1, addr_t'(64'h5000), 8'd0));
      default: q = with_r(q, 8'h1, 1'b1);
    endcase
    set_ready(q, x, ready);
    return q;
  endfunction

  // The checker's reset alone, with B and R beats on the pins through it and through the
  // configuration after it (not judged: both directions are in the sync wait); last_valid is the bench
  // cycle of the last beat, from which both quiet counts restart. With keep_beats the beats go
  // on after the return.
  task automatic sync_start(bit [15:0] ready_to, bit [15:0] resp_to, bit keep_beats,
                            output longint last_valid);
    models_on = 0;
    reg_wait_idle();
    sched_pins.delete();
    directed_pins = probe_pins();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    configure(ready_to, resp_to, 1'b0);
    last_valid = cyc;
    if (!keep_beats) directed_pins = idle_pins(1'b1);
    foreach (sync_expect[k]) sync_expect[k] = 0;
  endtask

  // The checker's reset alone on an idle port, then a port reset: both directions tracked with
  // empty lists, every count 0.
  task automatic tracked_start();
    longint last_valid;
    sync_start(16'd0, 16'd0, 1'b0, last_valid);
    directed_pins = idle_pins(1'b0);
    tick(2);
    directed_pins = idle_pins(1'b1);
    tick(2);
  endtask

  // Every RULE_COUNT against sync_expect.
  task automatic expect_sync_counts(string what);
    sched_pins.delete();
    directed_pins = idle_pins(1'b1);
    tick(3);
    for (int k = 0; k < NumRules; k++) begin
      reg_read(12'(RegRuleCount + 4 * k), rd_value);
      checks++;
      if (rd_value !== 32'(sync_expect[k]))
        fail($sformatf(
             "%s: RULE_COUNT %0d (%s) reads %0d, the document's count is %0d",
             what,
             k,
             rule_name(
                 k
             ),
             rd_value,
             sync_expect[k]
             ));
    end
  endtask

  // The captured rule and info, against the document's.
  task automatic expect_capture(int rule, int channel, bit [7:0] id, addr_t addr, int beat,
                                string what);
    bit [31:0] info, addr_lo, beat_word;
    reg_read(RegCapInfo, info);
    reg_read(RegCapAddrLo, addr_lo);
    reg_read(RegCapBeat, beat_word);
    checks++;
    if (info[31] !== 1'b1 || int'(info[5:0]) != rule || int'(info[10:8]) != channel ||
        info[23:16] !== id || addr_lo !== addr[31:0] || int'(beat_word[8:0]) != beat)
      fail($sformatf(
           "%s: CAP_INFO %h CAP_ADDR_LO %h CAP_BEAT %0d, the document's: rule %0d (%s) channel %0d ID %0h ADDR %h BEAT %0d",
           what,
           info,
           addr_lo,
           beat_word,
           rule,
           rule_name(
               rule
           ),
           channel,
           id,
           addr[31:0],
           beat
           ));
  endtask

  task automatic clear_capture_now();
    reg_write(RegCtrl, 32'h3);
    tick(2);
  endtask

  task automatic expect_modes(bit [31:0] modes, string what);
    reg_read(RegStatus, rd_value);
    checks++;
    if ((rd_value & ModeBits) !== modes)
      fail($sformatf(
           "%s: STATUS %h (read in cycle %0d), the document's mode bits are %h",
           what,
           rd_value,
           rd_cycle[next_tag-1],
           modes
           ));
  endtask

  // A quiet run broken in its last cycle by one VALID on one channel: that channel's direction
  // starts a new run there, the other synchronises on time. Pass 0 breaks it with a beat, pass 1
  // with VALID alone for one cycle, whose drop is judged in the sync wait (x_VALID_DROP, with the
  // tracker-derived info 0).
  task automatic run_sync_one_channel(bit [15:0] resp_to);
    int quiet = resp_to != 0 ? int'(resp_to) : 256;
    for (int pass = 0; pass < 2; pass++) begin
      for (int x = 0; x < 5; x++) begin
        bit w_dir = x <= ChB;
        int own_rule = w_dir ? RBNoWrite : RRNoRead;
        int other_rule = w_dir ? RRNoRead : RBNoWrite;
        string what = $sformatf(
            "QUIET %0d broken by %s on channel %0d", quiet, pass == 0 ? "a beat" : "VALID alone", x
        );
        longint last_valid, brk;
        pins_t q, own_probe;
        sync_start(16'd0, resp_to, 1'b0, last_valid);
        own_probe = w_dir ? with_b(idle_pins(1'b1), 8'h1) : with_r(idle_pins(1'b1), 8'h1, 1'b1);
        brk = last_valid + quiet;
        plan(brk, chan_pins(x, pass == 0));
        // the next cycle: the other direction's first judged beat; channel x keeps its payload
        q = chan_pins(x, 1'b1);
        set_valid(q, x, 1'b0);
        set_ready(q, x, 1'b0);
        q = w_dir ? with_r(q, 8'h1, 1'b1) : with_b(q, 8'h1);
        plan(brk + 1, q);
        sync_expect[other_rule]++;
        if (pass == 1) sync_expect[RValidDrop+x]++;
        // this direction's run restarted in brk: its probe at brk + QUIET still restarts it,
        // the one at brk + 2 QUIET + 1 is judged
        plan(brk + quiet, own_probe);
        plan(brk + 2 * quiet + 1, own_probe);
        sync_expect[own_rule]++;
        run_until(brk + 2);
        reg_read(RegStatus, rd_value);
        checks++;
        if (rd_cycle[next_tag-1] >= brk + quiet) fail({"bench: STATUS read too late, ", what});
        else if ((rd_value & ModeBits) !== (w_dir ? 32'h10 : 32'h20))
          fail($sformatf(
               "%s: STATUS %h after the other direction's run, expected %h",
               what,
               rd_value,
               w_dir ? 32'h10 : 32'h20
               ));
        run_until(brk + 2 * quiet + 4);
        expect_sync_counts(what);
        expect_modes(32'h0, what);
        if (pass == 1)
          expect_capture(RValidDrop + x, x, x == ChW ? 8'h0 : id_at_width(8'h1),
                         x == ChAw ? addr_t'(64'h4000) : x == ChAr ? addr_t'(64'h5000) : addr_t'(0),
                         0, what);
        else expect_capture(other_rule, w_dir ? ChR : ChB, id_at_width(8'h1), 0, 0, what);
      end
    end
  endtask

  // QUIET at 1 (beats every cycle never synchronise, one quiet cycle does), RESP_TIMEOUT raised
  // during a run (the run goes on to the new QUIET), and reporting off during a run (the quiet
  // counts run and restart whatever CTRL.ENABLE).
  task automatic run_sync_quiet_len();
    longint last_valid, restart;
    // QUIET 1
    sync_start(16'd0, 16'd1, 1'b1, last_valid);
    tick(40);
    expect_modes(32'h30, "QUIET 1 with a B and an R beat every cycle");
    last_valid = cyc;
    directed_pins = idle_pins(1'b1);
    plan(last_valid + 2, probe_pins());
    sync_expect[RBNoWrite]++;
    sync_expect[RRNoRead]++;
    run_until(last_valid + 4);
    expect_sync_counts("QUIET 1: one quiet cycle after the beats");
    expect_modes(32'h0, "QUIET 1: one quiet cycle after the beats");
    // RESP_TIMEOUT 300 raised to 1000 after 200 quiet cycles
    sync_start(16'd0, 16'd300, 1'b0, last_valid);
    run_until(last_valid + 200);
    configure(16'd0, 16'd1000, 1'b0);
    checks++;
    if (cyc >= last_valid + 290) fail("bench: the configuration took too long");
    plan(last_valid + 1000, probe_pins());
    plan(last_valid + 2001, probe_pins());
    sync_expect[RBNoWrite]++;
    sync_expect[RRNoRead]++;
    run_until(last_valid + 400);
    expect_modes(32'h30, "400 quiet cycles, RESP_TIMEOUT raised from 300 to 1000");
    run_until(last_valid + 2004);
    expect_sync_counts("RESP_TIMEOUT raised from 300 to 1000 during a quiet run");
    // reporting off: the quiet counts restart and run on
    for (int judged = 0; judged < 2; judged++) begin
      sync_start(16'd0, 16'd100, 1'b0, last_valid);
      reg_write(RegCtrl, 32'h0);
      restart = cyc + 2;
      plan(restart, probe_pins());
      run_until(restart + 60);
      reg_write(RegCtrl, 32'h1);
      checks++;
      if (cyc >= restart + 95) fail("bench: the enable took too long");
      plan(restart + 100 + judged, probe_pins());
      if (judged == 1) begin
        sync_expect[RBNoWrite]++;
        sync_expect[RRNoRead]++;
      end
      run_until(restart + 104);
      expect_sync_counts(
          $sformatf("a quiet run with CTRL.ENABLE 0, probe %s", judged ? "at QUIET + 1" : "at QUIET"
          ));
    end
  endtask

  // Ten STATUS reads in consecutive read slots around edge_cycle, the last capture cycle with
  // `mode_before`: each read's mode bits against the document's, by the cycle it was performed in.
  task automatic status_sweep(longint edge_cycle, int phase, bit [31:0] mode_before,
                              bit [31:0] mode_after, string what);
    int keep_valid = lite.valid_rate;
    int keep_ready = lite.ready_rate;
    int first_tag;
    reg_wait_idle();
    if (cyc >= edge_cycle - 14 + phase) fail({"bench: sweep started late, ", what});
    run_until(edge_cycle - 14 + phase);
    lite.valid_rate = 100;
    lite.ready_rate = 100;
    first_tag = next_tag;
    repeat (10) reg_read_nb(RegStatus);
    reg_wait_idle();
    lite.valid_rate = keep_valid;
    lite.ready_rate = keep_ready;
    for (int t = first_tag; t < next_tag; t++) begin
      bit [31:0] expected = rd_cycle[t] <= edge_cycle ? mode_before : mode_after;
      checks++;
      if (rd_cycle[t] == edge_cycle) sweep_hit_last = 1;
      if (rd_cycle[t] == edge_cycle + 1) sweep_hit_first = 1;
      if ((read_value[t] & ModeBits) !== expected)
        fail($sformatf(
             "%s: STATUS %h read %0d cycles after the edge, the document's mode bits are %h",
             what,
             read_value[t],
             rd_cycle[t] - edge_cycle,
             expected
             ));
    end
  endtask

  task automatic sweep_verdict(string what);
    checks++;
    if (!sweep_hit_last || !sweep_hit_first)
      fail({"bench: no STATUS read fell on both sides of the edge, ", what});
    sweep_hit_last  = 0;
    sweep_hit_first = 0;
  endtask

  // The exact cycles of the mode changes, STATUS read at every offset across four phases, and
  // the first judged beat: from rst_n (the capture registers reset, so its first cycle is quiet
  // whatever the pins did in the reset); the paused mode's start, its pending count leaving
  // its range (write: ADDR_PENDING below 0, read: READ_PENDING above 255) and the quiet run.
  task automatic run_sync_status_edges();
    int quiet = 256;
    longint time0, start, c_edge;
    bit [31:0] mode_w_paused = 32'h01, mode_r_paused = 32'h02;
    for (int phase = 0; phase < 4; phase++) begin
      models_on = 0;
      reg_wait_idle();
      sched_pins.delete();
      foreach (sync_expect[k]) sync_expect[k] = 0;
      directed_pins = probe_pins();
      rst_left = 2;
      n_checker_resets++;
      tick(2);
      directed_pins = idle_pins(1'b1);
      time0 = cyc + 1;  // capture time 0
      plan(time0 + quiet - 1, probe_pins());
      sync_expect[RBNoWrite]++;
      sync_expect[RRNoRead]++;
      status_sweep(time0 + quiet - 1, phase, 32'h30, 32'h0, "from rst_n");
      expect_sync_counts("the first judged beat after rst_n");
    end
    sweep_verdict("from rst_n");
    for (int dir = 0; dir < 2; dir++) begin
      int max_n = dir == 0 ? MAX_WRITES : MAX_READS;
      string dir_name = dir == 0 ? "write" : "read";
      bit [31:0] paused = dir == 0 ? mode_w_paused : mode_r_paused;
      bit [31:0] waiting = dir == 0 ? 32'h10 : 32'h20;
      int overflow_rule = dir == 0 ? RWOverflow : RROverflow;
      int probe_rule = dir == 0 ? RBNoWrite : RRNoRead;
      pins_t probe = dir == 0 ? with_b(idle_pins(1'b1), 8'h5) : with_r(idle_pins(1'b1), 8'h5, 1'b1);
      for (int phase = 0; phase < 4; phase++) begin
        tracked_start();
        start = cyc + 20;
        // MAX + 1 address beats, the last overflows in capture start + MAX + 1
        for (int k = 0; k <= max_n; k++) begin
          req_t r = full_req(8'h5, addr_t'(64'h10_0000 + 64 * k), 8'd0);
          plan(start + k, dir == 0 ? with_aw(idle_pins(1'b1), r) : with_ar(idle_pins(1'b1), r));
        end
        sync_expect[overflow_rule]++;
        c_edge = start + max_n + 1;
        status_sweep(c_edge, phase, 32'h0, paused, {dir_name, ": the paused mode's start"});
        start = cyc + 20;
        if (dir == 0) begin
          // MAX + 2 B beats take ADDR_PENDING (MAX + 1) below 0 in capture start + MAX + 2
          for (int k = 0; k < max_n + 2; k++) plan(start + k, with_b(idle_pins(1'b1), 8'h5));
          c_edge = start + max_n + 2;
        end else begin
          // READ_PENDING (MAX + 1) reaches 256 with the 255 - MAX-th more AR beat
          for (int k = 0; k < 255 - max_n; k++)
          plan(start + k, with_ar(idle_pins(1'b1), full_req(8'h5, addr_t'(64'h20_0000), 8'd0)));
          c_edge = start + 255 - max_n;
        end
        status_sweep(c_edge, phase, paused, waiting, {dir_name, ": a pending count out of its range"
                     });
        // the quiet run from the out-of-range cycle: complete in c_edge + QUIET
        c_edge = c_edge + quiet;
        plan(c_edge, probe);
        sync_expect[probe_rule]++;
        status_sweep(c_edge, phase, waiting, 32'h0, {dir_name, ": the quiet run after the count"});
        expect_sync_counts({dir_name, ": the paused mode, its count out of range, the quiet run"});
      end
      sweep_verdict({dir_name, " paused and sync-wait edges"});
    end
  endtask

  // Port resets and checker resets across the modes: a port-reset cycle in the middle of a quiet
  // run (with a VALID in it, X_RESET_VALID) synchronises both directions at once; the checker's
  // reset in the paused mode leaves no pending count (the beats that would drain it are not
  // judged, a quiet run synchronises); a port reset with the write direction paused and the read
  // direction in the sync wait synchronises both.
  task automatic run_sync_port_reset();
    longint last_valid, start;
    pins_t q;
    // a port-reset cycle 128 cycles into the run
    sync_start(16'd0, 16'd0, 1'b0, last_valid);
    q = idle_pins(1'b0);
    q.arvalid = 1;
    q.ar = full_req(8'h1, addr_t'(64'h5000), 8'd0);
    plan(last_valid + 128, q);
    sync_expect[RResetValid+ChAr]++;
    plan(last_valid + 129, probe_pins());
    sync_expect[RBNoWrite]++;
    sync_expect[RRNoRead]++;
    run_until(last_valid + 132);
    expect_modes(32'h0, "a port-reset cycle amid the quiet run");
    expect_sync_counts("a port-reset cycle amid the quiet run");
    // the checker's reset with both directions paused
    tracked_start();
    start = cyc + 2;
    for (int k = 0; k <= MAX_WRITES || k <= MAX_READS; k++) begin
      q = idle_pins(1'b1);
      if (k <= MAX_WRITES) q = with_aw(q, full_req(8'h2, addr_t'(64'h6000 + 64 * k), 8'd0));
      if (k <= MAX_READS) q = with_ar(q, full_req(8'h2, addr_t'(64'h7000 + 64 * k), 8'd0));
      plan(start + k, q);
    end
    run_until(start + (MAX_WRITES > MAX_READS ? MAX_WRITES : MAX_READS) + 3);
    expect_modes(32'h03, "both directions paused");
    reg_wait_idle();
    directed_pins = idle_pins(1'b1);
    rst_left = 1;
    n_checker_resets++;
    tick(1);
    foreach (sync_expect[k]) sync_expect[k] = 0;
    expect_modes(32'h30, "the checker's reset in the paused mode");
    // the beats that would have drained the old counts, in the sync wait
    start = cyc + 2;
    for (int k = 0; k <= MAX_WRITES || k <= MAX_READS; k++) begin
      q = idle_pins(1'b1);
      if (k <= MAX_WRITES) q = with_b(with_w(q, 1'b1), 8'h2);
      if (k <= MAX_READS) q = with_r(q, 8'h2, 1'b1);
      plan(start + k, q);
      last_valid = start + k;
    end
    plan(last_valid + 257, probe_pins());
    sync_expect[RBNoWrite]++;
    sync_expect[RRNoRead]++;
    run_until(last_valid + 260);
    expect_modes(32'h0, "a quiet run after the checker's reset in the paused mode");
    // a legal write and read, tracked again
    start = cyc + 2;
    q = with_ar(idle_pins(1'b1), full_req(8'h3, addr_t'(64'h8000), 8'd0));
    q = with_w(with_aw(q, full_req(8'h3, addr_t'(64'h9000), 8'd0)), 1'b1);
    plan(start, q);
    plan(start + 3, with_r(with_b(idle_pins(1'b1), 8'h3), 8'h3, 1'b1));
    run_until(start + 6);
    expect_reg(RegWCompleted, 32'd1, "W_COMPLETED: one write after the quiet run");
    expect_reg(RegRCompleted, 32'd1, "R_COMPLETED: one read after the quiet run");
    expect_sync_counts("the checker's reset in the paused mode");
    // a port reset with the writes paused and the reads in the sync wait
    tracked_start();
    start = cyc + 2;
    for (int k = 0; k <= MAX_WRITES; k++)
      plan(start + k, with_aw(idle_pins(1'b1), full_req(8'h2, addr_t'(64'h6000 + 64 * k), 8'd0)));
    sync_expect[RWOverflow]++;
    start = start + MAX_WRITES + 1;
    for (int k = 0; k < 256; k++)
      plan(start + k, with_ar(idle_pins(1'b1), full_req(8'h2, addr_t'(64'h7000), 8'd0)));
    sync_expect[RROverflow]++;
    run_until(start + 258);
    expect_modes(32'h21, "the writes paused, the reads in the sync wait");
    last_valid = cyc + 2;
    plan(last_valid, idle_pins(1'b0));
    plan(last_valid + 1, probe_pins());
    sync_expect[RBNoWrite]++;
    sync_expect[RRNoRead]++;
    run_until(last_valid + 3);
    expect_modes(32'h0, "a port-reset cycle with the writes paused and the reads waiting");
    expect_sync_counts("a port-reset cycle with the writes paused and the reads waiting");
  endtask

  // Rules judged in the sync wait, each captured with the document's info: handshake rules of W,
  // B and R name no transaction (ID from the pins, the tracker-derived ADDR and BEAT 0), though
  // the checker tracked a write and a read of those IDs before its reset, and also while the
  // read direction is paused and after its count left its range; a READY time-out and address
  // rules carry the address channel's info.
  task automatic run_sync_judged();
    longint last_valid, start;
    pins_t q;
    bit [31:0] word;
    tracked_start();
    start = cyc + 2;
    // a write with its address and data (ID 2) and a read of four beats with one taken (ID 1)
    plan(start, write_read(8'h2, addr_t'(64'h6100), 8'h1, addr_t'(64'h7100), 8'd3));
    plan(start + 1, with_r(idle_pins(1'b1), 8'h1, 1'b0));
    run_until(start + 3);
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    configure(16'd4, 16'd0, 1'b0);
    foreach (sync_expect[k]) sync_expect[k] = 0;
    // B_PAYLOAD, BID 2
    start = cyc + 2;
    q = idle_pins(1'b1);
    q.bvalid = 1;
    q.bid = 8'h2;
    plan(start, q);
    q.bresp  = RespSlverr;
    q.bready = 1;
    plan(start + 1, q);
    sync_expect[RPayload+ChB]++;
    run_until(start + 3);
    expect_capture(RPayload + ChB, ChB, id_at_width(8'h2), 0, 0, "B_PAYLOAD in the sync wait");
    clear_capture_now();
    // R_PAYLOAD, RID 1
    start = cyc + 2;
    q = idle_pins(1'b1);
    q.rvalid = 1;
    q.rid = 8'h1;
    q.rdata = 1;
    plan(start, q);
    q.rdata  = 2;
    q.rready = 1;
    plan(start + 1, q);
    sync_expect[RPayload+ChR]++;
    run_until(start + 3);
    expect_capture(RPayload + ChR, ChR, id_at_width(8'h1), 0, 0, "R_PAYLOAD in the sync wait");
    clear_capture_now();
    // W_VALID_DROP
    start = cyc + 2;
    q = idle_pins(1'b1);
    q.wvalid = 1;
    q.wlast = 1;
    plan(start, q);
    sync_expect[RValidDrop+ChW]++;
    run_until(start + 3);
    expect_capture(RValidDrop + ChW, ChW, 0, 0, 0, "W_VALID_DROP in the sync wait");
    clear_capture_now();
    // AR_READY_TIMEOUT (READY_TIMEOUT 4), then the beat
    start = cyc + 2;
    q = with_ar(idle_pins(1'b1), full_req(8'h3, addr_t'(64'h7200), 8'd0));
    q.arready = 0;
    for (int k = 0; k < 4; k++) plan(start + k, q);
    q.arready = 1;
    plan(start + 4, q);
    sync_expect[RReadyTimeout+ChAr]++;
    run_until(start + 6);
    expect_capture(RReadyTimeout + ChAr, ChAr, id_at_width(8'h3), addr_t'(64'h7200), 0,
                   "AR_READY_TIMEOUT in the sync wait");
    clear_capture_now();
    // AW_BURST_RESERVED and AR_CACHE_RESERVED in one cycle
    start = cyc + 2;
    begin
      req_t aw = full_req(8'h1, addr_t'(64'h6200), 8'd0);
      req_t ar = full_req(8'h2, addr_t'(64'h7300), 8'd0);
      aw.burst = 2'b11;
      ar.cache = 4'b0100;
      plan(start, with_ar(with_aw(idle_pins(1'b1), aw), ar));
    end
    sync_expect[RAwAddr]++;
    sync_expect[RArAddr+7]++;
    run_until(start + 3);
    expect_capture(RAwAddr, ChAw, id_at_width(8'h1), addr_t'(64'h6200), 0,
                   "AW_BURST_RESERVED in the sync wait");
    reg_read(RegCapRulesHi, word);
    checks++;
    if (word[RArAddr+7-32] !== 1'b1)
      fail("CAP_RULES_HI without AR_CACHE_RESERVED in the sync wait");
    expect_modes(32'h30, "after the rules judged in the sync wait");
    expect_sync_counts("rules judged in the sync wait");
    // the read direction paused, then in the sync wait after its count left its range, with a
    // read of RID 1 tracked before
    tracked_start();
    start = cyc + 2;
    plan(start, with_ar(idle_pins(1'b1), full_req(8'h1, addr_t'(64'h7400), 8'd3)));
    plan(start + 1, with_r(idle_pins(1'b1), 8'h1, 1'b0));
    for (int k = 1; k <= MAX_READS; k++)
      plan(start + 1 + k, with_ar(idle_pins(1'b1), full_req(8'h1, addr_t'(64'h7500), 8'd0)));
    sync_expect[RROverflow]++;
    run_until(start + MAX_READS + 3);
    expect_modes(32'h02, "the reads paused");
    clear_capture_now();
    for (int paused = 1; paused >= 0; paused--) begin
      start = cyc + 2;
      q = idle_pins(1'b1);
      q.rvalid = 1;
      q.rid = 8'h1;
      plan(start, q);
      // the drop keeps RID on the pins: the captured ID is the capture register's
      q.rvalid = 0;
      plan(start + 1, q);
      sync_expect[RValidDrop+ChR]++;
      run_until(start + 3);
      expect_capture(RValidDrop + ChR, ChR, id_at_width(8'h1), 0, 0,
                     paused ? "R_VALID_DROP, the reads paused"
                     : "R_VALID_DROP, the reads in the sync wait after their count");
      clear_capture_now();
      if (paused) begin
        // READ_PENDING from MAX + 1 to 256
        start = cyc + 2;
        for (int k = 0; k < 255 - MAX_READS; k++)
        plan(start + k, with_ar(idle_pins(1'b1), full_req(8'h1, addr_t'(64'h7500), 8'd0)));
        run_until(start + 255 - MAX_READS + 2);
        expect_modes(32'h20, "the reads' count out of its range");
      end
    end
    expect_sync_counts("R_VALID_DROP in the paused mode and in the sync wait");
  endtask

  // Statistics count only in tracked mode: nothing in the sync wait after the checker's reset,
  // nothing in the paused mode and the sync wait after a count left its range (HIGH_WATER keeps
  // its tracked value), CLEAR_STATS in the sync wait zeroes them, and counting resumes after the
  // quiet run with exact latencies.
  task automatic run_sync_stats();
    int k_w = MAX_WRITES >= 2 ? 2 : 1;
    int k_r = MAX_READS >= 2 ? 2 : 1;
    longint last_valid, start;
    for (int round = 0; round < 2; round++) begin
      // round 0 tracked, round 1 in the sync wait after the checker's reset
      if (round == 0) tracked_start();
      else sync_start(16'd0, 16'd0, 1'b0, last_valid);
      start = cyc + 2;
      plan(start, write_read(8'h1, addr_t'(64'h1000), 8'h1, addr_t'(64'h2000), 8'd0));
      if (k_w == 2 || k_r == 2) begin
        pins_t q = idle_pins(1'b1);
        if (k_w == 2) q = with_w(with_aw(q, full_req(8'h2, addr_t'(64'h1100), 8'd0)), 1'b1);
        if (k_r == 2) q = with_ar(q, full_req(8'h2, addr_t'(64'h2100), 8'd0));
        plan(start + 1, q);
      end
      plan(start + 7, with_r(idle_pins(1'b1), 8'h1, 1'b1));
      plan(start + 10, with_b(idle_pins(1'b1), 8'h1));
      if (k_w == 2) plan(start + 13, with_b(idle_pins(1'b1), 8'h2));
      if (k_r == 2) plan(start + 21, with_r(idle_pins(1'b1), 8'h2, 1'b1));
      run_until(start + 24);
      expect_reg(RegWCompleted, round == 0 ? 32'(k_w) : 0, "W_COMPLETED");
      expect_reg(RegWLatSumLo, round == 0 ? (k_w == 2 ? 32'd22 : 32'd10) : 0, "W_LAT_SUM_LO");
      expect_reg(RegWLatMax, round == 0 ? (k_w == 2 ? 32'd12 : 32'd10) : 0, "W_LAT_MAX");
      expect_reg(RegWHighWater, round == 0 ? 32'(k_w) : 0, "W_HIGH_WATER");
      expect_reg(RegRCompleted, round == 0 ? 32'(k_r) : 0, "R_COMPLETED");
      expect_reg(RegRLatSumLo, round == 0 ? (k_r == 2 ? 32'd27 : 32'd7) : 0, "R_LAT_SUM_LO");
      expect_reg(RegRLatMax, round == 0 ? (k_r == 2 ? 32'd20 : 32'd7) : 0, "R_LAT_MAX");
      expect_reg(RegRHighWater, round == 0 ? 32'(k_r) : 0, "R_HIGH_WATER");
    end
    // after the quiet run: a write of latency 5 and a read of latency 9
    last_valid = cyc + 260;
    plan(last_valid, write_read(8'h1, addr_t'(64'h1000), 8'h1, addr_t'(64'h2000), 8'd0));
    plan(last_valid + 5, with_b(idle_pins(1'b1), 8'h1));
    plan(last_valid + 9, with_r(idle_pins(1'b1), 8'h1, 1'b1));
    run_until(last_valid + 12);
    expect_modes(32'h0, "statistics: after the quiet run");
    expect_reg(RegWCompleted, 32'd1, "W_COMPLETED after the quiet run");
    expect_reg(RegWLatSumLo, 32'd5, "W_LAT_SUM_LO after the quiet run");
    expect_reg(RegWLatMax, 32'd5, "W_LAT_MAX after the quiet run");
    expect_reg(RegWHighWater, 32'd1, "W_HIGH_WATER after the quiet run");
    expect_reg(RegRCompleted, 32'd1, "R_COMPLETED after the quiet run");
    expect_reg(RegRLatSumLo, 32'd9, "R_LAT_SUM_LO after the quiet run");
    expect_reg(RegRLatMax, 32'd9, "R_LAT_MAX after the quiet run");
    expect_reg(RegRHighWater, 32'd1, "R_HIGH_WATER after the quiet run");
    // 256 AR beats: the list fills (HIGH_WATER MAX_READS), overflows, READ_PENDING leaves its
    // range; then reads complete in the sync wait, uncounted
    start = cyc + 2;
    for (int k = 0; k < 256; k++)
      plan(start + k, with_ar(idle_pins(1'b1), full_req(8'h3, addr_t'(64'h3000), 8'd0)));
    for (int k = 0; k < 20; k++) plan(start + 256 + 30 + k, with_r(idle_pins(1'b1), 8'h3, 1'b1));
    sync_expect[RROverflow]++;
    run_until(start + 256 + 60);
    expect_modes(32'h20, "statistics: the reads' count out of its range");
    expect_reg(RegRCompleted, 32'd1, "R_COMPLETED after the paused mode and the sync wait");
    expect_reg(RegRLatSumLo, 32'd9, "R_LAT_SUM_LO after the paused mode and the sync wait");
    expect_reg(RegRLatMax, 32'd9, "R_LAT_MAX after the paused mode and the sync wait");
    expect_reg(RegRHighWater, 32'(MAX_READS), "R_HIGH_WATER: the full list before the overflow");
    // CLEAR_STATS in the sync wait
    reg_write(RegCtrl, 32'h9);
    expect_reg(RegRCompleted, 32'd0, "R_COMPLETED after CLEAR_STATS in the sync wait");
    expect_reg(RegRHighWater, 32'd0, "R_HIGH_WATER after CLEAR_STATS in the sync wait");
    expect_reg(RegWHighWater, 32'd0, "W_HIGH_WATER after CLEAR_STATS");
    // the reads' quiet run: tracked again, a read of latency 3
    last_valid = cyc + 262;
    plan(last_valid, with_ar(idle_pins(1'b1), full_req(8'h3, addr_t'(64'h3000), 8'd0)));
    plan(last_valid + 3, with_r(idle_pins(1'b1), 8'h3, 1'b1));
    run_until(last_valid + 6);
    expect_reg(RegRCompleted, 32'd1, "R_COMPLETED after the reads' quiet run");
    expect_reg(RegRLatSumLo, 32'd3, "R_LAT_SUM_LO after the reads' quiet run");
    expect_reg(RegRLatMax, 32'd3, "R_LAT_MAX after the reads' quiet run");
    expect_reg(RegRHighWater, 32'd1, "R_HIGH_WATER after the reads' quiet run");
    expect_sync_counts("statistics across the sync wait");
  endtask

  // Transactions across the checker's reset, as the document's known limits state: a response
  // after the quiet run to a request before the reset is B_NO_WRITE or R_NO_READ (also with
  // RESP_TIMEOUT set: no time-out, as there is no entry); an address after the quiet run whose
  // data led it before the reset leaves a write without data, so its B is B_NO_WRITE; a W burst
  // that pauses for a whole quiet run starts a new write with its later beats (B_NO_WRITE, then
  // W_LAST_LEAD when an address comes for it).
  task automatic run_sync_known_limits();
    longint time0, start;
    bit [31:0] word;
    // responses after the quiet run, RESP_TIMEOUT 0
    tracked_start();
    start = cyc + 2;
    plan(start, write_read(8'h3, addr_t'(64'h1000), 8'h2, addr_t'(64'h2000), 8'd0));
    run_until(start + 3);
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    foreach (sync_expect[k]) sync_expect[k] = 0;
    time0 = cyc + 1;
    plan(time0 + 300, with_r(with_b(idle_pins(1'b1), 8'h3), 8'h2, 1'b1));
    sync_expect[RBNoWrite]++;
    sync_expect[RRNoRead]++;
    run_until(time0 + 303);
    expect_capture(RBNoWrite, ChB, id_at_width(8'h3), 0, 0,
                   "a B after the quiet run to an AW before the reset");
    reg_read(RegCapRulesHi, word);
    checks++;
    if (word[16:0] !== 17'((1 << (RBNoWrite - 32)) | (1 << (RRNoRead - 32))))
      fail($sformatf("CAP_RULES_HI %h, expected B_NO_WRITE and R_NO_READ", word));
    expect_sync_counts("responses after the quiet run to requests before the reset");
    // with RESP_TIMEOUT 50: R_NO_READ, no R_RESP_TIMEOUT
    tracked_start();
    configure(16'd0, 16'd50, 1'b0);
    start = cyc + 2;
    plan(start, with_ar(idle_pins(1'b1), full_req(8'h2, addr_t'(64'h2000), 8'd0)));
    run_until(start + 3);
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    configure(16'd0, 16'd50, 1'b0);
    foreach (sync_expect[k]) sync_expect[k] = 0;
    start = cyc + 60;
    plan(start, with_r(idle_pins(1'b1), 8'h2, 1'b1));
    sync_expect[RRNoRead]++;
    run_until(start + 3);
    expect_sync_counts("an R after the quiet run with RESP_TIMEOUT 50");
    // data before the reset, its address after the quiet run
    tracked_start();
    start = cyc + 2;
    plan(start, with_w(idle_pins(1'b1), 1'b0));
    plan(start + 1, with_w(idle_pins(1'b1), 1'b1));
    run_until(start + 3);
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    foreach (sync_expect[k]) sync_expect[k] = 0;
    time0 = cyc + 1;
    plan(time0 + 300, with_aw(idle_pins(1'b1), full_req(8'h1, addr_t'(64'h1000), 8'd1)));
    plan(time0 + 303, with_b(idle_pins(1'b1), 8'h1));
    sync_expect[RBNoWrite]++;
    run_until(time0 + 305);
    reg_read(RegStatus, word);
    checks++;
    if ((word & ModeBits) !== 0 || word[12:8] !== 5'd1)
      fail($sformatf("STATUS %h, expected tracked with one write (W_TRACKED 1)", word));
    expect_sync_counts("data before the reset, its address after the quiet run");
    // a W burst that pauses for a whole quiet run
    tracked_start();
    reg_wait_idle();
    rst_left = 2;
    n_checker_resets++;
    tick(2);
    foreach (sync_expect[k]) sync_expect[k] = 0;
    start = cyc + 2;
    plan(start, with_w(with_aw(idle_pins(1'b1), full_req(8'h1, addr_t'(64'h1000), 8'd3)), 1'b0));
    plan(start + 1, with_w(idle_pins(1'b1), 1'b0));
    start = start + 1 + 257;
    plan(start, with_w(idle_pins(1'b1), 1'b0));
    plan(start + 1, with_w(idle_pins(1'b1), 1'b1));
    plan(start + 3, with_b(idle_pins(1'b1), 8'h1));
    sync_expect[RBNoWrite]++;
    run_until(start + 5);
    reg_read(RegStatus, word);
    checks++;
    if ((word & ModeBits) !== 0 || word[12:8] !== 5'd1)
      fail($sformatf("STATUS %h, expected tracked with one leading data burst (W_TRACKED 1)", word
           ));
    start = cyc + 2;
    plan(start, with_aw(idle_pins(1'b1), full_req(8'h1, addr_t'(64'h1000), 8'd0)));
    plan(start + 3, with_b(idle_pins(1'b1), 8'h1));
    sync_expect[RWLastLead]++;
    run_until(start + 5);
    reg_read(RegStatus, word);
    checks++;
    if (word[12:8] !== 5'd0) fail($sformatf("STATUS %h, expected W_TRACKED 0 after the B", word));
    expect_sync_counts("a W burst that pauses for a whole quiet run");
  endtask

  // Random legal traffic with the checker's reset alone at random and RESP_TIMEOUT drawn from 1,
  // 2, small, 256-like and 0; the port freezes (every VALID low) for QUIET - 2 .. QUIET + 2
  // cycles or longer, so quiet runs complete amid transactions in flight (each direction on its
  // own cycle); everything against the reference.
  function automatic bit models_idle();
    return !p.awvalid && !p.wvalid && !p.bvalid && !p.arvalid && !p.rvalid &&
        port_reset_left == 0 && quiet_after_reset == 0;
  endfunction

  task automatic run_sync_random(longint cycles);
    bit [15:0] resp_to = 16'd0;
    int quiet = 256;
    int freeze_left = 0;
    for (longint k = 0; k < cycles; k++) begin
      if (freeze_left > 0) begin
        freeze_left--;
        if (freeze_left == 0) models_on = 1;
      end else if (models_idle() && rng.below(1000) < 3) begin
        models_on = 0;
        directed_pins = idle_pins(1'b1);
        freeze_left = rng.chance(70) ? quiet - 2 + int'(rng.below(5)) :
            1 + int'(rng.below(2 * quiet));
      end
      if (freeze_left == 0 && lite.idle() && exp_b_err.size() == 0 && rng.chance(reg_rate))
        random_reg_access(1'b0);
      if (freeze_left == 0 && port_reset_left == 0 && rng.below(10000) < 15) begin
        if (rng.chance(20)) port_reset(1 + int'(rng.below(3)));
        else begin
          int pick = int'(rng.below(5));
          resp_to = pick == 0 ? 16'd1 : pick == 1 ? 16'd2 :
              pick == 2 ? 16'(3 + rng.below(40)) : pick == 3 ? 16'(250 + rng.below(10)) : 16'd0;
          quiet = resp_to != 0 ? int'(resp_to) : 256;
          checker_reset(1 + int'(rng.below(3)), 1'b0);
          configure(16'd0, resp_to, 1'b1);
        end
      end
      tick();
    end
    models_on = 1;
    drain();
    reg_wait_idle();
    tick(4);
    read_everything();
    checks++;
    if (n_w_sync_quiet == 0 || n_r_sync_quiet == 0 || n_sync_apart == 0)
      fail($sformatf(
           "bench: quiet runs write %0d read %0d, apart %0d: a random run must reach both",
           n_w_sync_quiet,
           n_r_sync_quiet,
           n_sync_apart
           ));
  endtask

  // the sync-wait corner tests that start on a quiet port
  function automatic bit directed_sync_test(string name);
    return name == "sync_one_channel" || name == "sync_quiet_len" || name == "sync_quiet_max" ||
        name == "sync_status_edges" || name == "sync_port_reset" || name == "sync_judged" ||
        name == "sync_stats" || name == "sync_known_limits";
  endfunction

  // ------------------------------------------------------------------ main
  initial begin
    longint txns;
    int rst_cycles, resp_timeout_arg, pre_cycles, post_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "legal";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("txns=%d", txns)) txns = 2000;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("corrupt_rate=%d", corrupt_rate)) corrupt_rate = 0;
    if (!$value$plusargs("alone_rate=%d", alone_rate)) alone_rate = 0;
    if (!$value$plusargs("rst_cycles=%d", rst_cycles)) rst_cycles = 2;
    if (!$value$plusargs("resp_timeout=%d", resp_timeout_arg)) resp_timeout_arg = 0;
    if (!$value$plusargs("pre_cycles=%d", pre_cycles)) pre_cycles = 2000;
    if (!$value$plusargs("post_cycles=%d", post_cycles)) post_cycles = 3000;
    ref_only = $test$plusargs("ref_only");
    rng = new(seed * 32'h9E37_79B9 + 1);
    shape = default_shape(ADDR_W, DataBytes, ID_W, MAX_WRITES, MAX_READS);
    void'($value$plusargs("ready_rate=%d", shape.ready_rate));
    void'($value$plusargs("valid_rate=%d", shape.valid_rate));
    if (test_name == "stress") begin
      shape.max_writes = 2 * MAX_WRITES + 1;
      shape.max_reads  = 2 * MAX_READS + 1;
    end
    master = new(shape, rng.next());
    void'($value$plusargs("scramble=%d", master.scramble_rate));
    slave = new(shape, rng.next());
    lite = new(rng.next());
    ref_model = new(ADDR_W, DataBytes, ID_W, MAX_WRITES, MAX_READS);
    foreach (rule_seen[k]) rule_seen[k] = 0;
    p  = idle_pins(1'b0);
    lp = '{default: 0};
    $display(
        "tb_axi_check: test %s seed %0d, ADDR_W %0d DATA_W %0d ID_W %0d MAX_WRITES %0d MAX_READS %0d",
        test_name, seed, ADDR_W, DATA_W, ID_W, MAX_WRITES, MAX_READS);
    // a system reset, from the random initial state: the checker's and the port's (the
    // directed tests start on a quiet port)
    directed_pins = idle_pins(1'b0);
    models_on = test_name != "registers" && test_name != "limits" && test_name != "paused_counts"
        && !directed_sync_test(test_name);
    rst_left = 4;
    port_reset_left = 6;
    tick(6);
    directed_pins = idle_pins(1'b1);
    tick(2);
    case (test_name)
      "legal": begin
        run_legal(txns);
        if (n_error_pulses != 0)
          fail($sformatf("%0d error pulses on legal traffic", n_error_pulses));
        foreach (rule_seen[k])
        if (rule_seen[k] != 0)
          fail($sformatf("the reference flagged %s on legal traffic", rule_name(k)));
        if (errors == 0)
          $display(
              "tb_axi_check: figure: legal transactions %0d with no error (%0d writes, %0d reads)",
              master.n_writes_done + master.n_reads_done,
              master.n_writes_done,
              master.n_reads_done
          );
      end
      "faults": run_faults();
      "registers": run_registers();
      "stress": run_stress(txns);
      "limits": run_limits();
      "sync_reset": run_sync_reset(rst_cycles, 16'(resp_timeout_arg), pre_cycles, post_cycles);
      "paused_counts": run_paused_counts();
      "sync_one_channel": run_sync_one_channel(16'(resp_timeout_arg));
      "sync_quiet_len": run_sync_quiet_len();
      "sync_quiet_max": quiet_run_edges(16'hFFFF);
      "sync_status_edges": run_sync_status_edges();
      "sync_port_reset": run_sync_port_reset();
      "sync_judged": run_sync_judged();
      "sync_stats": run_sync_stats();
      "sync_known_limits": run_sync_known_limits();
      "sync_random": run_sync_random(txns);
      default: fail({"unknown test ", test_name});
    endcase
    $display("tb_axi_check: %0d cycles, %0d checks, %0d register reads, %0d writes, %0d SLVERR",
             cyc, checks, n_reg_reads, n_reg_writes, n_slverr);
    $display(
        "tb_axi_check: %0d port resets, %0d checker resets, %0d error pulses, %0d triggers, %0d irq cycles",
        n_port_resets, n_checker_resets, n_error_pulses, n_triggers, n_irq);
    $display(
        "tb_axi_check: traffic: %0d writes, %0d reads, %0d FIXED, %0d INCR, %0d WRAP, %0d narrow, %0d unaligned, %0d exclusive",
        master.n_writes_done, master.n_reads_done, master.n_burst[0], master.n_burst[1],
        master.n_burst[2], master.n_narrow, master.n_unaligned, master.n_excl);
    $display(
        "tb_axi_check: traffic: %0d W beats before their AW, %0d B out of order, %0d R out of order, %0d R interleaved, %0d EXOKAY, %0d SLVERR or DECERR",
        master.n_w_lead, slave.n_b_out_of_order, slave.n_r_out_of_order, slave.n_interleave,
        slave.n_exokay, slave.n_err);
    $display("tb_axi_check: paused: %0d write, %0d read; drained: %0d write, %0d read", n_w_paused,
             n_r_paused, n_w_drain, n_r_drain);
    $display(
        "tb_axi_check: sync wait: a pending count out of range %0d write, %0d read; quiet runs %0d write, %0d read; %0d cycles with one direction synchronised alone",
        n_w_pending_out, n_r_pending_out, n_w_sync_quiet, n_r_sync_quiet, n_sync_apart);
    if (checks == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
