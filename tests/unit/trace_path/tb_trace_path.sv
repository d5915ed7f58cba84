// Trace path test: apron_timebase, apron_packer, apron_sync_fifo and apron_axis_master wired as
// in the top level (the FIFO with FIFO_DEPTH + 1 entries) and driven at the packer's capture-stage
// inputs. A cycle-accurate reference of the record rules, the FIFO and the output register,
// written from the block specification, predicts every packer output and every stream beat; the
// spec's stream targets are measured. With EXT_TIMEBASE 1 the absolute times are the shared time
// ts_value, which steps by one a cycle through resets. The packer's check_active is the
// tracing-active cycle: in FROZEN the checking path goes on offering events and classes, and the
// trace takes none of them.
`include "apron_defs.vh"

module tb_trace_path #(
    parameter integer XLEN          = 32,
    parameter integer TDATA_WIDTH   = 128,
    parameter integer FIFO_DEPTH    = 16,
    parameter integer EPOCH_W       = 1,
    parameter integer EXT_TIMEBASE  = 0,
    parameter integer RANDOM_CYCLES = 40000
);
  // The FIFO holds FIFO_DEPTH + 1 records, not counting the output register.
  localparam integer Capacity = FIFO_DEPTH + 1;

  localparam longint unsigned DeltaMax = 64'(`APRON_DELTA_MAX);
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam longint unsigned CountMax = 64'h0000_0000_FFFF_FFFF;
  // The parameter word of the specification's table, for this configuration (SB_SIZE 2,
  // SB_SPARE 2, BYPASS 0, REDIRECT_LAT 1, NREGS 32).
  localparam logic [31:0] ParamWord = {
    7'd0,
    4'd2,
    (EXT_TIMEBASE != 0),
    6'(FIFO_DEPTH),
    (TDATA_WIDTH == 256),
    2'd1,
    2'd0,
    3'(EPOCH_W),
    4'd2,
    1'b0,
    (XLEN == 64)
  };

  // ------------------------------------------------------------------ DUT, wired as the top level
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   check_active = 1'b0;
  logic                   arm_start = 1'b0;
  logic                   session_end = 1'b0;
  logic                   end_is_freeze = 1'b0;
  logic [    EPOCH_W-1:0] cap_fetch_epoch = '0;
  logic                   ev_valid = 1'b0;
  logic                   ev_killed = 1'b0;
  logic [       XLEN-1:0] ev_pc = '0;
  logic [           31:0] ev_instr = '0;
  logic                   ev_wb = 1'b0;
  logic [       XLEN-1:0] ev_wb_data = '0;
  logic                   ev_redirect = 1'b0;
  logic                   ev_untracked = 1'b0;
  logic [            7:0] cycle_class = '0;
  logic                   cycle_underrun = 1'b0;
  logic [       XLEN-1:0] cycle_pc = '0;
  logic [           31:0] cycle_instr = '0;
  logic                   mode_trace_killed = 1'b0;
  logic                   mode_viol_records = 1'b1;
  logic [            3:0] mode_packet_log2 = '0;
  logic                   m_axis_tready = 1'b0;
  logic [           63:0] ts_value = '0;

  wire  [           63:0] cycle_count;
  wire  [           63:0] elapsed;
  wire                    delta_sat;
  wire                    ts_step_err;
  wire                    start_write;
  wire                    pack_write;
  wire                    fifo_wr_en;
  wire  [TDATA_WIDTH-1:0] fifo_wr_data;
  wire                    fifo_wr_last;
  wire                    fifo_wr_room;
  wire                    drop_event;
  wire                    drops_pending;
  wire                    trace_start_ok;
  wire                    fifo_full;
  wire                    fifo_rd_valid;
  wire                    fifo_rd_ready;
  wire  [  TDATA_WIDTH:0] fifo_rd_data;
  wire  [            5:0] fifo_level;
  wire                    m_axis_tvalid;
  wire  [TDATA_WIDTH-1:0] m_axis_tdata;
  wire                    m_axis_tlast;

  apron_timebase #(
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .ts_value     (ts_value),
      .ts_step_clear(1'b0),
      .start_write  (start_write),
      .pack_write   (pack_write),
      .cycle_count  (cycle_count),
      .elapsed      (elapsed),
      .delta_sat    (delta_sat),
      .ts_step_err  (ts_step_err)
  );

  apron_packer #(
      .XLEN       (XLEN),
      .TDATA_WIDTH(TDATA_WIDTH),
      .EPOCH_W    (EPOCH_W)
  ) u_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (check_active),
      .arm_start        (arm_start),
      .session_end      (session_end),
      .end_is_freeze    (end_is_freeze),
      .cycle_count      (cycle_count),
      .cap_fetch_epoch  (cap_fetch_epoch),
      .param_word       (ParamWord),
      .ev_valid         (ev_valid),
      .ev_killed        (ev_killed),
      .ev_pc            (ev_pc),
      .ev_instr         (ev_instr),
      .ev_wb            (ev_wb),
      .ev_wb_data       (ev_wb_data),
      .ev_redirect      (ev_redirect),
      .ev_untracked     (ev_untracked),
      .cycle_class      (cycle_class),
      .cycle_underrun   (cycle_underrun),
      .cycle_pc         (cycle_pc),
      .cycle_instr      (cycle_instr),
      .mode_trace_killed(mode_trace_killed),
      .mode_viol_records(mode_viol_records),
      .mode_packet_log2 (mode_packet_log2),
      .elapsed          (elapsed),
      .delta_sat        (delta_sat),
      .fifo_wr_room     (fifo_wr_room),
      .fifo_full        (fifo_full),
      .fifo_wr_en       (fifo_wr_en),
      .fifo_wr_data     (fifo_wr_data),
      .fifo_wr_last     (fifo_wr_last),
      .start_write      (start_write),
      .pack_write       (pack_write),
      .drop_event       (drop_event),
      .drops_pending    (drops_pending),
      .trace_start_ok   (trace_start_ok)
  );

  apron_sync_fifo #(
      .WIDTH(TDATA_WIDTH + 1),
      .DEPTH(FIFO_DEPTH + 1)
  ) u_sync_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (fifo_wr_en),
      .wr_data ({fifo_wr_last, fifo_wr_data}),
      .wr_room (fifo_wr_room),
      .rd_ready(fifo_rd_ready),
      .rd_valid(fifo_rd_valid),
      .rd_data (fifo_rd_data),
      .full    (fifo_full),
      .level   (fifo_level)
  );

  apron_axis_master #(
      .WIDTH(TDATA_WIDTH)
  ) u_axis_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (fifo_rd_valid),
      .s_ready      (fifo_rd_ready),
      .s_data       (fifo_rd_data[TDATA_WIDTH-1:0]),
      .s_last       (fifo_rd_data[TDATA_WIDTH]),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  always #5 clk = ~clk;

  longint unsigned bench_cycle = 0;
  always @(posedge clk) begin
    bench_cycle <= bench_cycle + 1;
    if (bench_cycle > WatchdogCycles)
      $fatal(1, "watchdog: test still running at cycle %0d", bench_cycle);
  end

  // ------------------------------------------------------------------ stimulus of one cycle
  typedef struct packed {
    logic            active;
    logic            session_end;
    logic            end_freeze;
    logic            ev_valid;
    logic            ev_killed;
    logic [XLEN-1:0] ev_pc;
    logic [31:0]     ev_instr;
    logic            ev_wb;
    logic [XLEN-1:0] ev_wb_data;
    logic            ev_redirect;
    logic            ev_untracked;
    logic [7:0]      cls;
    logic            underrun;
    logic [XLEN-1:0] cls_pc;
    logic [31:0]     cls_instr;
  } capture_event_t;

  capture_event_t stim_ev;
  bit stim_rst_n = 1'b0;
  bit stim_tready = 1'b0;
  bit stim_arm = 1'b0;
  logic [EPOCH_W-1:0] stim_epoch = '0;
  bit stim_mode_killed = 1'b0;
  bit stim_mode_viol = 1'b1;
  logic [3:0] stim_mode_log2 = '0;

  // ------------------------------------------------------------------ reference state
  // The cycle being driven: cycle 0 is the first cycle after reset.
  longint unsigned ref_cycle = 0;
  bit ref_defined = 1'b0;
  // Absolute time: cycle_count of this cycle and of the previous one (the packer stage's event
  // cycle). Without the shared timebase it is the cycle number; with it, ts_value of the
  // previous cycle.
  longint unsigned ref_time = 0;
  longint unsigned ref_prev_time = 0;
  bit ref_time_known = 1'b0;
  longint unsigned ts_next = 64'hFFFF_FFFF_FFFF_0000;  // crosses 2^64 early
  longint unsigned ts_applied = 0;
  // Packer stage: the capture-stage event of the previous cycle.
  capture_event_t ref_reg;
  bit ref_end_waiting = 1'b0;
  bit ref_end_waiting_freeze = 1'b0;
  bit ref_drops_waiting = 1'b0;
  longint unsigned ref_drops = 0;
  longint unsigned ref_last_event = 0;  // event cycle of the last written record
  bit ref_last_known = 1'b0;
  int unsigned ref_record_index = 0;  // index of the next record in the session
  // FIFO entries (tlast and record) with the event cycle of each record, and the output register.
  logic [TDATA_WIDTH:0] ref_fifo[$];
  longint unsigned ref_fifo_tag[$];
  bit ref_out_valid = 1'b0;
  logic [TDATA_WIDTH-1:0] ref_out_data = '0;
  bit ref_out_last = 1'b0;
  longint unsigned ref_out_tag = 0;

  // Predictions for the cycle being driven.
  bit exp_room;
  bit exp_start_ok;
  bit exp_wr_en;
  logic [TDATA_WIDTH-1:0] exp_wr_data;
  bit exp_wr_last;
  longint unsigned exp_wr_tag;
  bit exp_start_write;
  bit exp_pack_write;
  bit exp_drop;
  bit exp_rd_ready;
  bit exp_rd_valid;
  logic [TDATA_WIDTH:0] exp_head;
  longint unsigned exp_head_tag;
  bit exp_cycle_record;
  logic [3:0] exp_cr_type;
  // Next packer state, applied at the end of the cycle.
  bit next_end_waiting;
  bit next_end_waiting_freeze;
  bit next_drops_waiting;
  longint unsigned next_drops;
  longint unsigned next_last_event;
  bit next_last_known;
  int unsigned next_record_index;

  // Sink-side accounting: start cycle plus every DELTA and elapsed count, per beat.
  bit sink_known = 1'b0;
  longint unsigned sink_sum = 0;
  int unsigned sink_index = 0;
  logic [3:0] sink_log2 = '0;
  logic [3:0] session_log2[$];  // MODE.PACKET_LOG2 of each start record still in flight

  // Figures and coverage.
  int unsigned count_type[16];
  int unsigned beats_checked = 0;
  int unsigned drops_seen = 0;
  int unsigned markers_displacing = 0;
  int unsigned markers_plain = 0;
  longint unsigned marker_count_max = 0;
  longint unsigned marker_elapsed_max = 0;
  int unsigned end_waits = 0;
  int unsigned ends_after_marker = 0;
  int unsigned extensions_dropped = 0;
  int unsigned resets_in_operation = 0;
  int unsigned sessions = 0;
  int unsigned tlast_beats = 0;
  int unsigned bad_inactive_events = 0;
  int unsigned frozen_events = 0;  // events and classes offered by the checking path in FROZEN
  bit frozen_window = 1'b0;  // counting the writes after a freeze
  int unsigned frozen_writes = 0;
  logic [3:0] frozen_write_type = '0;
  int unsigned write_through_loads = 0;
  int unsigned full_write_reads = 0;

  // ------------------------------------------------------------------ random numbers
  longint unsigned rng_state = 64'hA076_1D64_78BD_642F;
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction
  function automatic bit chance(int unsigned per_mille);
    return (rand32() % 1000) < per_mille;
  endfunction
  function automatic logic [XLEN-1:0] random_xlen();
    return (XLEN == 64) ? XLEN'({rand32(), rand32()}) : XLEN'(rand32());
  endfunction

  // ------------------------------------------------------------------ record formats
  function automatic logic [TDATA_WIDTH-1:0] header_record(
      logic [3:0] rec_type, logic [7:0] cls, logic underrun, logic wb, logic redirect,
      logic untracked, logic [15:0] delta, logic [31:0] instr, logic [XLEN-1:0] pc,
      logic [XLEN-1:0] wb_data);
    logic [TDATA_WIDTH-1:0] rec = '0;
    rec[3:0] = rec_type;
    rec[11:4] = cls;
    rec[12] = underrun;
    rec[13] = wb;
    rec[14] = redirect;
    rec[15] = untracked;
    rec[31:16] = delta;
    rec[63:32] = instr;
    rec[64+:XLEN] = pc;
    rec[64+XLEN+:XLEN] = wb ? wb_data : '0;
    return rec;
  endfunction

  function automatic logic [TDATA_WIDTH-1:0] wide_record(logic [3:0] rec_type, logic [3:0] nibble,
                                                         logic [31:0] word, logic [63:0] value);
    logic [TDATA_WIDTH-1:0] rec = '0;
    rec[3:0] = rec_type;
    rec[7:4] = nibble;
    rec[63:32] = word;
    rec[127:64] = value;
    return rec;
  endfunction

  function automatic bit packet_last(int unsigned index, logic [3:0] log2);
    if (log2 == 4'd0) return 1'b0;
    return ((index + 1) % (1 << log2)) == 0;
  endfunction

  // ------------------------------------------------------------------ reference: one cycle
  // The record rules of the specification, applied in the packer stage to the event of the
  // previous cycle, then the FIFO and the output register.
  task automatic ref_evaluate();
    longint unsigned ref_elapsed = ref_cycle - 1 - ref_last_event;
    bit end_due = ref_reg.session_end || ref_end_waiting;
    bit end_freeze = ref_reg.session_end ? ref_reg.end_freeze : ref_end_waiting_freeze;
    logic [3:0] cr_type = 4'd0;
    logic [TDATA_WIDTH-1:0] cr_data = '0;

    // Room and arming look at the FIFO's registered level only, never at tready.
    exp_room = ref_fifo.size() < Capacity;
    exp_start_ok = !ref_drops_waiting && !end_due && (ref_fifo.size() < Capacity);

    if (ref_reg.active) begin
      if (ref_reg.ev_valid && !ref_reg.ev_killed) cr_type = `APRON_REC_RETIRE;
      else if (ref_reg.ev_valid && stim_mode_killed) cr_type = `APRON_REC_KILLED;
      else if (stim_mode_viol && (ref_reg.cls != 8'd0)) cr_type = `APRON_REC_VIOLATION;
      else if (ref_last_known && (ref_elapsed == DeltaMax) && !ref_drops_waiting)
        cr_type = `APRON_REC_EXTENSION;
    end
    exp_cycle_record = (cr_type != 4'd0);
    exp_cr_type = cr_type;
    if (ref_defined && exp_cycle_record && (ref_elapsed > DeltaMax) && !ref_drops_waiting)
      $fatal(
          1,
          "cycle %0d: reference error, elapsed %0d above DELTA_MAX without drops",
          ref_cycle,
          ref_elapsed
      );
    case (cr_type)
      `APRON_REC_RETIRE, `APRON_REC_KILLED:
      cr_data = header_record(
          cr_type,
          ref_reg.cls,
          ref_reg.underrun,
          ref_reg.ev_wb,
          ref_reg.ev_redirect,
          ref_reg.ev_untracked,
          ref_elapsed[15:0],
          ref_reg.ev_instr,
          ref_reg.ev_pc,
          ref_reg.ev_wb_data
      );
      `APRON_REC_VIOLATION:
      cr_data = header_record(
          cr_type,
          ref_reg.cls,
          ref_reg.underrun,
          1'b0,
          1'b0,
          1'b0,
          ref_elapsed[15:0],
          ref_reg.cls_instr,
          ref_reg.cls_pc,
          '0
      );
      `APRON_REC_EXTENSION:
      cr_data = header_record(cr_type, 8'd0, 1'b0, 1'b0, 1'b0, 1'b0, 16'hFFFF, 32'd0, '0, '0);
      default: cr_data = '0;
    endcase

    exp_wr_en = 1'b0;
    exp_wr_data = '0;
    exp_wr_last = 1'b0;
    exp_wr_tag = ref_prev_time;
    exp_start_write = 1'b0;
    exp_pack_write = 1'b0;
    exp_drop = 1'b0;
    next_end_waiting = end_due;
    next_end_waiting_freeze = end_freeze;
    next_drops_waiting = ref_drops_waiting;
    next_drops = ref_drops;
    next_last_event = ref_last_event;
    next_last_known = ref_last_known;
    next_record_index = ref_record_index;

    if (exp_cycle_record && end_due)
      $fatal(1, "cycle %0d: bench error, a cycle record and an END in one cycle", ref_cycle);
    if (stim_arm) begin
      if (!exp_start_ok || exp_cycle_record)
        $fatal(1, "cycle %0d: bench error, arming while the trace path is not idle", ref_cycle);
      exp_wr_en = 1'b1;
      exp_start_write = 1'b1;
      exp_wr_data = wide_record(`APRON_REC_START, 4'(stim_epoch), ParamWord, ref_time);
      exp_wr_last = packet_last(0, stim_mode_log2);
      exp_wr_tag = ref_time;
      next_last_event = ref_cycle;
      next_last_known = 1'b1;
      next_record_index = 1;
    end else if (ref_drops_waiting) begin
      if (exp_room) begin
        longint unsigned count = ref_drops + (exp_cycle_record ? 1 : 0);
        if (count > CountMax) count = CountMax;
        exp_wr_en = 1'b1;
        exp_pack_write = 1'b1;
        exp_drop = exp_cycle_record;
        exp_wr_data = wide_record(`APRON_REC_MARKER, 4'd0, count[31:0], ref_elapsed);
        exp_wr_last = packet_last(ref_record_index, stim_mode_log2);
        next_drops_waiting = 1'b0;
        next_drops = 0;
      end else if (exp_cycle_record) begin
        exp_drop   = 1'b1;
        next_drops = (ref_drops < CountMax) ? ref_drops + 1 : CountMax;
      end
    end else if (exp_cycle_record) begin
      if (exp_room) begin
        exp_wr_en = 1'b1;
        exp_pack_write = 1'b1;
        exp_wr_data = cr_data;
        exp_wr_last = packet_last(ref_record_index, stim_mode_log2);
      end else begin
        exp_drop = 1'b1;
        next_drops_waiting = 1'b1;
        next_drops = 1;
      end
    end else if (end_due) begin
      if (exp_room) begin
        exp_wr_en = 1'b1;
        exp_pack_write = 1'b1;
        exp_wr_data = wide_record(`APRON_REC_END, end_freeze ? `APRON_END_FREEZE :
                                  `APRON_END_DISABLE, 32'd0, ref_elapsed);
        exp_wr_last = 1'b1;
        next_end_waiting = 1'b0;
      end
    end
    if (exp_pack_write) begin
      next_last_event   = ref_cycle - 1;
      next_record_index = ref_record_index + 1;
    end
    if (exp_drop) next_drops_waiting = next_drops_waiting || !exp_wr_en;

    exp_rd_ready = !ref_out_valid || stim_tready;
    exp_rd_valid = (ref_fifo.size() != 0) || exp_wr_en;
    exp_head = (ref_fifo.size() != 0) ? ref_fifo[0] : {exp_wr_last, exp_wr_data};
    exp_head_tag = (ref_fifo.size() != 0) ? ref_fifo_tag[0] : exp_wr_tag;
  endtask

  task automatic fail(string signal, logic [TDATA_WIDTH:0] expected, logic [TDATA_WIDTH:0] got);
    $fatal(1, "cycle %0d: %s expected %h got %h", ref_cycle, signal, expected, got);
  endtask

  task automatic ref_check();
    logic [63:0] exp_elapsed = ref_cycle - 1 - ref_last_event;
    if (ref_time_known && cycle_count !== ref_time)
      fail("cycle_count", (TDATA_WIDTH + 1)'(ref_time), (TDATA_WIDTH + 1)'(cycle_count));
    if (ts_step_err !== 1'b0) fail("ts_step_err with the shared time stepping by one", 0, 1);
    if (ref_last_known) begin
      if (elapsed !== exp_elapsed)
        fail("elapsed", (TDATA_WIDTH + 1)'(exp_elapsed), (TDATA_WIDTH + 1)'(elapsed));
      if (delta_sat !== (exp_elapsed == DeltaMax))
        fail("delta_sat", (TDATA_WIDTH + 1)'(exp_elapsed == DeltaMax),
             (TDATA_WIDTH + 1)'(delta_sat));
    end
    if (fifo_wr_room !== exp_room)
      fail("fifo_wr_room", (TDATA_WIDTH + 1)'(exp_room), (TDATA_WIDTH + 1)'(fifo_wr_room));
    // trace_start_ok only steers arming, which happens with no cycle record in the packer stage.
    if (!ref_reg.active && (trace_start_ok !== exp_start_ok))
      fail("trace_start_ok", (TDATA_WIDTH + 1)'(exp_start_ok), (TDATA_WIDTH + 1)'(trace_start_ok));
    if (fifo_wr_en !== exp_wr_en)
      fail("fifo_wr_en", (TDATA_WIDTH + 1)'(exp_wr_en), (TDATA_WIDTH + 1)'(fifo_wr_en));
    if (exp_wr_en && (fifo_wr_data !== exp_wr_data))
      fail("fifo_wr_data", (TDATA_WIDTH + 1)'(exp_wr_data), (TDATA_WIDTH + 1)'(fifo_wr_data));
    if (exp_wr_en && (fifo_wr_last !== exp_wr_last))
      fail("fifo_wr_last", (TDATA_WIDTH + 1)'(exp_wr_last), (TDATA_WIDTH + 1)'(fifo_wr_last));
    if (start_write !== exp_start_write)
      fail("start_write", (TDATA_WIDTH + 1)'(exp_start_write), (TDATA_WIDTH + 1)'(start_write));
    if (pack_write !== exp_pack_write)
      fail("pack_write", (TDATA_WIDTH + 1)'(exp_pack_write), (TDATA_WIDTH + 1)'(pack_write));
    if (drop_event !== exp_drop)
      fail("drop_event", (TDATA_WIDTH + 1)'(exp_drop), (TDATA_WIDTH + 1)'(drop_event));
    if (drops_pending !== ref_drops_waiting)
      fail("drops_pending", (TDATA_WIDTH + 1)'(ref_drops_waiting),
           (TDATA_WIDTH + 1)'(drops_pending));
    if (fifo_level !== 6'(ref_fifo.size()))
      fail("fifo_level", (TDATA_WIDTH + 1)'(ref_fifo.size()), (TDATA_WIDTH + 1)'(fifo_level));
    if (fifo_rd_ready !== exp_rd_ready)
      fail("fifo_rd_ready", (TDATA_WIDTH + 1)'(exp_rd_ready), (TDATA_WIDTH + 1)'(fifo_rd_ready));
    if (fifo_rd_valid !== exp_rd_valid)
      fail("fifo_rd_valid", (TDATA_WIDTH + 1)'(exp_rd_valid), (TDATA_WIDTH + 1)'(fifo_rd_valid));
    if (exp_rd_valid && (fifo_rd_data !== exp_head)) fail("fifo_rd_data", exp_head, fifo_rd_data);
    if (m_axis_tvalid !== ref_out_valid)
      fail("m_axis_tvalid", (TDATA_WIDTH + 1)'(ref_out_valid), (TDATA_WIDTH + 1)'(m_axis_tvalid));
    if (ref_out_valid && (m_axis_tdata !== ref_out_data))
      fail("m_axis_tdata", (TDATA_WIDTH + 1)'(ref_out_data), (TDATA_WIDTH + 1)'(m_axis_tdata));
    if (ref_out_valid && (m_axis_tlast !== ref_out_last))
      fail("m_axis_tlast", (TDATA_WIDTH + 1)'(ref_out_last), (TDATA_WIDTH + 1)'(m_axis_tlast));
  endtask

  // A beat taken on m_axis, decoded from the pins: the running sum of the start cycle and every
  // DELTA and elapsed count must equal the event cycle the bench attached to the record.
  task automatic sink_beat(longint unsigned tag);
    logic [3:0] rec_type = m_axis_tdata[3:0];
    beats_checked++;
    count_type[rec_type]++;
    if (m_axis_tlast) tlast_beats++;
    case (rec_type)
      `APRON_REC_START: begin
        sink_known = 1'b1;
        sink_sum   = m_axis_tdata[127:64];
        sink_index = 0;
        sink_log2  = session_log2.pop_front();
      end
      `APRON_REC_RETIRE, `APRON_REC_KILLED, `APRON_REC_VIOLATION, `APRON_REC_EXTENSION:
      sink_sum += 64'(m_axis_tdata[31:16]);
      `APRON_REC_MARKER, `APRON_REC_END: sink_sum += m_axis_tdata[127:64];
      default: fail("record type on m_axis", '0, (TDATA_WIDTH + 1)'(rec_type));
    endcase
    if (!sink_known) fail("a beat before any start record", '0, (TDATA_WIDTH + 1)'(rec_type));
    if (sink_sum != tag)
      $fatal(
          1,
          "cycle %0d: cycle accounting, record type %0d: start + deltas = %0d, event cycle %0d",
          ref_cycle,
          rec_type,
          sink_sum,
          tag
      );
    if (rec_type == `APRON_REC_END) begin
      if (!m_axis_tlast) fail("m_axis_tlast on END", 1, 0);
    end else if (m_axis_tlast !== packet_last(sink_index, sink_log2)) begin
      fail("m_axis_tlast by packet index", (TDATA_WIDTH + 1)'(packet_last(sink_index, sink_log2)),
           (TDATA_WIDTH + 1)'(m_axis_tlast));
    end
    if (rec_type == `APRON_REC_MARKER) begin
      if (64'(m_axis_tdata[63:32]) > marker_count_max) marker_count_max = 64'(m_axis_tdata[63:32]);
      if (m_axis_tdata[127:64] > marker_elapsed_max) marker_elapsed_max = m_axis_tdata[127:64];
    end
    sink_index++;
  endtask

  task automatic ref_advance();
    bit read_fire = exp_rd_valid && exp_rd_ready;
    ref_prev_time = ref_time;
    if (EXT_TIMEBASE != 0) begin
      // The sample loads in every cycle, reset cycles included.
      ref_time = ts_applied;
      ref_time_known = 1'b1;
    end else if (!stim_rst_n) begin
      ref_time = 0;
      ref_time_known = 1'b1;
    end else begin
      ref_time = ref_time + 1;
    end
    if (!stim_rst_n) begin
      ref_defined = 1'b1;
      ref_cycle = 0;
      ref_reg = '0;
      ref_end_waiting = 1'b0;
      ref_drops_waiting = 1'b0;
      ref_drops = 0;
      ref_last_known = 1'b0;
      ref_fifo.delete();
      ref_fifo_tag.delete();
      ref_out_valid = 1'b0;
      sink_known = 1'b0;
      session_log2.delete();
      return;
    end
    if (!ref_defined) return;
    if (ref_out_valid && stim_tready) sink_beat(ref_out_tag);
    if (exp_drop) drops_seen++;
    if (exp_wr_en && exp_wr_data[3:0] == `APRON_REC_MARKER) begin
      if (exp_drop) markers_displacing++;
      else markers_plain++;
    end
    if (exp_wr_en && exp_wr_data[3:0] == `APRON_REC_END && !ref_reg.session_end) end_waits++;
    if (exp_drop && !exp_wr_en && (exp_cr_type == `APRON_REC_EXTENSION)) extensions_dropped++;
    if (exp_wr_en && read_fire && ref_fifo.size() == 0) write_through_loads++;
    if (exp_wr_en && read_fire && ref_fifo.size() == Capacity - 1) full_write_reads++;
    if (!ref_reg.active && (ref_reg.ev_valid || ref_reg.cls != 0)) bad_inactive_events++;
    ref_cycle++;
    if (exp_start_write) session_log2.push_back(stim_mode_log2);
    if (exp_wr_en) begin
      ref_fifo.push_back({exp_wr_last, exp_wr_data});
      ref_fifo_tag.push_back(exp_wr_tag);
    end
    if (read_fire) begin
      void'(ref_fifo.pop_front());
      void'(ref_fifo_tag.pop_front());
    end
    if (exp_rd_ready) begin
      ref_out_valid = exp_rd_valid;
      if (exp_rd_valid) begin
        ref_out_data = exp_head[TDATA_WIDTH-1:0];
        ref_out_last = exp_head[TDATA_WIDTH];
        ref_out_tag  = exp_head_tag;
      end
    end
    ref_end_waiting = next_end_waiting;
    ref_end_waiting_freeze = next_end_waiting_freeze;
    ref_drops_waiting = next_drops_waiting;
    ref_drops = next_drops;
    ref_last_event = next_last_event;
    ref_last_known = next_last_known;
    ref_record_index = next_record_index;
    ref_reg = stim_ev;
  endtask

  // One clock cycle: drive after the edge, predict, check in mid-cycle, advance the reference.
  task automatic step();
    @(posedge clk);
    #1;
    rst_n             = stim_rst_n;
    m_axis_tready     = stim_tready;
    // The shared time steps by one a cycle; without the shared timebase it is unused noise.
    ts_applied        = ts_next;
    ts_value          = (EXT_TIMEBASE != 0) ? ts_next : {rand32(), rand32()};
    ts_next           = ts_next + 1;
    arm_start         = stim_arm;
    check_active      = stim_ev.active;
    session_end       = stim_ev.session_end;
    end_is_freeze     = stim_ev.end_freeze;
    cap_fetch_epoch   = stim_epoch;
    ev_valid          = stim_ev.ev_valid;
    ev_killed         = stim_ev.ev_killed;
    ev_pc             = stim_ev.ev_pc;
    ev_instr          = stim_ev.ev_instr;
    ev_wb             = stim_ev.ev_wb;
    ev_wb_data        = stim_ev.ev_wb_data;
    ev_redirect       = stim_ev.ev_redirect;
    ev_untracked      = stim_ev.ev_untracked;
    cycle_class       = stim_ev.cls;
    cycle_underrun    = stim_ev.underrun;
    cycle_pc          = stim_ev.cls_pc;
    cycle_instr       = stim_ev.cls_instr;
    mode_trace_killed = stim_mode_killed;
    mode_viol_records = stim_mode_viol;
    mode_packet_log2  = stim_mode_log2;
    ref_evaluate();
    #2;
    if (ref_defined && stim_rst_n) ref_check();
    if (frozen_window && fifo_wr_en) begin
      frozen_writes++;
      frozen_write_type = fifo_wr_data[3:0];
    end
    ref_advance();
  endtask

  // ------------------------------------------------------------------ stimulus of events
  // Payload fields are random in every cycle: only the qualified ones may reach a record.
  function automatic capture_event_t quiet_event(bit active);
    capture_event_t event_value;
    event_value.active       = active;
    event_value.session_end  = 1'b0;
    event_value.end_freeze   = chance(500);
    event_value.ev_valid     = 1'b0;
    event_value.ev_killed    = chance(500);
    event_value.ev_pc        = random_xlen();
    event_value.ev_instr     = rand32();
    event_value.ev_wb        = chance(500);
    event_value.ev_wb_data   = random_xlen();
    event_value.ev_redirect  = chance(500);
    event_value.ev_untracked = chance(500);
    event_value.cls          = 8'd0;
    event_value.underrun     = 1'b0;
    event_value.cls_pc       = random_xlen();
    event_value.cls_instr    = rand32();
    return event_value;
  endfunction

  // A capture-stage event as the retire and violation units would present it.
  function automatic capture_event_t random_event(
      int unsigned event_per_mille, int unsigned kill_per_mille, int unsigned viol_per_mille);
    capture_event_t event_value = quiet_event(1'b1);
    event_value.ev_valid = chance(event_per_mille);
    event_value.ev_killed = event_value.ev_valid && chance(kill_per_mille);
    event_value.ev_redirect = event_value.ev_valid && !event_value.ev_killed && chance(150);
    event_value.ev_wb = event_value.ev_valid && chance(500);
    event_value.ev_untracked = event_value.ev_valid && chance(60);
    if (chance(viol_per_mille)) event_value.cls = 8'(1 + rand32() % 255);
    event_value.underrun = !event_value.ev_valid && event_value.cls[6] && chance(300);
    return event_value;
  endfunction

  function automatic capture_event_t retire_event();
    capture_event_t event_value = random_event(1000, 0, 0);
    return event_value;
  endfunction

  // Upstream faults in inactive cycles: an event or a class vector that the packer must ignore.
  function automatic capture_event_t garbage_inactive_event();
    capture_event_t event_value = random_event(600, 300, 500);
    event_value.active = 1'b0;
    return event_value;
  endfunction

  task automatic quiet_cycles(int unsigned cycles, bit active);
    repeat (cycles) begin
      stim_ev = quiet_event(active);
      stim_epoch = EPOCH_W'(rand32());
      step();
    end
  endtask

  task automatic retire_cycles(int unsigned cycles);
    repeat (cycles) begin
      stim_ev = retire_event();
      step();
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    stim_rst_n = 1'b0;
    stim_arm   = 1'b0;
    repeat (cycles) begin
      stim_ev = garbage_inactive_event();
      stim_tready = chance(500);
      step();
    end
    stim_rst_n = 1'b1;
  endtask

  // Arming cycle: the bench plays the arming controller, so it arms only with trace_start_ok.
  task automatic arm_session(bit with_event);
    // Arming waits for a FIFO below FIFO_DEPTH + 1 (a registered condition, whatever tready
    // does).
    while (!ref_drops_waiting && !ref_reg.session_end && !ref_end_waiting
           && (ref_fifo.size() >= Capacity) && stim_tready)
      quiet_cycles(1, 1'b0);
    if (!(!ref_drops_waiting && !ref_reg.session_end && !ref_end_waiting &&
          (ref_fifo.size() < Capacity)))
      $fatal(1, "cycle %0d: bench error, arm_session while the trace path is busy", ref_cycle);
    stim_ev = with_event ? retire_event() : quiet_event(1'b1);
    stim_arm = 1'b1;
    stim_epoch = EPOCH_W'(rand32());
    step();
    stim_arm = 1'b0;
    sessions++;
  endtask

  // FROZEN: the checking path goes on (retires, kills, violations), tracing-active is low.
  function automatic capture_event_t frozen_event();
    capture_event_t event_value = random_event(700, 200, 400);
    event_value.active = 1'b0;
    return event_value;
  endfunction

  task automatic frozen_cycles(int unsigned cycles);
    repeat (cycles) begin
      stim_ev = frozen_event();
      if (stim_ev.ev_valid || (stim_ev.cls != 0)) frozen_events++;
      step();
    end
  endtask

  task automatic end_session(bit freeze);
    // The end cycle of a freeze is FROZEN: its checking-path events are not traced either.
    stim_ev = freeze ? frozen_event() : quiet_event(1'b0);
    stim_ev.session_end = 1'b1;
    stim_ev.end_freeze = freeze;
    step();
  endtask

  task automatic run_quiet_until(longint unsigned cycle, bit active);
    while (ref_cycle < cycle) quiet_cycles(1, active);
  endtask

  function automatic bit trace_idle();
    return !ref_drops_waiting && !ref_end_waiting && !ref_reg.session_end;
  endfunction

  task automatic drain(int unsigned max_cycles);
    stim_tready = 1'b1;
    for (int i = 0; i < max_cycles; i++) begin
      if (trace_idle() && (ref_fifo.size() == 0) && !ref_out_valid) return;
      quiet_cycles(1, 1'b0);
    end
    $fatal(1, "cycle %0d: the stream did not drain within %0d cycles", ref_cycle, max_cycles);
  endtask

  task automatic expect_record(string what, logic [3:0] rec_type);
    if (!fifo_wr_en || (fifo_wr_data[3:0] !== rec_type))
      $fatal(
          1,
          "cycle %0d: %s: expected a type %0d write, got fifo_wr_en %0b type %0d",
          ref_cycle - 1,
          what,
          rec_type,
          fifo_wr_en,
          fifo_wr_data[3:0]
      );
  endtask

  // ------------------------------------------------------------------ directed scenarios
  int unsigned measured_rate_beats = 0;
  int unsigned measured_rate_cycles = 0;
  int unsigned measured_burst_survived = 0;
  int unsigned measured_first_drop = 0;

  // With tready high: one record every cycle, no drop, tvalid in every cycle after the first.
  task automatic directed_sustained(int unsigned records);
    int unsigned beats_before;
    int unsigned drops_before = drops_seen;
    do_reset(2);
    stim_tready = 1'b1;
    quiet_cycles(1, 1'b0);
    arm_session(1'b1);
    beats_before = beats_checked;
    for (int i = 0; i < records; i++) begin
      stim_ev = retire_event();
      step();
      // The start record is on the stream from the cycle after arming.
      if (m_axis_tvalid !== 1'b1)
        $fatal(
            1,
            "cycle %0d: m_axis_tvalid low at full rate, %0d cycles after arming",
            ref_cycle - 1,
            i + 1
        );
      if (fifo_level !== 6'd0)
        $fatal(1, "cycle %0d: FIFO level %0d at full rate, expected 0", ref_cycle - 1, fifo_level);
    end
    measured_rate_beats  = beats_checked - beats_before;
    measured_rate_cycles = records;
    if ((drops_seen != drops_before) || (measured_rate_beats != records))
      $fatal(
          1,
          "sustained rate: %0d beats in %0d cycles, %0d drops",
          measured_rate_beats,
          records,
          drops_seen - drops_before
      );
    end_session(1'b0);
    drain(100);
  endtask

  // A tready-low burst of length burst_cycles at one record a cycle, from a full-rate stream,
  // then one more record with tready at next_tready, then records with tready high until the
  // drops are reported: the marker's count must be every drop since the burst began, and the
  // stream must then run one in, one out at a constant level.
  task automatic burst_trial(int unsigned burst_cycles, bit next_tready,
                             output int unsigned drops_in_burst, output int unsigned first_drop_at);
    int unsigned drops_total;
    int unsigned level_after;
    drops_in_burst = 0;
    first_drop_at = 0;
    stim_tready = 1'b1;
    retire_cycles(Capacity + 8);
    if ((ref_fifo.size() != 0) || !ref_out_valid)
      $fatal(1, "cycle %0d: bench error, burst does not start from a full-rate stream", ref_cycle);
    for (int i = 0; i < burst_cycles; i++) begin
      stim_tready = 1'b0;
      stim_ev = retire_event();
      step();
      if (drop_event) begin
        if (drops_in_burst == 0) first_drop_at = i + 1;
        drops_in_burst++;
      end
    end
    drops_total = drops_in_burst;
    // The record of the next cycle: room is judged from the level at the start of the cycle,
    // so it is dropped after a burst of FIFO_DEPTH + 1 or more whatever tready does now.
    stim_tready = next_tready;
    stim_ev = retire_event();
    step();
    if (burst_cycles >= Capacity) begin
      if (!drop_event || fifo_wr_en)
        $fatal(
            1,
            "cycle %0d: the record after a %0d-cycle burst (tready %0b) was not dropped",
            ref_cycle - 1,
            burst_cycles,
            next_tready
        );
    end else if (drops_pending || drop_event || !fifo_wr_en) begin
      $fatal(1, "cycle %0d: the record after a %0d-cycle burst (tready %0b) found no room",
             ref_cycle - 1, burst_cycles, next_tready);
    end
    if (drop_event) drops_total++;
    // tready high: records are dropped while the FIFO is full, then the marker reports them.
    stim_tready = 1'b1;
    do begin
      stim_ev = retire_event();
      step();
      if (drop_event) drops_total++;
      if (fifo_wr_en && fifo_wr_data[3:0] == `APRON_REC_MARKER &&
          fifo_wr_data[63:32] !== 32'(drops_total))
        $fatal(
            1,
            "cycle %0d: marker count after a %0d-cycle burst: expected %0d got %0d",
            ref_cycle - 1,
            burst_cycles,
            drops_total,
            fifo_wr_data[63:32]
        );
    end while (ref_drops_waiting);
    // One record a cycle with tready high: the level holds, nothing is lost.
    retire_cycles(1);
    level_after = fifo_level;
    for (int i = 0; i < 2 * Capacity; i++) begin
      retire_cycles(1);
      if (drop_event || fifo_level !== 6'(level_after))
        $fatal(
            1,
            "cycle %0d: steady stream after a burst: level %0d (was %0d), drop %0b",
            ref_cycle - 1,
            fifo_level,
            level_after,
            drop_event
        );
    end
    if (burst_cycles >= FIFO_DEPTH && level_after < FIFO_DEPTH)
      $fatal(1, "cycle %0d: bench error, the burst did not leave the FIFO filled", ref_cycle - 1);
    // Let the backlog drain with no events.
    quiet_cycles(Capacity + 4, 1'b1);
  endtask

  task automatic directed_bursts();
    int unsigned lengths[$];
    bit next_ready[$];
    do_reset(2);
    stim_tready = 1'b1;
    quiet_cycles(1, 1'b0);
    arm_session(1'b0);
    for (int length = 1; length <= Capacity + 3; length++) begin
      lengths.push_back(length);
      next_ready.push_back(1'b1);
    end
    // The two stated limits with tready low in the cycle after the burst as well.
    lengths.push_back(FIFO_DEPTH);
    next_ready.push_back(1'b0);
    lengths.push_back(Capacity);
    next_ready.push_back(1'b0);
    lengths.push_back(Capacity + 7);
    next_ready.push_back(1'b0);
    lengths.push_back(2 * Capacity + 3);
    next_ready.push_back(1'b1);
    lengths.push_back(300);
    next_ready.push_back(1'b1);
    foreach (lengths[i]) begin
      int unsigned drops_in_burst, first_drop_at;
      burst_trial(lengths[i], next_ready[i], drops_in_burst, first_drop_at);
      if (drops_in_burst != ((lengths[i] > Capacity) ? lengths[i] - Capacity : 0))
        $fatal(
            1,
            "burst of %0d cycles: %0d drops, expected %0d",
            lengths[i],
            drops_in_burst,
            (lengths[i] > Capacity) ? lengths[i] - Capacity : 0
        );
      if (drops_in_burst == 0 && lengths[i] > measured_burst_survived)
        measured_burst_survived = lengths[i];
      if (lengths[i] == Capacity + 1) measured_first_drop = first_drop_at;
    end
    if (measured_burst_survived != Capacity)
      $fatal(
          1,
          "longest lossless tready-low burst %0d cycles, expected FIFO_DEPTH + 1 = %0d",
          measured_burst_survived,
          Capacity
      );
    if (measured_first_drop != Capacity + 1)
      $fatal(1, "first drop in burst cycle %0d, expected %0d", measured_first_drop, Capacity + 1);
    end_session(1'b1);
    drain(400);
  endtask

  // Fill every slot (FIFO_DEPTH + 1 entries and the output register) with records up to cycle 200
  // and keep tready low, as the worked example needs: a short session first, then the start at
  // cycle 100 and a retire at cycle 200.
  task automatic worked_example(bit with_room);
    do_reset(2);
    stim_tready = with_room;
    quiet_cycles(1, 1'b0);
    if (!with_room) begin
      arm_session(1'b0);
      for (int i = 2; i <= Capacity - 2; i++) retire_cycles(1);
      end_session(1'b0);
    end
    run_quiet_until(100, 1'b0);
    arm_session(1'b0);
    run_quiet_until(200, 1'b1);
    retire_cycles(1);
    if (!with_room && ((ref_fifo.size() != Capacity - 1) || !ref_out_valid))
      $fatal(1, "bench error: FIFO level %0d before the retire at 200", ref_fifo.size());
    run_quiet_until(65735, 1'b1);
    quiet_cycles(1, 1'b1);  // event cycle 65735: DELTA_MAX reached with no record
    quiet_cycles(1, 1'b1);  // packer cycle 65736 handles it
    if (with_room) begin
      expect_record("EXTENSION of event cycle 65735", `APRON_REC_EXTENSION);
      if (fifo_wr_data[31:16] !== 16'hFFFF) $fatal(1, "EXTENSION DELTA %0d", fifo_wr_data[31:16]);
    end else if (!drop_event || fifo_wr_en) begin
      $fatal(1, "cycle 65736: the EXTENSION of 65735 was not dropped (drop_event %0b wr %0b)",
             drop_event, fifo_wr_en);
    end
    run_quiet_until(65740, 1'b1);
    retire_cycles(1);
    quiet_cycles(1, 1'b1);
    if (with_room) begin
      expect_record("retire of 65740", `APRON_REC_RETIRE);
      if (fifo_wr_data[31:16] !== 16'd5)
        $fatal(1, "retire of 65740: DELTA %0d, expected 5", fifo_wr_data[31:16]);
    end else if (!drop_event) begin
      $fatal(1, "cycle 65741: the retire of 65740 was not dropped");
    end
    run_quiet_until(65800, 1'b1);
    // Room is judged from the level at the start of a cycle: tready rises in cycle 65800, so the
    // packer cycle of event cycle 65800 is the first with room.
    stim_tready = 1'b1;
    retire_cycles(1);
    quiet_cycles(1, 1'b1);
    if (with_room) begin
      expect_record("retire of 65800", `APRON_REC_RETIRE);
      if (fifo_wr_data[31:16] !== 16'd60)
        $fatal(1, "retire of 65800: DELTA %0d, expected 60", fifo_wr_data[31:16]);
    end else begin
      expect_record("marker in place of the retire of 65800", `APRON_REC_MARKER);
      if ((fifo_wr_data[63:32] !== 32'd3) || (fifo_wr_data[127:64] !== 64'd65600))
        $fatal(
            1,
            "worked example marker: count %0d elapsed %0d, expected 3 and 65600",
            fifo_wr_data[63:32],
            fifo_wr_data[127:64]
        );
      $display("worked example: marker count 3, elapsed 65600; 100 + 100 + 65600 = 65800");
    end
    run_quiet_until(65810, 1'b1);
    retire_cycles(1);
    quiet_cycles(1, 1'b1);
    expect_record("retire of 65810", `APRON_REC_RETIRE);
    if (fifo_wr_data[31:16] !== 16'd10)
      $fatal(1, "retire of 65810: DELTA %0d, expected 10", fifo_wr_data[31:16]);
    end_session(1'b0);
    drain(200);
  endtask

  // No event for longer than three DELTA_MAX spans, with room, then with the FIFO full.
  task automatic directed_long_stall();
    int unsigned extensions_before;
    do_reset(1);
    stim_tready = 1'b1;
    quiet_cycles(3, 1'b0);
    arm_session(1'b0);
    extensions_before = count_type[`APRON_REC_EXTENSION];
    quiet_cycles(3 * int'(DeltaMax) + 20, 1'b1);
    retire_cycles(1);
    quiet_cycles(4, 1'b1);
    if (count_type[`APRON_REC_EXTENSION] != extensions_before + 3)
      $fatal(
          1,
          "long stall: %0d EXTENSION records, expected 3",
          count_type[`APRON_REC_EXTENSION] - extensions_before
      );
    // tready low: the EXTENSIONs still fit in the FIFO.
    stim_tready = 1'b0;
    quiet_cycles(2 * int'(DeltaMax) + 10, 1'b1);
    if (ref_fifo.size() < 1) $fatal(1, "long stall: EXTENSIONs did not reach the FIFO");
    // Fill the FIFO exactly (the last retire is written one cycle after its event), then stall
    // past DELTA_MAX: the EXTENSION finds no room and is dropped, and no further EXTENSION is
    // made while the drop waits; the marker reports an elapsed count beyond DELTA_MAX.
    while (ref_fifo.size() < Capacity - 1) retire_cycles(1);
    quiet_cycles(2 * int'(DeltaMax) + 1000, 1'b1);
    if (!drops_pending)
      $fatal(1, "cycle %0d: the EXTENSION of a full FIFO was not dropped", ref_cycle - 1);
    // tready rises with the FIFO full: no room in this cycle (level FIFO_DEPTH + 1 at its
    // start), the marker in the next.
    stim_tready = 1'b1;
    quiet_cycles(1, 1'b1);
    if (fifo_wr_en || drop_event)
      $fatal(1, "cycle %0d: a write or a drop with the FIFO full", ref_cycle - 1);
    quiet_cycles(1, 1'b1);
    expect_record("marker after a stall beyond DELTA_MAX", `APRON_REC_MARKER);
    if ((fifo_wr_data[63:32] !== 32'd1) || (fifo_wr_data[127:64] <= 64'(DeltaMax)))
      $fatal(
          1,
          "marker after a long stall: count %0d elapsed %0d, expected 1 and above DELTA_MAX",
          fifo_wr_data[63:32],
          fifo_wr_data[127:64]
      );
    quiet_cycles(10, 1'b1);
    end_session(1'b0);
    drain(200);
  endtask

  // Drops waiting when elapsed reaches DELTA_MAX: no EXTENSION is made (nor dropped and
  // counted), and the marker reports exactly the one record that was lost.
  task automatic directed_saturation_with_drops();
    int unsigned drops_before;
    do_reset(1);
    stim_tready = 1'b1;
    quiet_cycles(3, 1'b0);
    arm_session(1'b0);
    stim_tready = 1'b0;
    while (ref_fifo.size() < Capacity - 1) retire_cycles(1);
    retire_cycles(1);  // its record finds the FIFO full
    quiet_cycles(1, 1'b1);
    if (!drop_event)
      $fatal(1, "cycle %0d: the retire into a full FIFO was not dropped", ref_cycle - 1);
    drops_before = drops_seen;
    quiet_cycles(int'(DeltaMax) + 50, 1'b1);
    if (drops_seen != drops_before)
      $fatal(
          1,
          "cycle %0d: %0d drops counted while drops were waiting at DELTA_MAX",
          ref_cycle - 1,
          drops_seen - drops_before
      );
    // tready rises with the FIFO full: no room in this cycle (level FIFO_DEPTH + 1 at its
    // start), the marker in the next.
    stim_tready = 1'b1;
    quiet_cycles(1, 1'b1);
    if (fifo_wr_en || drop_event)
      $fatal(1, "cycle %0d: a write or a drop with the FIFO full", ref_cycle - 1);
    quiet_cycles(1, 1'b1);
    expect_record("marker after DELTA_MAX with drops waiting", `APRON_REC_MARKER);
    if ((fifo_wr_data[63:32] !== 32'd1) || (fifo_wr_data[127:64] <= 64'(DeltaMax)))
      $fatal(
          1,
          "marker count %0d elapsed %0d, expected 1 and above DELTA_MAX",
          fifo_wr_data[63:32],
          fifo_wr_data[127:64]
      );
    end_session(1'b0);
    drain(200);
  endtask

  // END waits for room and behind the marker; it is never dropped and blocks re-arming.
  task automatic directed_end_waiting();
    do_reset(1);
    stim_tready = 1'b1;
    quiet_cycles(2, 1'b0);
    arm_session(1'b0);
    stim_tready = 1'b0;
    retire_cycles(Capacity + 5);
    end_session(1'b1);
    quiet_cycles(30, 1'b0);
    if (!drops_pending || trace_start_ok)
      $fatal(1, "cycle %0d: drops or END not pending", ref_cycle - 1);
    // tready rises: the level at the start of this cycle is FIFO_DEPTH + 1, so no room yet.
    stim_tready = 1'b1;
    quiet_cycles(1, 1'b0);
    if (fifo_wr_en) $fatal(1, "cycle %0d: a write into a full FIFO being read", ref_cycle - 1);
    quiet_cycles(1, 1'b0);
    expect_record("marker before END", `APRON_REC_MARKER);
    if (fifo_wr_data[63:32] !== 32'd5)
      $fatal(1, "marker before END: count %0d, expected 5", fifo_wr_data[63:32]);
    quiet_cycles(1, 1'b0);
    expect_record("END after the marker", `APRON_REC_END);
    if (fifo_wr_data[7:4] !== `APRON_END_FREEZE)
      $fatal(1, "END reason %0d, expected freeze", fifo_wr_data[7:4]);
    ends_after_marker++;
    // The level is FIFO_DEPTH after the END (one read, one write a cycle), below FIFO_DEPTH + 1:
    // arming may go ahead at once.
    quiet_cycles(1, 1'b0);
    if (!trace_start_ok || fifo_level !== 6'(FIFO_DEPTH))
      $fatal(
          1,
          "cycle %0d: trace_start_ok %0b at level %0d after the END was written",
          ref_cycle - 1,
          trace_start_ok,
          fifo_level
      );
    drain(200);
    // Exactly full, no drops: the END of a disable waits for room, and arming waits for it.
    arm_session(1'b0);
    stim_tready = 1'b0;
    retire_cycles(Capacity);
    end_session(1'b0);
    quiet_cycles(20, 1'b0);
    if (drops_pending || trace_start_ok)
      $fatal(
          1,
          "cycle %0d: END waiting: drops_pending %0b start_ok %0b",
          ref_cycle - 1,
          drops_pending,
          trace_start_ok
      );
    drain(200);
  endtask

  // Packets: tlast every 2^n records of a session, END always with tlast.
  task automatic directed_packets();
    for (int log2 = 1; log2 <= 3; log2++) begin
      do_reset(1);
      stim_mode_log2 = 4'(log2);
      stim_tready = 1'b1;
      quiet_cycles(2, 1'b0);
      arm_session(1'b0);
      for (int i = 0; i < 21; i++) begin
        retire_cycles(1);
        quiet_cycles(rand32() % 3, 1'b1);
      end
      end_session(1'b0);
      drain(100);
    end
    stim_mode_log2 = 4'd0;
  endtask

  // Record kinds and modes: KILLED, VIOLATION and their masking by MODE, and bad payload.
  task automatic directed_kinds();
    for (int mode = 0; mode < 4; mode++) begin
      do_reset(1);
      stim_mode_killed = mode[0];
      stim_mode_viol = mode[1];
      stim_tready = 1'b1;
      quiet_cycles(2, 1'b0);
      arm_session(1'b1);
      repeat (200) begin
        stim_ev = random_event(500, 500, 400);
        step();
      end
      end_session(mode[0]);
      repeat (50) begin
        stim_ev = garbage_inactive_event();
        step();
      end
      drain(100);
    end
  endtask

  // Reset in operation with records in the FIFO, a stalled beat and drops pending.
  // After the freeze the checking path keeps raising events for a long while: exactly the END
  // (reason freeze) is written, then nothing until disable; the next session starts as usual.
  task automatic directed_frozen_checking();
    do_reset(1);
    stim_tready = 1'b1;
    quiet_cycles(2, 1'b0);
    arm_session(1'b0);
    retire_cycles(6);
    end_session(1'b1);
    frozen_window = 1'b1;
    frozen_writes = 0;
    frozen_cycles(300);
    frozen_window = 1'b0;
    if ((frozen_writes != 1) || (frozen_write_type != `APRON_REC_END))
      $fatal(
          1,
          "cycle %0d: %0d writes after a freeze (last type %0d), expected the END alone",
          ref_cycle - 1,
          frozen_writes,
          frozen_write_type
      );
    // Disable out of FROZEN writes nothing; re-enable arms a new session.
    quiet_cycles(3, 1'b0);
    arm_session(1'b1);
    retire_cycles(4);
    end_session(1'b0);
    drain(100);
    // The same with the FIFO full at the freeze: a drop marker waits, then the END.
    stim_tready = 1'b0;
    arm_session(1'b0);
    retire_cycles(Capacity + 3);
    end_session(1'b1);
    frozen_window = 1'b1;
    frozen_writes = 0;
    frozen_cycles(40);
    stim_tready = 1'b1;
    frozen_cycles(100);
    frozen_window = 1'b0;
    if ((frozen_writes != 2) || (frozen_write_type != `APRON_REC_END))
      $fatal(
          1,
          "cycle %0d: %0d writes after a freeze with drops (last type %0d), expected marker, END",
          ref_cycle - 1,
          frozen_writes,
          frozen_write_type
      );
    quiet_cycles(2, 1'b0);
    drain(100);
  endtask

  task automatic directed_reset_mid_session();
    do_reset(1);
    stim_tready = 1'b1;
    quiet_cycles(2, 1'b0);
    arm_session(1'b0);
    stim_tready = 1'b0;
    retire_cycles(Capacity + 4);
    do_reset(1);
    resets_in_operation++;
    stim_tready = 1'b0;
    quiet_cycles(3, 1'b0);
    if (m_axis_tvalid || drops_pending || fifo_level != 0)
      $fatal(
          1,
          "cycle %0d: after reset tvalid %0b drops_pending %0b level %0d",
          ref_cycle - 1,
          m_axis_tvalid,
          drops_pending,
          fifo_level
      );
    arm_session(1'b1);
    retire_cycles(5);
    end_session(1'b0);
    drain(100);
  endtask

  // ------------------------------------------------------------------ random traffic
  typedef enum int {
    SessOff,
    SessWait,
    SessArmed,
    SessFrozen
  } session_state_e;

  task automatic random_phase(int unsigned cycles, bit allow_long_stall);
    session_state_e state = SessOff;
    int unsigned state_left = 3;
    int unsigned tready_mode = 0;
    int unsigned tready_left = 0;
    int unsigned burst_left = 0;
    bit burst_level = 1'b1;
    int unsigned event_rate = 500;
    int unsigned kill_rate = 200;
    int unsigned viol_rate = 100;
    int unsigned stall_left = 0;
    bit bad_inactive = 1'b0;
    bit long_stall_done = !allow_long_stall;
    // A planned stall beyond DELTA_MAX does not use up the cycle budget.
    for (int iteration = 0; iteration < int'(cycles); iteration++) begin
      // tready pattern
      if (tready_left == 0) begin
        tready_mode = rand32() % 6;
        tready_left = 50 + rand32() % 1500;
      end
      tready_left--;
      case (tready_mode)
        0: stim_tready = 1'b1;
        1: stim_tready = chance(500);
        2: stim_tready = chance(900);
        3: stim_tready = chance(150);
        default: begin
          if (burst_left == 0) begin
            burst_level = !burst_level;
            burst_left  = burst_level ? 1 + rand32() % 40 : 1 + rand32() % (3 * FIFO_DEPTH);
          end
          burst_left--;
          stim_tready = burst_level;
        end
      endcase
      // reset in operation, but not inside a planned stall beyond DELTA_MAX
      if ((stall_left == 0) && chance(1)) begin
        do_reset(1 + rand32() % 3);
        resets_in_operation++;
        state = SessOff;
        state_left = 1 + rand32() % 4;
        continue;
      end
      stim_epoch = EPOCH_W'(rand32());
      case (state)
        SessOff: begin
          stim_ev = bad_inactive ? garbage_inactive_event() : quiet_event(1'b0);
          step();
          if (state_left != 0) state_left--;
          else begin
            state = SessWait;
            // MODE changes only while disabled, with nothing left to write.
            if (trace_idle()) begin
              stim_mode_killed = chance(500);
              stim_mode_viol   = chance(700);
              case (rand32() % 8)
                0, 1, 2: stim_mode_log2 = 4'd0;
                3: stim_mode_log2 = 4'd1;
                4: stim_mode_log2 = 4'd2;
                5: stim_mode_log2 = 4'd3;
                6: stim_mode_log2 = 4'd5;
                default: stim_mode_log2 = 4'd15;
              endcase
            end
            bad_inactive = chance(300);
          end
        end
        SessWait: begin
          // pipe_empty is random; arming needs trace_start_ok as well.
          if (trace_idle() && (ref_fifo.size() < Capacity) && chance(400)) begin
            arm_session(chance(300));
            state = SessArmed;
            state_left = 20 + rand32() % 3000;
            event_rate = (rand32() % 4 == 0) ? 1000 : rand32() % 1000;
            kill_rate = rand32() % 600;
            viol_rate = rand32() % 400;
          end else begin
            stim_ev = bad_inactive ? garbage_inactive_event() : quiet_event(1'b0);
            step();
          end
        end
        SessFrozen: begin
          frozen_cycles(1);
          if (state_left != 0) state_left--;
          else begin
            state = SessOff;
            state_left = rand32() % 20;
          end
        end
        default: begin
          if (!long_stall_done && chance(2)) begin
            stall_left = int'(DeltaMax) + rand32() % 3000;
            long_stall_done = 1'b1;
          end
          if (stall_left != 0) begin
            stall_left--;
            iteration--;
            stim_ev = quiet_event(1'b1);
            step();
          end else if (state_left == 0) begin
            if (chance(300)) begin
              // The freeze: the checking path goes on in FROZEN until disable.
              end_session(1'b1);
              state = SessFrozen;
              state_left = rand32() % 300;
            end else begin
              end_session(1'b0);
              state = SessOff;
              state_left = rand32() % 20;
            end
          end else begin
            state_left--;
            stim_ev = random_event(event_rate, kill_rate, viol_rate);
            step();
          end
        end
      endcase
    end
    if (state == SessArmed) end_session(1'b0);
    drain(3 * FIFO_DEPTH + 100);
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    static
    longint unsigned
    seeds[4] = '{64'h1, 64'hBEEF_CAFE_1234_0001, 64'h0F1E_2D3C_4B5A_6978, 64'h31415926};
    foreach (count_type[i]) count_type[i] = 0;
    ref_reg = '0;
    stim_ev = quiet_event(1'b0);
    do_reset(3);
    directed_sustained(2000);
    directed_bursts();
    worked_example(1'b1);
    worked_example(1'b0);
    directed_long_stall();
    directed_saturation_with_drops();
    directed_end_waiting();
    directed_packets();
    directed_kinds();
    directed_reset_mid_session();
    directed_frozen_checking();
    foreach (seeds[i]) begin
      rng_state = seeds[i];
      do_reset(2);
      random_phase(RANDOM_CYCLES, i < 2);
    end

    $display(
        "trace_path XLEN %0d TDATA_WIDTH %0d FIFO_DEPTH %0d EPOCH_W %0d EXT_TIMEBASE %0d: %0d cycles",
        XLEN, TDATA_WIDTH, FIFO_DEPTH, EPOCH_W, EXT_TIMEBASE, bench_cycle);
    $display(
        "  sustained rate: %0d records in %0d cycles with tready high (%0.3f per cycle), no drop",
        measured_rate_beats, measured_rate_cycles,
        real'(measured_rate_beats) / real'(measured_rate_cycles));
    $display(
        "  tready-low burst survived at one record a cycle: %0d cycles; first drop in burst cycle %0d",
        measured_burst_survived, measured_first_drop);
    $display(
        "  beats checked %0d: START %0d RETIRE %0d KILLED %0d VIOLATION %0d EXTENSION %0d MARKER %0d END %0d",
        beats_checked, count_type[1], count_type[2], count_type[3], count_type[4], count_type[5],
        count_type[6], count_type[7]);
    $display(
        "  drops %0d, markers displacing %0d / plain %0d, largest count %0d, largest elapsed %0d",
        drops_seen, markers_displacing, markers_plain, marker_count_max, marker_elapsed_max);
    $display("  END waited %0d, EXTENSION dropped %0d, tlast beats %0d, sessions %0d, resets %0d",
             end_waits, extensions_dropped, tlast_beats, sessions, resets_in_operation);
    $display(
        "  write-through loads %0d, write+read at level FIFO_DEPTH %0d, bad inactive events %0d, events in FROZEN %0d",
        write_through_loads, full_write_reads, bad_inactive_events, frozen_events);
    for (int rec_type = 1; rec_type <= 7; rec_type++)
    if (count_type[rec_type] == 0) $fatal(1, "coverage: no record of type %0d seen", rec_type);
    if ((markers_displacing == 0) || (markers_plain == 0) || (end_waits == 0) ||
        (extensions_dropped == 0) || (write_through_loads == 0) || (full_write_reads == 0) ||
        (bad_inactive_events == 0) || (frozen_events < 1000))
      $fatal(1, "coverage: a trace path case was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
