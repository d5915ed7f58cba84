// Bound checker for apron_funnel at its ports and enable bits: the funnel's side of every s_axis
// input (tready 0 in reset, kept high until a take or a re-enable), AXI4-Stream rules on m_axis
// (tid included), the shared time stepping by one, the run structure of the merged stream, and
// every record out being one taken on its input, once and in order.
module apron_funnel_sva #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [            NUM_SOURCES-1:0] s_axis_tvalid,
    input wire [            NUM_SOURCES-1:0] s_axis_tready,
    input wire [NUM_SOURCES*TDATA_WIDTH-1:0] s_axis_tdata,
    input wire [            NUM_SOURCES-1:0] s_axis_tlast,
    input wire                               m_axis_tvalid,
    input wire                               m_axis_tready,
    input wire [            TDATA_WIDTH-1:0] m_axis_tdata,
    input wire                               m_axis_tlast,
    input wire [                        2:0] m_axis_tid,
    input wire [                       63:0] ts_value,
    input wire [            NUM_SOURCES-1:0] ctrl_enable
);

  localparam integer N = NUM_SOURCES;
  localparam integer W = TDATA_WIDTH;
  localparam [3:0] RecSource = 4'd8;
  localparam [3:0] RecMalformed = 4'd15;
  // Records taken and not yet matched, per input. A disabled input discards without bound
  // while its queued records wait for the output, so the window is only a memory bound: a
  // record still queued behind this many later takes would be reported as unknown.
  localparam integer Window = 65536;

  wire m_stalled = m_axis_tvalid && !m_axis_tready;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_input
      // A monitor is reset apart from its input, so it may drop tvalid of a record held off by
      // tready, without a handshake: the source's hold rule is not checked. Such a record is
      // never taken, so it can leave only by failing a_record_known below. The funnel's side:
      // room comes from the level, which only a take raises, so tready stays high until a take,
      // whatever tvalid does, except when the input is enabled again (its FIFO may be full).
      a_s_tready_kept :
      assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready[g] && !s_axis_tvalid[g]
          |=> s_axis_tready[g] || $rose(
          ctrl_enable[g]
      ))
      else $error("funnel: s_axis_tready[%0d] fell without a record taken", g);
      // no record is taken in a reset cycle, the first included: it would be cleared
      a_s_tready_in_reset :
      assert property (@(posedge clk) !rst_n |-> !s_axis_tready[g])
      else $error("funnel: s_axis_tready[%0d] high with rst_n low", g);
    end
  endgenerate

  a_m_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else $error("funnel: m_axis_tvalid high in the first cycle after reset");

  a_m_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_stalled |=> m_axis_tvalid)
  else $error("funnel: m_axis_tvalid dropped before the handshake");

  a_m_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_stalled |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tid
  ))
  else $error("funnel: m_axis payload or tid changed while stalled");

  a_ts_in_reset :
  assert property (@(posedge clk) !rst_n |-> ts_value == 64'hFFFF_FFFF_FFFF_FFFF)
  else $error("funnel: ts_value %h in reset", ts_value);

  // Stream structure and record identity, checked at each beat taken.
  logic [W-1:0] taken[N][$];
  bit defined = 1'b0;
  bit in_run;
  logic [2:0] run_tid;
  logic [63:0] last_ts;
  wire source_beat = m_axis_tdata[3:0] == RecSource;

  // A record out is a taken one with its type kept or rewritten to MALFORMED.
  function automatic bit same_record(logic [W-1:0] taken_data, logic [W-1:0] out_data);
    return taken_data[W-1:4] == out_data[W-1:4] &&
        (taken_data[3:0] == out_data[3:0] || out_data[3:0] == RecMalformed);
  endfunction

  function automatic int find_taken(int input_index, logic [W-1:0] data);
    for (int k = 0; k < taken[input_index].size(); k++)
    if (same_record(taken[input_index][k], data)) return k;
    return -1;
  endfunction

  function automatic void drop_taken(int input_index, int through);
    for (int k = 0; k <= through; k++) void'(taken[input_index].pop_front());
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) taken[i].delete();
      defined <= 1'b1;
      in_run  <= 1'b0;
      last_ts <= ts_value;
    end else if (defined) begin
      a_ts_step :
      assert (ts_value == last_ts + 64'd1)
      else $error("funnel: ts_value %0d after %0d", ts_value, last_ts);
      last_ts <= ts_value;
      if (m_axis_tvalid && m_axis_tready) begin
        a_tid_range :
        assert (int'(m_axis_tid) < N)
        else $error("funnel: tid %0d", m_axis_tid);
        if (!in_run) begin
          a_opens_with_source :
          assert (source_beat && !m_axis_tdata[8] && m_axis_tdata[6:4] == m_axis_tid &&
                  !m_axis_tlast)
          else
            $error("funnel: a run does not start with an opening SOURCE record: %h", m_axis_tdata);
          in_run  <= 1'b1;
          run_tid <= m_axis_tid;
        end else begin
          a_tid_constant :
          assert (m_axis_tid == run_tid)
          else $error("funnel: tid %0d within the run of %0d", m_axis_tid, run_tid);
          // a record is the oldest taken on its input not yet out (the ones skipped were
          // discarded by a disabled input); a SOURCE-typed beat inside a run is always the
          // run's closing record (an input record of type 8 leaves as MALFORMED)
          if (source_beat) begin
            a_closing_source :
            assert (m_axis_tdata[8] && m_axis_tlast && m_axis_tdata[6:4] == run_tid)
            else $error("funnel: a SOURCE record inside a run that is not its closing one");
          end else begin
            a_record_known :
            assert (find_taken(int'(m_axis_tid), m_axis_tdata) >= 0)
            else
              $error(
                  "funnel: record %h out for input %0d was never taken there, or is out twice or out of order",
                  m_axis_tdata,
                  m_axis_tid
              );
            drop_taken(int'(m_axis_tid), find_taken(int'(m_axis_tid), m_axis_tdata));
          end
          if (m_axis_tlast) in_run <= 1'b0;
        end
      end
      for (int i = 0; i < N; i++) begin
        if (s_axis_tvalid[i] && s_axis_tready[i]) begin
          taken[i].push_back(s_axis_tdata[i*W+:W]);
          if (taken[i].size() > Window) void'(taken[i].pop_front());
        end
      end
    end
  end

endmodule

bind apron_funnel apron_funnel_sva #(
    .NUM_SOURCES(NUM_SOURCES),
    .TDATA_WIDTH(TDATA_WIDTH),
    .IN_DEPTH(IN_DEPTH)
) u_funnel_sva (.*);
