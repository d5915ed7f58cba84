// Bound checker of apron_watch at its ports: the AXI4-Lite handshakes of its bus on both sides
// (valid held until ready with a stable payload, one response per request and none without
// one, responses cleared by reset) and the trigger outputs' relation to each other.
module apron_watch_sva #(
    parameter integer XLEN         = 32,
    parameter integer NUM_CMP      = 4,
    parameter integer INFLIGHT_MAX = 4,
    parameter integer EXT_TIMEBASE = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_axil_awvalid,
    input wire               s_axil_awready,
    input wire [       11:0] s_axil_awaddr,
    input wire               s_axil_wvalid,
    input wire               s_axil_wready,
    input wire [       31:0] s_axil_wdata,
    input wire [        3:0] s_axil_wstrb,
    input wire               s_axil_bvalid,
    input wire               s_axil_bready,
    input wire [        1:0] s_axil_bresp,
    input wire               s_axil_arvalid,
    input wire               s_axil_arready,
    input wire [       11:0] s_axil_araddr,
    input wire               s_axil_rvalid,
    input wire               s_axil_rready,
    input wire [       31:0] s_axil_rdata,
    input wire [        1:0] s_axil_rresp,
    input wire [NUM_CMP-1:0] trig_pulse,
    input wire               trig_out,
    input wire               irq
);
  wire aw_taken = s_axil_awvalid && s_axil_awready;
  wire w_taken = s_axil_wvalid && s_axil_wready;
  wire b_taken = s_axil_bvalid && s_axil_bready;
  wire ar_taken = s_axil_arvalid && s_axil_arready;
  wire r_taken = s_axil_rvalid && s_axil_rready;

  // Requests taken and responses taken: a write is answered once both halves are in.
  int unsigned aw_count, w_count, b_count, ar_count, r_count;
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(aw_taken);
      w_count  <= w_count + 32'(w_taken);
      b_count  <= b_count + 32'(b_taken);
      ar_count <= ar_count + 32'(ar_taken);
      r_count  <= r_count + 32'(r_taken);
    end
  end
  wire [31:0] writes_in = aw_count < w_count ? aw_count : w_count;

  // ---------------------------------------------------------------- master side
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("watch bus: AW request changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("watch bus: W request changed before WREADY");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("watch bus: AR request changed before ARREADY");

  // ---------------------------------------------------------------- slave side
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("watch bus: B response dropped or changed before BREADY");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("watch bus: R response dropped or changed before RREADY");

  a_b_only_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> b_count < writes_in)
  else $error("watch bus: a write response with no write taken");

  a_r_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_count < ar_count)
  else $error("watch bus: a read response with no read taken");

  a_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1)
  else $error("watch bus: %0d reads outstanding", ar_count - r_count);

  // A write may be issued before the previous write's response: one performed and waiting for
  // BREADY, and one whose address and data sit in the holding registers. With no response
  // waiting a held pair is performed at once, so at most one is taken and unanswered. Each
  // holding register keeps one request, so the same bound holds for addresses and for data
  // words taken alone.
  wire [31:0] writes_max = s_axil_bvalid ? 32'd2 : 32'd1;

  a_writes_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) writes_in - b_count <= writes_max)
  else
    $error("watch bus: %0d writes outstanding with BVALID %0b", writes_in - b_count, s_axil_bvalid);

  a_halves_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - b_count <= writes_max && w_count - b_count <= writes_max)
  else
    $error(
        "watch bus: %0d addresses and %0d data words outstanding with BVALID %0b",
        aw_count - b_count,
        w_count - b_count,
        s_axil_bvalid
    );

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)
  else $error("watch bus: a write response code other than OKAY or SLVERR");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10)
  else $error("watch bus: a read response code other than OKAY or SLVERR");

  a_slverr_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0)
  else $error("watch bus: SLVERR read with data %h", s_axil_rdata);

  a_responses_cleared_by_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid)
  else $error("watch bus: a response right after reset");

  // ---------------------------------------------------------------- triggers
  a_trig_out_has_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trig_out |-> trig_pulse != '0)
  else $error("watch: trig_out with no trig_pulse bit");

  a_outputs_after_reset :
  assert property (@(posedge clk) !rst_n |=> trig_pulse == '0 && !trig_out && !irq)
  else $error("watch: trigger or irq output right after reset");

  c_trig_out :
  cover property (@(posedge clk) disable iff (!rst_n) trig_out);
  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bresp == 2'b10);

endmodule

bind apron_watch apron_watch_sva #(
    .XLEN        (XLEN),
    .NUM_CMP     (NUM_CMP),
    .INFLIGHT_MAX(INFLIGHT_MAX),
    .EXT_TIMEBASE(EXT_TIMEBASE)
) u_watch_sva (.*);
