// apron_jtag AXI4-Lite master on clk: one access at a time from the request handshake, its
// response (SLVERR and DECERR included) back through the response handshake. An access cut
// by a link reset completes on the bus and its response is discarded.
`include "apron_jtag_defs.vh"

module apron_jtag_axil_master #(
    parameter integer ADDR_W = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         lr_clk,
    // Request handshake destination: {address, write data, write}
    input  wire                         req_valid,
    input  wire [          ADDR_W+32:0] req_word,
    output wire                         req_ready,
    // Response handshake source: {data, resp}
    output wire                         rsp_send,
    output wire [`APRON_JTAG_RSP_W-1:0] rsp_word,
    input  wire                         rsp_busy,
    // AXI4-Lite master
    output wire                         m_axil_awvalid,
    input  wire                         m_axil_awready,
    output wire [           ADDR_W-1:0] m_axil_awaddr,
    output wire [                  2:0] m_axil_awprot,
    output wire                         m_axil_wvalid,
    input  wire                         m_axil_wready,
    output wire [                 31:0] m_axil_wdata,
    output wire [                  3:0] m_axil_wstrb,
    input  wire                         m_axil_bvalid,
    output wire                         m_axil_bready,
    input  wire [                  1:0] m_axil_bresp,
    output wire                         m_axil_arvalid,
    input  wire                         m_axil_arready,
    output wire [           ADDR_W-1:0] m_axil_araddr,
    output wire [                  2:0] m_axil_arprot,
    input  wire                         m_axil_rvalid,
    output wire                         m_axil_rready,
    input  wire [                 31:0] m_axil_rdata,
    input  wire [                  1:0] m_axil_rresp
);

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] WRITE = 2'd1;
  localparam [1:0] READ = 2'd2;
  localparam [1:0] RESPOND = 2'd3;

  reg  [       1:0] state_reg;
  reg  [       1:0] state_next;
  reg               awvalid_reg;
  reg               awvalid_next;
  reg               wvalid_reg;
  reg               wvalid_next;
  reg               bready_reg;
  reg               bready_next;
  reg               arvalid_reg;
  reg               arvalid_next;
  reg               rready_reg;
  reg               rready_next;
  reg  [ADDR_W-1:0] addr_reg;
  reg  [ADDR_W-1:0] addr_next;
  reg  [      31:0] wdata_reg;
  reg  [      31:0] wdata_next;
  reg  [      31:0] rsp_data_reg;
  reg  [      31:0] rsp_data_next;
  reg  [       1:0] rsp_resp_reg;
  reg  [       1:0] rsp_resp_next;
  reg               discard_reg;
  reg               discard_next;

  wire              req_write = req_word[0];
  wire [      31:0] req_wdata = req_word[32:1];
  wire [ADDR_W-1:0] req_addr = req_word[ADDR_W+32:33];
  // Each address or data handshake is complete once its valid is low or taken this cycle.
  wire              aw_done = !awvalid_reg || m_axil_awready;
  wire              w_done = !wvalid_reg || m_axil_wready;

  assign req_ready = (state_reg == IDLE) && !req_valid;
  assign rsp_send  = (state_reg == RESPOND) && !discard_reg && !rsp_busy;
  assign rsp_word  = {rsp_data_reg, rsp_resp_reg};

  always @* begin
    state_next    = state_reg;
    awvalid_next  = awvalid_reg;
    wvalid_next   = wvalid_reg;
    bready_next   = bready_reg;
    arvalid_next  = arvalid_reg;
    rready_next   = rready_reg;
    addr_next     = addr_reg;
    wdata_next    = wdata_reg;
    rsp_data_next = rsp_data_reg;
    rsp_resp_next = rsp_resp_reg;
    discard_next  = discard_reg;
    case (state_reg)
      IDLE: begin
        if (req_valid) begin
          addr_next    = req_addr;
          wdata_next   = req_write ? req_wdata : 32'd0;
          awvalid_next = req_write;
          wvalid_next  = req_write;
          arvalid_next = !req_write;
          state_next   = req_write ? WRITE : READ;
        end
      end
      WRITE: begin
        if (m_axil_awready) begin
          awvalid_next = 1'b0;
        end
        if (m_axil_wready) begin
          wvalid_next = 1'b0;
        end
        if (bready_reg) begin
          if (m_axil_bvalid) begin
            bready_next   = 1'b0;
            rsp_data_next = 32'd0;
            rsp_resp_next = m_axil_bresp;
            state_next    = RESPOND;
          end
        end else if (aw_done && w_done) begin
          bready_next = 1'b1;
        end
      end
      READ: begin
        if (rready_reg) begin
          if (m_axil_rvalid) begin
            rready_next   = 1'b0;
            // An erroring read returns zero data.
            rsp_data_next = m_axil_rresp[1] ? 32'd0 : m_axil_rdata;
            rsp_resp_next = m_axil_rresp;
            state_next    = RESPOND;
          end
        end else if (m_axil_arready) begin
          arvalid_next = 1'b0;
          rready_next  = 1'b1;
        end
      end
      default: begin
        if (discard_reg || !rsp_busy) begin
          state_next = IDLE;
        end
      end
    endcase
    // A link reset loses the tck side's view of this access, so its response must not
    // reach a later one.
    if (state_next == IDLE) begin
      discard_next = 1'b0;
    end else if (lr_clk) begin
      discard_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= IDLE;
      awvalid_reg  <= 1'b0;
      wvalid_reg   <= 1'b0;
      bready_reg   <= 1'b0;
      arvalid_reg  <= 1'b0;
      rready_reg   <= 1'b0;
      addr_reg     <= {ADDR_W{1'b0}};
      wdata_reg    <= 32'd0;
      rsp_data_reg <= 32'd0;
      rsp_resp_reg <= 2'b00;
      discard_reg  <= 1'b0;
    end else begin
      state_reg    <= state_next;
      awvalid_reg  <= awvalid_next;
      wvalid_reg   <= wvalid_next;
      bready_reg   <= bready_next;
      arvalid_reg  <= arvalid_next;
      rready_reg   <= rready_next;
      addr_reg     <= addr_next;
      wdata_reg    <= wdata_next;
      rsp_data_reg <= rsp_data_next;
      rsp_resp_reg <= rsp_resp_next;
      discard_reg  <= discard_next;
    end
  end

  assign m_axil_awvalid = awvalid_reg;
  assign m_axil_awaddr  = addr_reg;
  assign m_axil_awprot  = `APRON_JTAG_AXPROT;
  assign m_axil_wvalid  = wvalid_reg;
  assign m_axil_wdata   = wdata_reg;
  assign m_axil_wstrb   = `APRON_JTAG_WSTRB;
  assign m_axil_bready  = bready_reg;
  assign m_axil_arvalid = arvalid_reg;
  assign m_axil_araddr  = addr_reg;
  assign m_axil_arprot  = `APRON_JTAG_AXPROT;
  assign m_axil_rready  = rready_reg;

endmodule
