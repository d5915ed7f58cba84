// apron_jtag top level: JTAG TAP with CONTROL, BUS and RUNCTL data registers on tck, an
// AXI4-Lite master and the core's run control on clk, joined only by the synchronizer
// wrappers. Ports, parameter legality and wiring only (doc/jtag.rst).
`include "apron_jtag_defs.vh"

module apron_jtag #(
    parameter integer        ADDR_W   = 32,
    parameter integer        NUM_TRIG = 4,
    parameter         [31:0] IDCODE   = 32'h10A70001
) (
    input  wire                clk,
    input  wire                rst_n,
    // JTAG
    input  wire                tck,
    input  wire                trst_n,
    input  wire                tms,
    input  wire                tdi,
    output wire                tdo,
    output wire                tdo_en,
    // AXI4-Lite master
    output wire                m_axil_awvalid,
    input  wire                m_axil_awready,
    output wire [  ADDR_W-1:0] m_axil_awaddr,
    output wire [         2:0] m_axil_awprot,
    output wire                m_axil_wvalid,
    input  wire                m_axil_wready,
    output wire [        31:0] m_axil_wdata,
    output wire [         3:0] m_axil_wstrb,
    input  wire                m_axil_bvalid,
    output wire                m_axil_bready,
    input  wire [         1:0] m_axil_bresp,
    output wire                m_axil_arvalid,
    input  wire                m_axil_arready,
    output wire [  ADDR_W-1:0] m_axil_araddr,
    output wire [         2:0] m_axil_arprot,
    input  wire                m_axil_rvalid,
    output wire                m_axil_rready,
    input  wire [        31:0] m_axil_rdata,
    input  wire [         1:0] m_axil_rresp,
    // Core run control
    output wire                halt_req,
    output wire                resume_req,
    input  wire                halted,
    input  wire                tap_exec_fire,
    input  wire                tap_exec_kill,
    input  wire [NUM_TRIG-1:0] trig_in
);

  // Elaboration fails on an illegal combination: the module below does not exist.
  localparam LEGAL = ((ADDR_W == 32) || (ADDR_W == 64))
                  && (NUM_TRIG >= 1) && (NUM_TRIG <= `APRON_JTAG_MAX_TRIG)
                  && (IDCODE[0] == 1'b1) && (IDCODE[11:1] != 11'h07F);

  generate
    if (!LEGAL) begin : g_illegal
      apron_illegal_parameter_combination u_illegal ();
    end
  endgenerate

  localparam integer REQ_W = ADDR_W + 33;
  localparam integer RSP_W = `APRON_JTAG_RSP_W;
  localparam integer CMD_W = `APRON_JTAG_CMD_W;
  localparam integer STS_W = `APRON_JTAG_STS_W;

  // ---------------------------------------------------------------- link reset
  wire tck_rst;
  wire lr_tck;
  wire lr_clk;

  apron_jtag_link u_link (
      .tck    (tck),
      .tck_rst(tck_rst),
      .clk    (clk),
      .rst_n  (rst_n),
      .lr_tck (lr_tck),
      .lr_clk (lr_clk)
  );

  // ---------------------------------------------------------------- TAP (tck)
  wire [`APRON_JTAG_IR_W-1:0] ir;
  wire                        capture_dr;
  wire                        shift_dr;
  wire                        update_dr;
  wire                        dr_tdo;

  apron_jtag_tap u_tap (
      .tck       (tck),
      .trst_n    (trst_n),
      .tms       (tms),
      .tdi       (tdi),
      .dr_tdo    (dr_tdo),
      .tck_rst   (tck_rst),
      .ir        (ir),
      .capture_dr(capture_dr),
      .shift_dr  (shift_dr),
      .update_dr (update_dr),
      .tdo       (tdo),
      .tdo_en    (tdo_en)
  );

  // ---------------------------------------------------------------- data registers (tck)
  wire             req_send;
  wire [REQ_W-1:0] req_word;
  wire             req_busy;
  wire             rsp_valid;
  wire [RSP_W-1:0] rsp_word;
  wire             cmd_send;
  wire [CMD_W-1:0] cmd_word;
  wire             cmd_busy;
  wire             sts_valid;
  wire [STS_W-1:0] sts_word;

  apron_jtag_dr #(
      .ADDR_W  (ADDR_W),
      .NUM_TRIG(NUM_TRIG),
      .IDCODE  (IDCODE)
  ) u_dr (
      .tck       (tck),
      .tck_rst   (tck_rst),
      .lr_tck    (lr_tck),
      .ir        (ir),
      .capture_dr(capture_dr),
      .shift_dr  (shift_dr),
      .update_dr (update_dr),
      .tdi       (tdi),
      .dr_tdo    (dr_tdo),
      .req_send  (req_send),
      .req_word  (req_word),
      .req_busy  (req_busy),
      .rsp_valid (rsp_valid),
      .rsp_word  (rsp_word),
      .cmd_send  (cmd_send),
      .cmd_word  (cmd_word),
      .cmd_busy  (cmd_busy),
      .sts_valid (sts_valid),
      .sts_word  (sts_word)
  );

  // ---------------------------------------------------------------- crossings
  wire             req_valid;
  wire [REQ_W-1:0] req_taken;
  wire             req_ready;
  wire             rsp_send;
  wire [RSP_W-1:0] rsp_data;
  wire             rsp_busy;
  wire             cmd_valid;
  wire [CMD_W-1:0] cmd_taken;
  wire             sts_send;
  wire [STS_W-1:0] sts_data;
  wire             sts_busy;

  apron_sync_handshake #(
      .WIDTH(REQ_W)
  ) u_req_hs (
      .src_clk  (tck),
      .src_rst_n(!lr_tck),
      .src_send (req_send),
      .src_word (req_word),
      .src_busy (req_busy),
      .dst_clk  (clk),
      .dst_rst_n(!lr_clk),
      .dst_ready(req_ready),
      .dst_valid(req_valid),
      .dst_word (req_taken)
  );

  apron_sync_handshake #(
      .WIDTH(RSP_W)
  ) u_rsp_hs (
      .src_clk  (clk),
      .src_rst_n(!lr_clk),
      .src_send (rsp_send),
      .src_word (rsp_data),
      .src_busy (rsp_busy),
      .dst_clk  (tck),
      .dst_rst_n(!lr_tck),
      .dst_ready(1'b1),
      .dst_valid(rsp_valid),
      .dst_word (rsp_word)
  );

  apron_sync_handshake #(
      .WIDTH(CMD_W)
  ) u_cmd_hs (
      .src_clk  (tck),
      .src_rst_n(!lr_tck),
      .src_send (cmd_send),
      .src_word (cmd_word),
      .src_busy (cmd_busy),
      .dst_clk  (clk),
      .dst_rst_n(!lr_clk),
      .dst_ready(1'b1),
      .dst_valid(cmd_valid),
      .dst_word (cmd_taken)
  );

  apron_sync_handshake #(
      .WIDTH(STS_W)
  ) u_sts_hs (
      .src_clk  (clk),
      .src_rst_n(!lr_clk),
      .src_send (sts_send),
      .src_word (sts_data),
      .src_busy (sts_busy),
      .dst_clk  (tck),
      .dst_rst_n(!lr_tck),
      .dst_ready(1'b1),
      .dst_valid(sts_valid),
      .dst_word (sts_word)
  );

  // ---------------------------------------------------------------- bus master (clk)
  apron_jtag_axil_master #(
      .ADDR_W(ADDR_W)
  ) u_master (
      .clk           (clk),
      .rst_n         (rst_n),
      .lr_clk        (lr_clk),
      .req_valid     (req_valid),
      .req_word      (req_taken),
      .req_ready     (req_ready),
      .rsp_send      (rsp_send),
      .rsp_word      (rsp_data),
      .rsp_busy      (rsp_busy),
      .m_axil_awvalid(m_axil_awvalid),
      .m_axil_awready(m_axil_awready),
      .m_axil_awaddr (m_axil_awaddr),
      .m_axil_awprot (m_axil_awprot),
      .m_axil_wvalid (m_axil_wvalid),
      .m_axil_wready (m_axil_wready),
      .m_axil_wdata  (m_axil_wdata),
      .m_axil_wstrb  (m_axil_wstrb),
      .m_axil_bvalid (m_axil_bvalid),
      .m_axil_bready (m_axil_bready),
      .m_axil_bresp  (m_axil_bresp),
      .m_axil_arvalid(m_axil_arvalid),
      .m_axil_arready(m_axil_arready),
      .m_axil_araddr (m_axil_araddr),
      .m_axil_arprot (m_axil_arprot),
      .m_axil_rvalid (m_axil_rvalid),
      .m_axil_rready (m_axil_rready),
      .m_axil_rdata  (m_axil_rdata),
      .m_axil_rresp  (m_axil_rresp)
  );

  // ---------------------------------------------------------------- run control (clk)
  apron_jtag_runctl #(
      .NUM_TRIG(NUM_TRIG)
  ) u_runctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_word     (cmd_taken),
      .sts_send     (sts_send),
      .sts_word     (sts_data),
      .sts_busy     (sts_busy),
      .halt_req     (halt_req),
      .resume_req   (resume_req),
      .halted       (halted),
      .tap_exec_fire(tap_exec_fire),
      .tap_exec_kill(tap_exec_kill),
      .trig_in      (trig_in)
  );

endmodule
