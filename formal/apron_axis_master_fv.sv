// Formal harness of apron_axis_master (doc/spec.rst, "FIFO and stream"): free source, sink
// and reset; tvalid held until tready, payload stable while held, and every accepted beat
// leaves exactly once, as immediate assertions for sby. Only the slice's ports are observed.
module apron_axis_master_fv #(
    parameter integer WIDTH = 128
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             s_last,
    input wire             m_axis_tready
);

  wire             s_ready;
  wire             m_axis_tvalid;
  wire [WIDTH-1:0] m_axis_tdata;
  wire             m_axis_tlast;

  apron_axis_master #(
      .WIDTH(WIDTH)
  ) u_axis_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_data       (s_data),
      .s_last       (s_last),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset included (reset in operation); the run starts in reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // Beats taken from the source and not yet taken by the sink (0 or 1 for a one-entry slice),
  // and the last beat taken from the source.
  reg  [      1:0] f_held;
  reg  [WIDTH-1:0] f_data;
  reg              f_last;

  wire             f_in = s_valid && s_ready;
  wire             f_out = m_axis_tvalid && m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) f_held <= 2'd0;
    else f_held <= f_held + {1'b0, f_in} - {1'b0, f_out};
    if (f_in) begin
      f_data <= s_data;
      f_last <= s_last;
    end
  end

  // ------------------------------------------------------------------ properties
  always @(posedge clk) begin
    if (f_past_valid && $past(rst_n)) begin
      // AXI4-Stream: tvalid stays high until the beat is taken, and the beat does not change.
      if ($past(m_axis_tvalid && !m_axis_tready)) begin
        a_tvalid_held : assert (m_axis_tvalid);
        a_payload_stable :
        assert (m_axis_tdata == $past(m_axis_tdata) && m_axis_tlast == $past(m_axis_tlast));
      end
    end
    if (f_past_valid && !$past(rst_n)) begin
      a_empty_after_reset : assert (!m_axis_tvalid);
    end
  end

  always @(*) begin
    if (f_past_valid && rst_n) begin
      // No beat lost, none duplicated or invented: the slice holds what it took and not yet gave.
      a_held_is_valid : assert (f_held == {1'b0, m_axis_tvalid});
      a_held_beat : assert (!m_axis_tvalid || (m_axis_tdata == f_data && m_axis_tlast == f_last));
      // Ready depends only on the slice's state and tready, so it never waits on s_valid.
      a_ready_rule : assert (s_ready == (!m_axis_tvalid || m_axis_tready));
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_stall_then_take : cover ($past(m_axis_tvalid && !m_axis_tready) && f_out);
      c_back_to_back : cover ($past(f_out) && f_out && f_in);
    end
  end

endmodule
