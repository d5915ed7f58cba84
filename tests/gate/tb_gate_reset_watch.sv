// Gate-level reset test of the watch unit's synthesized netlist, every flop starting unknown
// (sky130 cell models in Icarus): out of reset with an idle tap and bus every control output
// stays known, and with every comparator, slot and interrupt disabled from reset (watch unit
// specification, Register map) no trigger, interrupt or bus response comes out.
`timescale 1ns / 1ps

module tb_gate_reset_watch;

  parameter integer XLEN = 32;
  parameter integer NUM_CMP = 4;

  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 300;
  localparam integer HALF_PERIOD = 12;

  reg                   clk;
  reg                   rst_n;
  wire                  s_axil_awready;
  wire                  s_axil_wready;
  wire                  s_axil_bvalid;
  wire    [        1:0] s_axil_bresp;
  wire                  s_axil_arready;
  wire                  s_axil_rvalid;
  wire    [       31:0] s_axil_rdata;
  wire    [        1:0] s_axil_rresp;
  wire    [NUM_CMP-1:0] trig_pulse;
  wire                  trig_out;
  wire                  irq;
  integer               errors;
  integer               cycle;

  // Idle inputs: an empty pipeline with no tap activity, no bus request.
  apron_watch dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (1'b0),
      .tap_fetch_pc     ({XLEN{1'b0}}),
      .tap_decode_fire  (1'b0),
      .tap_decode_pc    ({XLEN{1'b0}}),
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
      .trig_pulse       (trig_pulse),
      .trig_out         (trig_out),
      .irq              (irq)
  );

  `include "gate_reset_checks.svh"

  task automatic check_controls;
    check_known("s_axil_awready", ^s_axil_awready === 1'bx);
    check_known("s_axil_wready", ^s_axil_wready === 1'bx);
    check_known("s_axil_bvalid", ^s_axil_bvalid === 1'bx);
    check_known("s_axil_bresp", ^s_axil_bresp === 1'bx);
    check_known("s_axil_arready", ^s_axil_arready === 1'bx);
    check_known("s_axil_rvalid", ^s_axil_rvalid === 1'bx);
    check_known("s_axil_rresp", ^s_axil_rresp === 1'bx);
    check_known("trig_pulse", ^trig_pulse === 1'bx);
    check_known("trig_out", ^trig_out === 1'bx);
    check_known("irq", ^irq === 1'bx);
    // No request, no response; nothing enabled, nothing fires.
    check_expected("s_axil_bvalid is not 0", s_axil_bvalid === 1'b0);
    check_expected("s_axil_rvalid is not 0", s_axil_rvalid === 1'b0);
    check_expected("trig_pulse is not 0", trig_pulse === {NUM_CMP{1'b0}});
    check_expected("trig_out is not 0", trig_out === 1'b0);
    check_expected("irq is not 0", irq === 1'b0);
  endtask

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    errors = 0;
    cycle  = -RESET_CYCLES;
    repeat (RESET_CYCLES) @(posedge clk);
    run_after_reset();
  end

endmodule
