// Bound checker of apron_funnel_arbiter's proved run rule (formal/apron_funnel_arbiter_fv.sv
// proves it unbounded): the specification's run state moved by emissions, the idle count and
// its close, the beat, tid, tlast and pop of every cycle, one input served at a time and only
// one with a record (doc/funnel.rst, "Runs", "Idle close").
module apron_funnel_arbiter_props_sva #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [            NUM_SOURCES-1:0] q_valid,
    input logic [            NUM_SOURCES-1:0] q_final,
    input logic [            NUM_SOURCES-1:0] q_last,
    input logic [NUM_SOURCES*TDATA_WIDTH-1:0] q_data,
    input logic [            NUM_SOURCES-1:0] q_pop,
    input logic [            NUM_SOURCES-1:0] enable,
    input logic [                       15:0] hold,
    input logic [                       15:0] run_idle,
    input logic [                       63:0] ts_value,
    input logic                               out_valid,
    input logic                               out_ready,
    input logic [            TDATA_WIDTH-1:0] out_data,
    input logic                               out_last,
    input logic [                        2:0] out_tid,
    input logic                               run_open,
    input logic [                        2:0] run_source
);

  localparam integer N = NUM_SOURCES;
  localparam integer W = TDATA_WIDTH;
  localparam logic [1:0] KindNone = 2'd0;
  localparam logic [1:0] KindOpen = 2'd1;
  localparam logic [1:0] KindRecord = 2'd2;
  localparam logic [1:0] KindClose = 2'd3;

  // The specification's state: run_open, run_source (N - 1 after reset), run_count.
  logic         ref_open;
  logic [  2:0] ref_source;
  logic [ 15:0] ref_count;
  logic [ 15:0] ref_idle;
  logic         reset_seen = 1'b0;

  logic         cur_queued;
  logic         cur_final;
  logic         cur_last;
  logic         cur_enabled;
  logic [W-1:0] cur_data;
  logic         others;
  logic [N-1:0] run_onehot;
  logic [  2:0] winner;
  logic         winner_found;
  logic [W-1:0] source_record;

  always_comb begin
    cur_queued   = 1'b0;
    cur_final    = 1'b0;
    cur_last     = 1'b0;
    cur_enabled  = 1'b0;
    cur_data     = '0;
    others       = 1'b0;
    run_onehot   = '0;
    winner       = 3'd0;
    winner_found = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (int'(ref_source) == i) begin
        cur_queued    = q_valid[i];
        cur_final     = q_final[i];
        cur_last      = q_last[i];
        cur_enabled   = enable[i];
        cur_data      = q_data[i*W+:W];
        run_onehot[i] = 1'b1;
      end else if (q_valid[i]) begin
        others = 1'b1;
      end
    end
    // Round-robin: the first queued input after the last run's source.
    for (int k = 1; k <= N; k++) begin
      if (!winner_found && q_valid[(int'(ref_source)+k)%N]) begin
        winner_found = 1'b1;
        winner       = 3'((int'(ref_source) + k) % N);
      end
    end
  end

  wire hold_reached = hold != 16'd0 && ({1'b0, ref_count} + 17'd1) >= {1'b0, hold};
  wire run_end = (cur_final && !cur_enabled) || (others && (cur_last || cur_final || hold_reached));
  wire idle = ref_open && !cur_queued;
  wire idle_reached = idle && run_idle != 16'd0 && ({1'b0, ref_idle} + 17'd1) >= {1'b0, run_idle};
  wire [1:0] kind = ref_open ?
      (cur_queued ? KindRecord : ((others || !cur_enabled || idle_reached) ? KindClose : KindNone)) :
      ((|q_valid) ? KindOpen : KindNone);
  wire [2:0] beat_tid = (kind == KindOpen) ? winner : ref_source;
  wire beat_last = (kind == KindClose) || (kind == KindRecord && run_end);
  wire emit = kind != KindNone && out_ready;

  always_comb begin
    source_record         = '0;
    source_record[3:0]    = 4'd8;
    source_record[6:4]    = beat_tid;
    source_record[8]      = (kind == KindClose);
    source_record[127:64] = ts_value;
  end
  wire [W-1:0] beat_data = (kind == KindRecord) ? cur_data : source_record;

  // The idle count moves in every cycle, out_ready low included.
  always_ff @(posedge clk) begin
    if (!rst_n) ref_idle <= 16'd0;
    else if (idle && !emit) ref_idle <= (ref_idle == 16'hFFFF) ? ref_idle : ref_idle + 16'd1;
    else ref_idle <= 16'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      ref_open   <= 1'b0;
      ref_source <= 3'(N - 1);
      ref_count  <= 16'd0;
    end else if (emit) begin
      case (kind)
        KindOpen: begin
          ref_open   <= 1'b1;
          ref_source <= winner;
          ref_count  <= 16'd0;
        end
        KindRecord: begin
          ref_open <= !run_end;
          if (ref_count != 16'hFFFF) ref_count <= ref_count + 16'd1;
        end
        default: ref_open <= 1'b0;
      endcase
    end
  end

  wire checking = rst_n && reset_seen;

  a_props_run_state :
  assert property (@(posedge clk) disable iff (!checking)
      run_open == ref_open && run_source == ref_source)
  else
    $error(
        "funnel_arbiter: run_open/run_source %0b/%0d, expected %0b/%0d",
        run_open,
        run_source,
        ref_open,
        ref_source
    );

  a_props_offer :
  assert property (@(posedge clk) disable iff (!checking) out_valid == (kind != KindNone))
  else $error("funnel_arbiter: out_valid %0b, expected beat kind %0d", out_valid, kind);

  a_props_beat :
  assert property (@(posedge clk) disable iff (!checking) out_valid |->
      out_tid == beat_tid && out_last == beat_last && out_data == beat_data)
  else
    $error(
        "funnel_arbiter: beat tid %0d tlast %0b, expected tid %0d tlast %0b (kind %0d)",
        out_tid,
        out_last,
        beat_tid,
        beat_last,
        kind
    );

  a_props_pop_rule :
  assert property (@(posedge clk) disable iff (!checking)
      q_pop == ((emit && kind == KindRecord) ? run_onehot : '0))
  else
    $error(
        "funnel_arbiter: q_pop %b, expected %b",
        q_pop,
        (emit && kind == KindRecord) ? run_onehot : '0
    );

  a_props_pop_one :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(q_pop))
  else $error("funnel_arbiter: more than one q_pop");

  a_props_idle_close :
  assert property (@(posedge clk) disable iff (!checking)
      idle_reached && !others && cur_enabled |-> out_valid && out_last && out_data[8])
  else $error("funnel_arbiter: no closing record at idle_reached");

  a_props_pop_queued :
  assert property (@(posedge clk) disable iff (!checking) (q_pop & ~q_valid) == '0)
  else $error("funnel_arbiter: q_pop of an input with no record");

  // An idle close: RUN_IDLE reached with no other input waiting and the run's input enabled.
  c_props_idle_close :
  cover property (@(posedge clk) disable iff (!checking)
      emit && kind == KindClose && idle_reached && !others && cur_enabled);

endmodule

bind apron_funnel_arbiter apron_funnel_arbiter_props_sva #(
    .NUM_SOURCES(NUM_SOURCES),
    .TDATA_WIDTH(TDATA_WIDTH)
) u_funnel_arbiter_props_sva (.*);
