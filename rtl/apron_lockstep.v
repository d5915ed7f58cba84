// apron_lockstep top level: lockstep comparator of a primary and a shadow core running SKEW
// cycles behind it, with mismatch pulses, a complementary error pair, a trigger and an
// interrupt. Ports, parameter legality and wiring only (doc/lockstep.rst).
`include "apron_defs.vh"
`include "apron_lockstep_defs.vh"

module apron_lockstep #(
    parameter integer XLEN    = 32,
    parameter integer EPOCH_W = 1,
    parameter integer SKEW    = 2,
    parameter integer AUX_W   = 32
) (
    input wire clk,
    input wire rst_n,
    // Primary core: tap and auxiliary bundle
    input wire pri_tap_fetch_valid,
    input wire [XLEN-1:0] pri_tap_fetch_pc,
    input wire [EPOCH_W-1:0] pri_tap_fetch_epoch,
    input wire pri_tap_decode_fire,
    input wire [XLEN-1:0] pri_tap_decode_pc,
    input wire [31:0] pri_tap_decode_instr,
    input wire [EPOCH_W-1:0] pri_tap_decode_epoch,
    input wire pri_tap_exec_fire,
    input wire pri_tap_exec_kill,
    input wire pri_tap_exec_redirect,
    input wire [XLEN-1:0] pri_tap_exec_target,
    input wire pri_tap_wb_en,
    input wire [4:0] pri_tap_wb_rd,
    input wire [XLEN-1:0] pri_tap_wb_data,
    input wire pri_tap_dmem_valid,
    input wire pri_tap_dmem_write,
    input wire pri_tap_pipe_empty,
    input wire pri_aux_valid,
    input wire [AUX_W-1:0] pri_aux,
    // Shadow core, SKEW cycles behind
    input wire shd_tap_fetch_valid,
    input wire [XLEN-1:0] shd_tap_fetch_pc,
    input wire [EPOCH_W-1:0] shd_tap_fetch_epoch,
    input wire shd_tap_decode_fire,
    input wire [XLEN-1:0] shd_tap_decode_pc,
    input wire [31:0] shd_tap_decode_instr,
    input wire [EPOCH_W-1:0] shd_tap_decode_epoch,
    input wire shd_tap_exec_fire,
    input wire shd_tap_exec_kill,
    input wire shd_tap_exec_redirect,
    input wire [XLEN-1:0] shd_tap_exec_target,
    input wire shd_tap_wb_en,
    input wire [4:0] shd_tap_wb_rd,
    input wire [XLEN-1:0] shd_tap_wb_data,
    input wire shd_tap_dmem_valid,
    input wire shd_tap_dmem_write,
    input wire shd_tap_pipe_empty,
    input wire shd_aux_valid,
    input wire [AUX_W-1:0] shd_aux,
    // AXI4-Lite slave
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    // Mismatch pulses, error pair, trigger and interrupt
    output wire [`APRON_LS_GROUPS-1:0] mismatch_pulse,
    output wire [1:0] lockstep_err,
    output wire irq,
    output wire trigger
);

  // Elaboration fails on an illegal combination: the module below does not exist.
  localparam LEGAL = ((XLEN == 32) || (XLEN == 64))
                  && (EPOCH_W >= 1) && (EPOCH_W <= `APRON_LS_MAX_EPOCH_W)
                  && (SKEW >= 0) && (SKEW <= `APRON_LS_MAX_SKEW)
                  && (AUX_W >= 1) && (AUX_W <= `APRON_LS_MAX_AUX_W);

  generate
    if (!LEGAL) begin : g_illegal
      apron_illegal_parameter_combination u_illegal ();
    end
  endgenerate

  localparam integer BUNDLE_W = `APRON_LS_BUNDLE_W;
  localparam integer CTRL_W = `APRON_LS_CTRL_W;

  // ---------------------------------------------------------------- bundles
  wire [BUNDLE_W-1:0] pri_pins;
  wire [BUNDLE_W-1:0] shd_pins;
  wire [BUNDLE_W-1:0] pri_delayed;
  wire [BUNDLE_W-1:0] pri_cap;
  wire [BUNDLE_W-1:0] shd_cap;

  apron_lockstep_pack #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W),
      .AUX_W  (AUX_W)
  ) u_pri_pack (
      .tap_fetch_valid(pri_tap_fetch_valid),
      .tap_fetch_pc(pri_tap_fetch_pc),
      .tap_fetch_epoch(pri_tap_fetch_epoch),
      .tap_decode_fire(pri_tap_decode_fire),
      .tap_decode_pc(pri_tap_decode_pc),
      .tap_decode_instr(pri_tap_decode_instr),
      .tap_decode_epoch(pri_tap_decode_epoch),
      .tap_exec_fire(pri_tap_exec_fire),
      .tap_exec_kill(pri_tap_exec_kill),
      .tap_exec_redirect(pri_tap_exec_redirect),
      .tap_exec_target(pri_tap_exec_target),
      .tap_wb_en(pri_tap_wb_en),
      .tap_wb_rd(pri_tap_wb_rd),
      .tap_wb_data(pri_tap_wb_data),
      .tap_dmem_valid(pri_tap_dmem_valid),
      .tap_dmem_write(pri_tap_dmem_write),
      .tap_pipe_empty(pri_tap_pipe_empty),
      .aux_valid(pri_aux_valid),
      .aux(pri_aux),
      .bundle(pri_pins)
  );

  apron_lockstep_pack #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W),
      .AUX_W  (AUX_W)
  ) u_shd_pack (
      .tap_fetch_valid(shd_tap_fetch_valid),
      .tap_fetch_pc(shd_tap_fetch_pc),
      .tap_fetch_epoch(shd_tap_fetch_epoch),
      .tap_decode_fire(shd_tap_decode_fire),
      .tap_decode_pc(shd_tap_decode_pc),
      .tap_decode_instr(shd_tap_decode_instr),
      .tap_decode_epoch(shd_tap_decode_epoch),
      .tap_exec_fire(shd_tap_exec_fire),
      .tap_exec_kill(shd_tap_exec_kill),
      .tap_exec_redirect(shd_tap_exec_redirect),
      .tap_exec_target(shd_tap_exec_target),
      .tap_wb_en(shd_tap_wb_en),
      .tap_wb_rd(shd_tap_wb_rd),
      .tap_wb_data(shd_tap_wb_data),
      .tap_dmem_valid(shd_tap_dmem_valid),
      .tap_dmem_write(shd_tap_dmem_write),
      .tap_pipe_empty(shd_tap_pipe_empty),
      .aux_valid(shd_aux_valid),
      .aux(shd_aux),
      .bundle(shd_pins)
  );

  // The primary waits SKEW cycles, so both sides reach the capture stage at the same point
  // of the program.
  apron_lockstep_delay #(
      .WIDTH (BUNDLE_W),
      .CTRL_W(CTRL_W),
      .STAGES(SKEW)
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_bundle (pri_pins),
      .out_bundle(pri_delayed)
  );

  apron_lockstep_delay #(
      .WIDTH (BUNDLE_W),
      .CTRL_W(CTRL_W),
      .STAGES(1)
  ) u_pri_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_bundle (pri_delayed),
      .out_bundle(pri_cap)
  );

  apron_lockstep_delay #(
      .WIDTH (BUNDLE_W),
      .CTRL_W(CTRL_W),
      .STAGES(1)
  ) u_shd_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_bundle (shd_pins),
      .out_bundle(shd_cap)
  );

  // ---------------------------------------------------------------- compare
  wire [ `APRON_LS_GROUPS-1:0] group_en;
  wire                         active;
  wire                         inject_valid;
  wire [`APRON_LS_GROUP_W-1:0] inject_group;
  wire [ `APRON_LS_GROUPS-1:0] mismatch;

  apron_lockstep_cmp u_cmp (
      .pri_bundle  (pri_cap),
      .shd_bundle  (shd_cap),
      .group_en    (group_en),
      .active      (active),
      .inject_valid(inject_valid),
      .inject_group(inject_group),
      .mismatch    (mismatch)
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

  apron_lockstep_regs #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W),
      .SKEW   (SKEW),
      .AUX_W  (AUX_W)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err),
      .pri_cap       (pri_cap),
      .shd_cap       (shd_cap),
      .mismatch      (mismatch),
      .group_en      (group_en),
      .active        (active),
      .inject_valid  (inject_valid),
      .inject_group  (inject_group),
      .mismatch_pulse(mismatch_pulse),
      .lockstep_err  (lockstep_err),
      .irq           (irq),
      .trigger       (trigger)
  );

endmodule
