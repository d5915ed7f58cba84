// apron_axi_check capture stage: one register on every observed pin and on the port's reset,
// so every rule judges registered pins and the checker stays off the port's timing paths.

module apron_axi_check_capture #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 64,
    parameter integer ID_W   = 4
) (
    input wire clk,
    input wire rst_n,
    input wire port_aresetn,
    input wire [ID_W-1:0] axi_awid,
    input wire [ADDR_W-1:0] axi_awaddr,
    input wire [7:0] axi_awlen,
    input wire [2:0] axi_awsize,
    input wire [1:0] axi_awburst,
    input wire axi_awlock,
    input wire [3:0] axi_awcache,
    input wire [2:0] axi_awprot,
    input wire [3:0] axi_awqos,
    input wire [3:0] axi_awregion,
    input wire axi_awvalid,
    input wire axi_awready,
    input wire [DATA_W-1:0] axi_wdata,
    input wire [DATA_W/8-1:0] axi_wstrb,
    input wire axi_wlast,
    input wire axi_wvalid,
    input wire axi_wready,
    input wire [ID_W-1:0] axi_bid,
    input wire [1:0] axi_bresp,
    input wire axi_bvalid,
    input wire axi_bready,
    input wire [ID_W-1:0] axi_arid,
    input wire [ADDR_W-1:0] axi_araddr,
    input wire [7:0] axi_arlen,
    input wire [2:0] axi_arsize,
    input wire [1:0] axi_arburst,
    input wire axi_arlock,
    input wire [3:0] axi_arcache,
    input wire [2:0] axi_arprot,
    input wire [3:0] axi_arqos,
    input wire [3:0] axi_arregion,
    input wire axi_arvalid,
    input wire axi_arready,
    input wire [ID_W-1:0] axi_rid,
    input wire [DATA_W-1:0] axi_rdata,
    input wire [1:0] axi_rresp,
    input wire axi_rlast,
    input wire axi_rvalid,
    input wire axi_rready,
    output wire cap_aresetn,
    output wire [ID_W-1:0] cap_awid,
    output wire [ADDR_W-1:0] cap_awaddr,
    output wire [7:0] cap_awlen,
    output wire [2:0] cap_awsize,
    output wire [1:0] cap_awburst,
    output wire cap_awlock,
    output wire [3:0] cap_awcache,
    output wire [2:0] cap_awprot,
    output wire [3:0] cap_awqos,
    output wire [3:0] cap_awregion,
    output wire cap_awvalid,
    output wire cap_awready,
    output wire [DATA_W-1:0] cap_wdata,
    output wire [DATA_W/8-1:0] cap_wstrb,
    output wire cap_wlast,
    output wire cap_wvalid,
    output wire cap_wready,
    output wire [ID_W-1:0] cap_bid,
    output wire [1:0] cap_bresp,
    output wire cap_bvalid,
    output wire cap_bready,
    output wire [ID_W-1:0] cap_arid,
    output wire [ADDR_W-1:0] cap_araddr,
    output wire [7:0] cap_arlen,
    output wire [2:0] cap_arsize,
    output wire [1:0] cap_arburst,
    output wire cap_arlock,
    output wire [3:0] cap_arcache,
    output wire [2:0] cap_arprot,
    output wire [3:0] cap_arqos,
    output wire [3:0] cap_arregion,
    output wire cap_arvalid,
    output wire cap_arready,
    output wire [ID_W-1:0] cap_rid,
    output wire [DATA_W-1:0] cap_rdata,
    output wire [1:0] cap_rresp,
    output wire cap_rlast,
    output wire cap_rvalid,
    output wire cap_rready
);

  // Handshake bits and the port's reset: reset to an idle port out of reset, so the first
  // cycle after reset has no beat and is not a port-reset cycle (a checker reset alone must
  // not look like a reset of the port; the trackers' sync wait covers what was in flight).
  reg aresetn_reg;
  reg awvalid_reg;
  reg awready_reg;
  reg wvalid_reg;
  reg wready_reg;
  reg bvalid_reg;
  reg bready_reg;
  reg arvalid_reg;
  reg arready_reg;
  reg rvalid_reg;
  reg rready_reg;

  // Payloads: judged only with their VALID or after a handshake bit, so they carry no reset.
  reg [ID_W-1:0] awid_reg;
  reg [ADDR_W-1:0] awaddr_reg;
  reg [7:0] awlen_reg;
  reg [2:0] awsize_reg;
  reg [1:0] awburst_reg;
  reg awlock_reg;
  reg [3:0] awcache_reg;
  reg [2:0] awprot_reg;
  reg [3:0] awqos_reg;
  reg [3:0] awregion_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [DATA_W/8-1:0] wstrb_reg;
  reg wlast_reg;
  reg [ID_W-1:0] bid_reg;
  reg [1:0] bresp_reg;
  reg [ID_W-1:0] arid_reg;
  reg [ADDR_W-1:0] araddr_reg;
  reg [7:0] arlen_reg;
  reg [2:0] arsize_reg;
  reg [1:0] arburst_reg;
  reg arlock_reg;
  reg [3:0] arcache_reg;
  reg [2:0] arprot_reg;
  reg [3:0] arqos_reg;
  reg [3:0] arregion_reg;
  reg [ID_W-1:0] rid_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg [1:0] rresp_reg;
  reg rlast_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aresetn_reg <= 1'b1;
      awvalid_reg <= 1'b0;
      awready_reg <= 1'b0;
      wvalid_reg  <= 1'b0;
      wready_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      bready_reg  <= 1'b0;
      arvalid_reg <= 1'b0;
      arready_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      rready_reg  <= 1'b0;
    end else begin
      aresetn_reg <= port_aresetn;
      awvalid_reg <= axi_awvalid;
      awready_reg <= axi_awready;
      wvalid_reg  <= axi_wvalid;
      wready_reg  <= axi_wready;
      bvalid_reg  <= axi_bvalid;
      bready_reg  <= axi_bready;
      arvalid_reg <= axi_arvalid;
      arready_reg <= axi_arready;
      rvalid_reg  <= axi_rvalid;
      rready_reg  <= axi_rready;
    end
  end

  always @(posedge clk) begin
    awid_reg <= axi_awid;
    awaddr_reg <= axi_awaddr;
    awlen_reg <= axi_awlen;
    awsize_reg <= axi_awsize;
    awburst_reg <= axi_awburst;
    awlock_reg <= axi_awlock;
    awcache_reg <= axi_awcache;
    awprot_reg <= axi_awprot;
    awqos_reg <= axi_awqos;
    awregion_reg <= axi_awregion;
    wdata_reg <= axi_wdata;
    wstrb_reg <= axi_wstrb;
    wlast_reg <= axi_wlast;
    bid_reg <= axi_bid;
    bresp_reg <= axi_bresp;
    arid_reg <= axi_arid;
    araddr_reg <= axi_araddr;
    arlen_reg <= axi_arlen;
    arsize_reg <= axi_arsize;
    arburst_reg <= axi_arburst;
    arlock_reg <= axi_arlock;
    arcache_reg <= axi_arcache;
    arprot_reg <= axi_arprot;
    arqos_reg <= axi_arqos;
    arregion_reg <= axi_arregion;
    rid_reg <= axi_rid;
    rdata_reg <= axi_rdata;
    rresp_reg <= axi_rresp;
    rlast_reg <= axi_rlast;
  end

  assign cap_aresetn = aresetn_reg;
  assign cap_awid = awid_reg;
  assign cap_awaddr = awaddr_reg;
  assign cap_awlen = awlen_reg;
  assign cap_awsize = awsize_reg;
  assign cap_awburst = awburst_reg;
  assign cap_awlock = awlock_reg;
  assign cap_awcache = awcache_reg;
  assign cap_awprot = awprot_reg;
  assign cap_awqos = awqos_reg;
  assign cap_awregion = awregion_reg;
  assign cap_awvalid = awvalid_reg;
  assign cap_awready = awready_reg;
  assign cap_wdata = wdata_reg;
  assign cap_wstrb = wstrb_reg;
  assign cap_wlast = wlast_reg;
  assign cap_wvalid = wvalid_reg;
  assign cap_wready = wready_reg;
  assign cap_bid = bid_reg;
  assign cap_bresp = bresp_reg;
  assign cap_bvalid = bvalid_reg;
  assign cap_bready = bready_reg;
  assign cap_arid = arid_reg;
  assign cap_araddr = araddr_reg;
  assign cap_arlen = arlen_reg;
  assign cap_arsize = arsize_reg;
  assign cap_arburst = arburst_reg;
  assign cap_arlock = arlock_reg;
  assign cap_arcache = arcache_reg;
  assign cap_arprot = arprot_reg;
  assign cap_arqos = arqos_reg;
  assign cap_arregion = arregion_reg;
  assign cap_arvalid = arvalid_reg;
  assign cap_arready = arready_reg;
  assign cap_rid = rid_reg;
  assign cap_rdata = rdata_reg;
  assign cap_rresp = rresp_reg;
  assign cap_rlast = rlast_reg;
  assign cap_rvalid = rvalid_reg;
  assign cap_rready = rready_reg;

endmodule
