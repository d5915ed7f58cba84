// apron-trace AXI4-Lite slave: AW and W holding registers, one write and one read at a time,
// onto a one-cycle register bus whose error answer becomes SLVERR.
`include "apron_defs.vh"

module apron_axil_slave (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_axil_awvalid,
    output wire                     s_axil_awready,
    input  wire [`APRON_ADDR_W-1:0] s_axil_awaddr,
    // Protection attributes do not change any access of this register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     s_axil_wvalid,
    output wire                     s_axil_wready,
    input  wire [             31:0] s_axil_wdata,
    input  wire [              3:0] s_axil_wstrb,
    output wire                     s_axil_bvalid,
    input  wire                     s_axil_bready,
    output wire [              1:0] s_axil_bresp,
    input  wire                     s_axil_arvalid,
    output wire                     s_axil_arready,
    input  wire [`APRON_ADDR_W-1:0] s_axil_araddr,
    // Protection attributes do not change any access of this register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     s_axil_rvalid,
    input  wire                     s_axil_rready,
    output wire [             31:0] s_axil_rdata,
    output wire [              1:0] s_axil_rresp,
    output wire                     reg_wr_en,
    output wire [`APRON_ADDR_W-1:0] reg_wr_addr,
    output wire [             31:0] reg_wr_data,
    output wire [              3:0] reg_wr_strb,
    input  wire                     reg_wr_err,
    output wire                     reg_rd_en,
    output wire [`APRON_ADDR_W-1:0] reg_rd_addr,
    input  wire [             31:0] reg_rd_data,
    input  wire                     reg_rd_err
);

  // ---------------------------------------------------------------- state
  reg                      aw_held_reg;
  reg                      aw_held_next;
  reg  [`APRON_ADDR_W-1:0] aw_addr_reg;
  reg  [`APRON_ADDR_W-1:0] aw_addr_next;
  reg                      w_held_reg;
  reg                      w_held_next;
  reg  [             31:0] w_data_reg;
  reg  [             31:0] w_data_next;
  reg  [              3:0] w_strb_reg;
  reg  [              3:0] w_strb_next;
  reg                      bvalid_reg;
  reg                      bvalid_next;
  reg  [              1:0] bresp_reg;
  reg  [              1:0] bresp_next;
  reg                      rvalid_reg;
  reg                      rvalid_next;
  reg  [             31:0] rdata_reg;
  reg  [             31:0] rdata_next;
  reg  [              1:0] rresp_reg;
  reg  [              1:0] rresp_next;

  // ---------------------------------------------------------------- write channel
  wire                     aw_take;
  wire                     w_take;
  wire                     write_now;

  assign s_axil_awready = !aw_held_reg;
  assign s_axil_wready  = !w_held_reg;
  assign aw_take        = s_axil_awvalid && !aw_held_reg;
  assign w_take         = s_axil_wvalid && !w_held_reg;
  // Both halves held and the previous response taken: the write happens in this cycle.
  assign write_now      = aw_held_reg && w_held_reg && !bvalid_reg;

  assign reg_wr_en      = write_now;
  assign reg_wr_addr    = aw_addr_reg;
  assign reg_wr_data    = w_data_reg;
  assign reg_wr_strb    = w_strb_reg;

  always @* begin
    aw_held_next = aw_held_reg;
    aw_addr_next = aw_addr_reg;
    w_held_next  = w_held_reg;
    w_data_next  = w_data_reg;
    w_strb_next  = w_strb_reg;
    bvalid_next  = bvalid_reg;
    bresp_next   = bresp_reg;
    if (aw_take) begin
      aw_held_next = 1'b1;
      aw_addr_next = s_axil_awaddr;
    end
    if (w_take) begin
      w_held_next = 1'b1;
      w_data_next = s_axil_wdata;
      w_strb_next = s_axil_wstrb;
    end
    if (write_now) begin
      aw_held_next = 1'b0;
      w_held_next  = 1'b0;
      bvalid_next  = 1'b1;
      bresp_next   = reg_wr_err ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
    end else if (bvalid_reg && s_axil_bready) begin
      bvalid_next = 1'b0;
    end
  end

  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp  = bresp_reg;

  // ---------------------------------------------------------------- read channel
  wire read_now;

  assign s_axil_arready = !rvalid_reg;
  assign read_now       = s_axil_arvalid && !rvalid_reg;
  assign reg_rd_en      = read_now;
  assign reg_rd_addr    = s_axil_araddr;

  always @* begin
    rvalid_next = rvalid_reg;
    rdata_next  = rdata_reg;
    rresp_next  = rresp_reg;
    if (read_now) begin
      rvalid_next = 1'b1;
      // An erroring read returns zero data.
      rdata_next  = reg_rd_err ? 32'd0 : reg_rd_data;
      rresp_next  = reg_rd_err ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
    end else if (rvalid_reg && s_axil_rready) begin
      rvalid_next = 1'b0;
    end
  end

  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata  = rdata_reg;
  assign s_axil_rresp  = rresp_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      aw_addr_reg <= {`APRON_ADDR_W{1'b0}};
      w_held_reg  <= 1'b0;
      w_data_reg  <= 32'd0;
      w_strb_reg  <= 4'd0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= `APRON_RESP_OKAY;
      rvalid_reg  <= 1'b0;
      rdata_reg   <= 32'd0;
      rresp_reg   <= `APRON_RESP_OKAY;
    end else begin
      aw_held_reg <= aw_held_next;
      aw_addr_reg <= aw_addr_next;
      w_held_reg  <= w_held_next;
      w_data_reg  <= w_data_next;
      w_strb_reg  <= w_strb_next;
      bvalid_reg  <= bvalid_next;
      bresp_reg   <= bresp_next;
      rvalid_reg  <= rvalid_next;
      rdata_reg   <= rdata_next;
      rresp_reg   <= rresp_next;
    end
  end

endmodule
