// Bound checker for apron_funnel_arbiter: pops only at the emission of their record, one at
// a time, from the run's input; runs open with a SOURCE record and end with tlast; tid
// constant within a run; a disabled input never waited for; the idle close after RUN_IDLE
// quiet cycles; the round-robin choice.
module apron_funnel_arbiter_sva #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [            NUM_SOURCES-1:0] q_valid,
    input wire [            NUM_SOURCES-1:0] q_final,
    input wire [            NUM_SOURCES-1:0] q_last,
    input wire [NUM_SOURCES*TDATA_WIDTH-1:0] q_data,
    input wire [            NUM_SOURCES-1:0] q_pop,
    input wire [            NUM_SOURCES-1:0] enable,
    input wire [                       15:0] hold,
    input wire [                       15:0] run_idle,
    input wire [                       63:0] ts_value,
    input wire                               out_valid,
    input wire                               out_ready,
    input wire [            TDATA_WIDTH-1:0] out_data,
    input wire                               out_last,
    input wire [                        2:0] out_tid,
    input wire                               run_open,
    input wire [                        2:0] run_source
);

  localparam integer N = NUM_SOURCES;
  localparam integer W = TDATA_WIDTH;
  localparam [3:0] RecSource = 4'd8;

  wire emit = out_valid && out_ready;
  wire is_source = out_data[3:0] == RecSource;
  // The run's input as an index of N-bit vectors: run_source is 3 bits at every N, so the
  // index keeps the low bits and each per-input bit reads 0 for a source outside 0 to N-1.
  localparam integer IndexW = (N > 1) ? $clog2(N) : 1;
  wire run_in_range = int'(run_source) < N;
  wire [IndexW-1:0] run_index = run_source[IndexW-1:0];
  wire [W-1:0] run_head = q_data[run_source*W+:W];
  wire run_queued = run_in_range && q_valid[run_index];
  wire run_popped = run_in_range && q_pop[run_index];
  wire run_final = run_in_range && q_final[run_index];
  wire run_tlast = run_in_range && q_last[run_index];
  wire run_enabled = run_in_range && enable[run_index];
  wire [N-1:0] other_mask = ~(N'(1) << run_source);
  wire others = |(q_valid & other_mask);
  // the SOURCE record's fixed fields: [63:9] zero, above TIME zero
  function automatic bit above_time_zero(input [W-1:0] data);
    for (int b = 128; b < W; b++) if (data[b]) return 1'b0;
    return 1'b1;
  endfunction
  wire source_zero_fields = (out_data[7] == 1'b0) && (out_data[63:9] == 55'h0) && above_time_zero(
      out_data
  );

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(q_pop))
  else $error("funnel_arbiter: more than one q_pop");

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (q_pop & ~q_valid) == '0)
  else $error("funnel_arbiter: q_pop of an empty input");

  a_pop_at_emission :
  assert property (@(posedge clk) disable iff (!rst_n) |q_pop |->
      emit && run_open && q_pop == (N'(1) << run_source) && out_data == run_head &&
      out_tid == run_source)
  else $error("funnel_arbiter: q_pop not at the emission of the run's head record");

  a_valid_reason :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> run_open || (|q_valid))
  else $error("funnel_arbiter: out_valid with no run open and nothing queued");

  a_run_tid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && run_open |->
      out_tid == run_source)
  else $error("funnel_arbiter: tid %0d within the run of %0d", out_tid, run_source);

  // every run opens with a SOURCE record: source index, CLOSE 0, the emission cycle's time
  a_open_record :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !run_open |->
      is_source && out_data[6:4] == out_tid && !out_data[8] && out_data[127:64] == ts_value &&
      source_zero_fields && !out_last)
  else $error("funnel_arbiter: the opening beat is not an opening SOURCE record");

  a_opens :
  assert property (@(posedge clk) disable iff (!rst_n) emit && !run_open |=>
      run_open && run_source == $past(
      out_tid
  ))
  else $error("funnel_arbiter: the run did not open on its SOURCE record");

  // within a run: the head record, or a closing SOURCE record with tlast when nothing is queued
  a_run_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && run_open |->
      (run_queued && out_data == run_head) || (!run_queued && is_source &&
      out_data[6:4] == run_source && out_data[8] && out_data[127:64] == ts_value &&
      source_zero_fields && out_last))
  else $error("funnel_arbiter: a beat of the run is neither its head nor a closing SOURCE record");

  a_record_popped :
  assert property (@(posedge clk) disable iff (!rst_n) emit && run_open && run_queued |->
      run_popped)
  else $error("funnel_arbiter: a record emitted without its pop");

  a_ends_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) emit && run_open && out_last |=> !run_open)
  else $error("funnel_arbiter: the run went on after tlast");

  a_goes_on :
  assert property (@(posedge clk) disable iff (!rst_n) emit && run_open && !out_last |=>
      run_open && $stable(
      run_source
  ))
  else $error("funnel_arbiter: the run ended without tlast");

  a_idle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !emit |=> $stable(
      run_open
  ) && $stable(
      run_source
  ))
  else $error("funnel_arbiter: run state changed without an emission");

  // tlast on a record only where another input waits, or the disabled input's last record
  a_last_reason :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && run_open && run_queued &&
      out_last |-> others || (run_final && !run_enabled))
  else $error("funnel_arbiter: a run ended with no other input waiting");

  a_disabled_final_ends :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && run_open && run_queued &&
      run_final && !run_enabled |-> out_last)
  else $error("funnel_arbiter: the last record of a disabled input did not end the run");

  a_source_tlast_ends :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && run_open && run_queued &&
      others && (run_tlast || run_final) |-> out_last)
  else
    $error("funnel_arbiter: a waiting input, and the run did not end at tlast or its last record");

  // a disabled input is never waited for; nor is the run's input while another waits
  a_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) run_open && !run_queued &&
      (!run_enabled || others) |-> out_valid)
  else $error("funnel_arbiter: an open run waits on an empty input while it must close");

  // Quiet cycles of the open run, counted as the specification's idle_count: a cycle with
  // the run open and its input empty adds one unless a beat is emitted, any other resets.
  logic [15:0] quiet;
  wire idle = run_open && !run_queued;
  wire idle_reached = idle && run_idle != 16'd0 && (17'(quiet) + 17'd1) >= 17'(run_idle);

  always @(posedge clk) begin
    if (!rst_n) quiet <= 16'd0;
    else if (idle && !emit) quiet <= (quiet == 16'hFFFF) ? quiet : quiet + 16'd1;
    else quiet <= 16'd0;
  end

  a_idle_closes :
  assert property (@(posedge clk) disable iff (!rst_n) idle_reached |-> out_valid)
  else $error("funnel_arbiter: the run stays open after %0d quiet cycles", quiet + 16'd1);

  a_no_close_early :
  assert property (@(posedge clk) disable iff (!rst_n) run_open && !run_queued &&
      run_enabled && !others && !idle_reached |-> !out_valid)
  else $error("funnel_arbiter: a run closed while nothing else waits");

  // round-robin: the winner is the first queued input after the last run's source
  function automatic integer winner(input [N-1:0] queued, input [2:0] last);
    integer k, i;
    begin
      winner = -1;
      for (k = N; k >= 1; k = k - 1) begin
        i = (int'(last) + k) % N;
        if (queued[i]) winner = i;
      end
    end
  endfunction

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !run_open |->
      out_tid == 3'(winner(
      q_valid, run_source
  )))
  else
    $error(
        "funnel_arbiter: opening for %0d, round-robin winner %0d",
        out_tid,
        winner(
            q_valid, run_source
        )
    );

  a_opens_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !run_open && (|q_valid) |-> out_valid)
  else $error("funnel_arbiter: an input waits and no run opens");

  c_closing :
  cover property (@(posedge clk) disable iff (!rst_n) emit && run_open && !run_queued);
  c_idle_close :
  cover property (@(posedge clk) disable iff (!rst_n) emit && idle_reached && !others &&
      run_enabled);
  c_hold_end :
  cover property (@(posedge clk) disable iff (!rst_n) emit && run_open && run_queued &&
      out_last && !run_tlast && !run_final);

endmodule

bind apron_funnel_arbiter apron_funnel_arbiter_sva #(
    .NUM_SOURCES(NUM_SOURCES),
    .TDATA_WIDTH(TDATA_WIDTH)
) u_funnel_arbiter_sva (.*);
