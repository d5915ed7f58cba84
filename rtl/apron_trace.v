// apron-trace top level: retirement-trace and pipeline-hazard monitor for an in-order RISC-V core.
// Ports, parameter legality and wiring only; behaviour is in the units (doc/spec.rst).
`include "apron_defs.vh"

module apron_trace #(
    parameter integer XLEN         = 32,
    parameter integer NREGS        = 32,
    parameter integer SB_SIZE      = 2,
    parameter integer EPOCH_W      = 1,
    parameter integer BYPASS       = 0,
    parameter integer REDIRECT_LAT = 1,
    parameter integer TDATA_WIDTH  = 128,
    parameter integer FIFO_DEPTH   = 16,
    parameter integer EXT_TIMEBASE = 0,
    parameter integer SB_SPARE     = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // Core tap
    input  wire                   tap_fetch_valid,
    input  wire [       XLEN-1:0] tap_fetch_pc,
    input  wire [    EPOCH_W-1:0] tap_fetch_epoch,
    input  wire                   tap_decode_fire,
    input  wire [       XLEN-1:0] tap_decode_pc,
    input  wire [           31:0] tap_decode_instr,
    input  wire [    EPOCH_W-1:0] tap_decode_epoch,
    input  wire                   tap_exec_fire,
    input  wire                   tap_exec_kill,
    input  wire                   tap_exec_redirect,
    input  wire [       XLEN-1:0] tap_exec_target,
    input  wire                   tap_wb_en,
    input  wire [            4:0] tap_wb_rd,
    input  wire [       XLEN-1:0] tap_wb_data,
    input  wire                   tap_dmem_valid,
    input  wire                   tap_dmem_write,
    input  wire                   tap_pipe_empty,
    // Shared time (EXT_TIMEBASE = 1) and cross-trigger
    input  wire [           63:0] ts_value,
    input  wire                   trig_in,
    // AXI4-Lite slave
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [           11:0] s_axil_awaddr,
    input  wire [            2:0] s_axil_awprot,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    input  wire [           31:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    output wire [            1:0] s_axil_bresp,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    input  wire [           11:0] s_axil_araddr,
    input  wire [            2:0] s_axil_arprot,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire [           31:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    // AXI4-Stream master
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire [TDATA_WIDTH-1:0] m_axis_tdata,
    output wire                   m_axis_tlast,
    // Violation outputs
    output wire [            7:0] violation_pulse,
    output wire                   irq,
    output wire                   trigger
);

  // Elaboration fails on an illegal combination: the module below does not exist.
  localparam LEGAL = ((XLEN == 32) || (XLEN == 64))
                  && ((NREGS == 32) || (NREGS == 16))
                  && (SB_SIZE >= 1) && (SB_SIZE <= 8)
                  && (SB_SPARE >= 0) && (SB_SPARE <= 8)
                  && (EPOCH_W >= 1) && (EPOCH_W <= 4)
                  && (BYPASS >= 0) && (BYPASS <= 2)
                  && (REDIRECT_LAT >= 1) && (REDIRECT_LAT <= 3)
                  && ((TDATA_WIDTH == 128) || (TDATA_WIDTH == 256))
                  && !((XLEN == 64) && (TDATA_WIDTH != 256))
                  && (FIFO_DEPTH >= 4) && (FIFO_DEPTH <= 32)
                  && ((EXT_TIMEBASE == 0) || (EXT_TIMEBASE == 1));

  generate
    if (!LEGAL) begin : g_illegal
      apron_illegal_parameter_combination u_illegal ();
    end
  endgenerate

  // The parameter word of PARAM and the start record; bits not named are zero.
  localparam [31:0] PARAM_XLEN64 = (XLEN == 64) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_NREGS16 = (NREGS == 16) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_TDATA256 = (TDATA_WIDTH == 256) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_EXT_TB = (EXT_TIMEBASE == 1) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_SB_SIZE = SB_SIZE;
  localparam [31:0] PARAM_EPOCH_W = EPOCH_W;
  localparam [31:0] PARAM_BYPASS = BYPASS;
  localparam [31:0] PARAM_LAT = REDIRECT_LAT;
  localparam [31:0] PARAM_DEPTH = FIFO_DEPTH;
  localparam [31:0] PARAM_SB_SPARE = SB_SPARE;
  localparam [31:0] PARAM_WORD = (PARAM_XLEN64 << `APRON_PARAM_XLEN64)
                               | (PARAM_NREGS16 << `APRON_PARAM_NREGS16)
                               | (PARAM_SB_SIZE << `APRON_PARAM_SB_SIZE_LSB)
                               | (PARAM_EPOCH_W << `APRON_PARAM_EPOCH_W_LSB)
                               | (PARAM_BYPASS << `APRON_PARAM_BYPASS_LSB)
                               | (PARAM_LAT << `APRON_PARAM_LAT_LSB)
                               | (PARAM_TDATA256 << `APRON_PARAM_TDATA256)
                               | (PARAM_DEPTH << `APRON_PARAM_DEPTH_LSB)
                               | (PARAM_EXT_TB << `APRON_PARAM_EXT_TIMEBASE)
                               | (PARAM_SB_SPARE << `APRON_PARAM_SB_SPARE_LSB);

  // ---------------------------------------------------------------- capture stage
  wire               cap_fetch_valid;
  wire [   XLEN-1:0] cap_fetch_pc;
  wire [EPOCH_W-1:0] cap_fetch_epoch;
  wire               cap_decode_fire;
  wire [   XLEN-1:0] cap_decode_pc;
  wire [       31:0] cap_decode_instr;
  wire [EPOCH_W-1:0] cap_decode_epoch;
  wire               cap_exec_fire;
  wire               cap_exec_kill;
  wire               cap_exec_redirect;
  wire [   XLEN-1:0] cap_exec_target;
  wire               cap_wb_en;
  wire [        4:0] cap_wb_rd;
  wire [   XLEN-1:0] cap_wb_data;
  wire               cap_dmem_valid;
  wire               cap_dmem_write;
  wire               cap_pipe_empty;
  wire               cap_trig_in;

  apron_tap_capture #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W)
  ) u_tap_capture (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (tap_fetch_valid),
      .tap_fetch_pc     (tap_fetch_pc),
      .tap_fetch_epoch  (tap_fetch_epoch),
      .tap_decode_fire  (tap_decode_fire),
      .tap_decode_pc    (tap_decode_pc),
      .tap_decode_instr (tap_decode_instr),
      .tap_decode_epoch (tap_decode_epoch),
      .tap_exec_fire    (tap_exec_fire),
      .tap_exec_kill    (tap_exec_kill),
      .tap_exec_redirect(tap_exec_redirect),
      .tap_exec_target  (tap_exec_target),
      .tap_wb_en        (tap_wb_en),
      .tap_wb_rd        (tap_wb_rd),
      .tap_wb_data      (tap_wb_data),
      .tap_dmem_valid   (tap_dmem_valid),
      .tap_dmem_write   (tap_dmem_write),
      .tap_pipe_empty   (tap_pipe_empty),
      .trig_in          (trig_in),
      .cap_fetch_valid  (cap_fetch_valid),
      .cap_fetch_pc     (cap_fetch_pc),
      .cap_fetch_epoch  (cap_fetch_epoch),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_pc    (cap_decode_pc),
      .cap_decode_instr (cap_decode_instr),
      .cap_decode_epoch (cap_decode_epoch),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .cap_exec_target  (cap_exec_target),
      .cap_wb_en        (cap_wb_en),
      .cap_wb_rd        (cap_wb_rd),
      .cap_wb_data      (cap_wb_data),
      .cap_dmem_valid   (cap_dmem_valid),
      .cap_dmem_write   (cap_dmem_write),
      .cap_pipe_empty   (cap_pipe_empty),
      .cap_trig_in      (cap_trig_in)
  );

  // ---------------------------------------------------------------- registers
  wire                          ctrl_enable;
  wire                          ctrl_clear_capture;
  wire                          ctrl_clear_counters;
  wire                          ctrl_clear_ts_step;
  wire [`APRON_NUM_CLASSES-1:0] mode_class_en;
  wire                          mode_trace_killed;
  wire                          mode_viol_records;
  wire                          mode_freeze_en;
  wire                          mode_trig_in_en;
  wire [                   3:0] mode_packet_log2;
  wire [                  15:0] mode_post_count;
  wire [      `APRON_IRQ_W-1:0] irq_enable;
  wire [      `APRON_IRQ_W-1:0] irq_clear;
  wire [`APRON_NUM_CLASSES-1:0] sticky_clear;
  wire                          sticky_underrun_clear;

  // ---------------------------------------------------------------- arming
  wire [                   1:0] arm_state;
  // Checking-active (ARMED, FROZEN, the arming cycle) drives every checker; tracing-active
  // (ARMED, the arming cycle) drives the packer, whose port keeps its name.
  wire                          check_active;
  wire                          trace_active;
  wire                          arm_start;
  wire                          session_end;
  wire                          end_is_freeze;
  wire                          frozen_event;
  wire                          trace_start_ok;
  wire                          freeze_trigger;

  apron_arm_ctrl u_arm_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .mode_freeze_en (mode_freeze_en),
      .mode_post_count(mode_post_count),
      .cap_pipe_empty (cap_pipe_empty),
      .trace_start_ok (trace_start_ok),
      .freeze_trigger (freeze_trigger),
      .arm_state      (arm_state),
      .check_active   (check_active),
      .trace_active   (trace_active),
      .arm_start      (arm_start),
      .session_end    (session_end),
      .end_is_freeze  (end_is_freeze),
      .frozen_event   (frozen_event)
  );

  // ---------------------------------------------------------------- decode
  wire                     dec_known;
  wire [`APRON_KIND_W-1:0] dec_kind;
  wire [              4:0] dec_rs1;
  wire                     dec_rs1_used;
  wire [              4:0] dec_rs2;
  wire                     dec_rs2_used;
  wire [              4:0] dec_rd;
  wire                     dec_rd_used;
  wire [             20:0] dec_offset;

  apron_rv_decode #(
      .XLEN (XLEN),
      .NREGS(NREGS)
  ) u_decode_issue (
      .instr       (cap_decode_instr),
      .dec_known   (dec_known),
      .dec_kind    (dec_kind),
      .dec_rs1     (dec_rs1),
      .dec_rs1_used(dec_rs1_used),
      .dec_rs2     (dec_rs2),
      .dec_rs2_used(dec_rs2_used),
      .dec_rd      (dec_rd),
      .dec_rd_used (dec_rd_used),
      .dec_offset  (dec_offset)
  );

  // ---------------------------------------------------------------- scoreboard
  wire                         comp_valid;
  wire                         comp_tracked;
  wire [             XLEN-1:0] comp_pc;
  wire [                 31:0] comp_instr;
  wire [    `APRON_KIND_W-1:0] comp_kind;
  wire [                  4:0] comp_dst;
  wire                         comp_dst_valid;
  wire                         comp_wrong;
  wire                         comp_unmarked;
  wire                         comp_right;
  wire [             XLEN-1:0] comp_static_target;
  wire                         comp_offset_is_4;
  wire                         old_valid;
  wire [             XLEN-1:0] old_pc;
  wire [                 31:0] old_instr;
  wire                         old_wrong;
  wire                         rp_redirect;
  wire                         raw_flag;
  wire                         overrun_flag;
  wire                         underrun_flag;
  wire                         raw_paused;
  wire                         untracked_mode;
  wire [`APRON_INFLIGHT_W-1:0] inflight_count;
  wire [          EPOCH_W-1:0] mon_epoch;
  wire                         path_resync;
  // Every issue is judged against mon_epoch, which is defined in every issue cycle; the
  // valid bit is left for observation by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         mon_epoch_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  apron_scoreboard #(
      .XLEN    (XLEN),
      .SB_SIZE (SB_SIZE),
      .SB_SPARE(SB_SPARE),
      .BYPASS  (BYPASS),
      .EPOCH_W (EPOCH_W)
  ) u_scoreboard (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_active      (check_active),
      .cap_decode_fire   (cap_decode_fire),
      .cap_decode_pc     (cap_decode_pc),
      .cap_decode_instr  (cap_decode_instr),
      .cap_decode_epoch  (cap_decode_epoch),
      .dec_known         (dec_known),
      .dec_kind          (dec_kind),
      .dec_rs1           (dec_rs1),
      .dec_rs1_used      (dec_rs1_used),
      .dec_rs2           (dec_rs2),
      .dec_rs2_used      (dec_rs2_used),
      .dec_rd            (dec_rd),
      .dec_rd_used       (dec_rd_used),
      .dec_offset        (dec_offset),
      .cap_exec_fire     (cap_exec_fire),
      .cap_exec_kill     (cap_exec_kill),
      .cap_exec_redirect (cap_exec_redirect),
      .mon_epoch         (mon_epoch),
      .path_resync       (path_resync),
      .comp_valid        (comp_valid),
      .comp_tracked      (comp_tracked),
      .comp_pc           (comp_pc),
      .comp_instr        (comp_instr),
      .comp_kind         (comp_kind),
      .comp_dst          (comp_dst),
      .comp_dst_valid    (comp_dst_valid),
      .comp_wrong        (comp_wrong),
      .comp_unmarked     (comp_unmarked),
      .comp_right        (comp_right),
      .comp_static_target(comp_static_target),
      .comp_offset_is_4  (comp_offset_is_4),
      .old_valid         (old_valid),
      .old_pc            (old_pc),
      .old_instr         (old_instr),
      .old_wrong         (old_wrong),
      .rp_redirect       (rp_redirect),
      .raw_flag          (raw_flag),
      .overrun_flag      (overrun_flag),
      .underrun_flag     (underrun_flag),
      .raw_paused        (raw_paused),
      .untracked_mode    (untracked_mode),
      .inflight_count    (inflight_count)
  );

  // ---------------------------------------------------------------- retire
  // The retire unit makes the one register-write test and the reported identity of the
  // completing instruction (ev_pc, ev_instr) for every other unit.
  wire            reg_write;
  wire            orphan_flag;
  wire            lost_wb_flag;
  wire            ev_valid;
  wire            ev_killed;
  wire [XLEN-1:0] ev_pc;
  wire [    31:0] ev_instr;
  wire            ev_wb;
  wire [XLEN-1:0] ev_wb_data;
  wire            ev_redirect;
  wire            ev_untracked;
  wire            retire_inc;
  wire [XLEN-1:0] expected_pc;

  apron_retire #(
      .XLEN(XLEN)
  ) u_retire (
      .check_active     (check_active),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .cap_wb_en        (cap_wb_en),
      .cap_wb_rd        (cap_wb_rd),
      .cap_wb_data      (cap_wb_data),
      .comp_valid       (comp_valid),
      .comp_tracked     (comp_tracked),
      .comp_right       (comp_right),
      .comp_pc          (comp_pc),
      .comp_instr       (comp_instr),
      .comp_dst         (comp_dst),
      .comp_dst_valid   (comp_dst_valid),
      .comp_kind        (comp_kind),
      .expected_pc      (expected_pc),
      .reg_write        (reg_write),
      .orphan_flag      (orphan_flag),
      .lost_wb_flag     (lost_wb_flag),
      .ev_valid         (ev_valid),
      .ev_killed        (ev_killed),
      .ev_pc            (ev_pc),
      .ev_instr         (ev_instr),
      .ev_wb            (ev_wb),
      .ev_wb_data       (ev_wb_data),
      .ev_redirect      (ev_redirect),
      .ev_untracked     (ev_untracked),
      .retire_inc       (retire_inc)
  );

  // ---------------------------------------------------------------- epoch check
  wire stale_reg_flag;
  wire stale_mem_flag;

  apron_epoch_check #(
      .EPOCH_W(EPOCH_W)
  ) u_epoch_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (check_active),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_epoch (cap_decode_epoch),
      .rp_redirect      (rp_redirect),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .comp_tracked     (comp_tracked),
      .comp_wrong       (comp_wrong),
      .comp_unmarked    (comp_unmarked),
      .reg_write        (reg_write),
      .cap_dmem_valid   (cap_dmem_valid),
      .cap_dmem_write   (cap_dmem_write),
      .old_valid        (old_valid),
      .old_wrong        (old_wrong),
      .cap_fetch_valid  (cap_fetch_valid),
      .cap_fetch_epoch  (cap_fetch_epoch),
      .mon_epoch        (mon_epoch),
      .mon_epoch_valid  (mon_epoch_valid),
      .path_resync      (path_resync),
      .stale_reg_flag   (stale_reg_flag),
      .stale_mem_flag   (stale_mem_flag)
  );

  // ---------------------------------------------------------------- redirect check
  wire            redirect_miss_flag;
  wire [XLEN-1:0] miss_pc;
  wire [    31:0] miss_instr;
  wire            pcseq_flag;
  // The expected PC reads zero until set, which is what offenders and untracked records
  // need; the valid bit is left for observation by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            expected_pc_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  apron_redirect_check #(
      .XLEN        (XLEN),
      .EPOCH_W     (EPOCH_W),
      .REDIRECT_LAT(REDIRECT_LAT)
  ) u_redirect_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_active      (check_active),
      .cap_fetch_valid   (cap_fetch_valid),
      .cap_fetch_pc      (cap_fetch_pc),
      .cap_fetch_epoch   (cap_fetch_epoch),
      .mon_epoch         (mon_epoch),
      .rp_redirect       (rp_redirect),
      .cap_exec_fire     (cap_exec_fire),
      .cap_exec_kill     (cap_exec_kill),
      .cap_exec_redirect (cap_exec_redirect),
      .cap_exec_target   (cap_exec_target),
      .comp_valid        (comp_valid),
      .comp_tracked      (comp_tracked),
      .comp_wrong        (comp_wrong),
      .comp_right        (comp_right),
      .comp_pc           (comp_pc),
      .comp_kind         (comp_kind),
      .comp_static_target(comp_static_target),
      .comp_offset_is_4  (comp_offset_is_4),
      .ev_pc             (ev_pc),
      .ev_instr          (ev_instr),
      .redirect_miss_flag(redirect_miss_flag),
      .miss_pc           (miss_pc),
      .miss_instr        (miss_instr),
      .pcseq_flag        (pcseq_flag),
      .expected_pc       (expected_pc),
      .expected_pc_valid (expected_pc_valid)
  );

  // ---------------------------------------------------------------- timebase
  wire [63:0] cycle_count;
  wire [63:0] elapsed;
  wire        delta_sat;
  wire        start_write;
  wire        pack_write;
  wire        ts_step_err;

  apron_timebase #(
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .ts_value     (ts_value),
      .ts_step_clear(ctrl_clear_ts_step),
      .start_write  (start_write),
      .pack_write   (pack_write),
      .cycle_count  (cycle_count),
      .elapsed      (elapsed),
      .delta_sat    (delta_sat),
      .ts_step_err  (ts_step_err)
  );

  // ---------------------------------------------------------------- violation capture
  wire [   `APRON_NUM_CLASSES-1:0] cycle_class;
  wire                             cycle_underrun;
  wire [                 XLEN-1:0] cycle_pc;
  wire [                     31:0] cycle_instr;
  wire                             cap_valid;
  wire [                     63:0] cap_cycle;
  wire [                 XLEN-1:0] cap_pc;
  wire [                     31:0] cap_instr;
  wire [   `APRON_NUM_CLASSES-1:0] cap_class;
  wire                             cap_underrun;
  wire [   `APRON_NUM_CLASSES-1:0] sticky_classes;
  wire                             sticky_underrun;
  wire [`APRON_NUM_CLASSES*32-1:0] class_counts;
  wire [         `APRON_IRQ_W-1:0] irq_status;
  wire                             drop_event;

  apron_viol_capture #(
      .XLEN(XLEN)
  ) u_viol_capture (
      .clk                  (clk),
      .rst_n                (rst_n),
      .check_active         (check_active),
      .raw_flag             (raw_flag),
      .stale_reg_flag       (stale_reg_flag),
      .stale_mem_flag       (stale_mem_flag),
      .redirect_miss_flag   (redirect_miss_flag),
      .pcseq_flag           (pcseq_flag),
      .orphan_flag          (orphan_flag),
      .overrun_flag         (overrun_flag),
      .lost_wb_flag         (lost_wb_flag),
      .underrun_flag        (underrun_flag),
      .issue_pc             (cap_decode_pc),
      .issue_instr          (cap_decode_instr),
      .ev_pc                (ev_pc),
      .ev_instr             (ev_instr),
      .old_pc               (old_pc),
      .old_instr            (old_instr),
      .miss_pc              (miss_pc),
      .miss_instr           (miss_instr),
      .cycle_count          (cycle_count),
      .mode_class_en        (mode_class_en),
      .mode_trig_in_en      (mode_trig_in_en),
      .cap_trig_in          (cap_trig_in),
      .ctrl_clear_capture   (ctrl_clear_capture),
      .ctrl_clear_counters  (ctrl_clear_counters),
      .sticky_clear         (sticky_clear),
      .sticky_underrun_clear(sticky_underrun_clear),
      .irq_enable           (irq_enable),
      .irq_clear            (irq_clear),
      .drop_event           (drop_event),
      .frozen_event         (frozen_event),
      .violation_pulse      (violation_pulse),
      .cycle_class          (cycle_class),
      .cycle_underrun       (cycle_underrun),
      .cycle_pc             (cycle_pc),
      .cycle_instr          (cycle_instr),
      .freeze_trigger       (freeze_trigger),
      .trigger              (trigger),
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
      .irq                  (irq)
  );

  // ---------------------------------------------------------------- packer
  wire                   fifo_wr_en;
  wire [TDATA_WIDTH-1:0] fifo_wr_data;
  wire                   fifo_wr_last;
  wire                   fifo_wr_room;
  wire                   fifo_full;
  wire                   drops_pending;

  apron_packer #(
      .XLEN       (XLEN),
      .TDATA_WIDTH(TDATA_WIDTH),
      .EPOCH_W    (EPOCH_W)
  ) u_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (trace_active),
      .arm_start        (arm_start),
      .session_end      (session_end),
      .end_is_freeze    (end_is_freeze),
      .cycle_count      (cycle_count),
      .cap_fetch_epoch  (cap_fetch_epoch),
      .param_word       (PARAM_WORD),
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

  // ---------------------------------------------------------------- FIFO and stream
  wire                 fifo_rd_valid;
  wire                 fifo_rd_ready;
  wire [TDATA_WIDTH:0] fifo_rd_data;
  wire [          5:0] fifo_level;

  // One entry more than FIFO_DEPTH: room is judged from the level register alone, and the
  // extra entry is the slack a room that looked at the stream's tready would have given.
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

  // ---------------------------------------------------------------- AXI4-Lite
  wire                     reg_wr_en;
  wire [`APRON_ADDR_W-1:0] reg_wr_addr;
  wire [             31:0] reg_wr_data;
  wire [              3:0] reg_wr_strb;
  wire                     reg_wr_err;
  wire                     reg_rd_en;
  wire [`APRON_ADDR_W-1:0] reg_rd_addr;
  wire [             31:0] reg_rd_data;
  wire                     reg_rd_err;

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
      .PARAM_WORD(PARAM_WORD)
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
      .drop_inc             (drop_event),
      .record_inc           (fifo_wr_en)
  );

endmodule
