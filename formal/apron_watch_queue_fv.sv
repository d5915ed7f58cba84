// Formal harness of apron_watch_queue (doc/watch.rst, "The retire-PC queue", "Sync cycles"):
// free tap inputs and reset, a shadow model of sync cycles, the in-flight count, the paused mode
// and the stored count written from the document, and the properties as immediate assertions
// for sby. Order is the tagged-entry argument: one stored issue chosen freely is followed to its
// turn at the head, where its pc must be shown (a sync cycle drops it). Only the ports are
// observed.
`include "apron_defs.vh"

module apron_watch_queue_fv #(
    parameter integer XLEN         = 32,
    parameter integer INFLIGHT_MAX = 2
) (
    input wire            clk,
    input wire            rst_n,
    input wire            cap_decode_fire,
    input wire [XLEN-1:0] cap_decode_pc,
    input wire            cap_exec_fire,
    input wire            cap_exec_kill,
    input wire            cap_pipe_empty,
    // Chooses the stored issue to follow.
    input wire            f_pick
);

  localparam integer CNT_W = `APRON_INFLIGHT_W;
  localparam [CNT_W-1:0] CntZero = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CntOne = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CntSat = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CntLimit = INFLIGHT_MAX[CNT_W-1:0];
  localparam [3:0] StoredMax = INFLIGHT_MAX[3:0];

  wire             head_valid;
  wire [ XLEN-1:0] head_pc;
  wire             retire_valid;
  wire             synced;
  wire             paused;
  wire [CNT_W-1:0] inflight_count;
  wire             overflow_event;
  wire             underrun_event;

  apron_watch_queue #(
      .XLEN        (XLEN),
      .INFLIGHT_MAX(INFLIGHT_MAX)
  ) u_watch_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .cap_decode_fire(cap_decode_fire),
      .cap_decode_pc  (cap_decode_pc),
      .cap_exec_fire  (cap_exec_fire),
      .cap_exec_kill  (cap_exec_kill),
      .cap_pipe_empty (cap_pipe_empty),
      .head_valid     (head_valid),
      .head_pc        (head_pc),
      .retire_valid   (retire_valid),
      .synced         (synced),
      .paused         (paused),
      .inflight_count (inflight_count),
      .overflow_event (overflow_event),
      .underrun_event (underrun_event)
  );

  // ------------------------------------------------------------------ environment
  // Every tap input is free (a kill without a completion, an underrun, any pc); the run starts
  // in reset and reset in operation is free.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // State the previous cycle left; a sync cycle starts from the empty state instead.
  reg              f_synced;
  reg              f_paused;
  reg  [CNT_W-1:0] f_inflight;
  reg  [      3:0] f_stored;

  wire             f_s_paused = f_paused && !cap_pipe_empty;
  wire [CNT_W-1:0] f_s_inflight = cap_pipe_empty ? CntZero : f_inflight;
  wire [      3:0] f_s_stored = cap_pipe_empty ? 4'd0 : f_stored;
  wire             f_follow = f_synced || cap_pipe_empty;
  wire             f_issue = f_follow && cap_decode_fire;
  wire             f_complete = f_follow && cap_exec_fire;
  wire             f_empty = f_s_inflight == CntZero;
  // The overflowing issue: not paused, INFLIGHT_MAX in flight, an issue and no completion.
  wire             f_overflow = f_issue && !f_complete && !f_s_paused && f_s_inflight == CntLimit;
  wire             f_store = f_issue && !f_s_paused && !f_overflow;
  // The head: a stored entry, or the same-cycle issue with nothing else in flight.
  wire             f_issue_is_head = f_store && f_empty;
  wire             f_head_valid = f_s_stored != 4'd0 || f_issue_is_head;
  wire             f_retire = f_complete && !cap_exec_kill && f_head_valid;
  wire             f_underrun = f_complete && f_empty && !f_issue;
  // Completions remove stored entries first; an issue that completes in its own cycle is
  // never held.
  wire             f_remove = f_complete && f_s_stored != 4'd0;
  wire             f_hold = f_store && !(f_complete && f_s_stored == 4'd0 && f_issue_is_head);

  reg  [CNT_W-1:0] f_inflight_next;
  always @(*) begin
    f_inflight_next = f_s_inflight;
    if (f_issue && !f_complete) begin
      if (f_s_inflight != CntSat) f_inflight_next = f_s_inflight + CntOne;
    end else if (f_complete && !f_issue && !f_empty) begin
      f_inflight_next = f_s_inflight - CntOne;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f_synced   <= 1'b0;
      f_paused   <= 1'b0;
      f_inflight <= CntZero;
      f_stored   <= 4'd0;
    end else begin
      f_synced   <= f_synced || cap_pipe_empty;
      // Paused from the overflowing issue until the count is zero at the end of a cycle or a
      // sync cycle.
      f_paused   <= (f_s_paused || f_overflow) && f_inflight_next != CntZero;
      f_inflight <= f_inflight_next;
      f_stored   <= f_s_stored + {3'd0, f_hold} - {3'd0, f_remove};
    end
  end

  // The followed entry: its pc and the number of entries ahead of it.
  reg             f_following;
  reg  [XLEN-1:0] f_data;
  reg  [     3:0] f_ahead;
  // For the covers only: entries ahead of the followed one when it was stored.
  reg  [     3:0] f_start_ahead;

  // A sync cycle drops the followed entry with every other one.
  wire            f_still = f_following && !cap_pipe_empty;
  wire            f_start = f_store && f_pick && !f_still;
  wire [     3:0] f_ahead_now = f_start ? f_s_stored : f_ahead;
  wire            f_its_turn = (f_still || f_start) && f_ahead_now == 4'd0;
  wire [XLEN-1:0] f_expected = f_start ? cap_decode_pc : f_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_following <= 1'b0;
      f_ahead     <= 4'd0;
    end else if (f_its_turn && f_complete) begin
      f_following <= 1'b0;
    end else if (f_still || f_start) begin
      f_following <= 1'b1;
      f_ahead     <= f_ahead_now - {3'd0, f_remove};
    end else begin
      f_following <= 1'b0;
    end
    if (f_start) begin
      f_data        <= cap_decode_pc;
      f_start_ahead <= f_stored;
    end
  end

  // ------------------------------------------------------------------ properties
  // Registered outputs hold from the first cycle after the initial reset on.
  always @(posedge clk) begin
    if (f_past_valid) begin
      a_synced_exact : assert (synced == f_synced);
      // STATUS.PAUSED shows the paused mode live.
      a_paused_exact : assert (paused == f_paused);
      // The in-flight count is issues minus completions, saturating at 255.
      a_inflight_exact : assert (inflight_count == f_inflight);
      a_stored_bound : assert (f_stored <= StoredMax);
      a_paused_has_inflight : assert (!f_paused || f_inflight != CntZero);
    end
  end

  // Combinational outputs are checked outside reset cycles.
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      a_overflow_exact : assert (overflow_event == f_overflow);
      a_underrun_exact : assert (underrun_event == f_underrun);
      a_head_valid_exact : assert (head_valid == f_head_valid);
      a_retire_exact : assert (retire_valid == f_retire);
      // Retire matching is off in the paused mode once the stored entries are gone.
      a_paused_unknown :
      assert (!(f_s_paused && f_s_stored == 4'd0) || !head_valid && !retire_valid);
      // Order: at its turn the followed entry is the head, with its own pc.
      a_order_kept : assert (!f_its_turn || head_valid && head_pc == f_expected);
      a_followed_stored : assert (!f_following || f_ahead < f_stored);
    end
  end

  // ------------------------------------------------------------------ reachability
  reg f_was_paused;
  always @(posedge clk) begin
    if (!rst_n) f_was_paused <= 1'b0;
    else if (f_paused) f_was_paused <= 1'b1;
  end

  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_overflow : cover (overflow_event);
      c_unknown_completion : cover (paused && cap_exec_fire && !head_valid);
      c_retire_after_drain : cover (f_was_paused && !paused && retire_valid);
      c_followed_last_slot :
      cover (f_its_turn && f_following && f_start_ahead == StoredMax - 4'd1 && retire_valid);
      c_same_cycle_at_limit : cover (f_issue && f_complete && f_inflight == CntLimit && !paused);
      c_issue_is_head_retire : cover (f_its_turn && f_start && retire_valid);
      c_underrun : cover (underrun_event);
      c_sync_ends_paused : cover (f_paused && cap_pipe_empty);
      c_sync_drops_entries : cover (f_stored != 4'd0 && cap_pipe_empty && f_synced);
    end
  end

endmodule
