// Bound checker of apron_axis_master's proved stream properties (the same ones that
// formal/apron_axis_master_fv.sv proves unbounded): tvalid held until tready, payload stable
// while held, and every accepted beat leaves exactly once (doc/spec.rst, "FIFO and stream").
module apron_axis_master_props_sva #(
    parameter integer WIDTH = 128
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             s_last,
    input logic             m_axis_tvalid,
    input logic             m_axis_tready,
    input logic [WIDTH-1:0] m_axis_tdata,
    input logic             m_axis_tlast
);

  // Beats taken from the source and not yet taken by the sink, and the last beat taken.
  logic [1:0] held_beats;
  logic [WIDTH-1:0] held_data;
  logic held_last;

  wire beat_in = s_valid && s_ready;
  wire beat_out = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) held_beats <= 2'd0;
    else held_beats <= held_beats + 2'(beat_in) - 2'(beat_out);
    if (beat_in) begin
      held_data <= s_data;
      held_last <= s_last;
    end
  end

  a_props_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("axis_master: tvalid fell before tready");

  a_props_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("axis_master: payload changed while held");

  a_props_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else $error("axis_master: tvalid high after reset");

  // No beat lost, duplicated or invented: the slice holds what it took and has not given.
  a_props_held_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) held_beats == 2'(m_axis_tvalid))
  else $error("axis_master: %0d beats held with tvalid %0b", held_beats, m_axis_tvalid);

  a_props_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tdata == held_data && m_axis_tlast == held_last)
  else $error("axis_master: the beat on the stream is not the last one accepted");

  a_props_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (!m_axis_tvalid || m_axis_tready))
  else $error("axis_master: s_ready depends on more than tvalid and tready");

endmodule

bind apron_axis_master apron_axis_master_props_sva #(.WIDTH(WIDTH)) u_axis_master_props_sva (.*);
