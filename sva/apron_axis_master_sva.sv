// Bound checker for apron_axis_master: AXI4-Stream master rules (tvalid held until the
// handshake, payload stable while stalled) and the register-slice load rule.
module apron_axis_master_sva #(
    parameter integer WIDTH = 128
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             s_last,
    input wire             m_axis_tvalid,
    input wire             m_axis_tready,
    input wire [WIDTH-1:0] m_axis_tdata,
    input wire             m_axis_tlast
);

  wire stalled = m_axis_tvalid && !m_axis_tready;

  a_tvalid_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else $error("axis_master: tvalid high in the first cycle after reset");

  // AXI4-Stream: once tvalid is high it stays high until the beat is taken.
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> m_axis_tvalid)
  else $error("axis_master: tvalid dropped before the handshake");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("axis_master: tdata or tlast changed while stalled");

  // The slice loads whenever its register is empty or being read, never waiting on tready.
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (!m_axis_tvalid || m_axis_tready))
  else
    $error(
        "axis_master: s_ready is %0b with tvalid %0b tready %0b",
        s_ready,
        m_axis_tvalid,
        m_axis_tready
    );

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_ready |=>
      m_axis_tvalid && m_axis_tdata == $past(
      s_data
  ) && m_axis_tlast == $past(
      s_last
  ))
  else $error("axis_master: the offered beat was not loaded");

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !s_valid && s_ready |=> !m_axis_tvalid)
  else $error("axis_master: tvalid high with nothing loaded");

endmodule

bind apron_axis_master apron_axis_master_sva #(.WIDTH(WIDTH)) u_axis_master_sva (.*);
