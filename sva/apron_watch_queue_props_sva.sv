// Bound checker of apron_watch_queue's proved properties (formal/apron_watch_queue_fv.sv proves
// them unbounded): sync cycles (each starts from the empty state), the in-flight count and its
// saturation, the stored count never over INFLIGHT_MAX, the overflow and paused rule, head,
// retire and underrun, and order, checked here on every stored pc against a model of
// doc/watch.rst, "The retire-PC queue" and "Sync cycles".
module apron_watch_queue_props_sva #(
    parameter integer XLEN         = 32,
    parameter integer INFLIGHT_MAX = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            cap_decode_fire,
    input logic [XLEN-1:0] cap_decode_pc,
    input logic            cap_exec_fire,
    input logic            cap_exec_kill,
    input logic            cap_pipe_empty,
    input logic            head_valid,
    input logic [XLEN-1:0] head_pc,
    input logic            retire_valid,
    input logic            synced,
    input logic            paused,
    input logic [     7:0] inflight_count,
    input logic            overflow_event,
    input logic            underrun_event
);

  localparam int CountSat = 255;

  // The model's state at the start of the capture cycle: valid once a reset has been seen.
  bit model_valid = 1'b0;
  bit model_synced;
  bit model_paused;
  int model_inflight;
  logic [XLEN-1:0] model_stored[$];

  // The state the cycle starts from: the empty state in a sync cycle.
  wire start_paused = model_paused && !cap_pipe_empty;
  wire [31:0] start_inflight = cap_pipe_empty ? 0 : model_inflight;
  wire follow = model_synced || cap_pipe_empty;
  wire issue = follow && cap_decode_fire;
  wire complete = follow && cap_exec_fire;
  wire empty_at_start = start_inflight == 0;
  wire overflow_now = issue && !complete && !start_paused && start_inflight == INFLIGHT_MAX;
  wire store_issue = issue && !start_paused && !overflow_now;
  wire issue_is_head = store_issue && empty_at_start;
  wire underrun_now = complete && empty_at_start && !issue;
  logic stored_any;
  logic head_now;
  logic [XLEN-1:0] head_expected;

  always_comb begin
    stored_any    = !cap_pipe_empty && model_stored.size() != 0;
    head_now      = stored_any || issue_is_head;
    head_expected = stored_any ? model_stored[0] : cap_decode_pc;
  end

  always_ff @(posedge clk) begin
    int held;
    int inflight_after;
    held = cap_pipe_empty ? 0 : model_stored.size();
    if (!rst_n) begin
      model_valid <= 1'b1;
      model_synced <= 1'b0;
      model_paused <= 1'b0;
      model_inflight <= 0;
      model_stored.delete();
    end else if (model_valid) begin
      inflight_after = start_inflight;
      if (issue && !complete)
        inflight_after = (start_inflight == CountSat) ? CountSat : start_inflight + 1;
      else if (complete && !issue && !empty_at_start) inflight_after = start_inflight - 1;
      model_synced   <= model_synced || cap_pipe_empty;
      model_paused   <= (start_paused || overflow_now) && inflight_after != 0;
      model_inflight <= inflight_after;
      // A sync cycle drops every entry held; completions remove stored entries first; an
      // issue completing in its own cycle is never held.
      if (cap_pipe_empty) model_stored.delete();
      if (complete && held != 0) void'(model_stored.pop_front());
      if (store_issue && !(complete && held == 0 && issue_is_head))
        model_stored.push_back(cap_decode_pc);
    end
  end

  // ------------------------------------------------------------------ registered outputs
  a_props_synced_exact :
  assert property (@(posedge clk) model_valid |-> synced == model_synced)
  else $error("watch queue: synced %b, expected %b", synced, model_synced);

  a_props_paused_exact :
  assert property (@(posedge clk) model_valid |-> paused == model_paused)
  else $error("watch queue: paused %b, expected %b", paused, model_paused);

  a_props_inflight_exact :
  assert property (@(posedge clk) model_valid |-> 32'(inflight_count) == model_inflight)
  else $error("watch queue: in-flight count %0d, expected %0d", inflight_count, model_inflight);

  a_props_stored_bound :
  assert property (@(posedge clk) model_valid |-> model_stored.size() <= INFLIGHT_MAX)
  else $error("watch queue: %0d entries stored", model_stored.size());

  a_props_paused_has_inflight :
  assert property (@(posedge clk) model_valid && model_paused |-> model_inflight != 0)
  else $error("watch queue: paused with nothing in flight");

  // ------------------------------------------------------------------ this cycle's outputs
  a_props_overflow_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid |-> overflow_event == overflow_now)
  else $error("watch queue: overflow_event %b, expected %b", overflow_event, overflow_now);

  a_props_underrun_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid |-> underrun_event == underrun_now)
  else $error("watch queue: underrun_event %b, expected %b", underrun_event, underrun_now);

  a_props_head_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) model_valid |-> head_valid == head_now)
  else $error("watch queue: head_valid %b, expected %b", head_valid, head_now);

  a_props_retire_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid |-> retire_valid == (complete && !cap_exec_kill && head_now))
  else $error("watch queue: retire_valid %b", retire_valid);

  // Retire matching is off in the paused mode once the stored entries are gone.
  a_props_paused_unknown :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && start_paused && !stored_any |-> !head_valid && !retire_valid)
  else $error("watch queue: a head in the paused mode with no entry stored");

  // Order: the head is the oldest stored pc, or the issue into an empty pipe.
  a_props_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && head_now |-> head_pc == head_expected)
  else $error("watch queue: head pc %h, expected %h", head_pc, head_expected);

  // A sync cycle ending the paused mode (doc/watch.rst, "Sync cycles").
  c_props_sync_ends_paused :
  cover property (@(posedge clk) disable iff (!rst_n) model_valid && model_paused && cap_pipe_empty);

endmodule

bind apron_watch_queue apron_watch_queue_props_sva #(
    .XLEN        (XLEN),
    .INFLIGHT_MAX(INFLIGHT_MAX)
) u_watch_queue_props_sva (.*);
