// Bound checker of apron_axi_check at its ports: the AXI4-Lite responses of its bus, and the
// error outputs' relation to each other (a trigger is an error pulse) and to reset.
module apron_axi_check_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        error_pulse,
    input wire        trigger,
    input wire        irq
);

  a_trigger_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |-> error_pulse)
  else $error("axi_check: trigger without error_pulse");

  a_outputs_after_reset :
  assert property (@(posedge clk) !rst_n |=> !error_pulse && !trigger && !irq)
  else $error("axi_check: an error output right after reset");

  a_responses_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  )) and(s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  )))
  else $error("axi_check bus: a response changed before its ready");

  a_slverr_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0)
  else $error("axi_check bus: SLVERR read with data %h", s_axil_rdata);

  c_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) trigger);

endmodule
