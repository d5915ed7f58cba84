// Gate-level reset test of the monitor's synthesized netlist (the widths of its configuration
// as parameters), every flop starting unknown (sky130 cell models in Icarus): out of reset,
// inputs idle, every control output stays known: stream valid and tlast, bus ready, valid and
// response, pulses, irq, trigger.
`timescale 1ns / 1ps

module tb_gate_reset;

  parameter integer XLEN = 32;
  parameter integer EPOCH_W = 1;
  parameter integer TDATA_WIDTH = 128;

  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 300;
  localparam integer HALF_PERIOD = 12;

  reg                       clk;
  reg                       rst_n;
  wire                      s_axil_awready;
  wire                      s_axil_wready;
  wire                      s_axil_bvalid;
  wire    [            1:0] s_axil_bresp;
  wire                      s_axil_arready;
  wire                      s_axil_rvalid;
  wire    [           31:0] s_axil_rdata;
  wire    [            1:0] s_axil_rresp;
  wire                      m_axis_tvalid;
  wire    [TDATA_WIDTH-1:0] m_axis_tdata;
  wire                      m_axis_tlast;
  wire    [            7:0] violation_pulse;
  wire                      irq;
  wire                      trigger;
  integer                   errors;
  integer                   cycle;

  // Idle inputs: no tap activity with an empty pipeline, no bus request, a ready sink.
  apron_trace dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (1'b0),
      .tap_fetch_pc     ({XLEN{1'b0}}),
      .tap_fetch_epoch  ({EPOCH_W{1'b0}}),
      .tap_decode_fire  (1'b0),
      .tap_decode_pc    ({XLEN{1'b0}}),
      .tap_decode_instr (32'd0),
      .tap_decode_epoch ({EPOCH_W{1'b0}}),
      .tap_exec_fire    (1'b0),
      .tap_exec_kill    (1'b0),
      .tap_exec_redirect(1'b0),
      .tap_exec_target  ({XLEN{1'b0}}),
      .tap_wb_en        (1'b0),
      .tap_wb_rd        (5'd0),
      .tap_wb_data      ({XLEN{1'b0}}),
      .tap_dmem_valid   (1'b0),
      .tap_dmem_write   (1'b0),
      .tap_pipe_empty   (1'b1),
      .ts_value         (64'd0),
      .trig_in          (1'b0),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (12'd0),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (12'd0),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (1'b1),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .violation_pulse  (violation_pulse),
      .irq              (irq),
      .trigger          (trigger)
  );

  `include "gate_reset_checks.svh"

  task automatic check_controls;
    check_known("m_axis_tvalid", ^m_axis_tvalid === 1'bx);
    // tlast is payload, qualified by tvalid: the master register slice leaves it unreset.
    check_known("m_axis_tlast with tvalid", m_axis_tvalid && ^m_axis_tlast === 1'bx);
    check_known("s_axil_awready", ^s_axil_awready === 1'bx);
    check_known("s_axil_wready", ^s_axil_wready === 1'bx);
    check_known("s_axil_bvalid", ^s_axil_bvalid === 1'bx);
    check_known("s_axil_bresp", ^s_axil_bresp === 1'bx);
    check_known("s_axil_arready", ^s_axil_arready === 1'bx);
    check_known("s_axil_rvalid", ^s_axil_rvalid === 1'bx);
    check_known("s_axil_rresp", ^s_axil_rresp === 1'bx);
    check_known("violation_pulse", ^violation_pulse === 1'bx);
    check_known("irq", ^irq === 1'bx);
    check_known("trigger", ^trigger === 1'bx);
  endtask

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    errors = 0;
    cycle  = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    run_after_reset();
  end

endmodule
