// Unit test of apron_axil_slave and apron_csr_regs together through the AXI4-Lite pins: a
// cycle-level reference of the protocol and the register map written from doc/spec.rst
// ("Register map"), an AXI4-Lite driver with random delays, and the status inputs of the
// register file driven from this bench.
`timescale 1ns / 1ps
`include "apron_defs.vh"

module tb_axil_regs #(
    parameter integer XLEN = 32
);
  localparam integer WatchdogCycles = 600000;
  // Eight classes (LOST_WB in bit 7) and four interrupt bits (TRIG_IN in bit 3).
  localparam integer NumClasses = 8;
  localparam integer IrqW = 4;
  // Any parameter word will do; these are the defaults (SB_SPARE 2 in [24:21]), and at XLEN 64
  // the largest corner with EXT_TIMEBASE (bit 20) and SB_SPARE 8.
  localparam logic [31:0] ParamWord = (XLEN == 64) ? 32'h0118_3D21 : 32'h0044_0848;
  // VERSION of the register map: 1.1.0.
  localparam logic [31:0] VersionWord = 32'h0001_0100;
  // Every MODE bit is a field: [7:0] CLASS_EN, 8, 9, 10, 11 TRIG_IN_EN, [15:12], [31:16].
  localparam logic [31:0] ModeMask = 32'hFFFF_FFFF;
  localparam logic [31:0] ModeReset = 32'h0000_02FF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------ AXI4-Lite master pins
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [`APRON_ADDR_W-1:0] s_axil_awaddr = '0;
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
  logic [`APRON_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  // ------------------------------------------------------------------ register bus
  wire reg_wr_en;
  wire [`APRON_ADDR_W-1:0] reg_wr_addr;
  wire [31:0] reg_wr_data;
  wire [3:0] reg_wr_strb;
  wire reg_wr_err;
  wire reg_rd_en;
  wire [`APRON_ADDR_W-1:0] reg_rd_addr;
  wire [31:0] reg_rd_data;
  wire reg_rd_err;

  // ------------------------------------------------------------------ register file side
  wire ctrl_enable;
  wire ctrl_clear_capture;
  wire ctrl_clear_counters;
  wire ctrl_clear_ts_step;
  wire [NumClasses-1:0] mode_class_en;
  wire mode_trace_killed;
  wire mode_viol_records;
  wire mode_freeze_en;
  wire mode_trig_in_en;
  wire [3:0] mode_packet_log2;
  wire [15:0] mode_post_count;
  wire [IrqW-1:0] irq_enable;
  wire [IrqW-1:0] irq_clear;
  wire [NumClasses-1:0] sticky_clear;
  wire sticky_underrun_clear;
  logic [`APRON_STATE_W-1:0] arm_state = '0;
  logic raw_paused = 1'b0;
  logic untracked_mode = 1'b0;
  logic drops_pending = 1'b0;
  logic [5:0] fifo_level = '0;
  logic [`APRON_INFLIGHT_W-1:0] inflight_count = '0;
  logic ts_step_err = 1'b0;
  logic cap_valid = 1'b0;
  logic [63:0] cap_cycle = '0;
  logic [XLEN-1:0] cap_pc = '0;
  logic [31:0] cap_instr = '0;
  logic [NumClasses-1:0] cap_class = '0;
  logic cap_underrun = 1'b0;
  logic [NumClasses-1:0] sticky_classes = '0;
  logic sticky_underrun = 1'b0;
  logic [NumClasses*32-1:0] class_counts = '0;
  logic [IrqW-1:0] irq_status = '0;
  wire [63:0] cycle_count;
  logic retire_inc = 1'b0;
  logic drop_inc = 1'b0;
  logic record_inc = 1'b0;

  apron_axil_slave u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err)
  );

  apron_csr_regs #(
      .XLEN      (XLEN),
      .PARAM_WORD(ParamWord)
  ) u_csr_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_wr_en            (reg_wr_en),
      .reg_wr_addr          (reg_wr_addr),
      .reg_wr_data          (reg_wr_data),
      .reg_wr_strb          (reg_wr_strb),
      .reg_wr_err           (reg_wr_err),
      .reg_rd_en            (reg_rd_en),
      .reg_rd_addr          (reg_rd_addr),
      .reg_rd_data          (reg_rd_data),
      .reg_rd_err           (reg_rd_err),
      .ctrl_enable          (ctrl_enable),
      .ctrl_clear_capture   (ctrl_clear_capture),
      .ctrl_clear_counters  (ctrl_clear_counters),
      .ctrl_clear_ts_step   (ctrl_clear_ts_step),
      .mode_class_en        (mode_class_en),
      .mode_trace_killed    (mode_trace_killed),
      .mode_viol_records    (mode_viol_records),
      .mode_freeze_en       (mode_freeze_en),
      .mode_trig_in_en      (mode_trig_in_en),
      .mode_packet_log2     (mode_packet_log2),
      .mode_post_count      (mode_post_count),
      .irq_enable           (irq_enable),
      .irq_clear            (irq_clear),
      .sticky_clear         (sticky_clear),
      .sticky_underrun_clear(sticky_underrun_clear),
      .arm_state            (arm_state),
      .raw_paused           (raw_paused),
      .untracked_mode       (untracked_mode),
      .drops_pending        (drops_pending),
      .fifo_level           (fifo_level),
      .inflight_count       (inflight_count),
      .ts_step_err          (ts_step_err),
      .cap_valid            (cap_valid),
      .cap_cycle            (cap_cycle),
      .cap_pc               (cap_pc),
      .cap_instr            (cap_instr),
      .cap_class            (cap_class),
      .cap_underrun         (cap_underrun),
      .sticky_classes       (sticky_classes),
      .sticky_underrun      (sticky_underrun),
      .class_counts         (class_counts),
      .irq_status           (irq_status),
      .cycle_count          (cycle_count),
      .retire_inc           (retire_inc),
      .drop_inc             (drop_inc),
      .record_inc           (record_inc)
  );

  // ------------------------------------------------------------------ seeded generator
  logic [63:0] rng_state = 64'h6A09_E667_F3BC_C908;

  function automatic logic [31:0] rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic bit chance(input integer percent);
    return (rnd32() % 100) < percent;
  endfunction

  integer cycle_index = 0;
  logic [63:0] cycle_base = 64'h0000_0003_FFFF_FF00;
  assign cycle_count = cycle_base + 64'(cycle_index);

  // ------------------------------------------------------------------ register map
  // The six 64-bit registers with a snapshot, by their low-half offset.
  localparam integer SnapCapCycle = 0;
  localparam integer SnapCapPc = 1;
  localparam integer SnapCycle = 2;
  localparam integer SnapRetired = 3;
  localparam integer SnapDropped = 4;
  localparam integer SnapRecords = 5;

  function automatic integer snap_of_low(input logic [11:0] word_addr);
    case (word_addr)
      `APRON_REG_CAP_CYCLE_LO: return SnapCapCycle;
      `APRON_REG_CAP_PC_LO: return SnapCapPc;
      `APRON_REG_CYCLE_LO: return SnapCycle;
      `APRON_REG_RETIRED_LO: return SnapRetired;
      `APRON_REG_DROPPED_LO: return SnapDropped;
      `APRON_REG_RECORDS_LO: return SnapRecords;
      default: return -1;
    endcase
  endfunction

  function automatic integer snap_of_high(input logic [11:0] word_addr);
    case (word_addr)
      `APRON_REG_CAP_CYCLE_HI: return SnapCapCycle;
      `APRON_REG_CAP_PC_HI: return SnapCapPc;
      `APRON_REG_CYCLE_HI: return SnapCycle;
      `APRON_REG_RETIRED_HI: return SnapRetired;
      `APRON_REG_DROPPED_HI: return SnapDropped;
      `APRON_REG_RECORDS_HI: return SnapRecords;
      default: return -1;
    endcase
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    logic [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    // CLASS_COUNT0 .. CLASS_COUNT7 (0x060 .. 0x07C).
    if (word_addr >= `APRON_REG_CLASS_COUNT0 && word_addr <= `APRON_REG_CLASS_COUNT0 + 12'h01C)
      return 1'b1;
    if (word_addr >= `APRON_REG_CYCLE_LO && word_addr <= `APRON_REG_RECORDS_HI) return 1'b1;
    case (word_addr)
      `APRON_REG_ID, `APRON_REG_VERSION, `APRON_REG_PARAM, `APRON_REG_CTRL, `APRON_REG_MODE,
      `APRON_REG_STATUS, `APRON_REG_IRQ_ENABLE, `APRON_REG_IRQ_STATUS, `APRON_REG_CAP_CYCLE_LO,
      `APRON_REG_CAP_CYCLE_HI, `APRON_REG_CAP_PC_LO, `APRON_REG_CAP_PC_HI, `APRON_REG_CAP_INSTR,
      `APRON_REG_CAP_CLASS, `APRON_REG_STICKY:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_writable(input logic [11:0] addr);
    logic [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    return word_addr == `APRON_REG_CTRL || word_addr == `APRON_REG_MODE ||
        word_addr == `APRON_REG_IRQ_ENABLE || word_addr == `APRON_REG_IRQ_STATUS ||
        word_addr == `APRON_REG_STICKY;
  endfunction

  // ------------------------------------------------------------------ reference model
  // Slave: holding registers and responses. Register file: CTRL, MODE, IRQ_ENABLE, the
  // three 64-bit counters and the six snapshots.
  logic ref_aw_held;
  logic [11:0] ref_aw_addr;
  logic ref_w_held;
  logic [31:0] ref_w_data;
  logic [3:0] ref_w_strb;
  logic ref_b_valid;
  logic [1:0] ref_b_resp;
  logic ref_r_valid;
  logic [31:0] ref_r_data;
  logic [1:0] ref_r_resp;
  logic ref_enable;
  logic [31:0] ref_mode;
  logic [IrqW-1:0] ref_irq_enable;
  logic [63:0] ref_retired;
  logic [63:0] ref_dropped;
  logic [63:0] ref_records;
  logic [31:0] ref_snap[6];
  integer write_count = 0;
  integer read_count = 0;
  integer error_count = 0;

  task automatic ref_reset();
    ref_aw_held = 1'b0;
    ref_w_held = 1'b0;
    ref_b_valid = 1'b0;
    ref_r_valid = 1'b0;
    ref_enable = 1'b1;
    ref_mode = ModeReset;
    ref_irq_enable = '0;
    ref_retired = '0;
    ref_dropped = '0;
    ref_records = '0;
    for (int i = 0; i < 6; i++) ref_snap[i] = '0;
  endtask

  initial ref_reset();

  function automatic logic [63:0] live_of_snap(input integer index);
    logic [63:0] pc_wide;
    pc_wide = 64'(cap_pc);
    case (index)
      SnapCapCycle: return cap_cycle;
      SnapCapPc: return pc_wide;
      SnapCycle: return cycle_count;
      SnapRetired: return ref_retired;
      SnapDropped: return ref_dropped;
      default: return ref_records;
    endcase
  endfunction

  function automatic logic [31:0] status_word();
    return {
      8'd0,
      inflight_count,
      2'd0,
      fifo_level,
      untracked_mode,
      ts_step_err,
      cap_valid,
      drops_pending,
      sticky_classes[`APRON_CLASS_OVERRUN],
      raw_paused,
      arm_state
    };
  endfunction

  // Read value of the register at addr in this cycle (before this cycle's write).
  task automatic ref_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    logic [11:0] word_addr;
    integer snap_index;
    logic [63:0] live;
    word_addr = {addr[11:2], 2'b00};
    data = '0;
    err = !is_mapped(addr);
    snap_index = snap_of_low(word_addr);
    if (snap_index >= 0) begin
      live = live_of_snap(snap_index);
      data = live[31:0];
    end
    snap_index = snap_of_high(word_addr);
    if (snap_index >= 0) data = ref_snap[snap_index];
    if (word_addr >= `APRON_REG_CLASS_COUNT0 && word_addr <= `APRON_REG_CLASS_COUNT0 + 12'h01C)
      data = class_counts[(word_addr-`APRON_REG_CLASS_COUNT0)*8+:32];
    case (word_addr)
      `APRON_REG_ID: data = `APRON_ID_VALUE;
      `APRON_REG_VERSION: data = VersionWord;
      `APRON_REG_PARAM: data = ParamWord;
      `APRON_REG_CTRL: data = {31'd0, ref_enable};
      `APRON_REG_MODE: data = ref_mode;
      `APRON_REG_STATUS: data = status_word();
      `APRON_REG_IRQ_ENABLE: data = {28'd0, ref_irq_enable};
      `APRON_REG_IRQ_STATUS: data = {28'd0, irq_status};
      `APRON_REG_CAP_INSTR: data = cap_instr;
      `APRON_REG_CAP_CLASS: data = {23'd0, cap_underrun, cap_class};
      `APRON_REG_STICKY: data = {23'd0, sticky_underrun, sticky_classes};
      default: ;
    endcase
  endtask

  function automatic bit ref_write_err(input logic [11:0] addr);
    logic [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    if (!is_writable(addr)) return 1'b1;  // unmapped or read-only
    if (word_addr == `APRON_REG_MODE && ref_enable) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] byte_merge(input logic [31:0] old_value,
                                             input logic [31:0] new_value, input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    return merged;
  endfunction

  task automatic fail(input string signal_name, input logic [63:0] want, input logic [63:0] got);
    $fatal(1, "cycle %0d: %s expected %h got %h", cycle_index, signal_name, want, got);
  endtask

  // A write is performed in this cycle when both halves are held and no response waits.
  function automatic bit ref_write_now();
    return ref_aw_held && ref_w_held && !ref_b_valid;
  endfunction

  always @(posedge clk) begin
    logic perform;
    logic read_now;
    logic [31:0] read_data;
    logic read_err;
    logic write_err;
    logic [11:0] write_word;
    logic want_clear_capture;
    logic want_clear_counters;
    logic want_clear_ts_step;
    logic [IrqW-1:0] want_irq_clear;
    logic [NumClasses-1:0] want_sticky_clear;
    logic want_sticky_underrun_clear;
    integer snap_index;
    logic [63:0] live_value;
    cycle_index <= cycle_index + 1;
    if (cycle_index > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
    if (!rst_n) begin
      ref_reset();
    end else begin
      // Pins and register outputs as left by the previous cycle.
      if (s_axil_awready !== !ref_aw_held)
        fail("s_axil_awready", 64'(!ref_aw_held), 64'(s_axil_awready));
      if (s_axil_wready !== !ref_w_held)
        fail("s_axil_wready", 64'(!ref_w_held), 64'(s_axil_wready));
      if (s_axil_bvalid !== ref_b_valid)
        fail("s_axil_bvalid", 64'(ref_b_valid), 64'(s_axil_bvalid));
      if (ref_b_valid && s_axil_bresp !== ref_b_resp)
        fail("s_axil_bresp", 64'(ref_b_resp), 64'(s_axil_bresp));
      if (s_axil_arready !== !ref_r_valid)
        fail("s_axil_arready", 64'(!ref_r_valid), 64'(s_axil_arready));
      if (s_axil_rvalid !== ref_r_valid)
        fail("s_axil_rvalid", 64'(ref_r_valid), 64'(s_axil_rvalid));
      if (ref_r_valid && s_axil_rdata !== ref_r_data)
        fail("s_axil_rdata", 64'(ref_r_data), 64'(s_axil_rdata));
      if (ref_r_valid && s_axil_rresp !== ref_r_resp)
        fail("s_axil_rresp", 64'(ref_r_resp), 64'(s_axil_rresp));
      if (ctrl_enable !== ref_enable) fail("ctrl_enable", 64'(ref_enable), 64'(ctrl_enable));
      if ({mode_post_count, mode_packet_log2, mode_trig_in_en, mode_freeze_en, mode_viol_records,
           mode_trace_killed, mode_class_en} !== ref_mode)
        fail("mode outputs", 64'(ref_mode), 64'({
             mode_post_count,
             mode_packet_log2,
             mode_trig_in_en,
             mode_freeze_en,
             mode_viol_records,
             mode_trace_killed,
             mode_class_en
             }));
      if (irq_enable !== ref_irq_enable) fail("irq_enable", 64'(ref_irq_enable), 64'(irq_enable));

      // Register bus of this cycle.
      perform  = ref_write_now();
      read_now = s_axil_arvalid && !ref_r_valid;
      if (reg_wr_en !== perform) fail("reg_wr_en", 64'(perform), 64'(reg_wr_en));
      if (perform && (reg_wr_addr !== ref_aw_addr || reg_wr_data !== ref_w_data ||
                      reg_wr_strb !== ref_w_strb))
        fail("reg_wr_addr/data/strb", {20'd0, ref_aw_addr, ref_w_data} ^ 64'(ref_w_strb),
             {20'd0, reg_wr_addr, reg_wr_data} ^ 64'(reg_wr_strb));
      if (reg_rd_en !== read_now) fail("reg_rd_en", 64'(read_now), 64'(reg_rd_en));
      if (read_now && reg_rd_addr !== s_axil_araddr)
        fail("reg_rd_addr", 64'(s_axil_araddr), 64'(reg_rd_addr));

      // Read: value and error as the register stands in the AR handshake cycle.
      ref_read(s_axil_araddr, read_data, read_err);
      if (read_now) begin
        if (reg_rd_err !== read_err) fail("reg_rd_err", 64'(read_err), 64'(reg_rd_err));
        snap_index = snap_of_low({s_axil_araddr[11:2], 2'b00});
        if (snap_index >= 0) begin
          live_value = live_of_snap(snap_index);
          ref_snap[snap_index] = live_value[63:32];
        end
        read_count++;
      end

      // Write: error decode, strobes (in the write cycle) and the register change at its end.
      write_word = {ref_aw_addr[11:2], 2'b00};
      write_err = ref_write_err(ref_aw_addr);
      want_clear_capture = 1'b0;
      want_clear_counters = 1'b0;
      want_clear_ts_step = 1'b0;
      want_irq_clear = '0;
      want_sticky_clear = '0;
      want_sticky_underrun_clear = 1'b0;
      if (perform) begin
        if (reg_wr_err !== write_err) fail("reg_wr_err", 64'(write_err), 64'(reg_wr_err));
        write_count++;
        if (write_err) error_count++;
        if (!write_err) begin
          case (write_word)
            `APRON_REG_CTRL: begin
              want_clear_capture  = ref_w_strb[0] && ref_w_data[`APRON_CTRL_CLEAR_CAPTURE];
              want_clear_counters = ref_w_strb[0] && ref_w_data[`APRON_CTRL_CLEAR_COUNTERS];
              want_clear_ts_step  = ref_w_strb[0] && ref_w_data[3];
              if (ref_w_strb[0]) ref_enable = ref_w_data[`APRON_CTRL_ENABLE];
            end
            `APRON_REG_MODE: ref_mode = byte_merge(ref_mode, ref_w_data, ref_w_strb) & ModeMask;
            `APRON_REG_IRQ_ENABLE: if (ref_w_strb[0]) ref_irq_enable = ref_w_data[IrqW-1:0];
            `APRON_REG_IRQ_STATUS: if (ref_w_strb[0]) want_irq_clear = ref_w_data[IrqW-1:0];
            `APRON_REG_STICKY: begin
              if (ref_w_strb[0]) want_sticky_clear = ref_w_data[NumClasses-1:0];
              if (ref_w_strb[1]) want_sticky_underrun_clear = ref_w_data[`APRON_STICKY_UNDERRUN];
            end
            default: ;
          endcase
        end
      end
      if (ctrl_clear_capture !== want_clear_capture)
        fail("ctrl_clear_capture", 64'(want_clear_capture), 64'(ctrl_clear_capture));
      if (ctrl_clear_counters !== want_clear_counters)
        fail("ctrl_clear_counters", 64'(want_clear_counters), 64'(ctrl_clear_counters));
      if (ctrl_clear_ts_step !== want_clear_ts_step)
        fail("ctrl_clear_ts_step", 64'(want_clear_ts_step), 64'(ctrl_clear_ts_step));
      if (irq_clear !== want_irq_clear) fail("irq_clear", 64'(want_irq_clear), 64'(irq_clear));
      if (sticky_clear !== want_sticky_clear)
        fail("sticky_clear", 64'(want_sticky_clear), 64'(sticky_clear));
      if (sticky_underrun_clear !== want_sticky_underrun_clear)
        fail("sticky_underrun_clear", 64'(want_sticky_underrun_clear), 64'(sticky_underrun_clear));

      // Counters count this cycle's events; a clear starts them from zero.
      if (want_clear_counters) begin
        ref_retired = '0;
        ref_dropped = '0;
        ref_records = '0;
      end
      ref_retired = ref_retired + 64'(retire_inc);
      ref_dropped = ref_dropped + 64'(drop_inc);
      ref_records = ref_records + 64'(record_inc);

      // Channel state at the end of the cycle.
      if (perform) begin
        ref_aw_held = 1'b0;
        ref_w_held  = 1'b0;
        ref_b_valid = 1'b1;
        ref_b_resp  = write_err ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
      end else if (ref_b_valid && s_axil_bready) begin
        ref_b_valid = 1'b0;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        ref_aw_held = 1'b1;
        ref_aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        ref_w_held = 1'b1;
        ref_w_data = s_axil_wdata;
        ref_w_strb = s_axil_wstrb;
      end
      if (read_now) begin
        ref_r_valid = 1'b1;
        ref_r_data  = read_err ? 32'd0 : read_data;
        ref_r_resp  = read_err ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
      end else if (ref_r_valid && s_axil_rready) begin
        ref_r_valid = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------ status inputs
  // The bench stands in for viol_capture and the trace path: the sticky, irq-status and
  // capture-valid bits are set by bench events and cleared by the strobes, so a W1C read in
  // the first BVALID cycle shows whether the strobe came in the write cycle.
  logic status_random = 1'b0;
  logic counters_random = 1'b0;
  logic [NumClasses-1:0] sticky_set = '0;
  logic sticky_underrun_set = 1'b0;
  logic [IrqW-1:0] irq_set = '0;
  logic cap_valid_set = 1'b0;
  logic ts_step_set = 1'b0;
  logic count_in_write_cycle = 1'b0;

  always @(posedge clk) begin
    sticky_classes <= (sticky_classes & ~sticky_clear) | sticky_set;
    sticky_underrun <= (sticky_underrun && !sticky_underrun_clear) || sticky_underrun_set;
    irq_status <= (irq_status & ~irq_clear) | irq_set;
    cap_valid <= (cap_valid && !ctrl_clear_capture) || cap_valid_set;
    ts_step_err <= (ts_step_err && !ctrl_clear_ts_step) || ts_step_set;
  end

  always @(negedge clk) begin
    if (status_random) begin
      arm_state = 2'(rnd32());
      raw_paused = chance(30);
      untracked_mode = raw_paused && chance(50);
      drops_pending = chance(30);
      fifo_level = 6'(rnd32());
      inflight_count = 8'(rnd32());
      sticky_set = chance(10) ? 8'(rnd32()) : '0;
      sticky_underrun_set = chance(5);
      irq_set = chance(10) ? 4'(rnd32()) : '0;
      cap_valid_set = chance(5);
      ts_step_set = chance(5);
      if (chance(10)) cap_cycle = {rnd32(), rnd32()};
      if (chance(10)) cap_pc = XLEN'({rnd32(), rnd32()});
      if (chance(10)) cap_instr = rnd32();
      if (chance(10)) {cap_underrun, cap_class} = 9'(rnd32());
      if (chance(10)) class_counts[(rnd32()%NumClasses)*32+:32] = rnd32();
      if (chance(1)) cycle_base = {rnd32(), rnd32()};
    end
    if (counters_random) begin
      retire_inc = chance(50);
      drop_inc   = chance(20);
      record_inc = chance(60);
    end
    // Events exactly in the write cycle, to see a clear in the same cycle keep them.
    if (count_in_write_cycle) {retire_inc, drop_inc, record_inc} = {3{ref_write_now()}};
  end

  // ------------------------------------------------------------------ AXI4-Lite driver
  // Every task starts and ends in the middle of a cycle (at the falling edge); pins change
  // there and handshakes are sampled at the rising edge.
  integer max_delay = 3;

  function automatic integer pick_delay();
    if (chance(10)) return rnd32() % (4 * max_delay + 1);
    return rnd32() % (max_delay + 1);
  endfunction

  task automatic send_aw(input logic [11:0] addr, input integer delay);
    repeat (delay) @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_awprot  = 3'(rnd32());
    do @(posedge clk); while (!s_axil_awready);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = 12'(rnd32());
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input integer delay);
    repeat (delay) @(negedge clk);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strb;
    do @(posedge clk); while (!s_axil_wready);
    @(negedge clk);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = rnd32();
    s_axil_wstrb  = 4'(rnd32());
  endtask

  task automatic take_b(input integer delay, output logic [1:0] resp);
    repeat (delay) @(negedge clk);
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // order: 0 AW before W, 1 W before AW, 2 together, 3 independent random delays.
  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input integer order, output logic [1:0] resp);
    integer first_delay;
    integer second_delay;
    integer b_delay;
    first_delay = pick_delay();
    second_delay = pick_delay();
    b_delay = pick_delay() + (chance(20) ? 8 : 0);
    fork
      begin
        case (order)
          0: begin
            send_aw(addr, first_delay);
            send_w(data, strb, second_delay);
          end
          1: begin
            send_w(data, strb, first_delay);
            send_aw(addr, second_delay);
          end
          2: begin
            fork
              send_aw(addr, first_delay);
              send_w(data, strb, first_delay);
            join
          end
          default: begin
            fork
              send_aw(addr, first_delay);
              send_w(data, strb, second_delay);
            join
          end
        endcase
      end
      take_b(b_delay, resp);
    join
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    integer ar_delay;
    integer r_delay;
    ar_delay = pick_delay();
    r_delay  = pick_delay() + (chance(20) ? 8 : 0);
    fork
      begin
        repeat (ar_delay) @(negedge clk);
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = addr;
        s_axil_arprot  = 3'(rnd32());
        do @(posedge clk); while (!s_axil_arready);
        @(negedge clk);
        s_axil_arvalid = 1'b0;
        s_axil_araddr  = 12'(rnd32());
      end
      begin
        repeat (r_delay) @(negedge clk);
        s_axil_rready = 1'b1;
        do @(posedge clk); while (!s_axil_rvalid);
        data = s_axil_rdata;
        resp = s_axil_rresp;
        @(negedge clk);
        s_axil_rready = 1'b0;
      end
    join
  endtask

  // Checked accesses: the expected response (and data) come from the specification.
  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] want_resp,
                              input string what);
    logic [1:0] resp;
    axi_write(addr, data, strb, rnd32() % 4, resp);
    if (resp !== want_resp)
      $fatal(
          1,
          "cycle %0d (%s): BRESP for %h expected %0d got %0d",
          cycle_index,
          what,
          addr,
          want_resp,
          resp
      );
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want_data,
                             input logic [1:0] want_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== want_resp || data !== want_data)
      $fatal(
          1,
          "cycle %0d (%s): read of %h expected %h/%0d got %h/%0d",
          cycle_index,
          what,
          addr,
          want_data,
          want_resp,
          data,
          resp
      );
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
  endtask

  task automatic idle(input integer cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_reset();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
  endtask

  // ------------------------------------------------------------------ directed tests
  task automatic test_reset_values();
    read_expect(`APRON_REG_ID, `APRON_ID_VALUE, `APRON_RESP_OKAY, "ID");
    read_expect(`APRON_REG_VERSION, VersionWord, `APRON_RESP_OKAY, "VERSION");
    read_expect(`APRON_REG_PARAM, ParamWord, `APRON_RESP_OKAY, "PARAM");
    read_expect(`APRON_REG_CTRL, 32'h0000_0001, `APRON_RESP_OKAY, "CTRL reset");
    read_expect(`APRON_REG_MODE, 32'h0000_02FF, `APRON_RESP_OKAY, "MODE reset");
    read_expect(`APRON_REG_STATUS, 32'd0, `APRON_RESP_OKAY, "STATUS with zero inputs");
    read_expect(`APRON_REG_IRQ_ENABLE, 32'd0, `APRON_RESP_OKAY, "IRQ_ENABLE reset");
    read_expect(`APRON_REG_IRQ_STATUS, 32'd0, `APRON_RESP_OKAY, "IRQ_STATUS");
    for (logic [11:0] a = `APRON_REG_CAP_CYCLE_LO; a <= `APRON_REG_CAP_CLASS; a += 4)
      read_expect(a, 32'd0, `APRON_RESP_OKAY, "capture registers");
    read_expect(`APRON_REG_STICKY, 32'd0, `APRON_RESP_OKAY, "STICKY");
    for (int cls = 0; cls < NumClasses; cls++)
      read_expect(`APRON_REG_CLASS_COUNT0 + 12'(4 * cls), 32'd0, `APRON_RESP_OKAY, "CLASS_COUNT");
    read_expect(`APRON_REG_CYCLE_HI, 32'd0, `APRON_RESP_OKAY, "CYCLE_HI before a low read");
    for (logic [11:0] a = `APRON_REG_RETIRED_LO; a <= `APRON_REG_RECORDS_HI; a += 4)
      read_expect(a, 32'd0, `APRON_RESP_OKAY, "RETIRED/DROPPED/RECORDS reset");
    if (ctrl_enable !== 1'b1 || mode_class_en !== 8'hFF || mode_trace_killed !== 1'b0 ||
        mode_viol_records !== 1'b1 || mode_freeze_en !== 1'b0 || mode_trig_in_en !== 1'b0 ||
        mode_packet_log2 !== 4'd0 || mode_post_count !== 16'd0 || irq_enable !== 4'd0 ||
        ctrl_clear_ts_step !== 1'b0)
      $fatal(1, "cycle %0d: register outputs after reset are not the reset values", cycle_index);
  endtask

  task automatic test_status_fields();
    arm_state = `APRON_ST_ARMED;
    raw_paused = 1'b1;
    untracked_mode = 1'b1;
    drops_pending = 1'b0;
    fifo_level = 6'd37;
    inflight_count = 8'd201;
    idle(1);
    read_expect(`APRON_REG_STATUS, 32'h00C9_2586, `APRON_RESP_OKAY, "STATUS fields 1");
    arm_state = `APRON_ST_FROZEN;
    raw_paused = 1'b1;
    untracked_mode = 1'b0;
    drops_pending = 1'b1;
    fifo_level = 6'd63;
    inflight_count = 8'd255;
    sticky_set = 8'h40;
    cap_valid_set = 1'b1;
    ts_step_set = 1'b1;
    idle(1);
    sticky_set = '0;
    cap_valid_set = 1'b0;
    ts_step_set = 1'b0;
    idle(1);
    read_expect(`APRON_REG_STATUS, 32'h00FF_3F7F, `APRON_RESP_OKAY,
                "STATUS fields 2, RAW_PAUSED without UNTRACKED, TS_STEP");
    // Each live bit on its own field: UNTRACKED in [7], RAW_PAUSED in [2].
    raw_paused = 1'b0;
    untracked_mode = 1'b1;
    idle(1);
    read_expect(`APRON_REG_STATUS, 32'h00FF_3FFB, `APRON_RESP_OKAY, "STATUS UNTRACKED alone");
    untracked_mode = 1'b0;
    cap_instr = 32'hDEAD_BEEF;
    cap_class = 8'hD5;
    cap_underrun = 1'b1;
    class_counts[3*32+:32] = 32'h1234_5678;
    class_counts[7*32+:32] = 32'h8765_4321;
    sticky_set = 8'hAA;
    sticky_underrun_set = 1'b1;
    irq_set = 4'b1101;
    idle(1);
    {sticky_set, sticky_underrun_set, irq_set} = '0;
    idle(1);
    read_expect(`APRON_REG_CAP_INSTR, 32'hDEAD_BEEF, `APRON_RESP_OKAY, "CAP_INSTR");
    read_expect(`APRON_REG_CAP_CLASS, 32'h0000_01D5, `APRON_RESP_OKAY, "CAP_CLASS with LOST_WB");
    read_expect(`APRON_REG_CLASS_COUNT0 + 12'h00C, 32'h1234_5678, `APRON_RESP_OKAY, "CLASS_COUNT3");
    read_expect(12'h07C, 32'h8765_4321, `APRON_RESP_OKAY, "CLASS_COUNT7 at 0x07C");
    // OVERRUN (0x40) is still set from the STATUS fields above.
    read_expect(`APRON_REG_STICKY, 32'h0000_01EA, `APRON_RESP_OKAY, "STICKY with LOST_WB");
    read_expect(`APRON_REG_IRQ_STATUS, 32'h0000_000D, `APRON_RESP_OKAY, "IRQ_STATUS with TRIG_IN");
  endtask

  task automatic test_orders_and_backpressure();
    logic [1:0] resp;
    // Every order, with short and long delays, on a RW register; read back each time.
    for (int order = 0; order < 4; order++) begin
      for (int k = 0; k < 12; k++) begin
        logic [3:0] value;
        max_delay = (k < 6) ? 1 : 6;
        value = 4'(rnd32());
        axi_write(`APRON_REG_IRQ_ENABLE, {28'(rnd32()), value}, 4'b0001, order, resp);
        if (resp !== `APRON_RESP_OKAY)
          $fatal(1, "cycle %0d: IRQ_ENABLE write not OKAY", cycle_index);
        read_expect(`APRON_REG_IRQ_ENABLE, {28'd0, value}, `APRON_RESP_OKAY, "IRQ_ENABLE back");
      end
    end
    max_delay = 3;
    // addr[1:0] is ignored, for reads and writes.
    write_expect(`APRON_REG_IRQ_ENABLE | 12'h3, 32'h0000_0006, 4'b0001, `APRON_RESP_OKAY,
                 "unaligned write");
    read_expect(`APRON_REG_IRQ_ENABLE | 12'h2, 32'h0000_0006, `APRON_RESP_OKAY, "unaligned read");
    read_expect(`APRON_REG_ID | 12'h1, `APRON_ID_VALUE, `APRON_RESP_OKAY, "unaligned ID");
  endtask

  // Writes posted without taking B: the second address and data are held while the first
  // response waits and are performed only once B is taken; a third address waits with
  // AWVALID high and must not replace the held one.
  task automatic test_held_while_b_waits();
    logic [1:0] resp;
    send_aw(`APRON_REG_IRQ_ENABLE, 0);
    send_w(32'h1, 4'hF, 0);
    idle(1);
    if (s_axil_bvalid !== 1'b1) $fatal(1, "cycle %0d: first write not answered", cycle_index);
    send_aw(`APRON_REG_IRQ_ENABLE, 0);
    send_w(32'h2, 4'hF, 0);
    idle(4);
    if (irq_enable !== 4'd1)
      $fatal(1, "cycle %0d: second write performed while B waits", cycle_index);
    if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0)
      $fatal(1, "cycle %0d: holding registers full but ready high", cycle_index);
    fork
      send_aw(`APRON_REG_STICKY, 0);
      begin
        idle(3);
        take_b(0, resp);
        take_b(0, resp);
        if (irq_enable !== 4'd2) $fatal(1, "cycle %0d: second write lost", cycle_index);
      end
    join
    send_w(32'h0, 4'hF, 0);
    take_b(0, resp);
    if (irq_enable !== 4'd2 || resp !== `APRON_RESP_OKAY)
      $fatal(1, "cycle %0d: third write went to the wrong register", cycle_index);
  endtask

  // Posted writes: AW, W and B each run on their own, so the address and data channels run
  // ahead of the responses and wait with VALID high while the holding registers are full.
  task automatic posted_writes(input integer count);
    logic [11:0] addrs[32];
    logic [31:0] datas[32];
    logic [ 3:0] strbs[32];
    logic [ 1:0] resp;
    for (int n = 0; n < count; n++) begin
      addrs[n] = random_addr();
      datas[n] = rnd32();
      strbs[n] = chance(70) ? 4'hF : 4'(rnd32());
      if ({addrs[n][11:2], 2'b00} == `APRON_REG_CTRL && chance(50)) datas[n][0] = 1'b1;
    end
    fork
      for (int n = 0; n < count; n++) send_aw(addrs[n], pick_delay());
      for (int n = 0; n < count; n++) send_w(datas[n], strbs[n], pick_delay());
      for (int n = 0; n < count; n++) take_b(pick_delay(), resp);
    join
  endtask

  task automatic test_wstrb();
    // Disable, then MODE byte by byte.
    write_expect(`APRON_REG_CTRL, 32'h0, 4'b0001, `APRON_RESP_OKAY, "disable");
    write_expect(`APRON_REG_MODE, 32'hFFFF_FFFF, 4'b0000, `APRON_RESP_OKAY, "MODE no strobe");
    read_expect(`APRON_REG_MODE, 32'h0000_02FF, `APRON_RESP_OKAY, "MODE unchanged by no strobe");
    write_expect(`APRON_REG_MODE, 32'hFFFF_FFFF, 4'b0100, `APRON_RESP_OKAY, "MODE byte 2");
    read_expect(`APRON_REG_MODE, 32'h00FF_02FF, `APRON_RESP_OKAY, "MODE byte 2");
    write_expect(`APRON_REG_MODE, 32'h0000_0000, 4'b0001, `APRON_RESP_OKAY, "MODE byte 0");
    read_expect(`APRON_REG_MODE, 32'h00FF_0200, `APRON_RESP_OKAY, "MODE byte 0");
    write_expect(`APRON_REG_MODE, 32'hA5FF_F0FF, 4'b1010, `APRON_RESP_OKAY, "MODE bytes 1 and 3");
    read_expect(`APRON_REG_MODE, 32'hA5FF_F000 & ModeMask, `APRON_RESP_OKAY, "MODE bytes 1, 3");
    write_expect(`APRON_REG_MODE, 32'hFFFF_FFFF, 4'b1111, `APRON_RESP_OKAY, "MODE all ones");
    read_expect(`APRON_REG_MODE, ModeMask, `APRON_RESP_OKAY, "MODE all bits writable");
    if (mode_trig_in_en !== 1'b1 || mode_class_en !== 8'hFF)
      $fatal(1, "cycle %0d: MODE[11] or MODE[7] not on the outputs", cycle_index);
    // CTRL: only byte 0 holds fields.
    write_expect(`APRON_REG_CTRL, 32'hFFFF_FF01, 4'b1110, `APRON_RESP_OKAY, "CTRL high bytes");
    read_expect(`APRON_REG_CTRL, 32'h0, `APRON_RESP_OKAY, "CTRL unchanged by bytes 1-3");
    write_expect(`APRON_REG_CTRL, 32'h0000_0007, 4'b0000, `APRON_RESP_OKAY, "CTRL no strobe");
    read_expect(`APRON_REG_CTRL, 32'h0, `APRON_RESP_OKAY, "CTRL unchanged by no strobe");
    // IRQ_ENABLE byte 0 only.
    write_expect(`APRON_REG_IRQ_ENABLE, 32'hFFFF_FF00, 4'b1110, `APRON_RESP_OKAY,
                 "IRQ_ENABLE high");
    write_expect(`APRON_REG_IRQ_ENABLE, 32'h0000_00FF, 4'b0001, `APRON_RESP_OKAY, "IRQ_ENABLE all");
    read_expect(`APRON_REG_IRQ_ENABLE, 32'hF, `APRON_RESP_OKAY, "IRQ_ENABLE reserved bits");
    // STICKY: classes in byte 0, UNDERRUN in byte 1.
    sticky_set = 8'hFF;
    sticky_underrun_set = 1'b1;
    idle(1);
    {sticky_set, sticky_underrun_set} = '0;
    write_expect(`APRON_REG_STICKY, 32'h0000_01FF, 4'b0010, `APRON_RESP_OKAY, "STICKY byte 1");
    read_expect(`APRON_REG_STICKY, 32'h0000_00FF, `APRON_RESP_OKAY, "STICKY UNDERRUN cleared");
    write_expect(`APRON_REG_STICKY, 32'h0000_0185, 4'b0001, `APRON_RESP_OKAY, "STICKY byte 0");
    read_expect(`APRON_REG_STICKY, 32'h0000_007A, `APRON_RESP_OKAY,
                "STICKY classes 0, 2, 7 cleared");
    write_expect(`APRON_REG_STICKY, 32'hFFFF_FFFF, 4'b0000, `APRON_RESP_OKAY, "STICKY no strobe");
    read_expect(`APRON_REG_STICKY, 32'h0000_007A, `APRON_RESP_OKAY, "STICKY unchanged");
    write_expect(`APRON_REG_STICKY, 32'h0000_0000, 4'b1111, `APRON_RESP_OKAY, "STICKY zeros");
    read_expect(`APRON_REG_STICKY, 32'h0000_007A, `APRON_RESP_OKAY, "STICKY write 0 keeps");
    write_expect(`APRON_REG_STICKY, 32'hFFFF_FFFF, 4'b1111, `APRON_RESP_OKAY, "STICKY ones");
    read_expect(`APRON_REG_STICKY, 32'h0, `APRON_RESP_OKAY, "STICKY cleared");
    // IRQ_STATUS W1C.
    irq_set = 4'b1111;
    idle(1);
    irq_set = '0;
    write_expect(`APRON_REG_IRQ_STATUS, 32'h0000_0002, 4'b0001, `APRON_RESP_OKAY, "IRQ_STATUS W1C");
    read_expect(`APRON_REG_IRQ_STATUS, 32'hD, `APRON_RESP_OKAY, "IRQ_STATUS OVERFLOW cleared");
    write_expect(`APRON_REG_IRQ_STATUS, 32'h0000_000F, 4'b1110, `APRON_RESP_OKAY,
                 "IRQ_STATUS no byte 0");
    read_expect(`APRON_REG_IRQ_STATUS, 32'hD, `APRON_RESP_OKAY, "IRQ_STATUS unchanged");
    write_expect(`APRON_REG_IRQ_STATUS, 32'h0000_0008, 4'b0001, `APRON_RESP_OKAY,
                 "IRQ_STATUS TRIG_IN");
    read_expect(`APRON_REG_IRQ_STATUS, 32'h5, `APRON_RESP_OKAY, "IRQ_STATUS TRIG_IN cleared");
    write_expect(`APRON_REG_IRQ_STATUS, 32'h0000_000F, 4'b0001, `APRON_RESP_OKAY, "IRQ_STATUS all");
    read_expect(`APRON_REG_IRQ_STATUS, 32'h0, `APRON_RESP_OKAY, "IRQ_STATUS cleared");
    // W1P bits read 0 (CLEAR_CAPTURE, CLEAR_COUNTERS, CLEAR_TS_STEP).
    write_expect(`APRON_REG_CTRL, 32'h0000_000E, 4'b0001, `APRON_RESP_OKAY, "CTRL W1P");
    read_expect(`APRON_REG_CTRL, 32'h0, `APRON_RESP_OKAY, "CTRL W1P bits read 0");
    write_expect(`APRON_REG_CTRL, 32'h0000_0001, 4'b0001, `APRON_RESP_OKAY, "enable");
  endtask

  task automatic test_mode_lock();
    logic [31:0] mode_before;
    read_value(`APRON_REG_MODE, mode_before);
    write_expect(`APRON_REG_MODE, 32'h1234_507F, 4'b1111, `APRON_RESP_SLVERR, "MODE while enabled");
    read_expect(`APRON_REG_MODE, mode_before, `APRON_RESP_OKAY, "MODE unchanged while enabled");
    write_expect(`APRON_REG_MODE, 32'h0, 4'b0000, `APRON_RESP_SLVERR,
                 "MODE no strobe while enabled");
    write_expect(`APRON_REG_CTRL, 32'h0, 4'b0001, `APRON_RESP_OKAY, "disable");
    write_expect(`APRON_REG_MODE, 32'h1234_507F, 4'b1111, `APRON_RESP_OKAY, "MODE while disabled");
    read_expect(`APRON_REG_MODE, 32'h1234_507F & ModeMask, `APRON_RESP_OKAY, "MODE written");
    if (mode_post_count !== 16'h1234 || mode_packet_log2 !== 4'h5 || mode_freeze_en !== 1'b0 ||
        mode_viol_records !== 1'b0 || mode_trace_killed !== 1'b0 || mode_class_en !== 8'h7F ||
        mode_trig_in_en !== 1'b0)
      $fatal(1, "cycle %0d: MODE fields not on the outputs", cycle_index);
    write_expect(`APRON_REG_MODE, 32'h0000_0F80, 4'b0011, `APRON_RESP_OKAY, "MODE flags");
    if (mode_freeze_en !== 1'b1 || mode_viol_records !== 1'b1 || mode_trace_killed !== 1'b1 ||
        mode_trig_in_en !== 1'b1 || mode_class_en !== 8'h80)
      $fatal(1, "cycle %0d: MODE flags not on the outputs", cycle_index);
    write_expect(`APRON_REG_CTRL, 32'h1, 4'b0001, `APRON_RESP_OKAY, "enable");
    write_expect(`APRON_REG_MODE, 32'hFFFF_FFFF, 4'b1111, `APRON_RESP_SLVERR, "MODE locked again");
    read_expect(`APRON_REG_MODE, 32'h1234_0F80, `APRON_RESP_OKAY, "MODE kept");
  endtask

  // Every word of the 4 KiB window read; every unmapped and read-only word written.
  task automatic test_sweep();
    logic [31:0] before_mode;
    logic [31:0] data;
    logic [ 1:0] resp;
    before_mode = ref_mode;
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      addr = {10'(word), 2'(rnd32())};
      axi_read(addr, data, resp);
      if (!is_mapped(addr) && (resp !== `APRON_RESP_SLVERR || data !== 32'd0))
        $fatal(1, "cycle %0d: unmapped read of %h gave %h/%0d", cycle_index, addr, data, resp);
      if (is_mapped(addr) && resp !== `APRON_RESP_OKAY)
        $fatal(1, "cycle %0d: mapped read of %h gave response %0d", cycle_index, addr, resp);
      if (!is_writable(addr)) begin
        write_expect(addr, rnd32(), 4'(rnd32()), `APRON_RESP_SLVERR, "unmapped or read-only write");
      end
    end
    // No side effect: the register outputs and the snapshots (checked by the reference on
    // every later read) are unchanged; the high halves read what they held.
    if (ctrl_enable !== 1'b1 || ref_mode !== before_mode)
      $fatal(1, "cycle %0d: sweep changed CTRL or MODE", cycle_index);
    read_expect(`APRON_REG_MODE, before_mode, `APRON_RESP_OKAY, "MODE after the sweep");
  endtask

  logic [31:0] ignore_word;

  task automatic test_snapshots();
    cap_cycle = 64'hAAAA_BBBB_CCCC_DDDD;
    cap_pc = XLEN'(64'h9999_8888_7777_6666);
    do_reset();
    // Zero after reset, before any low read, whatever the live high half.
    read_expect(`APRON_REG_CAP_CYCLE_HI, 32'd0, `APRON_RESP_OKAY, "CAP_CYCLE_HI after reset");
    read_expect(`APRON_REG_CAP_PC_HI, 32'd0, `APRON_RESP_OKAY, "CAP_PC_HI after reset");
    read_expect(`APRON_REG_CAP_CYCLE_LO, 32'hCCCC_DDDD, `APRON_RESP_OKAY, "CAP_CYCLE_LO");
    cap_cycle = 64'h1111_2222_3333_4444;
    read_expect(`APRON_REG_CAP_CYCLE_HI, 32'hAAAA_BBBB, `APRON_RESP_OKAY, "CAP_CYCLE_HI snapshot");
    read_expect(`APRON_REG_CAP_CYCLE_HI, 32'hAAAA_BBBB, `APRON_RESP_OKAY, "CAP_CYCLE_HI again");
    read_expect(`APRON_REG_CAP_CYCLE_LO, 32'h3333_4444, `APRON_RESP_OKAY, "CAP_CYCLE_LO new");
    read_expect(`APRON_REG_CAP_CYCLE_HI, 32'h1111_2222, `APRON_RESP_OKAY, "CAP_CYCLE_HI new");
    read_expect(`APRON_REG_CAP_PC_LO, 32'h7777_6666, `APRON_RESP_OKAY, "CAP_PC_LO");
    cap_pc = XLEN'(64'h5555_4444_3333_2222);
    read_expect(`APRON_REG_CAP_PC_HI, (XLEN == 64) ? 32'h9999_8888 : 32'd0, `APRON_RESP_OKAY,
                "CAP_PC_HI snapshot");
    // The cycle counter: its high half moves between the two reads.
    cycle_base = 64'h0000_0005_0000_0000 - 64'(cycle_index);
    read_value(`APRON_REG_CYCLE_LO, ignore_word);
    cycle_base = 64'h0000_0009_0000_0000 - 64'(cycle_index);
    // Each register has its own snapshot: a low read of another does not disturb it.
    read_expect(`APRON_REG_CAP_CYCLE_LO, 32'h3333_4444, `APRON_RESP_OKAY, "CAP_CYCLE_LO between");
    read_expect(`APRON_REG_CYCLE_HI, 32'h0000_0005, `APRON_RESP_OKAY, "CYCLE_HI snapshot");
    read_expect(`APRON_REG_CAP_CYCLE_HI, 32'h1111_2222, `APRON_RESP_OKAY, "CAP_CYCLE_HI kept");
    read_value(`APRON_REG_CYCLE_LO, ignore_word);
    read_expect(`APRON_REG_CYCLE_HI, 32'h0000_0009, `APRON_RESP_OKAY, "CYCLE_HI new snapshot");
    // A write to a low half is an error and takes no snapshot.
    cycle_base = 64'h0000_000C_0000_0000 - 64'(cycle_index);
    write_expect(`APRON_REG_CYCLE_LO, 32'h0, 4'hF, `APRON_RESP_SLVERR, "CYCLE_LO write");
    read_expect(`APRON_REG_CYCLE_HI, 32'h0000_0009, `APRON_RESP_OKAY, "CYCLE_HI after a write");
    // An unmapped read takes none either.
    read_expect(12'h0A0, 32'h0, `APRON_RESP_SLVERR, "unmapped read");
    read_expect(`APRON_REG_CYCLE_HI, 32'h0000_0009, `APRON_RESP_OKAY, "CYCLE_HI after unmapped");
    // The 64-bit counters: low halves count; high halves are the (zero) snapshots. Their high
    // halves cannot be made to move: that takes 2^32 events.
    for (int n = 0; n < 37; n++) begin
      retire_inc = (n % 3) != 0;
      drop_inc   = (n % 5) == 0;
      record_inc = 1'b1;
      idle(1);
    end
    {retire_inc, drop_inc, record_inc} = 3'b000;
    read_expect(`APRON_REG_RETIRED_LO, 32'd24, `APRON_RESP_OKAY, "RETIRED_LO");
    read_expect(`APRON_REG_RETIRED_HI, 32'd0, `APRON_RESP_OKAY, "RETIRED_HI");
    read_expect(`APRON_REG_DROPPED_LO, 32'd8, `APRON_RESP_OKAY, "DROPPED_LO");
    read_expect(`APRON_REG_DROPPED_HI, 32'd0, `APRON_RESP_OKAY, "DROPPED_HI");
    read_expect(`APRON_REG_RECORDS_LO, 32'd37, `APRON_RESP_OKAY, "RECORDS_LO");
    read_expect(`APRON_REG_RECORDS_HI, 32'd0, `APRON_RESP_OKAY, "RECORDS_HI");
    // Reset clears the snapshots.
    do_reset();
    read_expect(`APRON_REG_CAP_CYCLE_HI, 32'd0, `APRON_RESP_OKAY, "CAP_CYCLE_HI after reset");
    read_expect(`APRON_REG_CYCLE_HI, 32'd0, `APRON_RESP_OKAY, "CYCLE_HI after reset");
  endtask

  // A write, and a read of read_addr whose AR handshake is the first cycle BVALID is high.
  task automatic write_then_read_at_b(input logic [11:0] write_addr, input logic [31:0] data,
                                      input logic [3:0] strb, input logic [11:0] read_addr,
                                      input logic [31:0] want_data, input string what);
    logic [ 1:0] resp;
    logic [31:0] got;
    fork
      axi_write(write_addr, data, strb, rnd32() % 4, resp);
      begin
        @(negedge clk);
        while (!s_axil_bvalid) @(negedge clk);
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = read_addr;
        @(posedge clk);
        if (!s_axil_arready) $fatal(1, "cycle %0d: ARREADY low with no read pending", cycle_index);
        @(negedge clk);
        s_axil_arvalid = 1'b0;
        s_axil_rready  = 1'b1;
        @(posedge clk);
        got = s_axil_rdata;
        if (!s_axil_rvalid) $fatal(1, "cycle %0d: no RVALID after AR", cycle_index);
        @(negedge clk);
        s_axil_rready = 1'b0;
      end
    join
    if (got !== want_data)
      $fatal(
          1,
          "cycle %0d (%s): read of %h in the first BVALID cycle expected %h got %h",
          cycle_index,
          what,
          read_addr,
          want_data,
          got
      );
  endtask

  task automatic test_write_effective_cycle();
    write_then_read_at_b(`APRON_REG_IRQ_ENABLE, 32'h5, 4'h1, `APRON_REG_IRQ_ENABLE, 32'h5,
                         "IRQ_ENABLE");
    write_then_read_at_b(`APRON_REG_IRQ_ENABLE, 32'h2, 4'h1, `APRON_REG_IRQ_ENABLE, 32'h2,
                         "IRQ_ENABLE");
    write_then_read_at_b(`APRON_REG_CTRL, 32'h0, 4'h1, `APRON_REG_CTRL, 32'h0, "CTRL disable");
    write_then_read_at_b(`APRON_REG_MODE, 32'h00FF_0155, 4'hF, `APRON_REG_MODE,
                         32'h00FF_0155 & ModeMask, "MODE");
    write_then_read_at_b(`APRON_REG_CTRL, 32'h1, 4'h1, `APRON_REG_CTRL, 32'h1, "CTRL enable");
    // A MODE write right after the enable is locked.
    write_then_read_at_b(`APRON_REG_MODE, 32'h0, 4'hF, `APRON_REG_MODE, 32'h00FF_0155 & ModeMask,
                         "MODE locked");
    // W1C and W1P through the strobes: cleared in the first BVALID cycle.
    irq_set = 4'b1111;
    sticky_set = 8'hFF;
    sticky_underrun_set = 1'b1;
    cap_valid_set = 1'b1;
    ts_step_set = 1'b1;
    idle(1);
    {irq_set, sticky_set, sticky_underrun_set, cap_valid_set, ts_step_set} = '0;
    write_then_read_at_b(`APRON_REG_IRQ_STATUS, 32'h3, 4'h1, `APRON_REG_IRQ_STATUS, 32'hC,
                         "IRQ_STATUS W1C");
    write_then_read_at_b(`APRON_REG_STICKY, 32'h0000_0141, 4'h3, `APRON_REG_STICKY, 32'h0000_00BE,
                         "STICKY W1C");
    write_then_read_at_b(`APRON_REG_CTRL, 32'h3, 4'h1, `APRON_REG_STATUS, status_word() & ~32'h20,
                         "CTRL.CLEAR_CAPTURE");
    write_then_read_at_b(`APRON_REG_CTRL, 32'h9, 4'h1, `APRON_REG_STATUS, status_word() & ~32'h40,
                         "CTRL.CLEAR_TS_STEP");
    retire_inc = 1'b1;
    record_inc = 1'b1;
    drop_inc   = 1'b1;
    idle(5);
    {retire_inc, drop_inc, record_inc} = 3'b000;
    write_then_read_at_b(`APRON_REG_CTRL, 32'h5, 4'h1, `APRON_REG_RETIRED_LO, 32'h0,
                         "CTRL.CLEAR_COUNTERS");
    read_expect(`APRON_REG_RECORDS_LO, 32'h0, `APRON_RESP_OKAY, "RECORDS cleared");
    read_expect(`APRON_REG_DROPPED_LO, 32'h0, `APRON_RESP_OKAY, "DROPPED cleared");
    // An event in the write cycle of CLEAR_COUNTERS is kept: the counter reads 1.
    retire_inc = 1'b1;
    idle(3);
    retire_inc = 1'b0;
    count_in_write_cycle = 1'b1;
    write_then_read_at_b(`APRON_REG_CTRL, 32'h5, 4'h1, `APRON_REG_RETIRED_LO, 32'h1,
                         "CLEAR_COUNTERS with a retire in its cycle");
    count_in_write_cycle = 1'b0;
    read_expect(`APRON_REG_RECORDS_LO, 32'h1, `APRON_RESP_OKAY, "RECORDS: clear with an event");
    read_expect(`APRON_REG_DROPPED_LO, 32'h1, `APRON_RESP_OKAY, "DROPPED: clear with an event");
  endtask

  // Reset in the middle of transactions: nothing half-done survives it.
  task automatic test_reset_mid_transaction();
    logic [1:0] resp;
    // AW held, no W.
    write_expect(`APRON_REG_IRQ_ENABLE, 32'h3, 4'h1, `APRON_RESP_OKAY, "set IRQ_ENABLE");
    send_aw(`APRON_REG_IRQ_ENABLE, 0);
    do_reset();
    send_w(32'h4, 4'h1, 0);
    idle(5);
    if (s_axil_bvalid !== 1'b0 || irq_enable !== 4'd0)
      $fatal(1, "cycle %0d: a write completed with the address from before reset", cycle_index);
    send_aw(`APRON_REG_IRQ_ENABLE, 1);
    take_b(0, resp);
    if (irq_enable !== 4'd4 || resp !== `APRON_RESP_OKAY)
      $fatal(1, "cycle %0d: write after reset not performed", cycle_index);
    // W held, no AW.
    send_w(32'h1, 4'h1, 0);
    do_reset();
    send_aw(`APRON_REG_IRQ_ENABLE, 0);
    idle(5);
    if (s_axil_bvalid !== 1'b0 || irq_enable !== 4'd0)
      $fatal(1, "cycle %0d: a write completed with data from before reset", cycle_index);
    send_w(32'h6, 4'h1, 2);
    take_b(0, resp);
    if (irq_enable !== 4'd6) $fatal(1, "cycle %0d: write after reset not performed", cycle_index);
    // Both held behind a waiting response, then reset: neither is performed.
    write_expect(`APRON_REG_CTRL, 32'h0, 4'h1, `APRON_RESP_OKAY, "disable");
    send_aw(`APRON_REG_IRQ_ENABLE, 0);
    send_w(32'h1, 4'h1, 0);
    send_aw(`APRON_REG_MODE, 0);
    send_w(32'h0000_0003, 4'hF, 0);
    idle(2);
    do_reset();
    idle(3);
    if (s_axil_bvalid !== 1'b0 || mode_class_en !== 8'hFF || ctrl_enable !== 1'b1)
      $fatal(1, "cycle %0d: state survived reset", cycle_index);
    // A read response waiting, then reset.
    fork
      begin
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = `APRON_REG_ID;
        @(posedge clk);
        @(negedge clk);
        s_axil_arvalid = 1'b0;
      end
    join
    idle(2);
    if (s_axil_rvalid !== 1'b1) $fatal(1, "cycle %0d: no read response", cycle_index);
    do_reset();
    if (s_axil_rvalid !== 1'b0 || s_axil_bvalid !== 1'b0)
      $fatal(1, "cycle %0d: a response survived reset", cycle_index);
    read_expect(`APRON_REG_ID, `APRON_ID_VALUE, `APRON_RESP_OKAY, "read after reset");
    // Reset in the middle of a random burst (checked cycle by cycle by the reference).
    fork
      begin
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = `APRON_REG_IRQ_ENABLE;
        s_axil_wvalid  = 1'b1;
        s_axil_wdata   = 32'h7;
        s_axil_wstrb   = 4'h1;
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = `APRON_REG_CTRL;
        idle(1);
        s_axil_bready = 1'b0;
        idle(1);
        do_reset();
      end
    join
    idle(2);
    read_expect(`APRON_REG_IRQ_ENABLE, 32'h0, `APRON_RESP_OKAY, "IRQ_ENABLE reset after burst");
  endtask

  // ------------------------------------------------------------------ random traffic
  function automatic logic [11:0] random_addr();
    integer pick;
    pick = rnd32() % 100;
    if (pick < 35) begin
      case (rnd32() % 5)
        0: return `APRON_REG_CTRL;
        1: return `APRON_REG_MODE;
        2: return `APRON_REG_IRQ_ENABLE;
        3: return `APRON_REG_IRQ_STATUS;
        default: return `APRON_REG_STICKY;
      endcase
    end
    if (pick < 80) return {3'd0, 7'(rnd32() % 40), 2'(rnd32())};  // 0x000 .. 0x09F
    return 12'(rnd32());
  endfunction

  task automatic random_writer(input integer count);
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [11:0] addr;
    for (int n = 0; n < count; n++) begin
      if (chance(5)) posted_writes(1 + rnd32() % 32);
      addr = random_addr();
      data = rnd32();
      // Keep the monitor enabled most of the time so that both MODE answers occur.
      if ({addr[11:2], 2'b00} == `APRON_REG_CTRL && chance(50)) data[0] = 1'b1;
      axi_write(addr, data, chance(70) ? 4'hF : 4'(rnd32()), rnd32() % 4, resp);
      if (chance(20)) idle(rnd32() % 4);
    end
  endtask

  task automatic random_reader(input integer count);
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int n = 0; n < count; n++) begin
      axi_read(random_addr(), data, resp);
      if (chance(20)) idle(rnd32() % 4);
    end
  endtask

  task automatic random_phase(input logic [63:0] seed, input integer count);
    rng_state = seed;
    status_random = 1'b1;
    counters_random = 1'b1;
    max_delay = 1 + rnd32() % 4;
    fork
      random_writer(count);
      random_reader(count);
    join
    status_random = 1'b0;
    counters_random = 1'b0;
    {retire_inc, drop_inc, record_inc} = 3'b000;
    {sticky_set, sticky_underrun_set, irq_set, cap_valid_set, ts_step_set} = '0;
    idle(2);
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    do_reset();
    test_reset_values();
    test_status_fields();
    test_orders_and_backpressure();
    test_held_while_b_waits();
    test_wstrb();
    test_mode_lock();
    test_write_effective_cycle();
    test_snapshots();
    test_sweep();
    test_reset_mid_transaction();
    random_phase(64'h1234_5678_9ABC_DEF0, 3000);
    random_phase(64'h0FED_CBA9_8765_4321, 3000);
    random_phase(64'hA5A5_5A5A_C3C3_3C3C, 3000);
    $display("axil_regs XLEN=%0d: %0d writes (%0d SLVERR), %0d reads", XLEN, write_count,
             error_count, read_count);
    $display("TEST PASSED");
    $finish;
  end
endmodule
