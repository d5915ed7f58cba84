// Gate-level reset test of the trace funnel's synthesized netlist, every flop starting unknown
// (sky130 cell models in Icarus): out of reset with idle inputs every control output stays
// known, and each input's tready, the shared time, the stream and the bus take the values of
// the trace funnel specification (Shared timebase, Flow control, Register map).
`timescale 1ns / 1ps

module tb_gate_reset_funnel;

  parameter integer NUM_SOURCES = 4;
  parameter integer TDATA_WIDTH = 128;

  localparam integer RESET_CYCLES = 4;
  // Past RUN_IDLE's reset value of 256 cycles, so an idle-close count from unknown state shows.
  localparam integer CHECK_CYCLES = 300;
  localparam integer HALF_PERIOD = 12;
  localparam [63:0] TS_IN_RESET = {64{1'b1}};

  reg                       clk;
  reg                       rst_n;
  wire    [NUM_SOURCES-1:0] s_axis_tready;
  wire                      m_axis_tvalid;
  wire    [TDATA_WIDTH-1:0] m_axis_tdata;
  wire                      m_axis_tlast;
  wire    [            2:0] m_axis_tid;
  wire    [           63:0] ts_value;
  wire                      s_axil_awready;
  wire                      s_axil_wready;
  wire                      s_axil_bvalid;
  wire    [            1:0] s_axil_bresp;
  wire                      s_axil_arready;
  wire                      s_axil_rvalid;
  wire    [           31:0] s_axil_rdata;
  wire    [            1:0] s_axil_rresp;
  wire                      irq;
  integer                   errors;
  integer                   cycle;

  // Idle inputs: no source offers a record, a ready sink, no bus request.
  apron_funnel dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid ({NUM_SOURCES{1'b0}}),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  ({(NUM_SOURCES * TDATA_WIDTH) {1'b0}}),
      .s_axis_tlast  ({NUM_SOURCES{1'b0}}),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b1),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .ts_value      (ts_value),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (12'd0),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (12'd0),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  `include "gate_reset_checks.svh"

  task automatic check_controls;
    check_known("s_axis_tready", ^s_axis_tready === 1'bx);
    check_known("m_axis_tvalid", ^m_axis_tvalid === 1'bx);
    // tlast and tid are payload, qualified by tvalid: the master register slice leaves them
    // unreset, so they must be known whenever tvalid is high.
    check_known("m_axis_tlast with tvalid", m_axis_tvalid && ^m_axis_tlast === 1'bx);
    check_known("m_axis_tid with tvalid", m_axis_tvalid && ^m_axis_tid === 1'bx);
    check_known("ts_value", ^ts_value === 1'bx);
    check_known("s_axil_awready", ^s_axil_awready === 1'bx);
    check_known("s_axil_wready", ^s_axil_wready === 1'bx);
    check_known("s_axil_bvalid", ^s_axil_bvalid === 1'bx);
    check_known("s_axil_bresp", ^s_axil_bresp === 1'bx);
    check_known("s_axil_arready", ^s_axil_arready === 1'bx);
    check_known("s_axil_rvalid", ^s_axil_rvalid === 1'bx);
    check_known("s_axil_rresp", ^s_axil_rresp === 1'bx);
    check_known("irq", ^irq === 1'bx);
    // Every input enabled from reset with an empty FIFO: ready; nothing taken, nothing to send.
    check_expected("s_axis_tready is not all ones", s_axis_tready === {NUM_SOURCES{1'b1}});
    check_expected("m_axis_tvalid is not 0", m_axis_tvalid === 1'b0);
    check_expected("s_axil_bvalid is not 0", s_axil_bvalid === 1'b0);
    check_expected("s_axil_rvalid is not 0", s_axil_rvalid === 1'b0);
    check_expected("ts_value is not the cycle number", ts_value === 64'(cycle));
  endtask

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    errors = 0;
    // In reset each input holds tready low and the shared time is all ones, from the first
    // reset cycle on: rst_n reaches both through logic, not through a register.
    for (cycle = -RESET_CYCLES; cycle < 0; cycle = cycle + 1) begin
      #(HALF_PERIOD - 1);
      check_expected("s_axis_tready is not 0 in reset", s_axis_tready === {NUM_SOURCES{1'b0}});
      check_expected("ts_value is not all ones in reset", ts_value === TS_IN_RESET);
      @(posedge clk);
    end
    run_after_reset();
  end

endmodule
