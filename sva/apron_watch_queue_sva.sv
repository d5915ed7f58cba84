// Bound checker of apron_watch_queue (doc/watch.rst, "The retire-PC queue"): completions
// retire the stored issue PCs in issue order, the in-flight count follows issues and
// completions from the empty state in every pipe_empty cycle, the stored entries never exceed
// INFLIGHT_MAX, and the events and modes happen only in their cycles.
module apron_watch_queue_sva #(
    parameter integer XLEN         = 32,
    parameter integer INFLIGHT_MAX = 4
) (
    input wire            clk,
    input wire            rst_n,
    input wire            cap_decode_fire,
    input wire [XLEN-1:0] cap_decode_pc,
    input wire            cap_exec_fire,
    input wire            cap_exec_kill,
    input wire            cap_pipe_empty,
    input wire            head_valid,
    input wire [XLEN-1:0] head_pc,
    input wire            retire_valid,
    input wire            synced,
    input wire            paused,
    input wire [     7:0] inflight_count,
    input wire            overflow_event,
    input wire            underrun_event
);

  // Issue PCs stored and not yet completed, as the queue's own paused and overflow decisions
  // make them: the head must be the oldest, and a retire takes it.
  logic [XLEN-1:0] stored[$];
  bit defined = 1'b0;

  wire following = synced || cap_pipe_empty;
  // the state at the start of the cycle: empty in a pipe_empty (sync) cycle
  wire [7:0] start_count = cap_pipe_empty ? 8'd0 : inflight_count;
  wire start_paused = paused && !cap_pipe_empty;
  wire in_flight_start = start_count != 8'd0;

  a_retire_is_known_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid == (cap_exec_fire && !cap_exec_kill && head_valid && !underrun_event))
  else
    $error(
        "watch queue: retire_valid %b with fire %b kill %b head %b",
        retire_valid,
        cap_exec_fire,
        cap_exec_kill,
        head_valid
    );

  a_nothing_before_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      !following |-> !head_valid && !retire_valid && !overflow_event && !underrun_event)
  else $error("watch queue: activity before the queue is synced");

  a_underrun_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      underrun_event == (following && cap_exec_fire && !cap_decode_fire && !in_flight_start))
  else $error("watch queue: underrun_event %b", underrun_event);

  a_overflow_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow_event == (following && cap_decode_fire && !cap_exec_fire && !start_paused &&
                         start_count == 8'(INFLIGHT_MAX)))
  else $error("watch queue: overflow_event %b at in-flight %0d", overflow_event, start_count);

  a_synced_stays :
  assert property (@(posedge clk) disable iff (!rst_n) synced |=> synced)
  else $error("watch queue: synced fell without reset");

  a_sync_on_pipe_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !synced |=> synced == $past(cap_pipe_empty))
  else $error("watch queue: synced without a pipe_empty cycle");

  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> !synced && !paused && inflight_count == 8'd0)
  else $error("watch queue: state after reset");

  a_paused_has_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) paused |-> inflight_count != 8'd0)
  else $error("watch queue: paused with nothing in flight");

  a_count_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      following && start_count != 8'd255 |=> inflight_count == 8'($past(
      start_count
  ) + $past(
      cap_decode_fire
  ) - ($past(
      cap_exec_fire
  ) && !$past(
      underrun_event
  ))))
  else $error("watch queue: in-flight count %0d", inflight_count);

  // a sync cycle: nothing paused after it, at most its own issue in flight
  a_sync_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cap_pipe_empty |=> synced && !paused &&
      inflight_count == 8'($past(
      cap_decode_fire && !cap_exec_fire
  )))
  else
    $error(
        "watch queue: state %0d in flight, paused %b after a sync cycle", inflight_count, paused
    );

  a_sync_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cap_pipe_empty |-> !overflow_event)
  else $error("watch queue: overflow in a sync cycle");

  a_count_frozen_before_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !following |=> $stable(inflight_count))
  else $error("watch queue: in-flight count moved before sync");

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_event);
  c_retire_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(paused) ##[1:$] retire_valid);
  c_resync_held :
  cover property (@(posedge clk) disable iff (!rst_n) synced && cap_pipe_empty &&
      inflight_count != 8'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      stored.delete();
      defined <= 1'b1;
    end else if (defined && following) begin
      logic [XLEN-1:0] after_issue[$];
      // a sync cycle drops whatever the queue held
      if (cap_pipe_empty) stored.delete();
      after_issue = stored;
      if (cap_decode_fire && !start_paused && !overflow_event) after_issue.push_back(cap_decode_pc);
      a_head_known :
      assert (head_valid == (after_issue.size() != 0))
      else $error("watch queue: head_valid %b with %0d stored", head_valid, after_issue.size());
      if (head_valid && after_issue.size() != 0) begin
        a_head_in_order :
        assert (head_pc == after_issue[0])
        else $error("watch queue: head pc %h, oldest stored issue %h", head_pc, after_issue[0]);
      end
      if (cap_exec_fire && !underrun_event && after_issue.size() != 0)
        void'(after_issue.pop_front());
      // at the end of the cycle (a same-cycle issue and completion at INFLIGHT_MAX is stored)
      a_stored_bound :
      assert (after_issue.size() <= INFLIGHT_MAX)
      else $error("watch queue: %0d entries stored", after_issue.size());
      stored = after_issue;
    end
  end

endmodule

bind apron_watch_queue apron_watch_queue_sva #(
    .XLEN        (XLEN),
    .INFLIGHT_MAX(INFLIGHT_MAX)
) u_watch_queue_sva (.*);
