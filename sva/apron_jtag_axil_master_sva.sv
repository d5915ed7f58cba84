// Bound checker of apron_jtag_axil_master: AXI4-Lite master rules (valid held until its
// handshake, address and data stable meanwhile, a ready only while its response is awaited)
// and one access at a time.
module apron_jtag_axil_master_sva #(
    parameter integer ADDR_W = 32
) (
    input wire              clk,
    input wire              rst_n,
    input wire              m_axil_awvalid,
    input wire              m_axil_awready,
    input wire [ADDR_W-1:0] m_axil_awaddr,
    input wire              m_axil_wvalid,
    input wire              m_axil_wready,
    input wire [      31:0] m_axil_wdata,
    input wire              m_axil_bready,
    input wire              m_axil_arvalid,
    input wire              m_axil_arready,
    input wire [ADDR_W-1:0] m_axil_araddr,
    input wire              m_axil_rready,
    input wire              req_valid,
    input wire              req_ready,
    input wire [       1:0] state_reg
);

  a_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axil_awvalid && !m_axil_wvalid && !m_axil_arvalid
      && !m_axil_bready && !m_axil_rready)
  else $error("jtag_axil_master: a valid or ready high after reset");

  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axil_awvalid && !m_axil_awready |=>
      m_axil_awvalid && $stable(
      m_axil_awaddr
  ))
  else $error("jtag_axil_master: awvalid or awaddr changed before the handshake");

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axil_wvalid && !m_axil_wready |=>
      m_axil_wvalid && $stable(
      m_axil_wdata
  ))
  else $error("jtag_axil_master: wvalid or wdata changed before the handshake");

  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axil_arvalid && !m_axil_arready |=>
      m_axil_arvalid && $stable(
      m_axil_araddr
  ))
  else $error("jtag_axil_master: arvalid or araddr changed before the handshake");

  a_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((m_axil_awvalid || m_axil_wvalid || m_axil_bready) && (m_axil_arvalid || m_axil_rready)))
  else $error("jtag_axil_master: a read and a write at once");

  a_bready_after_address_and_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_axil_bready |-> !m_axil_awvalid && !m_axil_wvalid)
  else $error("jtag_axil_master: bready before the write address and data were taken");

  a_rready_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) m_axil_rready |-> !m_axil_arvalid)
  else $error("jtag_axil_master: rready before the read address was taken");

  a_request_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> state_reg == 2'd0)
  else $error("jtag_axil_master: a request presented while an access is in progress");

  a_ready_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> state_reg == 2'd0)
  else $error("jtag_axil_master: ready to take a request while busy");

endmodule

bind apron_jtag_axil_master apron_jtag_axil_master_sva #(
    .ADDR_W(ADDR_W)
) u_jtag_axil_master_sva (.*);
