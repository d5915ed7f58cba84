// Formal harness of apron_funnel_arbiter and its slice apron_axis_master as wired in apron_funnel
// (doc/funnel.rst, "Runs", "Idle close", "Flow control"), each input an abstract FIFO. Immediate
// assertions: every cycle's beat, tid, tlast and pop as the run rule chooses them, the idle close
// included; on m_axis every run opens
// with a SOURCE record and keeps its tid to tlast, the stream is held while tready is low, and no
// record is lost, duplicated or reordered (per-input counts, and one record followed freely).
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_arbiter_fv #(
    parameter integer NUM_SOURCES = 2,
    parameter integer TDATA_WIDTH = 128,
    // Records an input may hold: the largest IN_DEPTH, so that every legal input is covered.
    parameter integer F_DEPTH     = 32
) (
    input wire                               clk,
    input wire                               rst_n,
    // A record written into input i's FIFO in this cycle (the FIFO write of apron_funnel_input)
    input wire [            NUM_SOURCES-1:0] f_write,
    // Head records: free except the followed one
    input wire [            NUM_SOURCES-1:0] f_head_last,
    input wire [NUM_SOURCES*TDATA_WIDTH-1:0] f_head_data,
    input wire [            NUM_SOURCES-1:0] enable,
    input wire [                       15:0] hold,
    input wire [                       15:0] run_idle,
    input wire [                       63:0] ts_value,
    input wire                               m_axis_tready,
    // Chooses the record to follow: its input and its data
    input wire                               f_pick,
    input wire [                        2:0] f_pick_source,
    input wire [            TDATA_WIDTH-1:0] f_pick_data
);

  localparam integer N = NUM_SOURCES;
  localparam integer W = TDATA_WIDTH;
  localparam [2:0] F_LAST_SOURCE = N - 1;
  localparam [6:0] F_LEVEL_MAX = F_DEPTH[6:0];
  localparam [1:0] F_NONE = 2'd0;
  localparam [1:0] F_OPEN = 2'd1;
  localparam [1:0] F_RECORD = 2'd2;
  localparam [1:0] F_CLOSE = 2'd3;

  wire [  N-1:0] q_valid;
  wire [  N-1:0] q_final;
  wire [  N-1:0] q_last;
  wire [N*W-1:0] q_data;
  wire [  N-1:0] q_pop;
  wire           out_valid;
  wire           out_ready;
  wire [  W-1:0] out_data;
  wire           out_last;
  wire [    2:0] out_tid;
  wire           run_open;
  wire [    2:0] run_source;
  wire           m_axis_tvalid;
  wire [  W+2:0] slice_data;
  wire           m_axis_tlast;
  wire [  W-1:0] m_axis_tdata = slice_data[W-1:0];
  wire [    2:0] m_axis_tid = slice_data[W+:3];

  apron_funnel_arbiter #(
      .NUM_SOURCES(N),
      .TDATA_WIDTH(W)
  ) u_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid),
      .q_final   (q_final),
      .q_last    (q_last),
      .q_data    (q_data),
      .q_pop     (q_pop),
      .enable    (enable),
      .hold      (hold),
      .run_idle  (run_idle),
      .ts_value  (ts_value),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_last  (out_last),
      .out_tid   (out_tid),
      .run_open  (run_open),
      .run_source(run_source)
  );

  apron_axis_master #(
      .WIDTH(W + 3)
  ) u_axis_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (out_valid),
      .s_ready      (out_ready),
      .s_data       ({out_tid, out_data}),
      .s_last       (out_last),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (slice_data),
      .m_axis_tlast (m_axis_tlast)
  );

  // ------------------------------------------------------------------ environment
  // Each input is a FIFO as apron_funnel_input's interface states it: q_valid is level > 0,
  // q_final is level 1 with no write in this cycle, a write needs room and no write is taken in
  // reset. The arbiter reads nothing else of an input, so a level of up to 32 covers every legal
  // IN_DEPTH. Head data and tlast are free from cycle to cycle (the arbiter reads them only at
  // the emission), but for the followed record's data while it is the head. enable, HOLD,
  // RUN_IDLE, ts_value and m_axis_tready are free; the run starts in reset, reset in operation
  // is free.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  reg     [7*N-1:0] f_levels;
  // The followed record: its input and data, records ahead of it in its FIFO, whether it was
  // popped, and records of its input ahead of it on m_axis.
  reg               f_following;
  reg     [    2:0] f_fol_source;
  reg     [  W-1:0] f_fol_data;
  reg     [    6:0] f_fol_fifo_ahead;
  reg               f_fol_popped;
  reg     [    6:0] f_fol_out_ahead;
  // For the covers only: records of its input ahead of the followed one when written.
  reg     [    6:0] f_fol_first_ahead;
  reg     [7*N-1:0] f_owed;

  integer           index;

  wire              f_fol_at_head = f_following && !f_fol_popped && f_fol_fifo_ahead == 7'd0;

  genvar input_index;
  generate
    for (input_index = 0; input_index < N; input_index = input_index + 1) begin : g_env
      wire f_followed_here = f_fol_at_head && f_fol_source == input_index;
      wire [6:0] f_level = f_levels[input_index*7+:7];
      assign q_valid[input_index] = f_level != 7'd0;
      assign q_final[input_index] = f_level == 7'd1 && !f_write[input_index];
      assign q_last[input_index] = f_head_last[input_index];
      assign q_data[input_index*W+:W] = f_followed_here ? f_fol_data :
          f_head_data[input_index*W+:W];
    end
  endgenerate

  always @(*) begin
    if (!f_past_valid) assume (!rst_n);
    for (index = 0; index < N; index = index + 1) begin
      if (f_write[index]) assume (rst_n && f_levels[index*7+:7] < F_LEVEL_MAX);
    end
  end

  // ------------------------------------------------------------------ the run rule
  // The specification's arbiter state, moved only by emissions: run_open, run_source and
  // run_count (16 bits, saturating); and idle_count (16 bits, saturating), moved every cycle.
  reg             f_run_open;
  reg     [  2:0] f_run_source;
  reg     [ 15:0] f_run_count;
  reg     [ 15:0] f_idle_count;

  reg             f_cur_queued;
  reg             f_cur_final;
  reg             f_cur_last;
  reg             f_cur_enabled;
  reg     [W-1:0] f_cur_data;
  reg             f_others;
  reg             f_any_queued;
  reg     [  2:0] f_winner;
  reg             f_winner_found;
  reg     [N-1:0] f_run_onehot;
  integer         offset;
  integer         candidate;

  always @(*) begin
    f_cur_queued  = 1'b0;
    f_cur_final   = 1'b0;
    f_cur_last    = 1'b0;
    f_cur_enabled = 1'b0;
    f_cur_data    = {W{1'b0}};
    f_others      = 1'b0;
    f_any_queued  = 1'b0;
    f_run_onehot  = {N{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      if (q_valid[index]) f_any_queued = 1'b1;
      if (f_run_source == index) begin
        f_cur_queued        = q_valid[index];
        f_cur_final         = q_final[index];
        f_cur_last          = q_last[index];
        f_cur_enabled       = enable[index];
        f_cur_data          = q_data[index*W+:W];
        f_run_onehot[index] = 1'b1;
      end else if (q_valid[index]) begin
        f_others = 1'b1;
      end
    end
    // Round-robin: the first queued input after the last run's source.
    f_winner       = 3'd0;
    f_winner_found = 1'b0;
    for (offset = 1; offset <= N; offset = offset + 1) begin
      candidate = (f_run_source + offset) % N;
      if (!f_winner_found && q_valid[candidate]) begin
        f_winner_found = 1'b1;
        f_winner       = candidate;
      end
    end
  end

  wire f_hold_reached = hold != 16'd0 && ({1'b0, f_run_count} + 17'd1) >= {1'b0, hold};
  wire       f_end = (f_cur_final && !f_cur_enabled) ||
      (f_others && (f_cur_last || f_cur_final || f_hold_reached));
  wire f_idle = f_run_open && !f_cur_queued;
  wire f_idle_reached = f_idle && run_idle != 16'd0 &&
      ({1'b0, f_idle_count} + 17'd1) >= {1'b0, run_idle};
  wire [1:0] f_kind = f_run_open ?
      (f_cur_queued ? F_RECORD :
       ((f_others || !f_cur_enabled || f_idle_reached) ? F_CLOSE : F_NONE)) :
      (f_any_queued ? F_OPEN : F_NONE);
  wire [2:0] f_tid = (f_kind == F_OPEN) ? f_winner : f_run_source;
  wire f_tlast = (f_kind == F_CLOSE) || (f_kind == F_RECORD && f_end);
  wire f_emit = f_kind != F_NONE && out_ready;

  reg [W-1:0] f_source_record;
  always @(*) begin
    f_source_record                                 = {W{1'b0}};
    f_source_record[`APRON_HDR_TYPE_LSB+:4]         = `APRON_REC_SOURCE;
    f_source_record[`APRON_FUNNEL_SRC_INDEX_LSB+:3] = f_tid;
    f_source_record[`APRON_FUNNEL_SRC_CLOSE]        = (f_kind == F_CLOSE);
    f_source_record[`APRON_FUNNEL_SRC_TIME_LSB+:64] = ts_value;
  end
  wire [W-1:0] f_beat = (f_kind == F_RECORD) ? f_cur_data : f_source_record;

  always @(posedge clk) begin
    if (!rst_n) f_idle_count <= 16'd0;
    else if (f_idle && !f_emit)
      f_idle_count <= (f_idle_count == 16'hFFFF) ? f_idle_count : f_idle_count + 16'd1;
    else f_idle_count <= 16'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f_run_open   <= 1'b0;
      f_run_source <= F_LAST_SOURCE;
      f_run_count  <= 16'd0;
    end else if (f_emit) begin
      case (f_kind)
        F_OPEN: begin
          f_run_open   <= 1'b1;
          f_run_source <= f_winner;
          f_run_count  <= 16'd0;
        end
        F_RECORD: begin
          f_run_open <= !f_end;
          if (f_run_count != 16'hFFFF) f_run_count <= f_run_count + 16'd1;
        end
        default: f_run_open <= 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------ the stream on m_axis
  // The kind of each beat the slice takes, from the arbiter's ports: a record when it pops, a
  // closing SOURCE record when no pop and a run is open, else an opening one.
  wire       f_load = out_valid && out_ready;
  wire [1:0] f_load_kind = (|q_pop) ? F_RECORD : (run_open ? F_CLOSE : F_OPEN);
  wire       f_m_out = m_axis_tvalid && m_axis_tready;
  reg  [1:0] f_slice_kind;
  reg        f_m_in_run;
  reg  [2:0] f_m_tid;

  always @(posedge clk) begin
    if (f_load) f_slice_kind <= f_load_kind;
    if (!rst_n) begin
      f_m_in_run <= 1'b0;
    end else if (f_m_out) begin
      f_m_in_run <= !m_axis_tlast;
      f_m_tid    <= m_axis_tid;
    end
  end

  wire f_m_record = f_m_out && f_slice_kind == F_RECORD;
  wire f_m_source = m_axis_tdata[`APRON_HDR_TYPE_LSB+:4] == `APRON_REC_SOURCE &&
      m_axis_tdata[`APRON_FUNNEL_SRC_INDEX_LSB+:3] == m_axis_tid;

  // Records written minus records out on m_axis, per input, and the followed record.
  reg [6:0] f_pick_level;
  reg [6:0] f_pick_owed;
  reg f_pick_popped;
  reg f_pick_write;
  reg [6:0] f_fol_level;
  reg f_fol_pop;
  always @(*) begin
    f_pick_level  = 7'd0;
    f_pick_owed   = 7'd0;
    f_pick_popped = 1'b0;
    f_pick_write  = 1'b0;
    f_fol_level   = 7'd0;
    f_fol_pop     = 1'b0;
    for (index = 0; index < N; index = index + 1) begin
      if (f_pick_source == index) begin
        f_pick_level  = f_levels[index*7+:7];
        f_pick_owed   = f_owed[index*7+:7];
        f_pick_popped = q_pop[index];
        f_pick_write  = f_write[index];
      end
      if (f_fol_source == index) begin
        f_fol_level = f_levels[index*7+:7];
        f_fol_pop   = q_pop[index];
      end
    end
  end

  wire f_start = rst_n && f_pick && !f_following && f_pick_source < N && f_pick_write;
  wire f_fol_popped_now = f_following && !f_fol_popped && f_fol_fifo_ahead == 7'd0 && f_fol_pop;
  wire f_fol_out_now = f_following && f_m_record && m_axis_tid == f_fol_source &&
      f_fol_out_ahead == 7'd0;

  always @(posedge clk) begin
    for (index = 0; index < N; index = index + 1) begin
      if (!rst_n) begin
        f_levels[index*7+:7] <= 7'd0;
        f_owed[index*7+:7]   <= 7'd0;
      end else begin
        f_levels[index*7+:7] <= f_levels[index*7+:7] + {6'd0, f_write[index]} -
            {6'd0, q_pop[index]};
        f_owed[index*7+:7] <= f_owed[index*7+:7] + {6'd0, f_write[index]} -
            {6'd0, f_m_record && m_axis_tid == index};
      end
    end
    if (!rst_n) begin
      f_following <= 1'b0;
    end else if (f_start) begin
      f_following       <= 1'b1;
      f_fol_source      <= f_pick_source;
      f_fol_data        <= f_pick_data;
      f_fol_popped      <= 1'b0;
      f_fol_fifo_ahead  <= f_pick_level - {6'd0, f_pick_popped};
      f_fol_out_ahead   <= f_pick_owed - {6'd0, f_m_record && m_axis_tid == f_pick_source};
      f_fol_first_ahead <= f_pick_owed;
    end else if (f_following) begin
      if (f_fol_out_now) f_following <= 1'b0;
      if (f_fol_popped_now) f_fol_popped <= 1'b1;
      else if (!f_fol_popped && f_fol_pop) f_fol_fifo_ahead <= f_fol_fifo_ahead - 7'd1;
      if (f_m_record && m_axis_tid == f_fol_source && f_fol_out_ahead != 7'd0) begin
        f_fol_out_ahead <= f_fol_out_ahead - 7'd1;
      end
    end
  end

  // ------------------------------------------------------------------ properties
  // The run rule and the stream's framing (abc pdr). The record accounting (FV_ORDER) is a task
  // of its own, k-induction with lemmas: abc pdr finds the followed record's counts only slowly
  // at a level of 32, and each lemma below holds from one cycle to the next.
`ifndef FV_ORDER
  always @(*) begin
    if (f_past_valid && rst_n) begin
      // The run rule: the state, the beat offered, its tid, tlast and contents, and the pop.
      a_run_state : assert (run_open == f_run_open && run_source == f_run_source);
      a_offer : assert (out_valid == (f_kind != F_NONE));
      a_beat :
      assert (!out_valid || (out_tid == f_tid && out_last == f_tlast && out_data == f_beat));
      a_pop_rule : assert (q_pop == ((f_emit && f_kind == F_RECORD) ? f_run_onehot : {N{1'b0}}));
      // One input served at a time, and only one that has a record.
      a_pop_one : assert ((q_pop & (q_pop - 1'b1)) == {N{1'b0}});
      a_pop_queued : assert ((q_pop & ~q_valid) == {N{1'b0}});
      // m_axis: every run opens with an opening SOURCE record of its tid, every other beat of
      // the run carries that tid, a SOURCE record inside a run is a closing one with tlast.
      if (f_m_out && !f_m_in_run) begin
        a_m_opens :
        assert (f_slice_kind == F_OPEN && f_m_source && !m_axis_tdata[`APRON_FUNNEL_SRC_CLOSE] &&
                !m_axis_tlast);
      end
      if (f_m_out && f_m_in_run) begin
        a_m_tid_kept : assert (m_axis_tid == f_m_tid && f_slice_kind != F_OPEN);
        a_m_closes :
        assert (f_slice_kind != F_CLOSE ||
                (f_m_source && m_axis_tdata[`APRON_FUNNEL_SRC_CLOSE] && m_axis_tlast));
      end
    end
  end

  always @(posedge clk) begin
    if (f_past_valid && $past(rst_n) && rst_n && $past(m_axis_tvalid && !m_axis_tready)) begin
      // Held while m_axis_tready is low: tvalid stays, and tdata, tlast and tid do not change.
      a_m_held :
      assert (m_axis_tvalid && slice_data == $past(
          slice_data
      ) && m_axis_tlast == $past(
          m_axis_tlast
      ));
    end
    if (f_past_valid && !$past(rst_n)) begin
      a_m_empty_after_reset : assert (!m_axis_tvalid);
    end
  end
`else
  reg f_counts_kept;
  reg f_levels_bounded;
  always @(*) begin
    f_counts_kept    = 1'b1;
    f_levels_bounded = 1'b1;
    for (index = 0; index < N; index = index + 1) begin
      if (f_owed[index*7+:7] != f_levels[index*7+:7] +
          {6'd0, m_axis_tvalid && f_slice_kind == F_RECORD && m_axis_tid == index}) begin
        f_counts_kept = 1'b0;
      end
      if (f_levels[index*7+:7] > F_LEVEL_MAX) f_levels_bounded = 1'b0;
    end
  end

  // The followed record's input's record in the slice, if any.
  wire f_fol_in_slice = m_axis_tvalid && f_slice_kind == F_RECORD && m_axis_tid == f_fol_source;

  always @(*) begin
    if (f_past_valid && rst_n) begin
      // No record lost or duplicated: per input, records written equal those out on m_axis plus
      // those queued plus the one in the slice.
      a_counts : assert (f_counts_kept);
      // Order: the followed record leaves m_axis at its ordinal among its input's records,
      // after its pop, with its tid and its data.
      a_order_kept : assert (!f_fol_out_now || (f_fol_popped && m_axis_tdata == f_fol_data));
      a_followed_queued : assert (!f_following || f_fol_popped || f_fol_fifo_ahead < f_fol_level);
      // Lemmas: levels within the environment's bound; records of its input ahead of the
      // followed one on m_axis are those ahead of it in the FIFO plus the one in the slice; once
      // popped, it is the record in the slice.
      a_lemma_levels : assert (f_levels_bounded);
      a_lemma_ahead :
      assert (!f_following || f_fol_popped ||
              f_fol_out_ahead == f_fol_fifo_ahead + {6'd0, f_fol_in_slice});
      a_lemma_in_slice :
      assert (!f_following || !f_fol_popped ||
              (f_fol_in_slice && f_fol_out_ahead == 7'd0 &&
               m_axis_tdata == f_fol_data));
    end
  end
`endif

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_closing : cover (f_m_out && f_slice_kind == F_CLOSE);
      c_idle_close :
      cover (f_emit && f_kind == F_CLOSE && f_idle_reached && !f_others &&
                            f_cur_enabled && run_idle >= 16'd2);
      c_hold_end : cover (f_emit && f_kind == F_RECORD && f_end && !f_cur_last && !f_cur_final);
      c_disabled_end : cover (f_emit && f_kind == F_RECORD && f_cur_final && !f_cur_enabled);
      c_followed_behind : cover (f_fol_out_now && f_fol_first_ahead >= 7'd2);
      c_stalled_beat : cover ($past(m_axis_tvalid && !m_axis_tready) && f_m_out && m_axis_tlast);
      c_second_run : cover (f_m_out && !f_m_in_run && m_axis_tid != f_m_tid);
    end
  end

endmodule
