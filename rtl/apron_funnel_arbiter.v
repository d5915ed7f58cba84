// Trace funnel arbiter and run framer: round-robin choice of the input, opening and closing
// SOURCE records, the end-of-run decision at the emission of each record, the idle close of a
// quiet run, tlast and tid.
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_arbiter #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [            NUM_SOURCES-1:0] q_valid,
    input  wire [            NUM_SOURCES-1:0] q_final,
    input  wire [            NUM_SOURCES-1:0] q_last,
    input  wire [NUM_SOURCES*TDATA_WIDTH-1:0] q_data,
    output wire [            NUM_SOURCES-1:0] q_pop,
    input  wire [            NUM_SOURCES-1:0] enable,
    input  wire [   `APRON_FUNNEL_HOLD_W-1:0] hold,
    input  wire [   `APRON_FUNNEL_IDLE_W-1:0] run_idle,
    input  wire [                       63:0] ts_value,
    output wire                               out_valid,
    input  wire                               out_ready,
    output reg  [            TDATA_WIDTH-1:0] out_data,
    output wire                               out_last,
    output wire [    `APRON_FUNNEL_TID_W-1:0] out_tid,
    output wire                               run_open,
    output wire [    `APRON_FUNNEL_TID_W-1:0] run_source
);

  localparam integer TID_W = `APRON_FUNNEL_TID_W;
  localparam integer HOLD_W = `APRON_FUNNEL_HOLD_W;
  localparam integer LAST_SOURCE = NUM_SOURCES - 1;
  localparam [TID_W-1:0] SOURCE_RESET = LAST_SOURCE[TID_W-1:0];
  localparam [HOLD_W-1:0] COUNT_ZERO = {HOLD_W{1'b0}};
  localparam [HOLD_W-1:0] COUNT_MAX = {HOLD_W{1'b1}};
  localparam [HOLD_W:0] COUNT_WIDE_ONE = {{HOLD_W{1'b0}}, 1'b1};
  localparam integer IDLE_W = `APRON_FUNNEL_IDLE_W;
  localparam [IDLE_W-1:0] IDLE_ZERO = {IDLE_W{1'b0}};
  localparam [IDLE_W-1:0] IDLE_MAX = {IDLE_W{1'b1}};
  localparam [IDLE_W:0] IDLE_WIDE_ONE = {{IDLE_W{1'b0}}, 1'b1};

  // Beat kinds offered to the output slice
  localparam [1:0] BEAT_NONE = 2'd0;
  localparam [1:0] BEAT_OPEN = 2'd1;
  localparam [1:0] BEAT_RECORD = 2'd2;
  localparam [1:0] BEAT_CLOSE = 2'd3;

  // ---------------------------------------------------------------- state
  reg                       run_open_reg;
  reg                       run_open_next;
  reg     [      TID_W-1:0] run_source_reg;
  reg     [      TID_W-1:0] run_source_next;
  reg     [     HOLD_W-1:0] run_count_reg;
  reg     [     HOLD_W-1:0] run_count_next;
  // Consecutive cycles so far in which the open run had no record queued
  reg     [     IDLE_W-1:0] idle_count_reg;
  reg     [     IDLE_W-1:0] idle_count_next;

  // ---------------------------------------------------------------- the run's input
  reg                       cur_valid;
  reg                       cur_final;
  reg                       cur_last;
  reg                       cur_enabled;
  reg     [TDATA_WIDTH-1:0] cur_data;
  reg                       others_queued;
  integer                   index;

  always @* begin
    cur_valid     = 1'b0;
    cur_final     = 1'b0;
    cur_last      = 1'b0;
    cur_enabled   = 1'b0;
    cur_data      = {TDATA_WIDTH{1'b0}};
    others_queued = 1'b0;
    for (index = 0; index < NUM_SOURCES; index = index + 1) begin
      if (run_source_reg == index[TID_W-1:0]) begin
        cur_valid   = q_valid[index];
        cur_final   = q_final[index];
        cur_last    = q_last[index];
        cur_enabled = enable[index];
        cur_data    = q_data[index*TDATA_WIDTH+:TDATA_WIDTH];
      end else if (q_valid[index]) begin
        others_queued = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- round-robin winner
  // The search starts after the last run's source, so every queued input is reached within
  // NUM_SOURCES runs.
  reg                 any_queued;
  reg     [TID_W-1:0] winner;
  integer             offset;
  integer             candidate;

  always @* begin
    any_queued = 1'b0;
    winner     = {TID_W{1'b0}};
    for (offset = 1; offset <= NUM_SOURCES; offset = offset + 1) begin
      candidate = {{(32 - TID_W) {1'b0}}, run_source_reg} + offset;
      if (candidate >= NUM_SOURCES) begin
        candidate = candidate - NUM_SOURCES;
      end
      if (!any_queued && q_valid[candidate]) begin
        any_queued = 1'b1;
        winner     = candidate[TID_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- beat choice
  wire [HOLD_W:0] count_after;
  wire            hold_reached;
  wire            run_end;
  wire            idle;
  wire [IDLE_W:0] idle_after;
  wire            idle_reached;
  reg  [     1:0] beat_kind;

  assign count_after = {1'b0, run_count_reg} + COUNT_WIDE_ONE;
  assign hold_reached = (hold != COUNT_ZERO) && (count_after >= {1'b0, hold});
  // A quiet run is closed after RUN_IDLE cycles so that a lone source's records still come
  // framed by tlast; the idle cycles are judged from the FIFO level alone, like queued.
  assign idle = run_open_reg && !cur_valid;
  assign idle_after = {1'b0, idle_count_reg} + IDLE_WIDE_ONE;
  assign idle_reached = idle && (run_idle != IDLE_ZERO) && (idle_after >= {1'b0, run_idle});
  // Decided at the emission of the record itself: a disabled input that runs dry is never
  // waited for, and otherwise a run yields only to an input that has a record waiting.
  assign run_end = (cur_final && !cur_enabled)
                 || (others_queued && (cur_last || cur_final || hold_reached));

  always @* begin
    beat_kind = BEAT_NONE;
    if (run_open_reg) begin
      if (cur_valid) begin
        beat_kind = BEAT_RECORD;
      end else if (others_queued || !cur_enabled || idle_reached) begin
        beat_kind = BEAT_CLOSE;
      end
    end else if (any_queued) begin
      beat_kind = BEAT_OPEN;
    end
  end

  wire emit;
  wire emit_record;

  assign out_valid = (beat_kind != BEAT_NONE);
  assign emit = out_valid && out_ready;
  assign emit_record = emit && (beat_kind == BEAT_RECORD);

  genvar pop_index;
  generate
    for (pop_index = 0; pop_index < NUM_SOURCES; pop_index = pop_index + 1) begin : g_pop
      assign q_pop[pop_index] = emit_record && (run_source_reg == pop_index);
    end
  endgenerate

  // ---------------------------------------------------------------- beat contents
  wire [TID_W-1:0] source_index;

  assign source_index = (beat_kind == BEAT_OPEN) ? winner : run_source_reg;
  assign out_tid = source_index;
  assign out_last = (beat_kind == BEAT_CLOSE) || ((beat_kind == BEAT_RECORD) && run_end);

  always @* begin
    if (beat_kind == BEAT_RECORD) begin
      out_data = cur_data;
    end else begin
      out_data = {TDATA_WIDTH{1'b0}};
      out_data[`APRON_HDR_TYPE_LSB+:`APRON_FUNNEL_TYPE_W] = `APRON_REC_SOURCE;
      out_data[`APRON_FUNNEL_SRC_INDEX_LSB+:TID_W] = source_index;
      out_data[`APRON_FUNNEL_SRC_CLOSE] = (beat_kind == BEAT_CLOSE);
      out_data[`APRON_FUNNEL_SRC_TIME_LSB+:64] = ts_value;
    end
  end

  // ---------------------------------------------------------------- state update
  always @* begin
    run_open_next   = run_open_reg;
    run_source_next = run_source_reg;
    run_count_next  = run_count_reg;
    if (emit) begin
      case (beat_kind)
        BEAT_OPEN: begin
          run_open_next   = 1'b1;
          run_source_next = winner;
          run_count_next  = COUNT_ZERO;
        end
        BEAT_RECORD: begin
          run_open_next  = !run_end;
          run_count_next = (run_count_reg == COUNT_MAX) ? COUNT_MAX : count_after[HOLD_W-1:0];
        end
        default: begin
          run_open_next = 1'b0;
        end
      endcase
    end
    // The idle count runs whatever out_ready: it measures the input's silence, not the
    // output's.
    idle_count_next = IDLE_ZERO;
    if (idle && !emit) begin
      idle_count_next = (idle_count_reg == IDLE_MAX) ? IDLE_MAX : idle_after[IDLE_W-1:0];
    end
  end

  assign run_open   = run_open_reg;
  assign run_source = run_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_open_reg   <= 1'b0;
      run_source_reg <= SOURCE_RESET;
      run_count_reg  <= COUNT_ZERO;
      idle_count_reg <= IDLE_ZERO;
    end else begin
      run_open_reg   <= run_open_next;
      run_source_reg <= run_source_next;
      run_count_reg  <= run_count_next;
      idle_count_reg <= idle_count_next;
    end
  end

endmodule
