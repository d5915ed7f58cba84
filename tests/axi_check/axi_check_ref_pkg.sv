// Reference model of apron_axi_check written from its specification (doc/axi_check.rst): the
// capture stage, the handshake and address rules, both trackers with their paused modes and sync
// waits, the time-outs, the statistics, the first-error capture and the register map, one cycle
// at a time.
package axi_check_ref_pkg;
  import axi_rules_pkg::*;
  import axi_traffic_pkg::*;

  localparam int NumRules = 49;
  typedef bit [NumRules-1:0] rules_t;

  // rule codes
  localparam int RResetValid = 0;
  localparam int RValidDrop = 5;
  localparam int RPayload = 10;
  localparam int RReadyTimeout = 15;
  localparam int RAwAddr = 20;
  localparam int RArAddr = 28;
  localparam int RWLastLead = 36;
  localparam int RWNoBurst = 37;
  localparam int RWLast = 38;
  localparam int RWStrb = 39;
  localparam int RBNoWrite = 40;
  localparam int RBExokay = 41;
  localparam int RRNoRead = 42;
  localparam int RRLast = 43;
  localparam int RRExokay = 44;
  localparam int RWOverflow = 45;
  localparam int RROverflow = 46;
  localparam int RWRespTimeout = 47;
  localparam int RRRespTimeout = 48;

  localparam int ChAw = 0;
  localparam int ChW = 1;
  localparam int ChB = 2;
  localparam int ChAr = 3;
  localparam int ChR = 4;

  // register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegParam = 12'h008;
  localparam bit [11:0] RegCtrl = 12'h010;
  localparam bit [11:0] RegStatus = 12'h014;
  localparam bit [11:0] RegReadyTimeout = 12'h018;
  localparam bit [11:0] RegRespTimeout = 12'h01C;
  localparam bit [11:0] RegIrqEnable = 12'h020;
  localparam bit [11:0] RegIrqStatus = 12'h024;
  localparam bit [11:0] RegRuleEnLo = 12'h028;
  localparam bit [11:0] RegRuleEnHi = 12'h02C;
  localparam bit [11:0] RegStickyLo = 12'h030;
  localparam bit [11:0] RegStickyHi = 12'h034;
  localparam bit [11:0] RegCapCycleLo = 12'h040;
  localparam bit [11:0] RegCapCycleHi = 12'h044;
  localparam bit [11:0] RegCapAddrLo = 12'h048;
  localparam bit [11:0] RegCapAddrHi = 12'h04C;
  localparam bit [11:0] RegCapInfo = 12'h050;
  localparam bit [11:0] RegCapBeat = 12'h054;
  localparam bit [11:0] RegCapRulesLo = 12'h058;
  localparam bit [11:0] RegCapRulesHi = 12'h05C;
  localparam bit [11:0] RegCycleLo = 12'h060;
  localparam bit [11:0] RegCycleHi = 12'h064;
  localparam bit [11:0] RegWCompleted = 12'h080;
  localparam bit [11:0] RegWLatMax = 12'h084;
  localparam bit [11:0] RegWLatSumLo = 12'h088;
  localparam bit [11:0] RegWLatSumHi = 12'h08C;
  localparam bit [11:0] RegWHighWater = 12'h090;
  localparam bit [11:0] RegRCompleted = 12'h0A0;
  localparam bit [11:0] RegRLatMax = 12'h0A4;
  localparam bit [11:0] RegRLatSumLo = 12'h0A8;
  localparam bit [11:0] RegRLatSumHi = 12'h0AC;
  localparam bit [11:0] RegRHighWater = 12'h0B0;
  localparam bit [11:0] RegRuleCount = 12'h100;
  localparam bit [31:0] IdValue = 32'h4150_4143;
  localparam bit [31:0] VersionValue = 32'h0001_0000;

  // every mapped register, for sweeps
  localparam bit [11:0] MappedRegs[34] = '{
      RegId,
      RegVersion,
      RegParam,
      RegCtrl,
      RegStatus,
      RegReadyTimeout,
      RegRespTimeout,
      RegIrqEnable,
      RegIrqStatus,
      RegRuleEnLo,
      RegRuleEnHi,
      RegStickyLo,
      RegStickyHi,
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
      RegRHighWater,
      RegRuleCount
  };

  localparam int AgeMax = 65535;
  localparam int BeatMax = 511;

  function automatic string rule_name(int code);
    string ch[5] = '{"AW", "W", "B", "AR", "R"};
    string addr_names[8] = '{
        "BURST_RESERVED",
        "WRAP_LEN",
        "WRAP_ALIGN",
        "FIXED_LEN",
        "SIZE_WIDE",
        "CROSS_4K",
        "EXCL",
        "CACHE_RESERVED"
    };
    string tracker_names[13] = '{
        "W_LAST_LEAD",
        "W_NO_BURST",
        "W_LAST",
        "W_STRB",
        "B_NO_WRITE",
        "B_EXOKAY",
        "R_NO_READ",
        "R_LAST",
        "R_EXOKAY",
        "W_OVERFLOW",
        "R_OVERFLOW",
        "W_RESP_TIMEOUT",
        "R_RESP_TIMEOUT"
    };
    if (code < 5) return {ch[code], "_RESET_VALID"};
    if (code < 10) return {ch[code-5], "_VALID_DROP"};
    if (code < 15) return {ch[code-10], "_PAYLOAD"};
    if (code < 20) return {ch[code-15], "_READY_TIMEOUT"};
    if (code < 28) return {"AW_", addr_names[code-20]};
    if (code < 36) return {"AR_", addr_names[code-28]};
    if (code < 49) return tracker_names[code-36];
    return "?";
  endfunction

  // One source's info (see Capture, Info).
  typedef struct {
    bit [2:0] channel;
    bit [7:0] id;
    addr_t    addr;
    bit [8:0] beat;
  } info_t;

  // Byte lanes of beat n by the specification's formula (Byte lanes): an implementation apart
  // from the pseudocode one of axi_rules_pkg.
  function automatic lanes_t spec_lanes(addr_t a, bit [2:0] size, bit [1:0] burst, bit [7:0] awlen,
                                        int n, int dbb);
    longint unsigned s = 64'd1 << size;
    longint unsigned len = longint'(awlen) + 1;
    addr_t a_al = (a / s) * s;
    addr_t an;
    addr_t t, b;
    int lo, hi;
    lanes_t lanes = '0;
    if (burst == BurstFixed) an = a;
    else if (burst == BurstWrap) begin
      t  = len * s;
      b  = (a / t) * t;
      an = b + ((a - b + longint'(n) * s) % t);
    end else an = (n == 0) ? a : a_al + longint'(n) * s;
    lo = int'(an % dbb);
    hi = int'(((an / s) * s) % dbb) + int'(s) - 1;
    for (int i = 0; i < dbb; i++) if (i >= lo && i <= hi) lanes[i] = 1'b1;
    return lanes;
  endfunction

  // The eight address rules of one request, codes 20 .. 27 order; and lane_ok.
  function automatic bit [7:0] spec_addr_rules(addr_t a, bit [7:0] axlen, bit [2:0] size,
                                               bit [1:0] burst, bit lock, bit [3:0] cache, int dbb,
                                               output bit lane_ok);
    bit [7:0] r = '0;
    longint unsigned s = 64'd1 << size;
    longint unsigned len = longint'(axlen) + 1;
    longint unsigned total = len * s;
    addr_t a_al = (a / s) * s;
    r[0] = (burst == 2'b11);
    r[1] = (burst == 2'b10) && !(len == 2 || len == 4 || len == 8 || len == 16);
    r[2] = (burst == 2'b10) && (a % s) != 0;
    r[3] = (burst == 2'b00) && len > 16;
    r[4] = s > dbb;
    r[5] = (burst == 2'b01) && ((a_al % 4096) + total > 4096);
    r[6] = lock && (!is_pow2(total) || total > 128 || len > 16 || (a % total) != 0);
    r[7] = (cache[3:2] != 2'b00) && !cache[1];
    lane_ok = !(r[0] || r[4] || r[1] || r[2]);
    return r;
  endfunction

  // ------------------------------------------------------------------ tracker entries
  class wentry_c;
    bit           has_addr, has_data, lane_ok, lock, timed_out;
    bit     [7:0] id;
    addr_t        addr;
    bit     [7:0] len;
    bit     [2:0] size;
    bit     [1:0] burst;
    int           beats;
    longint       c_aw;
    function wentry_c copy();
      wentry_c e = new();
      e.has_addr = has_addr;
      e.has_data = has_data;
      e.lane_ok = lane_ok;
      e.lock = lock;
      e.timed_out = timed_out;
      e.id = id;
      e.addr = addr;
      e.len = len;
      e.size = size;
      e.burst = burst;
      e.beats = beats;
      e.c_aw = c_aw;
      return e;
    endfunction
  endclass

  class rentry_c;
    bit           lock,  timed_out;
    bit     [7:0] id;
    addr_t        addr;
    bit     [7:0] len;
    int           beats;
    longint       c_ar;
    function rentry_c copy();
      rentry_c e = new();
      e.lock = lock;
      e.timed_out = timed_out;
      e.id = id;
      e.addr = addr;
      e.len = len;
      e.beats = beats;
      e.c_ar = c_ar;
      return e;
    endfunction
  endclass

  typedef struct {
    bit [31:0] completed;
    bit [63:0] lat_sum;
    bit [15:0] lat_max;
    bit [4:0]  high_water;
  } stats_t;

  // What the reference saw in one capture cycle, for the bench's counts and cover checks.
  typedef struct {
    rules_t rules;
    rules_t enabled;
    bit captured;
    bit port_reset;
    bit w_complete, r_complete;
    bit w_paused_start, r_paused_start, w_drain, r_drain;
    bit w_sync_wait, r_sync_wait;  // the direction was in the sync wait in the cycle
    bit w_sync_end, r_sync_end;  // it synchronised at the end of the cycle
    bit w_sync_quiet, r_sync_quiet;  // by a completed quiet run
    bit w_pending_out, r_pending_out;  // a pending count left its range: to the sync wait
  } cycle_report_t;

  class axi_check_ref_c;
    int addr_w, data_bytes, id_w, max_w, max_r;

    // capture stage and handshake history
    pins_t cap;  // pins of the cycle before (the capture registers)
    pins_t prev;  // the capture registers of the cycle before
    bit prev_prt;
    int wait_count[5];

    // trackers
    wentry_c wl[$];
    rentry_c rl[$];
    bit w_paused, r_paused;
    int addr_pending, data_pending, read_pending;
    bit w_open;
    // the sync wait: the checker may not have seen the transactions in flight
    bit w_sync, r_sync;
    int w_quiet, r_quiet;

    // registers
    longint time_now;
    bit enable;
    bit [15:0] ready_timeout, resp_timeout;
    bit irq_enable, irq_status;
    rules_t rule_en, sticky;
    bit [31:0] rule_count[NumRules];
    bit cap_valid;
    bit [63:0] cap_cycle;
    addr_t cap_addr;
    bit [5:0] cap_rule;
    bit [2:0] cap_channel;
    bit [7:0] cap_id;
    bit [8:0] cap_beat;
    rules_t cap_rules;
    bit [31:0] snap_cap_cycle, snap_cap_addr, snap_cycle, snap_w_lat, snap_r_lat;
    stats_t ws, rs;

    // outputs (registers) of the present cycle
    bit error_pulse, trigger, irq;
    cycle_report_t last;

    function new(int aw, int dbytes, int idw, int mw, int mr);
      addr_w = aw;
      data_bytes = dbytes;
      id_w = idw;
      max_w = mw;
      max_r = mr;
      reset();
    endfunction

    function bit [7:0] id_mask(bit [7:0] id);
      return id_w >= 8 ? id : id & 8'((1 << id_w) - 1);
    endfunction

    function void reset();
      // the captured port_aresetn resets to 1: the first cycle after rst_n is an ordinary one
      cap = '{default: 0};
      cap.port_aresetn = 1'b1;
      prev = '{default: 0};
      prev.port_aresetn = 1'b1;
      prev_prt = 1'b0;
      foreach (wait_count[k]) wait_count[k] = 0;
      wl.delete();
      rl.delete();
      w_paused = 0;
      r_paused = 0;
      addr_pending = 0;
      data_pending = 0;
      read_pending = 0;
      w_open = 0;
      w_sync = 1;
      r_sync = 1;
      w_quiet = 0;
      r_quiet = 0;
      time_now = 0;
      enable = 1;
      ready_timeout = 0;
      resp_timeout = 0;
      irq_enable = 0;
      irq_status = 0;
      rule_en = '1;
      sticky = '0;
      foreach (rule_count[k]) rule_count[k] = 0;
      clear_capture();
      snap_cap_cycle = 0;
      snap_cap_addr = 0;
      snap_cycle = 0;
      snap_w_lat = 0;
      snap_r_lat = 0;
      ws = '{default: 0};
      rs = '{default: 0};
      error_pulse = 0;
      trigger = 0;
      irq = 0;
    endfunction

    function void clear_capture();
      cap_valid = 0;
      cap_cycle = 0;
      cap_addr = 0;
      cap_rule = 0;
      cap_channel = 0;
      cap_id = 0;
      cap_beat = 0;
      cap_rules = 0;
    endfunction

    // ---------------------------------------------------------------- registers
    function bit [31:0] param_word();
      bit [31:0] v = 0;
      v[0] = (addr_w == 64);
      v[2:1] = data_bytes == 4 ? 2'd0 : data_bytes == 8 ? 2'd1 : 2'd2;
      v[7:4] = 4'(id_w);
      v[12:8] = 5'(max_w);
      v[20:16] = 5'(max_r);
      v[31:24] = 8'(NumRules);
      return v;
    endfunction

    function bit [31:0] status_word();
      bit [31:0] v = 0;
      v[0] = w_paused;
      v[1] = r_paused;
      v[2] = cap_valid;
      v[3] = !cap.port_aresetn;
      v[4] = w_sync;
      v[5] = r_sync;
      v[12:8] = 5'(w_tracked());
      v[20:16] = 5'(r_tracked());
      return v;
    endfunction

    // 0 mapped, 1 read-only, 2 configuration, -1 unmapped
    function int reg_kind(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      if (a >= RegRuleCount && a <= RegRuleCount + 4 * (NumRules - 1)) return 1;
      case (a)
        RegId, RegVersion, RegParam, RegStatus, RegCapCycleLo, RegCapCycleHi, RegCapAddrLo,
        RegCapAddrHi, RegCapInfo, RegCapBeat, RegCapRulesLo, RegCapRulesHi, RegCycleLo,
        RegCycleHi, RegWCompleted, RegWLatMax, RegWLatSumLo, RegWLatSumHi, RegWHighWater,
        RegRCompleted, RegRLatMax, RegRLatSumLo, RegRLatSumHi, RegRHighWater:
        return 1;
        RegReadyTimeout, RegRespTimeout, RegRuleEnLo, RegRuleEnHi: return 2;
        RegCtrl, RegIrqEnable, RegIrqStatus, RegStickyLo, RegStickyHi: return 0;
        default: return -1;
      endcase
    endfunction

    // A read performed in this cycle: the values at the start of the cycle.
    function bit [31:0] read_reg(bit [11:0] addr, output bit err);
      bit [11:0] a = {addr[11:2], 2'b00};
      err = 0;
      if (reg_kind(addr) < 0) begin
        err = 1;
        return 0;
      end
      if (a >= RegRuleCount) return rule_count[(a-RegRuleCount)/4];
      case (a)
        RegId: return IdValue;
        RegVersion: return VersionValue;
        RegParam: return param_word();
        RegCtrl: return {31'd0, enable};
        RegStatus: return status_word();
        RegReadyTimeout: return {16'd0, ready_timeout};
        RegRespTimeout: return {16'd0, resp_timeout};
        RegIrqEnable: return {31'd0, irq_enable};
        RegIrqStatus: return {31'd0, irq_status};
        RegRuleEnLo: return rule_en[31:0];
        RegRuleEnHi: return {15'd0, rule_en[48:32]};
        RegStickyLo: return sticky[31:0];
        RegStickyHi: return {15'd0, sticky[48:32]};
        RegCapCycleLo: begin
          snap_cap_cycle = cap_cycle[63:32];
          return cap_cycle[31:0];
        end
        RegCapCycleHi: return snap_cap_cycle;
        RegCapAddrLo: begin
          snap_cap_addr = addr_w == 64 ? cap_addr[63:32] : 0;
          return cap_addr[31:0];
        end
        RegCapAddrHi: return snap_cap_addr;
        RegCapInfo: return {cap_valid, 7'd0, cap_id, 5'd0, cap_channel, 2'd0, cap_rule};
        RegCapBeat: return {23'd0, cap_beat};
        RegCapRulesLo: return cap_rules[31:0];
        RegCapRulesHi: return {15'd0, cap_rules[48:32]};
        RegCycleLo: begin
          snap_cycle = time_now[63:32];
          return time_now[31:0];
        end
        RegCycleHi: return snap_cycle;
        RegWCompleted: return ws.completed;
        RegWLatMax: return {16'd0, ws.lat_max};
        RegWLatSumLo: begin
          snap_w_lat = ws.lat_sum[63:32];
          return ws.lat_sum[31:0];
        end
        RegWLatSumHi: return snap_w_lat;
        RegWHighWater: return {27'd0, ws.high_water};
        RegRCompleted: return rs.completed;
        RegRLatMax: return {16'd0, rs.lat_max};
        RegRLatSumLo: begin
          snap_r_lat = rs.lat_sum[63:32];
          return rs.lat_sum[31:0];
        end
        RegRLatSumHi: return snap_r_lat;
        RegRHighWater: return {27'd0, rs.high_water};
        default: return 0;
      endcase
    endfunction

    // ---------------------------------------------------------------- one cycle
    // Steps the model through one clock cycle: rst_n and the pins as the checker samples them
    // at its end, and the register accesses performed in it. Judges the capture cycle (the
    // pins of the cycle before), then loads the capture registers. Returns the responses of
    // the accesses; error_pulse, trigger and irq then hold the next cycle's outputs.
    function void step(bit rst_n, pins_t pins, lite_events_t ev, output bit wr_err,
                       output bit [31:0] rd_data, output bit rd_err);
      cycle_report_t rep = '{default: 0};
      rules_t rules = '0;
      rules_t enabled;
      info_t info_aw, info_w, info_b, info_ar, info_r, info_wto, info_rto;
      bit prt;
      bit fire[5];
      bit valid[5], ready[5], pvalid[5], pready[5];
      bit payload_same[5];
      int new_wait[5];
      // write tracker values of the cycle
      int tracked_w, pa, pd;
      bit w_completion;
      int w_complete_idx;
      int w_lat;
      bit w_new, w_new_has_beat, w_new_has_addr;
      bit w_overflow, overflow_on_aw;
      bit w_beat_to_entry;  // the W beat goes to an existing entry (pd)
      bit w_beat_taken;
      bit aw_to_entry;
      bit w_drop;
      // read tracker
      bit r_completion;
      int r_complete_idx;
      int r_lat;
      bit r_overflow;
      bit r_new;
      int tracked_next_w, tracked_next_r;
      // the sync wait's quiet counts of the cycle
      int w_quiet_next, r_quiet_next;
      bit w_quiet_done, r_quiet_done;
      bit clear_cap_now, clear_cnt_now, clear_stats_now;
      bit [31:0] wdata32;
      bit [ 3:0] wstrb;
      wr_err  = 0;
      rd_data = 0;
      rd_err  = 0;
      if (!rst_n) begin
        reset();
        // the payload registers are not reset: they follow the pins
        cap.aw = pins.aw;
        cap.ar = pins.ar;
        last   = rep;
        return;
      end

      // ---- register read (start-of-cycle values)
      if (ev.rd_perform) rd_data = read_reg(ev.rd_addr, rd_err);

      // ---- handshake rules
      prt = !cap.port_aresetn;
      rep.port_reset = prt;
      valid = '{cap.awvalid, cap.wvalid, cap.bvalid, cap.arvalid, cap.rvalid};
      ready = '{cap.awready, cap.wready, cap.bready, cap.arready, cap.rready};
      pvalid = '{prev.awvalid, prev.wvalid, prev.bvalid, prev.arvalid, prev.rvalid};
      pready = '{prev.awready, prev.wready, prev.bready, prev.arready, prev.rready};
      payload_same[0] = same_a(cap.aw, prev.aw);
      payload_same[1] = (cap.wdata & data_mask()) == (prev.wdata & data_mask()) &&
          (cap.wstrb & strb_mask()) == (prev.wstrb & strb_mask()) && cap.wlast == prev.wlast;
      payload_same[2] = id_mask(cap.bid) == id_mask(prev.bid) && cap.bresp == prev.bresp;
      payload_same[3] = same_a(cap.ar, prev.ar);
      payload_same[4] = id_mask(cap.rid) == id_mask(prev.rid) && (cap.rdata & data_mask()) ==
          (prev.rdata & data_mask()) && cap.rresp == prev.rresp && cap.rlast == prev.rlast;
      for (int x = 0; x < 5; x++) begin
        bit waiting = !prt && !prev_prt && pvalid[x] && !pready[x];
        bit in_wait = valid[x] && !ready[x] && !prt;
        fire[x] = !prt && valid[x] && ready[x];
        rules[RResetValid+x] = prt && valid[x];
        rules[RValidDrop+x] = waiting && !valid[x];
        rules[RPayload+x] = waiting && valid[x] && !payload_same[x];
        new_wait[x] = in_wait ? (wait_count[x] >= AgeMax ? AgeMax : wait_count[x] + 1) : 0;
        rules[RReadyTimeout+x] = ready_timeout != 0 && in_wait && wait_count[x] < AgeMax &&
            new_wait[x] == int'(ready_timeout);
      end

      // ---- address rules, on every AW and AR beat
      begin
        bit lane_ok_aw, lane_ok_ar;
        bit [7:0] ar_rules;
        bit [7:0] aw_rules;
        aw_rules = spec_addr_rules(
            mask_addr(
                cap.aw.addr, addr_w
            ),
            cap.aw.len,
            cap.aw.size,
            cap.aw.burst,
            cap.aw.lock,
            cap.aw.cache,
            data_bytes,
            lane_ok_aw
        );
        ar_rules = spec_addr_rules(
            mask_addr(
                cap.ar.addr, addr_w
            ),
            cap.ar.len,
            cap.ar.size,
            cap.ar.burst,
            cap.ar.lock,
            cap.ar.cache,
            data_bytes,
            lane_ok_ar
        );
        if (fire[ChAw]) rules[RAwAddr+:8] = aw_rules;
        if (fire[ChAr]) rules[RArAddr+:8] = ar_rules;

        // ---- infos from the capture registers
        info_aw = '{
            channel: ChAw,
            id: id_mask(cap.aw.id),
            addr: mask_addr(cap.aw.addr, addr_w),
            beat: 0
        };
        info_ar = '{
            channel: ChAr,
            id: id_mask(cap.ar.id),
            addr: mask_addr(cap.ar.addr, addr_w),
            beat: 0
        };
        info_b = '{channel: ChB, id: id_mask(cap.bid), addr: 0, beat: 0};
        info_r = '{channel: ChR, id: id_mask(cap.rid), addr: 0, beat: 0};
        info_w = '{channel: ChW, id: 0, addr: 0, beat: 0};
        info_wto = '{channel: ChB, id: 0, addr: 0, beat: 0};
        info_rto = '{channel: ChR, id: 0, addr: 0, beat: 0};

        // ---- write tracker
        tracked_w = wl.size();
        pa = 0;
        pd = 0;
        foreach (wl[k]) begin
          if (wl[k].has_addr) pa++;
          if (wl[k].has_data) pd++;
        end
        w_completion = 0;
        w_complete_idx = -1;
        w_lat = 0;
        w_new = 0;
        w_new_has_beat = 0;
        w_new_has_addr = 0;
        w_overflow = 0;
        overflow_on_aw = 0;
        w_beat_to_entry = 0;
        w_beat_taken = 0;
        aw_to_entry = 0;
        w_drop = 0;
        if (!prt && !w_paused && !w_sync) begin
          bit aw_needs_new = fire[ChAw] && pa == tracked_w;
          int b_cand = -1;
          // info of B and W (searched whether or not the channel fires)
          foreach (wl[k])
          if (b_cand < 0 && wl[k].has_addr && wl[k].has_data && wl[k].id == id_mask(cap.bid))
            b_cand = k;
          if (b_cand >= 0) info_b.addr = wl[b_cand].addr;
          if (pd < tracked_w) begin
            info_w.beat = 9'(wl[pd].beats);
            if (wl[pd].has_addr) begin
              info_w.id   = wl[pd].id;
              info_w.addr = wl[pd].addr;
            end else if (fire[ChAw] && pa == pd) begin
              info_w.id   = id_mask(cap.aw.id);
              info_w.addr = mask_addr(cap.aw.addr, addr_w);
            end
          end else if (aw_needs_new) begin
            info_w.id   = id_mask(cap.aw.id);
            info_w.addr = mask_addr(cap.aw.addr, addr_w);
          end
          // 1. B beat
          if (fire[ChB]) begin
            if (b_cand < 0) rules[RBNoWrite] = 1;
            else begin
              if (cap.bresp == RespExokay && !wl[b_cand].lock) rules[RBExokay] = 1;
              w_completion = 1;
              w_complete_idx = b_cand;
              w_lat = lat_of(wl[b_cand].c_aw);
            end
          end
          // 2. W beat
          if (fire[ChW]) begin
            if (pd == tracked_w) begin
              if (tracked_w == max_w && pa == 0) begin
                rules[RWNoBurst] = 1;
                w_drop = 1;
              end else if (tracked_w == max_w && !w_completion) begin
                w_overflow = 1;
                if (!aw_needs_new) rules[RWOverflow] = 1;
                w_new_has_beat = aw_needs_new;
              end else begin
                w_new = 1;
                w_new_has_beat = 1;
                judge_w(0, aw_needs_new, rules);
              end
            end else begin
              w_beat_to_entry = 1;
              if (wl[pd].has_addr) judge_w_entry(wl[pd], wl[pd].beats, rules);
              else if (fire[ChAw] && pa == pd) judge_w(wl[pd].beats, 1'b1, rules);
            end
          end
          // 3. AW beat
          if (fire[ChAw]) begin
            if (aw_needs_new) begin
              if (tracked_w == max_w && !w_completion) begin
                rules[RWOverflow] = 1;
                w_overflow = 1;
                overflow_on_aw = 1;
              end else begin
                w_new = 1;
                w_new_has_addr = 1;
              end
            end else begin
              int k = wl[pa].beats;
              longint unsigned len = longint'(cap.aw.len) + 1;
              aw_to_entry = 1;
              if ((wl[pa].has_data && k != len) || (!wl[pa].has_data && k >= len))
                rules[RWLastLead] = 1;
            end
          end
          // 4. time-outs
          if (resp_timeout != 0) begin
            foreach (wl[k]) begin
              if (wl[k].has_addr && !wl[k].timed_out && lat_of(
                      wl[k].c_aw
                  ) == int'(resp_timeout)) begin
                if (!rules[RWRespTimeout]) begin
                  info_wto.id   = wl[k].id;
                  info_wto.addr = wl[k].addr;
                end
                rules[RWRespTimeout] = 1;
              end
            end
          end
        end

        // ---- read tracker
        r_completion = 0;
        r_complete_idx = -1;
        r_lat = 0;
        r_overflow = 0;
        r_new = 0;
        if (!prt && !r_paused && !r_sync) begin
          int r_cand = -1;
          foreach (rl[k]) if (r_cand < 0 && rl[k].id == id_mask(cap.rid)) r_cand = k;
          if (r_cand >= 0) begin
            info_r.addr = rl[r_cand].addr;
            info_r.beat = 9'(rl[r_cand].beats);
          end
          if (fire[ChR]) begin
            if (r_cand < 0) rules[RRNoRead] = 1;
            else begin
              int n = rl[r_cand].beats;
              int len = int'(rl[r_cand].len) + 1;
              if ((cap.rlast && n < len - 1) || (!cap.rlast && n == len - 1)) rules[RRLast] = 1;
              if (cap.rresp == RespExokay && !rl[r_cand].lock) rules[RRExokay] = 1;
              if (cap.rlast) begin
                r_completion = 1;
                r_complete_idx = r_cand;
                r_lat = lat_of(rl[r_cand].c_ar);
              end
            end
          end
          if (fire[ChAr]) begin
            if (rl.size() == max_r && !r_completion) begin
              rules[RROverflow] = 1;
              r_overflow = 1;
            end else r_new = 1;
          end
          if (resp_timeout != 0) begin
            foreach (rl[k]) begin
              if (!rl[k].timed_out && lat_of(rl[k].c_ar) == int'(resp_timeout)) begin
                if (!rules[RRRespTimeout]) begin
                  info_rto.id   = rl[k].id;
                  info_rto.addr = rl[k].addr;
                end
                rules[RRRespTimeout] = 1;
              end
            end
          end
        end
      end

      // ---- quiet runs of the sync wait, with the RESP_TIMEOUT in force in this cycle
      w_quiet_next = (cap.awvalid || cap.wvalid || cap.bvalid) ? 0 : w_quiet + 1;
      r_quiet_next = (cap.arvalid || cap.rvalid) ? 0 : r_quiet + 1;
      if (w_quiet_next > 16'hFFFF) w_quiet_next = 16'hFFFF;
      if (r_quiet_next > 16'hFFFF) r_quiet_next = 16'hFFFF;
      w_quiet_done = !prt && w_sync && w_quiet_next >= quiet_len();
      r_quiet_done = !prt && r_sync && r_quiet_next >= quiet_len();
      rep.w_sync_wait = w_sync;
      rep.r_sync_wait = r_sync;

      // ---- reporting
      enabled = enable ? (rules & rule_en) : '0;
      rep.rules = rules;
      rep.enabled = enabled;
      clear_cap_now = 0;
      clear_cnt_now = 0;
      clear_stats_now = 0;
      wdata32 = ev.wr_data;
      wstrb = ev.wr_strb;
      if (ev.wr_perform && {ev.wr_addr[11:2], 2'b00} == RegCtrl && wstrb[0]) begin
        clear_cap_now   = wdata32[1];
        clear_cnt_now   = wdata32[2];
        clear_stats_now = wdata32[3];
      end
      // outputs of the next cycle
      error_pulse = enabled != 0;
      irq = irq_enable && irq_status;
      trigger = 0;
      // the write (configuration in force from the next cycle); W1C and clears give way to
      // this cycle's events
      if (ev.wr_perform) wr_err = write_reg(ev.wr_addr, wdata32, wstrb);
      if (clear_cap_now) clear_capture();
      if (clear_cnt_now) foreach (rule_count[k]) rule_count[k] = 0;
      if (enabled != 0) begin
        sticky |= enabled;
        irq_status = 1;
        for (int k = 0; k < NumRules; k++)
        if (enabled[k] && rule_count[k] != 32'hFFFF_FFFF) rule_count[k]++;
        if (!cap_valid && !clear_cap_now) begin
          int low = 0;
          info_t src;
          while (!enabled[low]) low++;
          case (low)
            RWOverflow: src = overflow_on_aw ? info_aw : info_w;
            RROverflow: src = info_ar;
            RWRespTimeout: src = info_wto;
            RRRespTimeout: src = info_rto;
            RWLastLead: src = info_aw;
            RWNoBurst, RWLast, RWStrb: src = info_w;
            RBNoWrite, RBExokay: src = info_b;
            RRNoRead, RRLast, RRExokay: src = info_r;
            default: begin
              if (low < 20) begin
                case (low % 5)
                  0: src = info_aw;
                  1: src = info_w;
                  2: src = info_b;
                  3: src = info_ar;
                  default: src = info_r;
                endcase
              end else if (low < 28) src = info_aw;
              else src = info_ar;
            end
          endcase
          cap_valid = 1;
          cap_cycle = time_now;
          cap_rules = enabled;
          cap_rule = 6'(low);
          cap_channel = src.channel;
          cap_id = src.id;
          cap_addr = src.addr;
          cap_beat = src.beat;
          trigger = 1;
          rep.captured = 1;
        end
      end

      // ---- tracker state at the end of the cycle
      if (prt) begin
        // a port reset synchronises both directions exactly
        wl.delete();
        rl.delete();
        w_paused = 0;
        r_paused = 0;
        rep.w_sync_end = w_sync;
        rep.r_sync_end = r_sync;
        w_sync = 0;
        r_sync = 0;
        w_quiet = 0;
        r_quiet = 0;
        foreach (wait_count[k]) wait_count[k] = 0;
      end else begin
        foreach (wait_count[k]) wait_count[k] = new_wait[k];
        // writes
        if (w_sync) begin
          w_quiet = w_quiet_next;
          if (w_quiet_done) begin
            w_sync  = 0;
            w_quiet = 0;
            wl.delete();
            rep.w_sync_end   = 1;
            rep.w_sync_quiet = 1;
          end
        end else if (w_paused) begin
          int ap = addr_pending + int'(fire[ChAw]) - int'(fire[ChB]);
          int dp = data_pending + int'(fire[ChAw]) - int'(fire[ChW] && cap.wlast);
          if (ap < 0 || ap > 255 || dp < -255 || dp > 255) begin
            // a count out of its range proves no drain: the direction waits for a quiet run
            w_paused = 0;
            w_sync = 1;
            w_quiet = 0;
            addr_pending = 0;
            data_pending = 0;
            w_open = 0;
            wl.delete();
            rep.w_pending_out = 1;
          end else begin
            addr_pending = ap;
            data_pending = dp;
            if (fire[ChW]) w_open = !cap.wlast;
            if (addr_pending == 0 && data_pending == 0 && !w_open) begin
              w_paused = 0;
              wl.delete();
              rep.w_drain = 1;
            end
          end
        end else begin
          // ages of timed-out writes
          if (rules[RWRespTimeout])
            foreach (wl[k])
            if (wl[k].has_addr && lat_of(wl[k].c_aw) == int'(resp_timeout)) wl[k].timed_out = 1;
          // W beat into an entry
          if (w_beat_to_entry) begin
            wl[pd].beats = wl[pd].beats >= BeatMax ? BeatMax : wl[pd].beats + 1;
            if (cap.wlast) wl[pd].has_data = 1;
          end
          // AW into an entry whose data came first
          if (aw_to_entry) store_aw(wl[pa]);
          if (w_overflow) begin
            // the paused mode: counts from the list after this cycle's steps, the
            // overflowing write included
            int ap = 0, dp = 0;
            bit open = 0;
            foreach (wl[k]) begin
              if (wl[k].has_addr) ap++;
              if (wl[k].has_addr) dp++;
              if (wl[k].has_data) dp--;
              if (!wl[k].has_data && wl[k].beats > 0) open = 1;
            end
            if (overflow_on_aw) begin
              ap++;
              dp++;
            end
            if (fire[ChW] && (w_new_has_beat || !overflow_on_aw) && pd == tracked_w) begin
              if (cap.wlast) dp--;
              else open = 1;
            end
            addr_pending = ap;
            data_pending = dp;
            w_open = open;
            w_paused = 1;
            wl.delete();
            rep.w_paused_start = 1;
          end else begin
            if (w_new) begin
              wentry_c e = new();
              e.beats = 0;
              if (w_new_has_addr) store_aw(e);
              if (w_new_has_beat) begin
                e.beats = 1;
                e.has_data = cap.wlast;
              end
              wl.push_back(e);
            end
            if (w_completion) wl.delete(w_complete_idx);
          end
        end
        // reads
        if (r_sync) begin
          r_quiet = r_quiet_next;
          if (r_quiet_done) begin
            r_sync  = 0;
            r_quiet = 0;
            rl.delete();
            rep.r_sync_end   = 1;
            rep.r_sync_quiet = 1;
          end
        end else if (r_paused) begin
          int rp = read_pending + int'(fire[ChAr]) - int'(fire[ChR] && cap.rlast);
          if (rp < 0 || rp > 255) begin
            r_paused = 0;
            r_sync = 1;
            r_quiet = 0;
            read_pending = 0;
            rl.delete();
            rep.r_pending_out = 1;
          end else begin
            read_pending = rp;
            if (read_pending == 0) begin
              r_paused = 0;
              rl.delete();
              rep.r_drain = 1;
            end
          end
        end else begin
          if (rules[RRRespTimeout])
            foreach (rl[k]) if (lat_of(rl[k].c_ar) == int'(resp_timeout)) rl[k].timed_out = 1;
          if (r_overflow) begin
            read_pending = max_r + 1;
            r_paused = 1;
            rl.delete();
            rep.r_paused_start = 1;
          end else begin
            if (fire[ChR] && !rules[RRNoRead]) begin
              int r_cand = -1;
              foreach (rl[k]) if (r_cand < 0 && rl[k].id == id_mask(cap.rid)) r_cand = k;
              rl[r_cand].beats = rl[r_cand].beats >= BeatMax ? BeatMax : rl[r_cand].beats + 1;
            end
            if (r_completion) rl.delete(r_complete_idx);
            if (r_new) begin
              rentry_c e = new();
              e.id = id_mask(cap.ar.id);
              e.addr = mask_addr(cap.ar.addr, addr_w);
              e.len = cap.ar.len;
              e.lock = cap.ar.lock;
              e.beats = 0;
              e.c_ar = time_now;
              e.timed_out = 0;
              rl.push_back(e);
            end
          end
        end
      end

      // ---- statistics (tracked mode only)
      tracked_next_w = w_tracked();
      tracked_next_r = r_tracked();
      rep.w_complete = w_completion;
      rep.r_complete = r_completion;
      update_stats(ws, clear_stats_now, w_completion, w_lat, tracked_next_w);
      update_stats(rs, clear_stats_now, r_completion, r_lat, tracked_next_r);

      // ---- capture registers and time
      prev = cap;
      prev_prt = prt;
      cap = pins;
      time_now++;
      last = rep;
    endfunction

    function void update_stats(ref stats_t st, input bit clear, bit complete, int lat, int tracked);
      if (clear) st = '{default: 0};
      if (complete) begin
        if (st.completed != 32'hFFFF_FFFF) st.completed++;
        if (st.lat_sum > 64'hFFFF_FFFF_FFFF_FFFF - 64'(lat)) st.lat_sum = '1;
        else st.lat_sum += 64'(lat);
        if (16'(lat) > st.lat_max) st.lat_max = 16'(lat);
      end
      if (5'(tracked) > st.high_water) st.high_water = 5'(tracked);
    endfunction

    // QUIET: the length of a quiet run that ends the sync wait
    function int quiet_len();
      return resp_timeout != 0 ? int'(resp_timeout) : 256;
    endfunction

    function int lat_of(longint c_start);
      longint a = time_now - c_start;
      return a > AgeMax ? AgeMax : int'(a);
    endfunction

    function void store_aw(wentry_c e);
      bit lane_ok;
      bit [7:0] r;
      e.has_addr = 1;
      e.id = id_mask(cap.aw.id);
      e.addr = mask_addr(cap.aw.addr, addr_w);
      e.len = cap.aw.len;
      e.size = cap.aw.size;
      e.burst = cap.aw.burst;
      e.lock = cap.aw.lock;
      r = spec_addr_rules(e.addr, e.len, e.size, e.burst, e.lock, cap.aw.cache, data_bytes,
                          lane_ok);
      e.lane_ok = lane_ok;
      e.c_aw = time_now;
      e.timed_out = 0;
    endfunction

    // W_LAST and W_STRB of beat n of a write whose address is stored in e.
    function void judge_w_entry(wentry_c e, int n, ref rules_t rules);
      int len = int'(e.len) + 1;
      if ((cap.wlast && n < len - 1) || (!cap.wlast && n == len - 1)) rules[RWLast] = 1;
      if (e.lane_ok) begin
        lanes_t lanes = spec_lanes(e.addr, e.size, e.burst, e.len, n, data_bytes);
        if ((cap.wstrb & strb_mask() & ~lanes) != 0) rules[RWStrb] = 1;
      end
    endfunction

    // W_LAST and W_STRB of beat n of the write the cycle's AW beat belongs to (when known).
    function void judge_w(int n, bit known, ref rules_t rules);
      wentry_c e;
      if (!known) return;
      e = new();
      store_aw(e);
      judge_w_entry(e, n, rules);
    endfunction

    function lanes_t strb_mask();
      return lanes_t'((1 << data_bytes) - 1);
    endfunction

    function bit [MaxDataW-1:0] data_mask();
      return (data_bytes >= MaxDataBytes) ? '1 : ((MaxDataW'(1) << (8 * data_bytes)) - 1);
    endfunction

    function bit same_a(req_t a, req_t b);
      return id_mask(a.id) == id_mask(b.id) &&
          mask_addr(a.addr, addr_w) == mask_addr(b.addr, addr_w) && a.len == b.len &&
          a.size == b.size && a.burst == b.burst && a.lock == b.lock && a.cache == b.cache &&
          a.prot == b.prot && a.qos == b.qos && a.region == b.region;
    endfunction

    // A write performed in this cycle; returns SLVERR. Its effect is in force from the next
    // cycle. Byte strobes select bytes; W1C and W1P act on strobed bytes only.
    function bit write_reg(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [11:0] a = {addr[11:2], 2'b00};
      bit [31:0] m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      int kind = reg_kind(addr);
      if (kind < 0 || kind == 1) return 1;
      if (kind == 2 && enable) return 1;
      case (a)
        RegCtrl: if (strb[0]) enable = data[0];
        RegReadyTimeout: ready_timeout = (ready_timeout & ~m[15:0]) | (data[15:0] & m[15:0]);
        RegRespTimeout: resp_timeout = (resp_timeout & ~m[15:0]) | (data[15:0] & m[15:0]);
        RegIrqEnable: if (strb[0]) irq_enable = data[0];
        RegIrqStatus: if (strb[0] && data[0]) irq_status = 0;
        RegRuleEnLo: rule_en[31:0] = (rule_en[31:0] & ~m) | (data & m);
        RegRuleEnHi: rule_en[48:32] = (rule_en[48:32] & ~m[16:0]) | (data[16:0] & m[16:0]);
        RegStickyLo: sticky[31:0] = sticky[31:0] & ~(data & m);
        RegStickyHi: sticky[48:32] = sticky[48:32] & ~(data[16:0] & m[16:0]);
        default: ;
      endcase
      return 0;
    endfunction

    // for the bench
    function int w_tracked();
      return (w_paused || w_sync) ? 0 : wl.size();
    endfunction
    function int r_tracked();
      return (r_paused || r_sync) ? 0 : rl.size();
    endfunction
  endclass

endpackage
