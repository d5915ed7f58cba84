// System test of the lockstep comparator with the JTAG run control: the comparator's trigger
// drives one trig_in of apron_jtag, its register slave sits behind the JTAG AXI4-Lite master, and
// a bit-banged debugger sees a fault in one core of the pair halt both, reads why, clears, resumes.
// Expectations come from the two blocks' specifications (timing, RUNCTL and capture registers).
module tb_lockstep_jtag;
  import jtag_tb_pkg::*;
  import jtag_tb_driver_pkg::*;
  import jtag_ref_pkg::*;

  parameter int XLEN = 32;
  parameter int EPOCH_W = 1;
  parameter int SKEW = 2;
  parameter int AUX_W = 32;
  parameter int NUM_TRIG = 4;

  `include "lockstep_ref.svh"

  import "DPI-C" function int ldpi_setup(
    input string elf,
    input int xlen,
    input int stages,
    input int epoch_w,
    input int mem_lat,
    input int seed,
    input int passes
  );
  import "DPI-C" function string ldpi_error();
  import "DPI-C" function longint ldpi_pin(
    input int point,
    input int pin
  );

  localparam int ClkHalf = 12_500;  // ps: clk at 40 MHz
  localparam int TckHalfMin = 2 * ClkHalf;  // TCK = clk / 4, the JTAG specification's fastest
  localparam int AddrW = 32;
  localparam int BusLength = BusHeaderLength + AddrW;
  localparam int CapWords = 14;
  localparam int MaxErrors = 20;
  // lockstep register map
  localparam bit [11:0] LsAddrId = 12'h000;
  localparam bit [11:0] LsAddrCtrl = 12'h010;
  localparam bit [11:0] LsAddrStatus = 12'h01C;
  localparam bit [11:0] LsAddrSticky = 12'h028;
  localparam bit [11:0] LsAddrCapCycleLo = 12'h030;
  localparam bit [11:0] LsAddrCapCycleHi = 12'h034;
  localparam bit [11:0] LsAddrCapInfo = 12'h038;
  localparam bit [11:0] LsAddrCapPri = 12'h100;
  localparam bit [11:0] LsAddrCapShd = 12'h180;
  localparam bit [31:0] LsIdValue = 32'h4150_544C;
  localparam bit [31:0] LsCtrlEnable = 32'h0000_0001;
  localparam bit [31:0] LsCtrlClearCapture = 32'h0000_0100;
  localparam bit [31:0] LsCtrlClearErr = 32'h0000_0400;
  localparam bit [1:0] LsStateArmed = 2'd2;
  localparam bit [1:0] LsErrNone = 2'b01;
  localparam bit [1:0] LsErrSet = 2'b10;
  // Latency, in clk cycles, from the cycle t in which the shadow drives a diverging point:
  // lockstep "Timing" has trigger high in t + 2; jtag "Timing in clk cycles" has halt_req high
  // one cycle after an unmasked trig_in, with no crossing on that path.
  localparam int TriggerAfterShadow = 2;
  localparam int HaltAfterTrigger = 1;
  localparam int PredictedLatency = TriggerAfterShadow + HaltAfterTrigger;

  // ------------------------------------------------------------------ clocks, pins, DUTs
  logic clk = 1'b0;
  always #(ClkHalf) clk = ~clk;
  logic rst_n = 1'b0;

  typedef struct packed {
    logic fv;
    logic [63:0] fpc;
    logic [3:0] fep;
    logic df;
    logic [63:0] dpc;
    logic [31:0] di;
    logic [3:0] dep;
    logic ef;
    logic ek;
    logic er;
    logic [63:0] et;
    logic wb;
    logic [4:0] rd;
    logic [63:0] wd;
    logic dv;
    logic dw;
    logic pe;
    logic av;
    logic [127:0] aux;
  } pins_t;

  pins_t pri, shd;

  jtag_tb_if jpins ();
  wire tdo;
  wire tdo_en;
  assign jpins.tdo = tdo;
  assign jpins.tdo_en = tdo_en;

  wire m_awvalid, m_awready, m_wvalid, m_wready, m_bvalid, m_bready;
  wire m_arvalid, m_arready, m_rvalid, m_rready;
  wire [AddrW-1:0] m_awaddr, m_araddr;
  wire [2:0] m_awprot, m_arprot;
  wire [31:0] m_wdata, m_rdata;
  wire [3:0] m_wstrb;
  wire [1:0] m_bresp, m_rresp;
  wire [6:0] mismatch_pulse;
  wire [1:0] lockstep_err;
  wire ls_irq, ls_trigger;
  wire halt_req, resume_req, core_halted;
  wire responder_fire, responder_kill;
  logic [NUM_TRIG-1:0] trig_noise = '0;
  logic [NUM_TRIG-1:0] trig_in;
  int trig_index = 1;

  // the lockstep trigger on its input, random pulses on the masked others
  always_comb begin
    trig_in = trig_noise;
    trig_in[trig_index] = ls_trigger;
  end

  apron_lockstep #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W),
      .SKEW   (SKEW),
      .AUX_W  (AUX_W)
  ) u_lockstep (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pri_tap_fetch_valid  (pri.fv),
      .pri_tap_fetch_pc     (pri.fpc[XLEN-1:0]),
      .pri_tap_fetch_epoch  (pri.fep[EPOCH_W-1:0]),
      .pri_tap_decode_fire  (pri.df),
      .pri_tap_decode_pc    (pri.dpc[XLEN-1:0]),
      .pri_tap_decode_instr (pri.di),
      .pri_tap_decode_epoch (pri.dep[EPOCH_W-1:0]),
      .pri_tap_exec_fire    (pri.ef),
      .pri_tap_exec_kill    (pri.ek),
      .pri_tap_exec_redirect(pri.er),
      .pri_tap_exec_target  (pri.et[XLEN-1:0]),
      .pri_tap_wb_en        (pri.wb),
      .pri_tap_wb_rd        (pri.rd),
      .pri_tap_wb_data      (pri.wd[XLEN-1:0]),
      .pri_tap_dmem_valid   (pri.dv),
      .pri_tap_dmem_write   (pri.dw),
      .pri_tap_pipe_empty   (pri.pe),
      .pri_aux_valid        (pri.av),
      .pri_aux              (pri.aux[AUX_W-1:0]),
      .shd_tap_fetch_valid  (shd.fv),
      .shd_tap_fetch_pc     (shd.fpc[XLEN-1:0]),
      .shd_tap_fetch_epoch  (shd.fep[EPOCH_W-1:0]),
      .shd_tap_decode_fire  (shd.df),
      .shd_tap_decode_pc    (shd.dpc[XLEN-1:0]),
      .shd_tap_decode_instr (shd.di),
      .shd_tap_decode_epoch (shd.dep[EPOCH_W-1:0]),
      .shd_tap_exec_fire    (shd.ef),
      .shd_tap_exec_kill    (shd.ek),
      .shd_tap_exec_redirect(shd.er),
      .shd_tap_exec_target  (shd.et[XLEN-1:0]),
      .shd_tap_wb_en        (shd.wb),
      .shd_tap_wb_rd        (shd.rd),
      .shd_tap_wb_data      (shd.wd[XLEN-1:0]),
      .shd_tap_dmem_valid   (shd.dv),
      .shd_tap_dmem_write   (shd.dw),
      .shd_tap_pipe_empty   (shd.pe),
      .shd_aux_valid        (shd.av),
      .shd_aux              (shd.aux[AUX_W-1:0]),
      .s_axil_awvalid       (m_awvalid),
      .s_axil_awready       (m_awready),
      .s_axil_awaddr        (m_awaddr[11:0]),
      .s_axil_awprot        (m_awprot),
      .s_axil_wvalid        (m_wvalid),
      .s_axil_wready        (m_wready),
      .s_axil_wdata         (m_wdata),
      .s_axil_wstrb         (m_wstrb),
      .s_axil_bvalid        (m_bvalid),
      .s_axil_bready        (m_bready),
      .s_axil_bresp         (m_bresp),
      .s_axil_arvalid       (m_arvalid),
      .s_axil_arready       (m_arready),
      .s_axil_araddr        (m_araddr[11:0]),
      .s_axil_arprot        (m_arprot),
      .s_axil_rvalid        (m_rvalid),
      .s_axil_rready        (m_rready),
      .s_axil_rdata         (m_rdata),
      .s_axil_rresp         (m_rresp),
      .mismatch_pulse       (mismatch_pulse),
      .lockstep_err         (lockstep_err),
      .irq                  (ls_irq),
      .trigger              (ls_trigger)
  );

  apron_jtag #(
      .ADDR_W  (AddrW),
      .NUM_TRIG(NUM_TRIG)
  ) u_jtag (
      .clk           (clk),
      .rst_n         (rst_n),
      .tck           (jpins.tck),
      .trst_n        (jpins.trst_n),
      .tms           (jpins.tms),
      .tdi           (jpins.tdi),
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
      .tap_exec_fire (pri.ef),
      .tap_exec_kill (pri.ek),
      .trig_in       (trig_in)
  );

  // The pair's halt responder: answers halt_req with halted and resume_req by dropping it. Its
  // own random retires are not used: the run control sees the primary's tap.
  int unsigned core_seed = 1, halt_lat_max = 6, resume_lat_max = 6;
  jtag_tb_core u_core (
      .clk           (clk),
      .halt_req      (halt_req),
      .resume_req    (resume_req),
      .halted        (core_halted),
      .exec_fire     (responder_fire),
      .exec_kill     (responder_kill),
      .seed          (core_seed),
      .halt_lat_max  (halt_lat_max),
      .resume_lat_max(resume_lat_max),
      .fire_percent  (0),
      .kill_percent  (0)
  );

  // ------------------------------------------------------------------ settings and counts
  string elf;
  int seed, trace_len, faults_wanted, noise_percent;
  int unsigned tck_half_max;
  bit clean;
  int errors = 0;
  // the clk cycle since reset (see the clk side below)
  int cyc = 0;
  xorshift rng;  // the debugger's choices
  xorshift pin_rng;  // the clk side's choices (faults, gaps, noise)
  jtag_driver drv;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MaxErrors) $display("ERROR %0t cycle %0d: %s", $time, cyc, msg);
  endtask

  // ------------------------------------------------------------------ the pins
  function automatic logic [63:0] xmask(input logic [63:0] value);
    return XLEN == 64 ? value : {32'b0, value[31:0]};
  endfunction

  function automatic pins_t fit(input pins_t p);
    pins_t q = p;
    q.fpc = xmask(p.fpc);
    q.dpc = xmask(p.dpc);
    q.et  = xmask(p.et);
    q.wd  = xmask(p.wd);
    q.fep = p.fep & 4'((1 << EPOCH_W) - 1);
    q.dep = p.dep & 4'((1 << EPOCH_W) - 1);
    q.aux = p.aux & ((128'b1 << AUX_W) - 128'b1);
    return q;
  endfunction

  // The pins of a program point; -1 is an idle core (or a halted one): valids 0, pipe empty.
  function automatic pins_t point_pins(input int point);
    pins_t p = '0;
    if (point < 0) begin
      p.pe = 1'b1;
      return p;
    end
    p.fv = 1'(ldpi_pin(point, 0));
    p.fpc = 64'(ldpi_pin(point, 1));
    p.fep = 4'(ldpi_pin(point, 2));
    p.df = 1'(ldpi_pin(point, 3));
    p.dpc = 64'(ldpi_pin(point, 4));
    p.di = 32'(ldpi_pin(point, 5));
    p.dep = 4'(ldpi_pin(point, 6));
    p.ef = 1'(ldpi_pin(point, 7));
    p.ek = 1'(ldpi_pin(point, 8));
    p.er = 1'(ldpi_pin(point, 9));
    p.et = 64'(ldpi_pin(point, 10));
    p.wb = 1'(ldpi_pin(point, 11));
    p.rd = 5'(ldpi_pin(point, 12));
    p.wd = 64'(ldpi_pin(point, 13));
    p.dv = 1'(ldpi_pin(point, 14));
    p.dw = 1'(ldpi_pin(point, 15));
    p.pe = 1'(ldpi_pin(point, 16));
    p.av = p.dv || (point % 3 == 0);
    p.aux = {
      32'(point) * 32'h9E37_79B1,
      32'(point) ^ 32'hA5A5_0F0F,
      32'(point) * 32'h85EB_CA6B,
      32'(point) + 32'h1234_5678
    };
    return fit(p);
  endfunction

  // A fault in one field of a group: a valid or qualifier inverted, or a payload bit flipped.
  function automatic pins_t inject_fault(input pins_t p, input int group);
    pins_t q = p;
    int field;
    case (group)
      LsGroupFetch: begin
        field = int'(pin_rng.below(3));
        if (field == 0) q.fv = ~q.fv;
        else if (field == 1) q.fpc = q.fpc ^ (64'b1 << pin_rng.below(XLEN));
        else q.fep = q.fep ^ 4'(1 << pin_rng.below(EPOCH_W));
      end
      LsGroupIssue: begin
        field = int'(pin_rng.below(3));
        if (field == 0) q.df = ~q.df;
        else if (field == 1) q.dpc = q.dpc ^ (64'b1 << pin_rng.below(XLEN));
        else q.di = q.di ^ (32'b1 << pin_rng.below(32));
      end
      LsGroupExec: begin
        field = int'(pin_rng.below(3));
        if (field == 0) q.ef = ~q.ef;
        else if (field == 1) q.ek = ~q.ek;
        else q.er = ~q.er;
      end
      LsGroupWb: begin
        field = int'(pin_rng.below(3));
        if (field == 0) q.wb = ~q.wb;
        else if (field == 1) q.rd = q.rd ^ 5'(1 << pin_rng.below(5));
        else q.wd = q.wd ^ (64'b1 << pin_rng.below(XLEN));
      end
      LsGroupDmem: begin
        if (pin_rng.chance(50)) q.dv = ~q.dv;
        else q.dw = ~q.dw;
      end
      LsGroupEmpty: q.pe = ~q.pe;
      default: begin
        if (pin_rng.chance(40)) q.av = ~q.av;
        else q.aux = q.aux ^ (128'b1 << pin_rng.below(AUX_W));
      end
    endcase
    return fit(q);
  endfunction

  // A side's bundle in the lockstep specification's captured-bundle word layout.
  function automatic logic [LsBundleW-1:0] pack(input pins_t p);
    logic [LsBundleW-1:0] b = '0;
    b[LsBitFetchValid] = p.fv;
    b[LsBitDecodeFire] = p.df;
    b[LsBitExecFire] = p.ef;
    b[LsBitExecKill] = p.ek;
    b[LsBitExecRedirect] = p.er;
    b[LsBitWbEn] = p.wb;
    b[LsBitDmemValid] = p.dv;
    b[LsBitDmemWrite] = p.dw;
    b[LsBitPipeEmpty] = p.pe;
    b[LsBitAuxValid] = p.av;
    b[19:16] = p.fep;
    b[23:20] = p.dep;
    b[28:24] = p.rd;
    b[32*1+:64] = p.fpc;
    b[32*3+:64] = p.dpc;
    b[32*5+:32] = p.di;
    b[32*6+:64] = p.et;
    b[32*8+:64] = p.wd;
    b[32*10+:128] = p.aux;
    return b;
  endfunction

  // ------------------------------------------------------------------ the clk side
  // cyc is the clk cycle since reset, which is both blocks' time: 0 in the first cycle after
  // reset. The primary drives stream[cyc], the shadow stream[cyc - SKEW]: the shadow gets every
  // input of the pair SKEW cycles later, halts included, so the pair halts at one point.
  bit out_of_reset = 1'b0;
  int stream[$];
  pins_t pri_hist[$];
  int program_pos = 0, gap_left = 8, passes_done = 0;
  longint retires = 0, halted_cycles = 0;
  // a fault the debugger asks for, and what the specifications predict of it
  bit fault_request = 1'b0;
  int fault_not_before = 0;
  int fault_group = 0;
  bit fault_on_shadow = 1'b0;
  bit fault_done = 1'b0;
  bit fault_pending_pri = 1'b0;  // a faulty primary point the shadow has yet to drive
  int fault_pin_cycle = -1;  // cycle of the faulty pins
  int fault_shd_cycle = -1;  // cycle in which the shadow drives the diverging point
  int exp_trigger_cycle = -1;
  logic [6:0] exp_vector;
  logic [LsBundleW-1:0] exp_pri_bundle, exp_shd_bundle;
  int halt_seen_cycle = -1;
  int n_faults = 0, n_halts = 0, n_noise = 0, n_attempts = 0, n_triggers = 0;
  int latency_shd[$], latency_pins[$];
  bit prev_halt_req = 1'b0;

  task automatic next_stream_entry(input bit halted_now);
    int entry;
    if (halted_now) begin
      entry = -1;
      halted_cycles++;
    end else if (gap_left > 0) begin
      entry = -1;
      gap_left--;
    end else begin
      entry = program_pos;
      program_pos++;
      if (program_pos >= trace_len) begin
        program_pos = 0;
        passes_done++;
        gap_left = int'(pin_rng.range(1, 24));
      end
    end
    stream.push_back(entry);
  endtask

  task automatic clk_body();
    pins_t pri_now, shd_now, clean, pri_of_shd;
    logic [6:0] vector;
    logic [NUM_TRIG-1:0] noise_now;
    // rst_n here is the value the cycle's first edge sampled
    if (!rst_n) cyc = 0;
    else cyc++;
    if (!rst_n) begin
      stream.delete();
      pri_hist.delete();
    end
    if (out_of_reset) begin
      // trigger exactly where the fault predicts, halt_req one cycle later
      if (ls_trigger) n_triggers++;
      if (ls_trigger !== (cyc == exp_trigger_cycle))
        fail($sformatf(
             "lockstep trigger %b, expected a pulse in cycle %0d", ls_trigger, exp_trigger_cycle));
      if (cyc == exp_trigger_cycle && lockstep_err !== LsErrSet)
        fail($sformatf("lockstep_err %b with the trigger, expected 10", lockstep_err));
      if (halt_req && !prev_halt_req) begin
        if (exp_trigger_cycle < 0 || cyc != exp_trigger_cycle + HaltAfterTrigger)
          fail($sformatf(
               "halt_req rose, expected only in cycle %0d", exp_trigger_cycle + HaltAfterTrigger));
        else begin
          halt_seen_cycle = cyc;
          latency_shd.push_back(cyc - fault_shd_cycle);
          latency_pins.push_back(cyc - fault_pin_cycle);
          $display(
              "fault %0d: %s pins in cycle %0d, group %0d, vector %b; trigger in %0d, halt_req in %0d: latency %0d cycles from the faulty pins (predicted %0d), %0d from the shadow's pins of the point (predicted %0d)",
              n_faults, fault_on_shadow ? "shadow" : "primary", fault_pin_cycle, fault_group,
              exp_vector, exp_trigger_cycle, cyc, cyc - fault_pin_cycle,
              PredictedLatency + (fault_on_shadow ? 0 : SKEW), cyc - fault_shd_cycle,
              PredictedLatency);
          if (cyc - fault_shd_cycle != PredictedLatency || cyc - fault_pin_cycle !=
              PredictedLatency + (fault_on_shadow ? 0 : SKEW))
            fail("latency differs from the specifications' prediction");
        end
      end
      if (exp_trigger_cycle >= 0 && cyc == exp_trigger_cycle + HaltAfterTrigger && !halt_req)
        fail("halt_req low in the cycle after the trigger");
      prev_halt_req = halt_req;
      next_stream_entry(core_halted === 1'b1);
    end else begin
      stream.push_back(-1);
    end
    // the pins of this cycle
    pri_now = point_pins(stream[cyc]);
    shd_now = point_pins(cyc >= SKEW ? stream[cyc-SKEW] : -1);
    // the primary's pins of the point the shadow drives now
    pri_of_shd = (SKEW == 0 || cyc < SKEW) ? pri_now : pri_hist[cyc-SKEW];
    if (out_of_reset && fault_request && !fault_done && cyc >= fault_not_before &&
        core_halted === 1'b0) begin
      // a fault counts only if the specification's group compare sees it
      n_attempts++;
      if (fault_on_shadow) begin
        clean   = shd_now;
        shd_now = inject_fault(shd_now, fault_group);
        vector  = ls_group_mismatch(pack(pri_of_shd), pack(shd_now));
      end else begin
        clean   = pri_now;
        pri_now = inject_fault(pri_now, fault_group);
        vector  = ls_group_mismatch(pack(pri_now), pack(clean));
      end
      if (vector != 0) begin
        fault_done = 1'b1;
        n_faults++;
        fault_pin_cycle = cyc;
        fault_shd_cycle = fault_on_shadow ? cyc : cyc + SKEW;
        exp_trigger_cycle = fault_shd_cycle + TriggerAfterShadow;
        exp_vector = vector;
        exp_pri_bundle = fault_on_shadow ? pack(pri_of_shd) : pack(pri_now);
        exp_shd_bundle = fault_on_shadow ? pack(shd_now) : pack(clean);
      end else if (fault_on_shadow) shd_now = clean;
      else pri_now = clean;
    end
    // the pair's own check: apart from the fault, the two sides drive the same points
    if (cyc >= SKEW && cyc != fault_shd_cycle && out_of_reset && ls_group_mismatch(
            pack(SKEW == 0 ? pri_now : pri_of_shd), pack(shd_now)
        ) != 0)
      fail("testbench: the sides diverge without a fault");
    if (pri_now.ef && !pri_now.ek) retires++;
    pri_hist.push_back(pri_now);
    pri <= pri_now;
    shd <= shd_now;
    // random pulses on the masked trigger inputs (one write of the whole vector)
    noise_now = '0;
    for (int index = 0; index < NUM_TRIG; index++) begin
      if (out_of_reset && index != trig_index && trig_noise[index]) n_noise++;
      noise_now[index] = out_of_reset && index != trig_index && pin_rng.chance(noise_percent);
    end
    trig_noise <= noise_now;
  endtask

  initial begin
    pri = point_pins(-1);
    shd = point_pins(-1);
    @(negedge clk);
    // reset at the start; the stream and the time begin with it
    for (int count = 0; count < 6; count++) begin
      clk_body();
      @(negedge clk);
    end
    // the last cycle whose first edge sees rst_n low is time 0; rst_n rises in it
    out_of_reset = 1'b1;
    clk_body();
    rst_n = 1'b1;
    @(negedge clk);
    forever begin
      clk_body();
      @(negedge clk);
    end
  end

  // ------------------------------------------------------------------ the debugger
  bit [4:0] ir_selected = IrIdcode;
  bit [MaxScan-1:0] last_capture;

  task automatic select_ir(input bit [4:0] code);
    bit [MaxScan-1:0] out_bits;
    drv.scan(1'b1, MaxScan'(code), IrLength, out_bits);
    if (out_bits[1:0] != IrCapture[1:0]) fail($sformatf("IR capture %b", out_bits[4:0]));
    ir_selected = code;
  endtask

  task automatic dr_scan(input bit [4:0] code, input bit [MaxScan-1:0] bits, input int length);
    if (ir_selected != code) select_ir(code);
    drv.scan(1'b0, bits, length, last_capture);
    drv.goto_state(RTI, rng.range(0, 6));
  endtask

  task automatic runctl(input command_t command);
    dr_scan(IrRunctl, MaxScan'(runctl_update_bits(command)), RunctlLength);
  endtask

  // RUNCTL polls until the state, with STATUS_VALID, or the limit
  task automatic wait_runctl_state(input bit [1:0] state, input int limit = 60);
    command_t none = '0;
    for (int attempt = 0; attempt < limit; attempt++) begin
      runctl(none);
      if (last_capture[3] && last_capture[5:4] == state) return;
    end
    fail($sformatf("RUNCTL never showed state %s (last %h)", state_name(state), last_capture[71:0]
         ));
  endtask

  // One BUS access to the lockstep's registers, polled until done; returns data and response.
  task automatic bus_access(input bit [1:0] op, input bit [11:0] addr, input bit [31:0] data,
                            output bit [31:0] read_data, output bit [1:0] resp);
    bit [MaxScan-1:0] bits = '0;
    bit [MaxScan-1:0] nop = '0;
    bits[1:0] = op;
    bits[36:5] = data;
    bits[BusHeaderLength+:AddrW] = AddrW'(addr);
    dr_scan(IrBus, bits, BusLength);
    for (int attempt = 0; attempt < 20; attempt++) begin
      dr_scan(IrBus, nop, BusLength);
      if (last_capture[0] && !last_capture[2]) begin
        if (last_capture[BusHeaderLength+:AddrW] != AddrW'(addr))
          fail($sformatf("BUS ADDR %h, expected %h", last_capture[BusHeaderLength+:AddrW], addr));
        read_data = last_capture[36:5];
        resp = last_capture[4:3];
        if (last_capture[1] != resp[1]) fail("BUS ERROR differs from RESP[1]");
        return;
      end
    end
    fail($sformatf("BUS access to %h never completed", addr));
    read_data = '0;
    resp = RespSlverr;
  endtask

  task automatic ls_read(input bit [11:0] addr, output bit [31:0] value);
    bit [1:0] resp;
    bus_access(OpRead, addr, rng.word(), value, resp);
    if (resp != RespOkay) fail($sformatf("lockstep read %h: response %0d", addr, resp));
  endtask

  task automatic ls_expect(input bit [11:0] addr, input bit [31:0] want, input string what);
    bit [31:0] value;
    ls_read(addr, value);
    if (value != want)
      fail($sformatf("%s (lockstep %h) read %h, expected %h", what, addr, value, want));
  endtask

  task automatic ls_write(input bit [11:0] addr, input bit [31:0] value);
    bit [31:0] unused_data;
    bit [ 1:0] resp;
    bus_access(OpWrite, addr, value, unused_data, resp);
    if (resp != RespOkay) fail($sformatf("lockstep write %h: response %0d", addr, resp));
  endtask

  function automatic bit [NUM_TRIG-1:0] halt_mask();
    bit [NUM_TRIG-1:0] mask = '1;
    mask[trig_index] = 1'b0;
    return mask;
  endfunction

  // The halt a fault must cause, read back over JTAG; then resume and clear.
  task automatic fault_and_halt(input int number);
    bit [31:0] status;
    command_t command;
    fault_group = int'(rng.below(LsGroups));
    fault_on_shadow = rng.chance(50);
    fault_not_before = cyc + int'(rng.range(20, 1500));
    fault_done = 1'b0;
    fault_request = 1'b1;
    // the debugger polls while the program runs; the halt shows in RUNCTL as HALTED
    wait_runctl_state(StHalted, 150);
    fault_request = 1'b0;
    if (!fault_done) begin
      fail("the fault was never injected");
      return;
    end
    if (halt_seen_cycle < 0) fail("halt_req never rose");
    if (!last_capture[0]) fail("RUNCTL HALTED 0 in state HALTED");
    if (last_capture[1]) fail("RUNCTL RUNNING 1 while halted");
    if (last_capture[8:6] != CauseTrigger)
      fail($sformatf("RUNCTL CAUSE %0d, expected TRIGGER", last_capture[8:6]));
    if (last_capture[11:9] != 3'(trig_index))
      fail($sformatf("RUNCTL TRIG_INDEX %0d, expected %0d", last_capture[11:9], trig_index));
    if (last_capture[23:16] != 8'(halt_mask()))
      fail($sformatf("RUNCTL TRIG_MASK %h", last_capture[23:16]));
    if (last_capture[71:40] != 32'(exp_trigger_cycle))
      fail($sformatf(
           "RUNCTL HALT_CYCLE %0d, expected the trigger's cycle %0d",
           last_capture[71:40],
           exp_trigger_cycle
           ));
    n_halts++;
    // the comparator's capture through the BUS DR
    ls_expect(LsAddrCapInfo, {1'b1, 24'b0, exp_vector}, "CAP_INFO");
    ls_expect(LsAddrCapCycleLo, 32'(fault_shd_cycle + 1), "CAP_CYCLE_LO (the capture cycle)");
    ls_expect(LsAddrCapCycleHi, 32'b0, "CAP_CYCLE_HI");
    ls_expect(LsAddrSticky, {25'b0, exp_vector}, "STICKY");
    for (int word = 0; word < CapWords; word++) begin
      ls_expect(LsAddrCapPri + 12'(4 * word), ls_word(exp_pri_bundle, word), $sformatf(
                "CAP_PRI_%0d", word));
      ls_expect(LsAddrCapShd + 12'(4 * word), ls_word(exp_shd_bundle, word), $sformatf(
                "CAP_SHD_%0d", word));
    end
    ls_read(LsAddrStatus, status);
    if (status[9:8] != LsErrSet)
      fail($sformatf("STATUS lockstep_err %b, expected 10", status[9:8]));
    // resume; the record holds until a CLEAR command
    command = '0;
    command.resume = 1'b1;
    runctl(command);
    wait_runctl_state(StRun);
    if (last_capture[0]) fail("RUNCTL HALTED 1 after the resume");
    if (last_capture[8:6] != CauseTrigger) fail("the halt record did not hold over the resume");
    command = '0;
    command.clear = 1'b1;
    runctl(command);
    runctl('0);
    runctl('0);
    if (last_capture[8:6] != CauseNone || last_capture[11:9] != 0 || last_capture[71:40] != 0)
      fail($sformatf(
           "RUNCTL record after CLEAR: cause %0d index %0d cycle %0d",
           last_capture[8:6],
           last_capture[11:9],
           last_capture[71:40]
           ));
    // clear the comparator's capture, error pair and sticky bits
    ls_write(LsAddrCtrl, LsCtrlEnable | LsCtrlClearCapture | LsCtrlClearErr);
    ls_write(LsAddrSticky, 32'h7F);
    ls_expect(LsAddrCapInfo, 32'b0, "CAP_INFO after CLEAR_CAPTURE");
    ls_expect(LsAddrSticky, 32'b0, "STICKY after its clear");
    ls_read(LsAddrStatus, status);
    if (status[9:8] != LsErrNone)
      fail($sformatf("STATUS lockstep_err %b after CLEAR_ERR, expected 01", status[9:8]));
    if (lockstep_err !== LsErrNone)
      fail($sformatf("lockstep_err pins %b after CLEAR_ERR", lockstep_err));
    exp_trigger_cycle = -1;
    halt_seen_cycle   = -1;
    fault_shd_cycle   = -1;
    $display("fault %0d: halted, read back, resumed and cleared at cycle %0d", number, cyc);
  endtask

  initial begin
    bit [31:0] status;
    command_t command;
    int clean_cycles;
    string text;
    if (!$value$plusargs("elf=%s", elf)) elf = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("faults=%d", faults_wanted)) faults_wanted = 2;
    if (!$value$plusargs("noise=%d", noise_percent)) noise_percent = 10;
    if (!$value$plusargs("halt_lat=%d", halt_lat_max)) halt_lat_max = 6;
    if (!$value$plusargs("clean_cycles=%d", clean_cycles)) clean_cycles = 20000;
    clean = $test$plusargs("clean");
    rng = new(seed * 32'h9E37_79B9 + 1);
    pin_rng = new(seed * 32'h85EB_CA6B + 7);
    core_seed = seed + 3;
    resume_lat_max = halt_lat_max;
    if (!$value$plusargs("trig_index=%d", trig_index))
      trig_index = int'(rng.range(1, NUM_TRIG - 1));
    if (!$value$plusargs("tck_half_max=%d", tck_half_max))
      tck_half_max = rng.range(TckHalfMin, 4 * TckHalfMin);
    if (tck_half_max < TckHalfMin) tck_half_max = TckHalfMin;
    if (trig_index < 1 || trig_index >= NUM_TRIG)
      fail($sformatf("trigger input %0d: the test wants one of 1 to %0d", trig_index, NUM_TRIG - 1
           ));
    trace_len = ldpi_setup(elf, XLEN, 3, EPOCH_W, 3, seed, 1);
    if (trace_len <= 0) begin
      $display("TEST FAILED: setup: %s", ldpi_error());
      $finish;
    end
    $display(
        "tb_lockstep_jtag: SKEW %0d, program %s (%0d cycles), trigger input %0d of %0d, TCK half period %0d..%0d ps (clk/%0d to clk/%0d), halt latency up to %0d, %s, seed %0d",
        SKEW, elf, trace_len, trig_index, NUM_TRIG, TckHalfMin, tck_half_max,
        2 * TckHalfMin / ClkHalf, 2 * tck_half_max / ClkHalf, halt_lat_max,
        clean ? "clean" : $sformatf("%0d faults", faults_wanted), seed);
    drv = new(jpins, seed * 32'h2545_F491 + 3);
    drv.init_pins();
    drv.set_half_range(TckHalfMin, tck_half_max);
    wait (out_of_reset);
    drv.reset_by_tms();
    ir_selected = IrIdcode;
    // the link comes up within 16 TCK periods of the last reset edge
    drv.goto_state(RTI, 24);
    dr_scan(IrControl, '0, ControlLength);
    if (!last_capture[CtlLinkUp]) fail("LINK_UP 0 after the link window");
    dr_scan(IrControl, MaxScan'(1) << CtlLinkReset, ControlLength);
    // the comparator behind the JTAG block's bus master; the run control as reset
    ls_expect(LsAddrId, LsIdValue, "ID");
    runctl('0);
    if (!last_capture[3] || !last_capture[1] || last_capture[23:16] != 8'((1 << NUM_TRIG) - 1))
      fail($sformatf("RUNCTL after reset %h: expected running, mask all ones", last_capture[71:0]));
    command = '0;
    command.set_mask = 1'b1;
    command.trig_mask = 8'(halt_mask());
    runctl(command);
    runctl('0);
    runctl('0);
    if (last_capture[23:16] != 8'(halt_mask()))
      fail($sformatf("RUNCTL TRIG_MASK %h after SET_MASK %h", last_capture[23:16], halt_mask()));
    for (int attempt = 0; attempt < 10; attempt++) begin
      ls_read(LsAddrStatus, status);
      if (status[1:0] == LsStateArmed) break;
    end
    if (status[1:0] != LsStateArmed) fail($sformatf("the pair never armed (STATUS %h)", status));
    if (status[9:8] != LsErrNone)
      fail($sformatf("STATUS lockstep_err %b before a fault", status[9:8]));
    if (clean) begin
      // the mask lets the comparator halt, and a clean pair never does
      while (cyc < clean_cycles) begin
        runctl('0);
        if (!last_capture[1] || last_capture[8:6] != CauseNone)
          fail($sformatf("RUNCTL %h in a clean run: expected running, no cause", last_capture[71:0]
               ));
      end
      ls_expect(LsAddrCapInfo, 32'b0, "CAP_INFO after a clean run");
      ls_expect(LsAddrSticky, 32'b0, "STICKY after a clean run");
    end else begin
      for (int number = 1; number <= faults_wanted; number++) fault_and_halt(number);
    end
    // the program kept running on both cores
    runctl('0);
    if (!last_capture[1]) fail("the pair is not running at the end");
    $display(
        "tb_lockstep_jtag: %0d cycles, %0d program passes, %0d retires, %0d halted cycles, %0d faults (%0d attempts), %0d triggers, %0d halts, %0d masked trigger pulses, %0d TCK",
        cyc, passes_done, retires, halted_cycles, n_faults, n_attempts, n_triggers, n_halts,
        n_noise, drv.tck_count);
    if (clean) begin
      if (n_triggers != 0 || n_halts != 0) fail("a clean run triggered or halted");
    end else begin
      if (n_halts != faults_wanted)
        fail($sformatf("%0d halts, %0d wanted", n_halts, faults_wanted));
      text = "";
      foreach (latency_shd[index]) text = {text, $sformatf(" %0d", latency_shd[index])};
      $display(
          "tb_lockstep_jtag: latency from the shadow's pins of the diverging point to halt_req:%s clk cycles, predicted %0d",
          text, PredictedLatency);
    end
    if (n_noise == 0) fail("no pulse on a masked trigger input");
    if (passes_done == 0 && clean) fail("the program never completed a pass");
    errors += drv.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
