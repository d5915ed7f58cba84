// Top-level testbench of apron_lockstep: two identical cores, the core model's one trace replayed
// on both sides with the shadow SKEW cycles behind, random faults, don't-care payloads, self-tests,
// resets and bus traffic; a reference of doc/lockstep.rst predicts every output and bus response.
module tb_lockstep;
  parameter int XLEN = 32;
  parameter int EPOCH_W = 1;
  parameter int SKEW = 2;
  parameter int AUX_W = 32;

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

  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrVersion = 12'h004;
  localparam bit [11:0] AddrParam = 12'h008;
  localparam bit [11:0] AddrMode = 12'h00C;
  localparam bit [11:0] AddrCtrl = 12'h010;
  localparam bit [11:0] AddrGroupEn = 12'h014;
  localparam bit [11:0] AddrSelftest = 12'h018;
  localparam bit [11:0] AddrStatus = 12'h01C;
  localparam bit [11:0] AddrIrqEnable = 12'h020;
  localparam bit [11:0] AddrIrqStatus = 12'h024;
  localparam bit [11:0] AddrSticky = 12'h028;
  localparam bit [11:0] AddrCapCycleLo = 12'h030;
  localparam bit [11:0] AddrCapCycleHi = 12'h034;
  localparam bit [11:0] AddrCapInfo = 12'h038;
  localparam bit [11:0] AddrCycleLo = 12'h040;
  localparam bit [11:0] AddrCycleHi = 12'h044;
  localparam bit [11:0] AddrCount = 12'h060;
  localparam bit [11:0] AddrCapPri = 12'h100;
  localparam bit [11:0] AddrCapShd = 12'h180;
  localparam bit [31:0] CtrlEnable = 32'h0000_0001;
  localparam bit [31:0] CtrlClearCapture = 32'h0000_0100;
  localparam bit [31:0] CtrlClearCounters = 32'h0000_0200;
  localparam bit [31:0] CtrlClearErr = 32'h0000_0400;
  localparam bit [31:0] CtrlSelftestStart = 32'h0000_0800;
  localparam bit [1:0] StOff = 2'd0;
  localparam bit [1:0] StWait = 2'd1;
  localparam bit [1:0] StArmed = 2'd2;
  localparam int MaxErrors = 20;
  localparam int Words = 14;

  // ------------------------------------------------------------------ DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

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

  logic s_axil_awvalid = 0, s_axil_wvalid = 0, s_axil_bready = 0, s_axil_arvalid = 0;
  logic s_axil_rready = 0;
  logic [11:0] s_axil_awaddr = 0, s_axil_araddr = 0;
  logic [2:0] s_axil_awprot = 0, s_axil_arprot = 0;
  logic [31:0] s_axil_wdata = 0;
  logic [ 3:0] s_axil_wstrb = 0;
  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire [1:0] s_axil_bresp, s_axil_rresp;
  wire [31:0] s_axil_rdata;
  wire [ 6:0] mismatch_pulse;
  wire [ 1:0] lockstep_err;
  wire irq, trigger;

  apron_lockstep #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W),
      .SKEW   (SKEW),
      .AUX_W  (AUX_W)
  ) dut (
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
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .mismatch_pulse       (mismatch_pulse),
      .lockstep_err         (lockstep_err),
      .irq                  (irq),
      .trigger              (trigger)
  );

  // ------------------------------------------------------------------ random numbers
  bit [31:0] rng_state;
  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  function automatic int unsigned below(input int unsigned limit);
    return limit == 0 ? 0 : rnd() % limit;
  endfunction
  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction
  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction
  function automatic logic [127:0] rnd128();
    return {rnd(), rnd(), rnd(), rnd()};
  endfunction

  // ------------------------------------------------------------------ run state
  int errors = 0;
  longint cyc = 0;
  string elf, test_name;
  int seed, stages, mem_lat, passes, trace_len;
  int fault_rate, reset_rate, op_rate, bad_rate, st_rate, st_force_rate, cfg_rate, ready_rate;
  int noise, max_cycles, runs, min_faults, min_st_pass, min_st_fail, min_resets, min_races;
  int clear_rate, dump_rate, min_st_ignored;
  bit verbose, clean, directed;

  // counters of what the run did
  int n_reads = 0, n_writes = 0, n_slverr = 0, n_resets = 0, n_faults = 0, n_core_err_cycles = 0;
  int n_captures = 0, n_cap_checked = 0, n_st_pass = 0, n_st_fail = 0, n_st_forced = 0;
  int n_arming = 0, n_out_checks = 0, n_read_checks = 0, n_trigger = 0, n_irq = 0;
  int n_group_err[LsGroups];
  // events in the cycle of their clear: capture, counters, sticky, IRQ_STATUS, the error pair;
  // self-test mismatches driving the error pair (MODE.ST_ERR)
  int n_race_cap = 0, n_race_cnt = 0, n_race_sticky = 0, n_race_irq = 0, n_race_err = 0;
  int n_st_err = 0, n_st_ignored = 0, n_wait_probe = 0;
  int n_slverr_kind[4];  // unmapped, read-only, locked while enabled, SELFTEST group 7

  task automatic fail(input string msg);
    errors++;
    if (errors <= MaxErrors) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // ------------------------------------------------------------------ the program stream
  // stream[t] is the program point the primary drives at time t (-1 idle); the shadow drives
  // stream[t - SKEW]. Each run of the program follows an idle gap in which both pipes are empty.
  int stream[$];
  int runs_done;
  int stream_end;  // the stream's length when the last run was appended
  longint t_now;  // time since the last reset, as the reference counts it

  task automatic stream_extend(input int upto);
    while (stream.size() <= upto) begin
      if (runs_done >= runs) stream.push_back(-1);
      else begin
        int gap = 1 + int'(below(24));
        if (runs_done == 0 && chance(30)) gap = 0;
        repeat (gap) stream.push_back(-1);
        for (int k = 0; k < trace_len; k++) stream.push_back(k);
        runs_done++;
        stream_end = stream.size();
      end
    end
  endtask

  function automatic logic [127:0] aux_of(input int point);
    logic [127:0] value;
    value = {
      32'(point) * 32'h9E37_79B1,
      32'(point) ^ 32'hA5A5_0F0F,
      32'(point) * 32'h85EB_CA6B,
      32'(point) + 32'h1234_5678
    };
    return value;
  endfunction

  function automatic logic [63:0] xmask(input logic [63:0] value);
    return XLEN == 64 ? value : {32'b0, value[31:0]};
  endfunction

  // The pins of a program point, at the widths of the DUT's ports.
  function automatic pins_t point_pins(input int point);
    pins_t p;
    p.fv  = 1'(ldpi_pin(point, 0));
    p.fpc = xmask(64'(ldpi_pin(point, 1)));
    p.fep = 4'(ldpi_pin(point, 2)) & 4'((1 << EPOCH_W) - 1);
    p.df  = 1'(ldpi_pin(point, 3));
    p.dpc = xmask(64'(ldpi_pin(point, 4)));
    p.di  = 32'(ldpi_pin(point, 5));
    p.dep = 4'(ldpi_pin(point, 6)) & 4'((1 << EPOCH_W) - 1);
    p.ef  = 1'(ldpi_pin(point, 7));
    p.ek  = 1'(ldpi_pin(point, 8));
    p.er  = 1'(ldpi_pin(point, 9));
    p.et  = xmask(64'(ldpi_pin(point, 10)));
    p.wb  = 1'(ldpi_pin(point, 11));
    p.rd  = 5'(ldpi_pin(point, 12));
    p.wd  = xmask(64'(ldpi_pin(point, 13)));
    p.dv  = 1'(ldpi_pin(point, 14));
    p.dw  = 1'(ldpi_pin(point, 15));
    p.pe  = 1'(ldpi_pin(point, 16));
    p.av  = point >= 0 && point < trace_len && (p.dv || point % 3 == 0);
    p.aux = point >= 0 ? aux_of(point) : '0;
    return fit(p);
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

  // Random payloads under low valids (and a target under a low redirect): never looked at.
  function automatic pins_t dont_care(input pins_t p);
    pins_t q = p;
    if (!q.fv) begin
      q.fpc = rnd64();
      q.fep = 4'(rnd());
    end
    if (!q.df) begin
      q.dpc = rnd64();
      q.di  = rnd();
      q.dep = 4'(rnd());
    end
    if (!q.ef) begin
      q.ek = 1'(rnd());
      q.er = 1'(rnd());
    end
    if (!q.ef || !q.er) q.et = rnd64();
    if (!q.wb) begin
      q.rd = 5'(rnd());
      q.wd = rnd64();
    end
    if (!q.dv) q.dw = 1'(rnd());
    if (!q.av) q.aux = rnd128();
    return fit(q);
  endfunction

  // A fault: one bit flipped, or a field replaced, in a field of the group.
  function automatic pins_t inject_fault(input pins_t p, input int group, input bit flip);
    pins_t q = p;
    int field;
    case (group)
      LsGroupFetch: begin
        field = int'(below(3));
        if (field == 0) q.fv = ~q.fv;
        else if (field == 1) q.fpc = flip ? q.fpc ^ (64'b1 << below(XLEN)) : rnd64();
        else q.fep = flip ? q.fep ^ 4'(1 << below(EPOCH_W)) : 4'(rnd());
      end
      LsGroupIssue: begin
        field = int'(below(4));
        if (field == 0) q.df = ~q.df;
        else if (field == 1) q.dpc = flip ? q.dpc ^ (64'b1 << below(XLEN)) : rnd64();
        else if (field == 2) q.di = flip ? q.di ^ (32'b1 << below(32)) : rnd();
        else q.dep = flip ? q.dep ^ 4'(1 << below(EPOCH_W)) : 4'(rnd());
      end
      LsGroupExec: begin
        field = int'(below(4));
        if (field == 0) q.ef = ~q.ef;
        else if (field == 1) q.ek = ~q.ek;
        else if (field == 2) q.er = ~q.er;
        else q.et = flip ? q.et ^ (64'b1 << below(XLEN)) : rnd64();
      end
      LsGroupWb: begin
        field = int'(below(3));
        if (field == 0) q.wb = ~q.wb;
        else if (field == 1) q.rd = flip ? q.rd ^ 5'(1 << below(5)) : 5'(rnd());
        else q.wd = flip ? q.wd ^ (64'b1 << below(XLEN)) : rnd64();
      end
      LsGroupDmem: begin
        if (chance(50)) q.dv = ~q.dv;
        else q.dw = ~q.dw;
      end
      LsGroupEmpty: q.pe = ~q.pe;
      default: begin
        if (chance(30)) q.av = ~q.av;
        else q.aux = flip ? q.aux ^ (128'b1 << below(AUX_W)) : rnd128();
      end
    endcase
    return fit(q);
  endfunction

  // The side's bundle in the captured-bundle word layout (doc/lockstep.rst).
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

  // ------------------------------------------------------------------ the reference
  localparam int Stages = SKEW > 0 ? SKEW : 1;
  logic [LsBundleW-1:0] r_line[Stages];
  logic [LsBundleW-1:0] r_pcap, r_scap;
  logic [63:0] r_time;
  logic r_enable, r_st_err;
  logic [6:0] r_group_en, r_sticky;
  logic [2:0] r_st_group, r_st_under_test;
  logic [1:0] r_irq_en, r_irq_st, r_state;
  typedef enum int {
    SELF_IDLE,
    SELF_PENDING,
    SELF_JUDGE
  } self_state_t;
  self_state_t r_self;
  logic r_st_done, r_st_pass;
  logic r_cap_valid;
  logic [63:0] r_cap_time;
  logic [6:0] r_cap_vec;
  logic [LsBundleW-1:0] r_cap_pri, r_cap_shd;
  logic [31:0] r_count[LsGroups];
  logic [31:0] r_snap_cap_hi, r_snap_cyc_hi;
  bit r_snap_cap_known;
  logic [6:0] r_pulse;
  logic r_err, r_err_n, r_irq, r_trig;
  // what the last step saw, for the testbench's own bookkeeping
  bit r_injected, r_active_now, r_arming_now;
  logic [6:0] r_core_err_now;

  function automatic bit [31:0] param_word();
    return {16'b0, 8'(AUX_W - 1), 2'b0, 3'(EPOCH_W - 1), 2'(SKEW), XLEN == 64};
  endfunction

  function automatic bit ro_addr(input bit [11:0] addr);
    case (addr)
      AddrId, AddrVersion, AddrParam, AddrStatus, AddrCapCycleLo, AddrCapCycleHi, AddrCapInfo,
          AddrCycleLo, AddrCycleHi:
      return 1;
      default: ;
    endcase
    if (addr >= AddrCount && addr < AddrCount + 12'(4 * LsGroups)) return 1;
    if (addr >= AddrCapPri && addr < AddrCapPri + 12'(4 * Words)) return 1;
    if (addr >= AddrCapShd && addr < AddrCapShd + 12'(4 * Words)) return 1;
    return 0;
  endfunction

  function automatic bit rw_addr(input bit [11:0] addr);
    case (addr)
      AddrMode, AddrCtrl, AddrGroupEn, AddrSelftest, AddrIrqEnable, AddrIrqStatus, AddrSticky:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit [31:0] ref_read(input bit [11:0] addr, output bit care_all);
    bit [31:0] data = '0;
    care_all = 1;
    case (addr)
      AddrId: data = 32'h4150_544C;
      AddrVersion: data = 32'h0001_0000;
      AddrParam: data = param_word();
      AddrMode: data = {31'b0, r_st_err};
      AddrCtrl: data = {31'b0, r_enable};
      AddrGroupEn: data = {25'b0, r_group_en};
      AddrSelftest: data = {29'b0, r_st_group};
      AddrStatus:
      data = {
        22'b0,
        r_err,
        r_err_n,
        r_time >= 64'(SKEW + 1),
        r_st_pass,
        r_st_done,
        r_self != SELF_IDLE,
        2'b0,
        r_state
      };
      AddrIrqEnable: data = {30'b0, r_irq_en};
      AddrIrqStatus: data = {30'b0, r_irq_st};
      AddrSticky: data = {25'b0, r_sticky};
      AddrCapCycleLo: data = r_cap_time[31:0];
      AddrCapCycleHi: begin
        data = r_snap_cap_hi;
        care_all = r_snap_cap_known;
      end
      AddrCapInfo: data = {r_cap_valid, 24'b0, r_cap_vec};
      AddrCycleLo: data = r_time[31:0];
      AddrCycleHi: data = r_snap_cyc_hi;
      default: begin
        if (addr >= AddrCount && addr < AddrCount + 12'(4 * LsGroups))
          data = r_count[(addr-AddrCount)>>2];
        else if (addr >= AddrCapPri && addr < AddrCapPri + 12'(4 * Words))
          data = ls_word(r_cap_pri, int'((addr - AddrCapPri) >> 2));
        else if (addr >= AddrCapShd && addr < AddrCapShd + 12'(4 * Words))
          data = ls_word(r_cap_shd, int'((addr - AddrCapShd) >> 2));
      end
    endcase
    return data;
  endfunction

  task automatic ref_reset();
    for (int s = 0; s < Stages; s++) r_line[s][9:0] = '0;
    r_pcap[9:0] = '0;
    r_scap[9:0] = '0;
    r_time = '0;
    r_enable = 1'b1;
    r_st_err = 1'b0;
    r_group_en = 7'h7F;
    r_sticky = '0;
    r_st_group = '0;
    r_st_under_test = '0;
    r_irq_en = '0;
    r_irq_st = '0;
    r_state = StOff;
    r_self = SELF_IDLE;
    r_st_done = 1'b0;
    r_st_pass = 1'b0;
    r_cap_valid = 1'b0;
    r_cap_time = '0;
    r_cap_vec = '0;
    r_cap_pri = '0;
    r_cap_shd = '0;
    for (int g = 0; g < LsGroups; g++) r_count[g] = '0;
    r_snap_cap_hi = '0;
    r_snap_cyc_hi = '0;
    r_snap_cap_known = 1;
    r_pulse = '0;
    r_err = 1'b0;
    r_err_n = 1'b1;
    r_irq = 1'b0;
    r_trig = 1'b0;
  endtask

  // One cycle of the reference: the pins driven in it, the register-bus operations performed
  // in it; returns the bus answers; the state then is the state of the next cycle.
  task automatic ref_step(
      input bit rstn, input logic [LsBundleW-1:0] pri_in, input logic [LsBundleW-1:0] shd_in,
      input bit wr_en, input bit [11:0] wr_addr_in, input bit [31:0] wr_data,
      input bit [3:0] wr_strb, input bit rd_en, input bit [11:0] rd_addr_in, output bit wr_err,
      output bit rd_err, output bit [31:0] rd_data, output bit rd_care);
    bit [11:0] wr_addr, rd_addr;
    bit line_full, active, inject, took, verdict, st_start;
    bit clr_cap, clr_cnt, clr_err;
    logic [6:0] mm, core_err, st_mm, sticky_clr;
    logic [1:0] irq_clr;
    logic [2:0] new_group;
    bit   [1:0] state_next;
    wr_addr = wr_addr_in & 12'hFFC;
    rd_addr = rd_addr_in & 12'hFFC;
    wr_err = 0;
    rd_err = 0;
    rd_data = '0;
    rd_care = 1;
    r_injected = 0;
    r_active_now = 0;
    r_arming_now = 0;
    r_core_err_now = '0;
    if (!rstn) begin
      // the pipeline registers load with their valids cleared
      r_pcap = SKEW == 0 ? pri_in : r_line[Stages-1];
      for (int s = Stages - 1; s > 0; s--) r_line[s] = r_line[s-1];
      r_line[0] = pri_in;
      r_scap = shd_in;
      ref_reset();
      return;
    end
    line_full = r_time >= 64'(SKEW + 1);
    active = r_state == StArmed ||
        (r_state == StWait && r_enable && line_full && r_pcap[LsBitPipeEmpty] &&
         r_scap[LsBitPipeEmpty]);
    inject = r_self == SELF_PENDING && active;
    mm = ls_compare(r_pcap, r_scap, r_group_en, active, inject, r_st_under_test);
    st_mm = inject ? mm & (7'b1 << r_st_under_test) : '0;
    core_err = mm & ~st_mm;
    r_injected = inject;
    r_active_now = active;
    r_arming_now = active && r_state == StWait;
    r_core_err_now = core_err;

    // ---- the read, from the registers of this cycle
    if (rd_en) begin
      bit care_all;
      if (!ro_addr(rd_addr) && !rw_addr(rd_addr)) begin
        rd_err  = 1;
        rd_data = '0;
      end else begin
        rd_data = ref_read(rd_addr, care_all);
        rd_care = care_all;
      end
    end

    // ---- the write's decode
    clr_cap = 0;
    clr_cnt = 0;
    clr_err = 0;
    st_start = 0;
    sticky_clr = '0;
    irq_clr = '0;
    if (wr_en) begin
      if (ro_addr(wr_addr) || !rw_addr(wr_addr)) wr_err = 1;
      else
        case (wr_addr)
          AddrMode: if (r_enable) wr_err = 1;
          AddrGroupEn: if (r_enable) wr_err = 1;
          AddrSelftest: begin
            new_group = wr_strb[0] ? wr_data[2:0] : r_st_group;
            if (new_group == 3'd7) wr_err = 1;
          end
          AddrCtrl: begin
            if (wr_strb[1]) begin
              clr_cap  = wr_data[8];
              clr_cnt  = wr_data[9];
              clr_err  = wr_data[10];
              st_start = wr_data[11];
            end
          end
          AddrIrqStatus: if (wr_strb[0]) irq_clr = wr_data[1:0];
          AddrSticky: if (wr_strb[0]) sticky_clr = wr_data[6:0];
          default: ;
        endcase
    end

    // ---- the state at the end of the cycle
    if (core_err != 0) begin
      if (clr_cap) n_race_cap++;
      if (clr_cnt) n_race_cnt++;
      if ((sticky_clr & core_err) != 0) n_race_sticky++;
      if (irq_clr[0]) n_race_irq++;
      if (clr_err) n_race_err++;
    end
    if (r_st_err && st_mm != 0) n_st_err++;
    if (st_start && r_self != SELF_IDLE) n_st_ignored++;
    verdict = r_pulse[r_st_under_test];
    for (int g = 0; g < LsGroups; g++)
      if (clr_cnt) r_count[g] = 32'(core_err[g]);
      else if (core_err[g] && r_count[g] != 32'hFFFF_FFFF) r_count[g] = r_count[g] + 1;
    r_irq = |(r_irq_st & r_irq_en);
    r_irq_st = (r_irq_st & ~irq_clr) | {r_self == SELF_JUDGE, core_err != 0};
    r_sticky = (r_sticky & ~sticky_clr) | core_err;
    took = 0;
    if (clr_cap) begin
      r_cap_valid = 0;
      r_cap_time = '0;
      r_cap_vec = '0;
      r_cap_pri = '0;
      r_cap_shd = '0;
      r_snap_cap_known = 0;
    end else if (core_err != 0 && !r_cap_valid) begin
      took = 1;
      r_cap_valid = 1;
      r_cap_time = r_time;
      r_cap_vec = core_err;
      r_cap_pri = r_pcap;
      r_cap_shd = r_scap;
    end
    r_trig = took;
    if (core_err != 0 || (r_st_err && st_mm != 0)) begin
      r_err   = 1'b1;
      r_err_n = 1'b0;
    end else if (clr_err) begin
      r_err   = 1'b0;
      r_err_n = 1'b1;
    end
    r_pulse = mm;
    if (r_self == SELF_JUDGE) begin
      r_st_done = 1;
      r_st_pass = verdict;
      r_self = SELF_IDLE;
      if (verdict) n_st_pass++;
      else n_st_fail++;
    end else if (r_self == SELF_PENDING && inject) r_self = SELF_JUDGE;
    else if (st_start && r_self == SELF_IDLE) begin
      r_self = SELF_PENDING;
      r_st_under_test = r_st_group;
      r_st_done = 0;
      r_st_pass = 0;
    end
    state_next = r_state;
    if (!r_enable) state_next = StOff;
    else if (r_state == StOff) state_next = StWait;
    else if (r_state == StWait && active) state_next = StArmed;
    r_state = state_next;
    if (wr_en && !wr_err) begin
      case (wr_addr)
        AddrMode: if (wr_strb[0]) r_st_err = wr_data[0];
        AddrCtrl: if (wr_strb[0]) r_enable = wr_data[0];
        AddrGroupEn: if (wr_strb[0]) r_group_en = wr_data[6:0];
        AddrSelftest: if (wr_strb[0]) r_st_group = wr_data[2:0];
        AddrIrqEnable: if (wr_strb[0]) r_irq_en = wr_data[1:0];
        default: ;
      endcase
    end
    if (rd_en && !rd_err && rd_addr == AddrCapCycleLo) begin
      r_snap_cap_hi = r_cap_time[63:32];
      r_snap_cap_known = 1;
    end
    if (rd_en && !rd_err && rd_addr == AddrCycleLo) r_snap_cyc_hi = r_time[63:32];
    r_time = r_time + 1;
    r_pcap = SKEW == 0 ? pri_in : r_line[Stages-1];
    for (int s = Stages - 1; s > 0; s--) r_line[s] = r_line[s-1];
    r_line[0] = pri_in;
    r_scap = shd_in;
    if (took) n_captures++;
  endtask

  // ------------------------------------------------------------------ bus operations
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    int kind;  // -1 an ordinary operation, else the SLVERR kind it exercises
  } op_t;
  op_t ops[$];

  task automatic push_write(input bit [11:0] addr, input bit [31:0] data,
                            input bit [3:0] strb = 4'hF, input int kind = -1);
    op_t op;
    op.write = 1;
    op.addr  = addr;
    op.data  = data;
    op.strb  = strb;
    op.kind  = kind;
    ops.push_back(op);
  endtask

  task automatic push_read(input bit [11:0] addr, input int kind = -1);
    op_t op;
    op.write = 0;
    op.addr  = addr;
    op.data  = '0;
    op.strb  = '0;
    op.kind  = kind;
    ops.push_back(op);
  endtask

  function automatic bit [11:0] mapped_addr();
    case (below(
        12
    ))
      0: return AddrStatus;
      1: return AddrCycleLo;
      2: return AddrCycleHi;
      3: return AddrCount + 12'(4 * below(LsGroups));
      4: return AddrCapPri + 12'(4 * below(Words));
      5: return AddrCapShd + 12'(4 * below(Words));
      6: return AddrSticky;
      7: return AddrIrqStatus;
      8: return chance(50) ? AddrCapCycleLo : AddrCapCycleHi;
      9: return AddrCapInfo;
      10: return 12'(4 * below(11));
      default: return AddrStatus;
    endcase
  endfunction

  function automatic bit [11:0] gap_addr();
    case (below(
        8
    ))
      0: return 12'h02C;
      1: return 12'h03C;
      2: return 12'h048 + 12'(4 * below(6));
      3: return 12'h07C + 12'(4 * below(33));
      4: return AddrCapPri + 12'(4 * (Words + below(18)));
      5: return AddrCapShd + 12'(4 * (Words + below(18)));
      6: return 12'h200 + 12'(4 * below(896));
      default: return 12'hFFC;
    endcase
  endfunction

  function automatic bit [11:0] ro_pick();
    case (below(
        8
    ))
      0: return AddrId;
      1: return AddrParam;
      2: return AddrStatus;
      3: return AddrCapInfo;
      4: return AddrCycleLo + 12'(4 * below(2));
      5: return AddrCount + 12'(4 * below(LsGroups));
      6: return AddrCapPri + 12'(4 * below(Words));
      default: return AddrCapShd + 12'(4 * below(Words));
    endcase
  endfunction

  // every SLVERR kind, and their neighbours that answer OKAY; addr[1:0] ignored
  task automatic gen_bad();
    case (below(
        6
    ))
      0: push_read(gap_addr() | 12'(below(4)), 0);
      1: push_write(gap_addr(), rnd(), 4'(rnd()), 0);
      2: push_write(ro_pick() | 12'(below(4)), rnd(), 4'(rnd()), 1);
      3: push_write(chance(50) ? AddrMode : AddrGroupEn, rnd(), 4'(rnd()), 2);
      4: push_write(AddrSelftest, 32'h7 | (rnd() & 32'hFFFF_FFF8), 4'h1 | 4'(rnd()), 3);
      default: push_write(AddrSelftest, rnd(), 4'(rnd()) & 4'hE);  // GROUP kept
    endcase
  endtask

  task automatic gen_reads();
    repeat (1 + below(4)) push_read(mapped_addr() | 12'(below(4)));
  endtask

  // disable, a new group mask and mode, enable again (the pair re-arms in an idle gap)
  task automatic gen_config();
    bit [6:0] mask = chance(60) ? 7'h7F : 7'(rnd());
    push_write(AddrCtrl, 32'h0, 4'h1);
    push_read(AddrStatus);
    if (chance(30)) begin
      // a self-test started while disabled, pending until the pair arms again; a second start
      // with another group is ignored
      push_write(AddrCtrl, CtrlSelftestStart, 4'h2);
      push_write(AddrSelftest, 32'(below(7)), 4'h1);
      push_write(AddrCtrl, CtrlSelftestStart, 4'h2);
      push_read(AddrStatus);
    end
    push_write(AddrGroupEn, {25'(rnd()), mask}, chance(80) ? 4'hF : 4'(rnd()));
    push_write(AddrMode, rnd(), chance(80) ? 4'hF : 4'(rnd()));
    push_read(AddrGroupEn);
    push_read(AddrMode);
    push_write(AddrIrqEnable, rnd(), 4'hF);
    // the pulse bits in the data without strobe 1 do nothing
    push_write(AddrCtrl, CtrlEnable | (rnd() & 32'hFFFF_FFFE), 4'h1);
    if (chance(30)) begin
      // disabled again while waiting for the arming cycle
      push_write(AddrCtrl, 32'h0, 4'h1);
      push_read(AddrStatus);
      push_write(AddrCtrl, CtrlEnable, 4'h1);
    end
  endtask

  task automatic gen_selftest();
    push_write(AddrSelftest, 32'(below(7)), 4'hF);
    push_write(AddrCtrl, CtrlEnable | CtrlSelftestStart, chance(85) ? 4'h3 : 4'(rnd()) | 4'h1);
    // back to back, the second start lands in the judging cycle or just after it
    if (chance(30)) push_write(AddrCtrl, CtrlEnable | CtrlSelftestStart, 4'h3);
    repeat (1 + below(3)) push_read(AddrStatus);
    if (chance(50)) push_write(AddrIrqStatus, 32'h2, 4'h1);
  endtask

  task automatic gen_clear();
    bit [31:0] bits = rnd() & (CtrlClearCapture | CtrlClearCounters | CtrlClearErr);
    push_write(AddrCtrl, CtrlEnable | bits, chance(80) ? 4'h3 : 4'h2);
    if (chance(50)) push_write(AddrSticky, rnd(), chance(70) ? 4'h1 : 4'(rnd()));
    if (chance(50)) push_write(AddrIrqStatus, rnd(), chance(70) ? 4'h1 : 4'(rnd()));
    if (chance(30)) push_read(AddrCount + 12'(4 * below(LsGroups)));
  endtask

  // the capture read word by word, then cleared
  task automatic gen_dump();
    push_read(AddrCapInfo);
    push_read(AddrCapCycleLo);
    push_read(AddrCapCycleHi);
    for (int w = 0; w < Words; w++) begin
      push_read(AddrCapPri + 12'(4 * w));
      push_read(AddrCapShd + 12'(4 * w));
    end
    push_read(AddrSticky);
    for (int g = 0; g < LsGroups; g++) push_read(AddrCount + 12'(4 * g));
    push_read(AddrStatus);
    push_write(AddrCtrl, CtrlEnable | CtrlClearCapture | (chance(50) ? CtrlClearErr : 0), 4'h3);
    if (chance(30)) push_write(AddrSticky, 32'h7F, 4'h1);
    if (chance(30)) push_write(AddrIrqStatus, 32'h3, 4'h1);
    push_read(AddrCapInfo);
    n_cap_checked++;
  endtask

  // ------------------------------------------------------------------ the cycle
  typedef enum int {
    W_IDLE,
    W_ACTIVE,
    W_PERFORM,
    W_WAIT_B
  } wstate_t;
  wstate_t wstate = W_IDLE;
  op_t wop, rop;
  bit aw_done, w_done, r_waiting = 0;
  longint aw_at, w_at;
  bit exp_bresp_err, exp_rresp_err, exp_rcare;
  bit [31:0] exp_rdata;
  bit stepped = 0, in_reset = 1;
  int reset_left = 3;
  bit dump_pending = 0;

  function automatic bit bus_idle();
    return wstate == W_IDLE && !r_waiting && s_axil_bvalid !== 1'b1 && s_axil_rvalid !== 1'b1;
  endfunction

  task automatic cycle_body();
    bit wr_en = 0, rd_en = 0, wr_err, rd_err, rd_care, do_reset;
    bit [31:0] rd_data;
    pins_t p, s;
    int fgroup;

    // ---- outputs of this cycle against the reference
    if (stepped) begin
      n_out_checks++;
      if (mismatch_pulse !== r_pulse)
        fail($sformatf("mismatch_pulse %b, expected %b", mismatch_pulse, r_pulse));
      if (lockstep_err !== {r_err, r_err_n})
        fail($sformatf("lockstep_err %b, expected %b", lockstep_err, {r_err, r_err_n}));
      if (irq !== r_irq) fail($sformatf("irq %b, expected %b", irq, r_irq));
      if (trigger !== r_trig) fail($sformatf("trigger %b, expected %b", trigger, r_trig));
      if (trigger === 1'b1) n_trigger++;
      if (irq === 1'b1) n_irq++;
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
      if (r_waiting) begin
        if (s_axil_rvalid !== 1'b1) fail($sformatf("no RVALID after the read of %h", rop.addr));
        else begin
          n_read_checks++;
          if (s_axil_rresp !== (exp_rresp_err ? 2'b10 : 2'b00))
            fail($sformatf(
                 "read %h: RRESP %b, expected %s",
                 rop.addr,
                 s_axil_rresp,
                 exp_rresp_err ? "SLVERR" : "OKAY"
                 ));
          if (exp_rcare && s_axil_rdata !== exp_rdata)
            fail($sformatf("read %h: data %h, expected %h", rop.addr, s_axil_rdata, exp_rdata));
        end
      end else if (s_axil_rvalid !== 1'b0) fail("RVALID without a read");
      if (!in_reset && s_axil_arready !== !r_waiting) fail($sformatf("ARREADY %b", s_axil_arready));
    end

    // ---- responses taken
    s_axil_bready = chance(ready_rate);
    s_axil_rready = chance(ready_rate);
    if (wstate == W_WAIT_B && s_axil_bvalid === 1'b1 && s_axil_bready) wstate = W_IDLE;
    if (r_waiting && s_axil_rvalid === 1'b1 && s_axil_rready) r_waiting = 1'b0;

    // ---- reset in operation, between bus transactions
    do_reset = 1'b0;
    if (in_reset) begin
      do_reset = 1'b1;
      reset_left--;
      if (reset_left <= 0) in_reset = 1'b0;
    end else if (reset_rate > 0 && below(
            100000
        ) < reset_rate && wstate == W_IDLE && cyc < max_cycles / 2 && !r_waiting &&
            s_axil_bvalid !== 1'b1 && s_axil_rvalid !== 1'b1) begin
      do_reset   = 1'b1;
      reset_left = int'(below(3));
      in_reset   = reset_left > 0;
      n_resets++;
      ops.delete();
      dump_pending = 0;
    end
    rst_n = !do_reset;
    if (do_reset) begin
      // the cores restart with the pair: the run in progress is run again
      stream.delete();
      if (runs_done > 0 && t_now < stream_end) runs_done--;
      stream_end = 0;
    end

    // ---- new operations
    if (!do_reset && ops.size() == 0) begin
      if (dump_pending && chance(dump_rate)) begin
        gen_dump();
        dump_pending = 0;
      end else if (chance(op_rate)) begin
        int unsigned pick = below(100);
        if (pick < bad_rate) gen_bad();
        else if (pick < bad_rate + st_rate) gen_selftest();
        else if (pick < bad_rate + st_rate + cfg_rate) gen_config();
        else if (pick < bad_rate + st_rate + cfg_rate + clear_rate) gen_clear();
        else gen_reads();
      end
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
      wr_en  = 1;
      wstate = W_WAIT_B;
      n_writes++;
      if (verbose)
        $display("cycle %0d: write %h data %h strb %h", cyc, wop.addr, wop.data, wop.strb);
    end
    if (!do_reset && wstate == W_IDLE && !r_waiting && ops.size() != 0 && ops[0].write &&
        s_axil_bvalid !== 1'b1) begin
      wop = ops.pop_front();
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
        if (s_axil_awready !== 1'b1) fail("AWREADY low with no address held");
      end
      if (!w_done && cyc >= w_at) begin
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = wop.data;
        s_axil_wstrb  = wop.strb;
        if (s_axil_wready !== 1'b1) fail("WREADY low with no data held");
      end
      if (s_axil_awvalid) aw_done = 1'b1;
      if (s_axil_wvalid) w_done = 1'b1;
      if (aw_done && w_done) wstate = W_PERFORM;
    end

    // ---- read channel: performed in the AR handshake cycle
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'(rnd());
    if (!do_reset && wstate == W_IDLE && !r_waiting && ops.size() != 0 && !ops[0].write &&
        s_axil_rvalid !== 1'b1) begin
      rop = ops.pop_front();
      s_axil_arvalid = 1'b1;
      s_axil_araddr = rop.addr;
      rd_en = 1;
      r_waiting = 1'b1;
      n_reads++;
    end

    // ---- pins of this cycle: the program stream, don't-care payloads, faults
    if (do_reset) begin
      p = dont_care(fit('0));
      s = dont_care(fit('0));
      p.fv = 1'(rnd());
      p.pe = 1'(rnd());
      s.df = 1'(rnd());
      s.pe = 1'(rnd());
    end else begin
      stream_extend(int'(t_now));
      p = point_pins(stream[t_now]);
      s = point_pins(t_now >= SKEW ? stream[t_now-SKEW] : -1);
      if (noise != 0) begin
        p = dont_care(p);
        s = dont_care(s);
      end
      if (!clean && below(10000) < fault_rate) begin
        fgroup = int'(below(LsGroups));
        if (chance(50)) p = inject_fault(p, fgroup, chance(60));
        else s = inject_fault(s, fgroup, chance(60));
        n_faults++;
      end
      // a self-test forced to fail: the shadow's pins differ on the bit that the injection
      // inverts, in the pins compared in the injection cycle
      if (wr_en && wop.addr == AddrCtrl && wop.strb[1] && wop.data[11] && r_self == SELF_IDLE &&
          r_state == StArmed && r_enable && chance(
              st_force_rate
          )) begin
        logic [LsBundleW-1:0] b = pack(s);
        case (r_st_group)
          LsGroupFetch: s.fv = ~s.fv;
          LsGroupIssue: s.df = ~s.df;
          LsGroupExec: s.ef = ~s.ef;
          LsGroupWb: s.wb = ~s.wb;
          LsGroupDmem: s.dv = ~s.dv;
          LsGroupEmpty: s.pe = ~s.pe;
          default: s.av = ~s.av;
        endcase
        if (pack(s) != b) n_st_forced++;
      end
    end
    // a disable performed while waiting to arm: the next cycle is WAIT with ENABLE 0, not
    // active, so pins that differ with both pipes empty must raise nothing
    if (!do_reset && !clean && wr_en && wop.addr == AddrCtrl && wop.strb[0] && !wop.data[0] &&
        r_state == StWait && r_enable &&
        !(r_time >= 64'(SKEW + 1) && r_pcap[LsBitPipeEmpty] && r_scap[LsBitPipeEmpty])) begin
      p.pe = 1'b1;
      s.pe = 1'b1;
      p.fv = 1'b1;
      s.fv = 1'b0;
      n_wait_probe++;
    end
    pri = p;
    shd = s;

    // ---- the reference for this cycle
    ref_step(!do_reset, pack(p), pack(s), wr_en, wop.addr, wop.data, wop.strb, rd_en, rop.addr,
             wr_err, rd_err, rd_data, rd_care);
    if (wr_en) begin
      exp_bresp_err = wr_err;
      if (wr_err) n_slverr++;
      if (wop.kind >= 0 && wr_err) n_slverr_kind[wop.kind]++;
      if (wop.kind >= 0 && wop.kind != 2 && !wr_err)
        fail($sformatf("reference: write %h answered OKAY, the document says SLVERR", wop.addr));
    end
    if (rd_en) begin
      exp_rresp_err = rd_err;
      exp_rdata = rd_data;
      exp_rcare = rd_care;
      if (rd_err) n_slverr++;
      if (rop.kind >= 0 && rd_err) n_slverr_kind[rop.kind]++;
      if (rop.kind >= 0 && !rd_err)
        fail($sformatf("reference: read %h answered OKAY, the document says SLVERR", rop.addr));
    end
    if (r_core_err_now != 0) begin
      n_core_err_cycles++;
      for (int g = 0; g < LsGroups; g++) if (r_core_err_now[g]) n_group_err[g]++;
      if (clean) fail($sformatf("a clean run raised core errors %b", r_core_err_now));
    end
    if (r_arming_now) n_arming++;
    if (r_cap_valid && !dump_pending && ops.size() == 0 && !do_reset) dump_pending = 1;
    if (do_reset) begin
      wstate = W_IDLE;
      r_waiting = 1'b0;
      t_now = 0;
    end else t_now++;
    stepped = 1'b1;
    cyc++;
  endtask

  // ------------------------------------------------------------------ directed operations
  // every SLVERR kind with its OKAY neighbours, the constant registers and the strobe choices
  task automatic directed_ops();
    push_read(AddrId);
    push_read(AddrVersion);
    push_read(AddrParam | 12'h3);
    push_read(AddrCtrl);
    push_read(AddrGroupEn);
    push_read(AddrStatus);
    push_read(12'h02C, 0);
    push_read(12'h03C, 0);
    push_read(12'h048, 0);
    push_read(12'h05C, 0);
    push_read(12'h07C, 0);
    push_read(12'h0FC, 0);
    push_read(AddrCapPri + 12'(4 * Words), 0);
    push_read(AddrCapShd + 12'(4 * Words), 0);
    push_read(12'h1FC, 0);
    push_read(12'hFFC, 0);
    push_write(12'h02C, 32'hFFFF_FFFF, 4'hF, 0);
    push_write(12'h200, 32'hFFFF_FFFF, 4'hF, 0);
    push_write(AddrId, 32'h0, 4'hF, 1);
    push_write(AddrVersion, 32'h0, 4'h0, 1);
    push_write(AddrParam, 32'h0, 4'hF, 1);
    push_write(AddrStatus, 32'hFFFF_FFFF, 4'hF, 1);
    push_write(AddrCapCycleLo, 32'h0, 4'hF, 1);
    push_write(AddrCapCycleHi, 32'h0, 4'hF, 1);
    push_write(AddrCapInfo, 32'h0, 4'hF, 1);
    push_write(AddrCycleLo, 32'h0, 4'hF, 1);
    push_write(AddrCycleHi, 32'h0, 4'hF, 1);
    push_write(AddrCount + 12'(4 * (LsGroups - 1)), 32'h0, 4'hF, 1);
    push_write(AddrCapPri, 32'h0, 4'hF, 1);
    push_write(AddrCapShd + 12'(4 * (Words - 1)), 32'h0, 4'hF, 1);
    push_write(AddrMode, 32'h1, 4'hF, 2);
    push_write(AddrGroupEn, 32'h0, 4'hF, 2);
    push_write(AddrSelftest, 32'h7, 4'hF, 3);
    push_write(AddrSelftest, 32'hFFFF_FFFF, 4'h1, 3);
    push_write(AddrSelftest, 32'h7, 4'hE);  // no byte 0: GROUP kept
    push_write(AddrSelftest, 32'h6, 4'h1);
    push_read(AddrSelftest);
    // ENABLE needs strobe 0, the pulses strobe 1
    push_write(AddrCtrl, 32'h0, 4'hE);
    push_read(AddrCtrl);
    push_write(AddrCtrl, 32'hFFFF_FFFF, 4'hD);
    push_read(AddrStatus);
    push_write(AddrCtrl, 32'h0, 4'h1);
    push_read(AddrStatus);
    push_write(AddrMode, 32'h1, 4'h2);
    push_write(AddrMode, 32'h1, 4'h1);
    push_write(AddrGroupEn, 32'h7F, 4'h2);
    push_write(AddrGroupEn, 32'h7F, 4'h1);
    push_read(AddrMode);
    push_write(AddrIrqEnable, 32'h3, 4'h1);
    push_write(AddrCtrl, CtrlEnable | CtrlClearCounters | CtrlClearErr, 4'h3);
    push_read(AddrStatus);
    push_write(AddrMode, 32'h0, 4'hF, 2);
    push_read(AddrCycleLo);
    push_read(AddrCycleHi);
    push_read(AddrCapCycleLo);
    push_read(AddrCapCycleHi);
    // a self-test started while disabled stays pending until the pair is armed again; a start
    // with every strobe and ENABLE 0 in its data disables the pair
    push_write(AddrSelftest, 32'h5, 4'h1);
    push_write(AddrCtrl, 32'h0, 4'h1);
    push_write(AddrCtrl, CtrlSelftestStart, 4'h2);
    push_read(AddrStatus);
    push_read(AddrStatus);
    push_write(AddrCtrl, CtrlEnable, 4'h1);
    repeat (4) push_read(AddrStatus);
    push_write(AddrCtrl, 32'h0, 4'h1);
    push_write(AddrCtrl, CtrlSelftestStart, 4'h2);
    push_write(AddrSelftest, 32'h3, 4'h1);
    push_write(AddrCtrl, CtrlSelftestStart, 4'h2);
    push_read(AddrStatus);
    push_write(AddrCtrl, CtrlEnable, 4'h1);
    repeat (4) push_read(AddrStatus);
    push_write(AddrSelftest, 32'h2, 4'h1);
    push_write(AddrCtrl, CtrlSelftestStart, 4'hF);
    repeat (3) push_read(AddrStatus);
    push_write(AddrCtrl, CtrlEnable, 4'h1);
    repeat (3) push_read(AddrStatus);
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    if (!$value$plusargs("elf=%s", elf)) elf = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stages=%d", stages)) stages = 3;
    if (!$value$plusargs("mem_lat=%d", mem_lat)) mem_lat = 3;
    if (!$value$plusargs("passes=%d", passes)) passes = 1;
    if (!$value$plusargs("runs=%d", runs)) runs = 3;  // replays of the trace after idle gaps
    if (!$value$plusargs("fault_rate=%d", fault_rate)) fault_rate = 40;  // per 10,000 cycles
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;  // per 100,000 cycles
    if (!$value$plusargs("op_rate=%d", op_rate)) op_rate = 10;  // percent of idle bus cycles
    if (!$value$plusargs("bad_rate=%d", bad_rate)) bad_rate = 15;  // percent of operations
    if (!$value$plusargs("st_rate=%d", st_rate)) st_rate = 15;
    if (!$value$plusargs("st_force_rate=%d", st_force_rate)) st_force_rate = 30;
    if (!$value$plusargs("cfg_rate=%d", cfg_rate)) cfg_rate = 3;
    if (!$value$plusargs("ready_rate=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("noise=%d", noise)) noise = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("min_faults=%d", min_faults)) min_faults = 0;
    if (!$value$plusargs("min_st_pass=%d", min_st_pass)) min_st_pass = 0;
    if (!$value$plusargs("min_st_fail=%d", min_st_fail)) min_st_fail = 0;
    if (!$value$plusargs("min_resets=%d", min_resets)) min_resets = 0;
    if (!$value$plusargs("min_races=%d", min_races)) min_races = 0;
    if (!$value$plusargs("min_st_ignored=%d", min_st_ignored)) min_st_ignored = 0;
    if (!$value$plusargs("clear_rate=%d", clear_rate)) clear_rate = 10;  // percent of operations
    if (!$value$plusargs("dump_rate=%d", dump_rate)) dump_rate = 100;  // percent, a capture held
    clean = $test$plusargs("clean");
    directed = $test$plusargs("directed");
    verbose = $test$plusargs("verbose");
    foreach (n_group_err[g]) n_group_err[g] = 0;
    foreach (n_slverr_kind[k]) n_slverr_kind[k] = 0;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    trace_len = ldpi_setup(elf, XLEN, stages, EPOCH_W, mem_lat, seed, passes);
    if (trace_len <= 0) begin
      $display("TEST FAILED: setup: %s", ldpi_error());
      $finish;
    end
    $display(
        "tb_lockstep: XLEN %0d EPOCH_W %0d SKEW %0d AUX_W %0d, program %s (%0d cycles), %0d runs, seed %0d",
        XLEN, EPOCH_W, SKEW, AUX_W, elf, trace_len, runs, seed);
    reset_left = 2 + int'(below(3));
    t_now = 0;
    runs_done = 0;
    if (directed) directed_ops();
    forever begin
      @(negedge clk);
      cycle_body();
      if (runs_done >= runs && t_now >= stream_end + SKEW + 40 && ops.size() == 0 && bus_idle() &&
          !in_reset && !dump_pending)
        break;
      if (cyc > max_cycles) begin
        fail("time-out: the run did not end");
        break;
      end
    end
    // the final state over the bus
    push_read(AddrStatus);
    push_read(AddrSticky);
    push_read(AddrIrqStatus);
    push_read(AddrCapInfo);
    for (int g = 0; g < LsGroups; g++) push_read(AddrCount + 12'(4 * g));
    while (ops.size() != 0 || !bus_idle()) begin
      @(negedge clk);
      cycle_body();
    end
    repeat (3) begin
      @(negedge clk);
      cycle_body();
    end
    $display(
        "tb_lockstep: %0d cycles, %0d output checks, %0d reads checked, %0d writes, %0d SLVERR (unmapped %0d, read-only %0d, locked %0d, group 7 %0d), %0d resets",
        cyc, n_out_checks, n_read_checks, n_writes, n_slverr, n_slverr_kind[0], n_slverr_kind[1],
        n_slverr_kind[2], n_slverr_kind[3], n_resets);
    $display(
        "tb_lockstep: %0d faults injected, %0d core-error cycles (by group %0d %0d %0d %0d %0d %0d %0d), %0d captures (%0d read back), %0d triggers, %0d irq cycles, %0d arming cycles",
        n_faults, n_core_err_cycles, n_group_err[0], n_group_err[1], n_group_err[2],
        n_group_err[3], n_group_err[4], n_group_err[5], n_group_err[6], n_captures, n_cap_checked,
        n_trigger, n_irq, n_arming);
    $display(
        "tb_lockstep: self-tests %0d passed, %0d failed (%0d forced by differing pins), %0d starts ignored while one ran; %0d disables while waiting to arm",
        n_st_pass, n_st_fail, n_st_forced, n_st_ignored, n_wait_probe);
    $display(
        "tb_lockstep: core errors in the cycle of a clear: capture %0d, counters %0d, sticky %0d, irq %0d, error pair %0d; %0d self-test mismatches on the error pair",
        n_race_cap, n_race_cnt, n_race_sticky, n_race_irq, n_race_err, n_st_err);
    if (min_races > 0 && (n_race_cap < min_races || n_race_cnt < min_races || n_race_sticky < min_races ||
                          n_race_irq < min_races || n_race_err < min_races))
      fail($sformatf("fewer than %0d core errors in the cycle of each clear", min_races));
    if (n_out_checks == 0 || n_read_checks == 0) fail("nothing was checked");
    if (n_arming == 0) fail("the pair never armed");
    if (n_faults < min_faults)
      fail($sformatf("only %0d faults (at least %0d wanted)", n_faults, min_faults));
    if (!clean && min_faults > 0 && n_cap_checked == 0) fail("no capture was read back");
    if (n_st_ignored < min_st_ignored)
      fail($sformatf("only %0d self-test starts while one ran", n_st_ignored));
    if (n_resets < min_resets) fail($sformatf("only %0d resets in operation", n_resets));
    if (n_st_pass < min_st_pass) fail($sformatf("only %0d self-test passes", n_st_pass));
    if (n_st_fail < min_st_fail) fail($sformatf("only %0d self-test fails", n_st_fail));
    if (directed)
      foreach (n_slverr_kind[k])
      if (n_slverr_kind[k] == 0) fail($sformatf("SLVERR kind %0d never seen", k));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
