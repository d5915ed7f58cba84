// Bound checker of the merged stream's proved properties (formal/apron_funnel_arbiter_fv.sv
// proves them unbounded on apron_funnel_arbiter and its slice): m_axis held while tready is low,
// every run opening with a SOURCE record and keeping its tid to tlast, and no record lost,
// duplicated or reordered between an input's FIFO write and m_axis, a malformed one leaving as
// MALFORMED (doc/funnel.rst, "Runs", "The MALFORMED record").
module apron_funnel_stream_props_sva #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [            NUM_SOURCES-1:0] s_axis_tvalid,
    input logic [            NUM_SOURCES-1:0] s_axis_tready,
    input logic [NUM_SOURCES*TDATA_WIDTH-1:0] s_axis_tdata,
    input logic [            NUM_SOURCES-1:0] enable,
    input logic [            NUM_SOURCES-1:0] err_type,
    input logic [            NUM_SOURCES-1:0] err_first,
    input logic [            NUM_SOURCES-1:0] err_end_no_last,
    input logic [            NUM_SOURCES-1:0] q_pop,
    input logic                               out_valid,
    input logic                               out_ready,
    input logic                               run_open,
    input logic                               m_axis_tvalid,
    input logic                               m_axis_tready,
    input logic [            TDATA_WIDTH-1:0] m_axis_tdata,
    input logic                               m_axis_tlast,
    input logic [                        2:0] m_axis_tid
);

  localparam integer N = NUM_SOURCES;
  localparam integer W = TDATA_WIDTH;
  localparam logic [1:0] KindOpen = 2'd1;
  localparam logic [1:0] KindRecord = 2'd2;
  localparam logic [1:0] KindClose = 2'd3;

  // The kind of the beat in the slice, from the arbiter's ports when the slice took it: a record
  // when it popped, a closing SOURCE record when no pop and a run open, else an opening one.
  logic [1:0] slice_kind;
  logic m_in_run;
  logic [2:0] m_tid;
  // Per input: records written into its FIFO and not yet out on m_axis, oldest first, and
  // records written minus records popped (its FIFO level).
  logic [W-1:0] owed[N][$];
  int level[N];
  logic reset_seen = 1'b0;

  wire load = out_valid && out_ready;
  wire m_out = m_axis_tvalid && m_axis_tready;
  wire m_record = m_out && slice_kind == KindRecord;
  wire m_source = m_axis_tdata[3:0] == 4'd8 && m_axis_tdata[6:4] == m_axis_tid;
  wire checking = rst_n && reset_seen;
  logic counts_kept;
  logic [W-1:0] expected_record;

  always_comb begin
    counts_kept = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (owed[i].size() != level[i] + int'(m_axis_tvalid && slice_kind == KindRecord &&
                                            int'(m_axis_tid) == i))
        counts_kept = 1'b0;
    end
    expected_record = '0;
    for (int i = 0; i < N; i++) begin
      if (int'(m_axis_tid) == i && owed[i].size() != 0) expected_record = owed[i][0];
    end
  end

  always_ff @(posedge clk) begin
    if (load) slice_kind <= (|q_pop) ? KindRecord : (run_open ? KindClose : KindOpen);
    if (!rst_n) begin
      reset_seen <= 1'b1;
      m_in_run   <= 1'b0;
      for (int i = 0; i < N; i++) begin
        owed[i].delete();
        level[i] <= 0;
      end
    end else begin
      if (m_out) begin
        m_in_run <= !m_axis_tlast;
        m_tid    <= m_axis_tid;
      end
      for (int i = 0; i < N; i++) begin
        if (m_record && int'(m_axis_tid) == i && owed[i].size() != 0) void'(owed[i].pop_front());
        if (s_axis_tvalid[i] && s_axis_tready[i] && enable[i]) begin
          if (err_type[i] || err_first[i] || err_end_no_last[i])
            owed[i].push_back({s_axis_tdata[i*W+4+:W-4], 4'd15});
          else owed[i].push_back(s_axis_tdata[i*W+:W]);
        end
        level[i] <= level[i] + int'(s_axis_tvalid[i] && s_axis_tready[i] && enable[i]) -
            int'(q_pop[i]);
      end
    end
  end

  a_props_m_held :
  assert property (@(posedge clk) disable iff (!checking) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tid
  ))
  else $error("funnel: m_axis beat changed or dropped while tready was low");

  a_props_m_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else $error("funnel: m_axis_tvalid high after a reset cycle");

  a_props_m_opens :
  assert property (@(posedge clk) disable iff (!checking) m_out && !m_in_run |->
      slice_kind == KindOpen && m_source && !m_axis_tdata[8] && !m_axis_tlast)
  else $error("funnel: a run does not open with an opening SOURCE record");

  a_props_m_tid_kept :
  assert property (@(posedge clk) disable iff (!checking) m_out && m_in_run |->
      m_axis_tid == m_tid && slice_kind != KindOpen)
  else $error("funnel: tid %0d within the run of %0d", m_axis_tid, m_tid);

  a_props_m_closes :
  assert property (@(posedge clk) disable iff (!checking) m_out && m_in_run &&
      slice_kind == KindClose |-> m_source && m_axis_tdata[8] && m_axis_tlast)
  else $error("funnel: a closing beat is not a closing SOURCE record with tlast");

  a_props_counts :
  assert property (@(posedge clk) disable iff (!checking) counts_kept)
  else $error("funnel: records written differ from records out, queued and in the slice");

  // Every type-8 beat is the funnel's own SOURCE record, never an input record.
  a_props_source_is_framing :
  assert property (@(posedge clk) disable iff (!checking)
      m_out && m_axis_tdata[3:0] == 4'd8 |-> slice_kind != KindRecord)
  else $error("funnel: an input record left as type 8");

  a_props_order_kept :
  assert property (@(posedge clk) disable iff (!checking) m_record |->
      m_axis_tdata == expected_record)
  else $error("funnel: record out on tid %0d is not its input's oldest one", m_axis_tid);

endmodule

bind apron_funnel apron_funnel_stream_props_sva #(
    .NUM_SOURCES(NUM_SOURCES),
    .TDATA_WIDTH(TDATA_WIDTH)
) u_funnel_stream_props_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .enable         (ctrl_enable),
    .err_type       (err_type),
    .err_first      (err_first),
    .err_end_no_last(err_end_no_last),
    .q_pop          (q_pop),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .run_open       (run_open),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tid     (m_axis_tid)
);
