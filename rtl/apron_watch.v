// apron_watch top level: PC-range and watchpoint trigger unit on the core tap, with trigger
// pulses, a trigger output and an interrupt. Ports, parameter legality and wiring only
// (doc/watch.rst).
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch #(
    parameter integer XLEN         = 32,
    parameter integer NUM_CMP      = 4,
    parameter integer INFLIGHT_MAX = 4,
    parameter integer EXT_TIMEBASE = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    // Core tap
    input  wire               tap_fetch_valid,
    input  wire [   XLEN-1:0] tap_fetch_pc,
    input  wire               tap_decode_fire,
    input  wire [   XLEN-1:0] tap_decode_pc,
    input  wire               tap_exec_fire,
    input  wire               tap_exec_kill,
    input  wire               tap_exec_redirect,
    input  wire [   XLEN-1:0] tap_exec_target,
    input  wire               tap_wb_en,
    input  wire [        4:0] tap_wb_rd,
    input  wire [   XLEN-1:0] tap_wb_data,
    input  wire               tap_dmem_valid,
    input  wire               tap_dmem_write,
    input  wire               tap_pipe_empty,
    // Shared time
    input  wire [       63:0] ts_value,
    // AXI4-Lite slave
    input  wire               s_axil_awvalid,
    output wire               s_axil_awready,
    input  wire [       11:0] s_axil_awaddr,
    input  wire [        2:0] s_axil_awprot,
    input  wire               s_axil_wvalid,
    output wire               s_axil_wready,
    input  wire [       31:0] s_axil_wdata,
    input  wire [        3:0] s_axil_wstrb,
    output wire               s_axil_bvalid,
    input  wire               s_axil_bready,
    output wire [        1:0] s_axil_bresp,
    input  wire               s_axil_arvalid,
    output wire               s_axil_arready,
    input  wire [       11:0] s_axil_araddr,
    input  wire [        2:0] s_axil_arprot,
    output wire               s_axil_rvalid,
    input  wire               s_axil_rready,
    output wire [       31:0] s_axil_rdata,
    output wire [        1:0] s_axil_rresp,
    // Triggers and interrupt
    output wire [NUM_CMP-1:0] trig_pulse,
    output wire               trig_out,
    output wire               irq
);

  // Elaboration fails on an illegal combination: the module below does not exist.
  localparam LEGAL = ((XLEN == 32) || (XLEN == 64))
                  && (NUM_CMP >= 1) && (NUM_CMP <= `APRON_WATCH_MAX_CMP)
                  && (INFLIGHT_MAX >= 1) && (INFLIGHT_MAX <= `APRON_WATCH_MAX_INFLIGHT)
                  && ((EXT_TIMEBASE == 0) || (EXT_TIMEBASE == 1));

  generate
    if (!LEGAL) begin : g_illegal
      apron_illegal_parameter_combination u_illegal ();
    end
  endgenerate

  localparam integer IDX_W = `APRON_WATCH_SLOT_IDX_W;
  localparam integer SINCE_W = `APRON_WATCH_SINCE_W;
  localparam integer WINDOW_W = `APRON_WATCH_WINDOW_W;

  // ---------------------------------------------------------------- capture
  wire            cap_fetch_valid;
  wire [XLEN-1:0] cap_fetch_pc;
  wire            cap_decode_fire;
  wire [XLEN-1:0] cap_decode_pc;
  wire            cap_exec_fire;
  wire            cap_exec_kill;
  wire            cap_exec_redirect;
  wire [XLEN-1:0] cap_exec_target;
  wire            cap_wb_en;
  wire [     4:0] cap_wb_rd;
  wire [XLEN-1:0] cap_wb_data;
  wire            cap_dmem_valid;
  wire            cap_dmem_write;
  wire            cap_pipe_empty;
  wire [    63:0] cap_ts_value;

  apron_watch_capture #(
      .XLEN        (XLEN),
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) u_capture (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (tap_fetch_valid),
      .tap_fetch_pc     (tap_fetch_pc),
      .tap_decode_fire  (tap_decode_fire),
      .tap_decode_pc    (tap_decode_pc),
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
      .ts_value         (ts_value),
      .cap_fetch_valid  (cap_fetch_valid),
      .cap_fetch_pc     (cap_fetch_pc),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_pc    (cap_decode_pc),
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
      .cap_ts_value     (cap_ts_value)
  );

  // ---------------------------------------------------------------- retire-PC queue
  wire                         head_valid;
  wire [             XLEN-1:0] head_pc;
  wire                         retire_valid;
  wire                         synced;
  wire                         paused;
  wire [`APRON_INFLIGHT_W-1:0] inflight_count;
  wire                         overflow_event;
  wire                         underrun_event;

  apron_watch_queue #(
      .XLEN        (XLEN),
      .INFLIGHT_MAX(INFLIGHT_MAX)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .cap_decode_fire(cap_decode_fire),
      .cap_decode_pc  (cap_decode_pc),
      .cap_exec_fire  (cap_exec_fire),
      .cap_exec_kill  (cap_exec_kill),
      .cap_pipe_empty (cap_pipe_empty),
      .head_valid     (head_valid),
      .head_pc        (head_pc),
      .retire_valid   (retire_valid),
      .synced         (synced),
      .paused         (paused),
      .inflight_count (inflight_count),
      .overflow_event (overflow_event),
      .underrun_event (underrun_event)
  );

  // ---------------------------------------------------------------- comparators
  wire [     NUM_CMP-1:0] cmp_enable;
  // Only the named CMP_CFG fields feed a comparator; the other bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  NUM_CMP*32-1:0] cmp_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_CMP*XLEN-1:0] cmp_a;
  wire [NUM_CMP*XLEN-1:0] cmp_b;
  wire [     NUM_CMP-1:0] cmp_hit;
  wire [NUM_CMP*XLEN-1:0] event_pc;
  wire [     NUM_CMP-1:0] event_pc_valid;

  genvar index;
  generate
    for (index = 0; index < NUM_CMP; index = index + 1) begin : g_cmp
      apron_watch_cmp #(
          .XLEN(XLEN)
      ) u_cmp (
          .enable           (cmp_enable[index]),
          .cfg_src          (cmp_cfg[index*32+`APRON_WATCH_CFG_SRC_LSB+:`APRON_WATCH_SRC_W]),
          .cfg_mode         (cmp_cfg[index*32+`APRON_WATCH_CFG_MODE_LSB+:`APRON_WATCH_MODE_W]),
          .cfg_rd           (cmp_cfg[index*32+`APRON_WATCH_CFG_RD_LSB+:`APRON_WATCH_CFG_RD_W]),
          .cfg_a            (cmp_a[index*XLEN+:XLEN]),
          .cfg_b            (cmp_b[index*XLEN+:XLEN]),
          .cap_fetch_valid  (cap_fetch_valid),
          .cap_fetch_pc     (cap_fetch_pc),
          .cap_decode_fire  (cap_decode_fire),
          .cap_decode_pc    (cap_decode_pc),
          .retire_valid     (retire_valid),
          .head_valid       (head_valid),
          .head_pc          (head_pc),
          .cap_exec_fire    (cap_exec_fire),
          .cap_exec_kill    (cap_exec_kill),
          .cap_exec_redirect(cap_exec_redirect),
          .cap_exec_target  (cap_exec_target),
          .cap_wb_en        (cap_wb_en),
          .cap_wb_rd        (cap_wb_rd),
          .cap_wb_data      (cap_wb_data),
          .cap_dmem_valid   (cap_dmem_valid),
          .cap_dmem_write   (cap_dmem_write),
          .hit              (cmp_hit[index]),
          .event_pc         (event_pc[index*XLEN+:XLEN]),
          .event_pc_valid   (event_pc_valid[index])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- trigger slots
  wire [         NUM_CMP-1:0] slot_enable;
  wire [      NUM_CMP*32-1:0] slot_cfg;
  wire [NUM_CMP*WINDOW_W-1:0] slot_window;
  wire [         NUM_CMP-1:0] slot_qual_hit;
  // The unregistered fires are for bound checkers; the top uses their registered and
  // capture-candidate forms.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         NUM_CMP-1:0] slot_fire;
  wire [         NUM_CMP-1:0] slot_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        cand_valid;
  wire [         NUM_CMP-1:0] cand_mask;
  wire [           IDX_W-1:0] cand_slot;
  wire [            XLEN-1:0] cand_pc;
  wire                        cand_pc_valid;
  wire [ NUM_CMP*SINCE_W-1:0] hits_since_enable;
  wire [         NUM_CMP-1:0] slot_armed;

  apron_watch_slots #(
      .NUM_CMP(NUM_CMP),
      .XLEN   (XLEN)
  ) u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmp_hit          (cmp_hit),
      .event_pc         (event_pc),
      .event_pc_valid   (event_pc_valid),
      .slot_enable      (slot_enable),
      .slot_cfg         (slot_cfg),
      .slot_window      (slot_window),
      .slot_qual_hit    (slot_qual_hit),
      .slot_fire        (slot_fire),
      .slot_hit         (slot_hit),
      .trig_pulse       (trig_pulse),
      .trig_out         (trig_out),
      .cand_valid       (cand_valid),
      .cand_mask        (cand_mask),
      .cand_slot        (cand_slot),
      .cand_pc          (cand_pc),
      .cand_pc_valid    (cand_pc_valid),
      .hits_since_enable(hits_since_enable),
      .slot_armed       (slot_armed)
  );

  // ---------------------------------------------------------------- bus side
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

  apron_watch_regs #(
      .XLEN        (XLEN),
      .NUM_CMP     (NUM_CMP),
      .INFLIGHT_MAX(INFLIGHT_MAX),
      .EXT_TIMEBASE(EXT_TIMEBASE)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_wr_en        (reg_wr_en),
      .reg_wr_addr      (reg_wr_addr),
      .reg_wr_data      (reg_wr_data),
      .reg_wr_strb      (reg_wr_strb),
      .reg_wr_err       (reg_wr_err),
      .reg_rd_en        (reg_rd_en),
      .reg_rd_addr      (reg_rd_addr),
      .reg_rd_data      (reg_rd_data),
      .reg_rd_err       (reg_rd_err),
      .cmp_enable       (cmp_enable),
      .cmp_cfg          (cmp_cfg),
      .cmp_a            (cmp_a),
      .cmp_b            (cmp_b),
      .slot_enable      (slot_enable),
      .slot_cfg         (slot_cfg),
      .slot_window      (slot_window),
      .synced           (synced),
      .paused           (paused),
      .inflight_count   (inflight_count),
      .overflow_event   (overflow_event),
      .underrun_event   (underrun_event),
      .slot_qual_hit    (slot_qual_hit),
      .cand_valid       (cand_valid),
      .cand_mask        (cand_mask),
      .cand_slot        (cand_slot),
      .cand_pc          (cand_pc),
      .cand_pc_valid    (cand_pc_valid),
      .hits_since_enable(hits_since_enable),
      .slot_armed       (slot_armed),
      .cap_ts_value     (cap_ts_value),
      .irq              (irq)
  );

endmodule
