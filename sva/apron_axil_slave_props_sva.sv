// Bound checker of apron_axil_slave's proved properties (formal/apron_axil_regs_fv.sv proves
// them unbounded with the register map): one response per accepted request, held stable until
// taken, and the response code of the register bus's answer (doc/spec.rst, "Register map").
`include "apron_defs.vh"

module apron_axil_slave_props_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        reg_wr_en,
    input logic        reg_wr_err,
    input logic        reg_rd_en,
    input logic        reg_rd_err
);

  // Port-level protocol model: an address and a data word each wait in a holding register; the
  // write is performed in the first cycle with both held and no response waiting; a read is
  // performed in its AR handshake cycle. Requests accepted minus responses taken, per channel.
  logic aw_held;
  logic w_held;
  logic b_wait;
  logic r_wait;
  logic [1:0] b_resp;
  logic [1:0] r_resp;
  logic [2:0] aw_open;
  logic [2:0] w_open;
  logic [2:0] ar_open;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire r_take = s_axil_rvalid && s_axil_rready;
  wire perform = aw_held && w_held && !b_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      b_wait  <= 1'b0;
      r_wait  <= 1'b0;
      aw_open <= 3'd0;
      w_open  <= 3'd0;
      ar_open <= 3'd0;
    end else begin
      if (aw_take) aw_held <= 1'b1;
      else if (perform) aw_held <= 1'b0;
      if (w_take) w_held <= 1'b1;
      else if (perform) w_held <= 1'b0;
      if (perform) b_wait <= 1'b1;
      else if (b_take) b_wait <= 1'b0;
      if (ar_take) r_wait <= 1'b1;
      else if (r_take) r_wait <= 1'b0;
      aw_open <= aw_open + 3'(aw_take) - 3'(b_take);
      w_open  <= w_open + 3'(w_take) - 3'(b_take);
      ar_open <= ar_open + 3'(ar_take) - 3'(r_take);
    end
    if (perform) b_resp <= reg_wr_err ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
    if (ar_take) r_resp <= reg_rd_err ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
  end

  a_props_ready_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready == !aw_held && s_axil_wready == !w_held && s_axil_arready == !r_wait)
  else $error("axil_slave: a ready differs from the holding-register model");

  a_props_write_when_performed :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_en == perform)
  else $error("axil_slave: register write %0b, model %0b", reg_wr_en, perform);

  a_props_read_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_en == ar_take)
  else $error("axil_slave: register read %0b, AR handshake %0b", reg_rd_en, ar_take);

  // One response per accepted request, and none without one.
  a_props_bvalid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid == b_wait)
  else $error("axil_slave: bvalid %0b, model %0b", s_axil_bvalid, b_wait);

  a_props_rvalid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid == r_wait)
  else $error("axil_slave: rvalid %0b, model %0b", s_axil_rvalid, r_wait);

  a_props_one_response_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_open == 3'(aw_held) + 3'(b_wait) && w_open == 3'(w_held) + 3'(b_wait) &&
      ar_open == 3'(r_wait))
  else $error("axil_slave: requests %0d/%0d/%0d open", aw_open, w_open, ar_open);

  // Responses hold, with their payload, until taken.
  a_props_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("axil_slave: write response changed before BREADY");

  a_props_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else $error("axil_slave: read response changed before RREADY");

  // The response code is the register bus's answer when the access was performed.
  a_props_bresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == b_resp)
  else $error("axil_slave: BRESP %0d, register bus answered %0d", s_axil_bresp, b_resp);

  a_props_rresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == r_resp &&
      (r_resp != `APRON_RESP_SLVERR || s_axil_rdata == 32'd0))
  else $error("axil_slave: RRESP %0d, register bus answered %0d", s_axil_rresp, r_resp);

endmodule

bind apron_axil_slave apron_axil_slave_props_sva u_axil_slave_props_sva (.*);
