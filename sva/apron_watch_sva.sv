// Bound checker of apron_watch at its ports: the AXI4-Lite handshakes of its bus on both sides
// (valid held until ready with a stable payload), the slave's ready and response timing (block
// specification, "Register map", Protocol): one response per write and per read and none
// without one, a holding register freed only with its write's response, responses cleared by
// reset; and the trigger outputs' relation to each other.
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

  // Holding registers, in counts: a write is performed, and its address and data word leave
  // their holding registers, in the cycle before its response rises (BVALID), so the writes
  // performed are the responses taken plus the one waiting. An address or a data word taken
  // and not yet performed is held; AWREADY and WREADY are high exactly while none is held. A
  // slave that performs a second write while a response waits frees the holding registers
  // with no response of its own, and its ready rises with one write still unanswered.
  wire [31:0] writes_performed = b_count + 32'(s_axil_bvalid);
  wire [31:0] addrs_held = aw_count - writes_performed;
  wire [31:0] words_held = w_count - writes_performed;
  wire        pair_held = addrs_held != 0 && words_held != 0;

  a_addrs_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) addrs_held <= 1)
  else
    $error(
        "watch bus: %0d addresses taken, %0d writes performed (responses taken and waiting)",
        aw_count,
        writes_performed
    );

  a_words_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) words_held <= 1)
  else
    $error(
        "watch bus: %0d data words taken, %0d writes performed (responses taken and waiting)",
        w_count,
        writes_performed
    );

  a_awready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == (addrs_held == 0))
  else $error("watch bus: AWREADY %0b with %0d addresses held", s_axil_awready, addrs_held);

  a_wready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready == (words_held == 0))
  else $error("watch bus: WREADY %0b with %0d data words held", s_axil_wready, words_held);

  // BVALID's next state: a held pair with no response waiting is performed and answered in
  // the next cycle; no write is performed while a response waits, so BVALID falls after the B
  // handshake and rises only after a held pair met a free response.
  a_write_answered_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pair_held && !s_axil_bvalid |=> s_axil_bvalid)
  else $error("watch bus: no BVALID after a cycle with address and data held and no response");

  a_bvalid_only_after_held_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_axil_bvalid && !pair_held |=> !s_axil_bvalid)
  else $error("watch bus: BVALID rose with no address and data held the cycle before");

  a_bvalid_falls_after_b_taken :
  assert property (@(posedge clk) disable iff (!rst_n) b_taken |=> !s_axil_bvalid)
  else $error("watch bus: BVALID still high after its B handshake (a write performed with it)");

  // Reads: ARREADY is high exactly while no read response waits; the read is performed in the
  // AR handshake cycle and answered in the next one, and RVALID falls after the R handshake.
  a_arready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready == !s_axil_rvalid)
  else $error("watch bus: ARREADY %0b with RVALID %0b", s_axil_arready, s_axil_rvalid);

  a_read_answered_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ar_taken |=> s_axil_rvalid)
  else $error("watch bus: no RVALID in the cycle after an AR handshake");

  a_rvalid_only_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_axil_rvalid && !ar_taken |=> !s_axil_rvalid)
  else $error("watch bus: RVALID rose with no AR handshake the cycle before");

  a_rvalid_falls_after_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) r_taken |=> !s_axil_rvalid)
  else $error("watch bus: RVALID still high after its R handshake");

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
  // The holding-register corners the rules above must allow.
  c_pair_held_while_b_waits :
  cover property (@(posedge clk) disable iff (!rst_n) pair_held && s_axil_bvalid);
  c_aw_with_b :
  cover property (@(posedge clk) disable iff (!rst_n) aw_taken && b_taken);
  c_w_held_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) words_held != 0 && addrs_held == 0);
  c_ar_with_r :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && r_taken);

endmodule

bind apron_watch apron_watch_sva #(
    .XLEN        (XLEN),
    .NUM_CMP     (NUM_CMP),
    .INFLIGHT_MAX(INFLIGHT_MAX),
    .EXT_TIMEBASE(EXT_TIMEBASE)
) u_watch_sva (.*);
