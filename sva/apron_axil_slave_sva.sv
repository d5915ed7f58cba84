// Bound checker of apron_axil_slave: AXI4-Lite handshake rules on both sides, one response
// per request and none without one, and the one-cycle register bus behind the holding
// registers (doc/spec.rst, "Register map", Protocol).
`include "apron_defs.vh"

module apron_axil_slave_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [`APRON_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [             31:0] s_axil_wdata,
    input logic [              3:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [`APRON_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [             31:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     reg_wr_en,
    input logic [`APRON_ADDR_W-1:0] reg_wr_addr,
    input logic [             31:0] reg_wr_data,
    input logic [              3:0] reg_wr_strb,
    input logic                     reg_wr_err,
    input logic                     reg_rd_en,
    input logic [`APRON_ADDR_W-1:0] reg_rd_addr,
    input logic [             31:0] reg_rd_data,
    input logic                     reg_rd_err
);
  wire aw_taken = s_axil_awvalid && s_axil_awready;
  wire w_taken = s_axil_wvalid && s_axil_wready;
  wire b_taken = s_axil_bvalid && s_axil_bready;
  wire ar_taken = s_axil_arvalid && s_axil_arready;
  wire r_taken = s_axil_rvalid && s_axil_rready;

  // Requests accepted and not yet performed (held), writes performed and not yet answered,
  // reads accepted and not yet answered; the last copy of each held payload.
  logic [2:0] aw_held;
  logic [2:0] w_held;
  logic [2:0] b_owed;
  logic [2:0] r_owed;
  logic [`APRON_ADDR_W-1:0] held_addr;
  logic [31:0] held_data;
  logic [3:0] held_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 3'd0;
      w_held  <= 3'd0;
      b_owed  <= 3'd0;
      r_owed  <= 3'd0;
    end else begin
      aw_held <= aw_held + 3'(aw_taken) - 3'(reg_wr_en);
      w_held  <= w_held + 3'(w_taken) - 3'(reg_wr_en);
      b_owed  <= b_owed + 3'(reg_wr_en) - 3'(b_taken);
      r_owed  <= r_owed + 3'(ar_taken) - 3'(r_taken);
    end
    if (aw_taken) held_addr <= s_axil_awaddr;
    if (w_taken) begin
      held_data <= s_axil_wdata;
      held_strb <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------- master side
  a_aw_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------- slave side
  a_b_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_awready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == (aw_held == 3'd0));

  a_wready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready == (w_held == 3'd0));

  a_arready_when_no_response :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready == !s_axil_rvalid);

  a_one_b_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid == (b_owed == 3'd1));

  a_b_owed_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) b_owed <= 3'd1);

  a_one_r_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid == (r_owed == 3'd1));

  a_r_owed_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) r_owed <= 3'd1);

  a_responses_cleared_by_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);

  // ---------------------------------------------------------------- register bus
  a_write_when_both_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en == ((aw_held != 3'd0) && (w_held != 3'd0) && !s_axil_bvalid));

  a_write_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en |-> reg_wr_addr == held_addr && reg_wr_data == held_data &&
      reg_wr_strb == held_strb);

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en |=> s_axil_bvalid &&
      s_axil_bresp == ($past(
      reg_wr_err
  ) ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY));

  a_read_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rd_en == ar_taken && (!reg_rd_en || reg_rd_addr == s_axil_araddr));

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rd_en |=> s_axil_rvalid &&
      s_axil_rresp == ($past(
      reg_rd_err
  ) ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY) && s_axil_rdata == ($past(
      reg_rd_err
  ) ? 32'd0 : $past(
      reg_rd_data
  )));

endmodule

bind apron_axil_slave apron_axil_slave_sva u_axil_slave_sva (.*);
