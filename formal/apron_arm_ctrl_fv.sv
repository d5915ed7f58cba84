// Formal harness of apron_arm_ctrl (doc/spec.rst, "Arming"): every input free (MODE and reset
// too), and immediate assertions for sby: a cycle is checking-active exactly when ARMED, FROZEN
// or the arming cycle, and tracing-active exactly when ARMED or the arming cycle (FROZEN checks
// on), FROZEN is left only by disable, exactly one session end per session, and the freeze
// point counted in tracing-active cycles. Only the unit's ports are observed, except by the
// lemmas of the freeze proof (sva/apron_arm_ctrl_props_sva.sv is the concurrent twin).
`include "apron_defs.vh"

module apron_arm_ctrl_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        ctrl_enable,
    input wire        mode_freeze_en,
    input wire [15:0] mode_post_count,
    input wire        cap_pipe_empty,
    input wire        trace_start_ok,
    input wire        freeze_trigger
);

  wire [`APRON_STATE_W-1:0] arm_state;
  wire                      check_active;
  wire                      trace_active;
  wire                      arm_start;
  wire                      session_end;
  wire                      end_is_freeze;
  wire                      frozen_event;

  apron_arm_ctrl u_arm_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .mode_freeze_en (mode_freeze_en),
      .mode_post_count(mode_post_count),
      .cap_pipe_empty (cap_pipe_empty),
      .trace_start_ok (trace_start_ok),
      .freeze_trigger (freeze_trigger),
      .arm_state      (arm_state),
      .check_active   (check_active),
      .trace_active   (trace_active),
      .arm_start      (arm_start),
      .session_end    (session_end),
      .end_is_freeze  (end_is_freeze),
      .frozen_event   (frozen_event)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset and MODE included. The run starts in reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  wire f_off = (arm_state == `APRON_ST_OFF);
  wire f_wait = (arm_state == `APRON_ST_WAIT_EMPTY);
  wire f_armed = (arm_state == `APRON_ST_ARMED);
  wire f_frozen = (arm_state == `APRON_ST_FROZEN);
  wire f_arming = f_wait && ctrl_enable && cap_pipe_empty && trace_start_ok;

  // ------------------------------------------------------------------ shadow model
  // A session runs from its arming cycle to its last tracing-active cycle; it is open from then
  // until its end cycle. Sessions started and ends seen, modulo 4.
  reg f_open;
  reg [1:0] f_sessions;
  reg [1:0] f_ends;
  // The freeze count, as the specification counts it: a trigger starts it with POST_COUNT
  // tracing-active cycles left after the trigger cycle; each later one uses one; the session's
  // end (a cycle that is not tracing-active, or disable) stops it.
  reg f_count_running;
  reg [15:0] f_cycles_left;

  wire f_trigger = trace_active && mode_freeze_en && freeze_trigger && !f_count_running;
  wire        f_last_by_freeze = trace_active &&
      ((f_trigger && mode_post_count == 16'd0) || (f_count_running && f_cycles_left == 16'd1));

  always @(posedge clk) begin
    if (!rst_n) begin
      f_open     <= 1'b0;
      f_sessions <= 2'd0;
      f_ends     <= 2'd0;
    end else begin
      if (trace_active) f_open <= 1'b1;
      else if (session_end) f_open <= 1'b0;
      f_sessions <= f_sessions + {1'b0, arm_start};
      f_ends     <= f_ends + {1'b0, session_end};
    end
    if (!rst_n || !trace_active || !ctrl_enable || f_last_by_freeze) begin
      f_count_running <= 1'b0;
      f_cycles_left   <= 16'd0;
    end else if (f_trigger) begin
      f_count_running <= 1'b1;
      f_cycles_left   <= mode_post_count;
    end else if (f_count_running) begin
      f_cycles_left <= f_cycles_left - 16'd1;
    end
  end

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid && rst_n) begin
      // Checking-active in ARMED, FROZEN and the arming cycle; tracing-active in ARMED and the
      // arming cycle; arm_start exactly in the arming cycle.
      a_active_exact : assert (check_active == (f_armed || f_frozen || f_arming));
      a_trace_active_exact : assert (trace_active == (f_armed || f_arming));
      a_arm_start_exact : assert (arm_start == f_arming);
      // One end per session: an end only for an open session, in its first cycle that is not
      // tracing-active.
      a_end_only_when_open : assert (!session_end || (f_open && !trace_active));
      a_end_when_inactive : assert (!(f_open && !trace_active) || session_end);
      a_ends_match_sessions : assert (f_sessions - f_ends == {1'b0, f_open});
      a_session_starts_armed : assert (!(trace_active && !f_open) || arm_start);
      // The end reason: freeze exactly when the end cycle is FROZEN.
      a_end_reason : assert (!session_end || end_is_freeze == f_frozen);
      a_frozen_event : assert (frozen_event == (session_end && f_frozen));
    end
  end

  always @(posedge clk) begin
    if (f_past_valid && $past(rst_n) && rst_n) begin
      // FROZEN is left only by disable, and entered only at the freeze point.
      if ($past(f_frozen && ctrl_enable)) begin
        a_frozen_left_by_disable_only : assert (f_frozen);
      end
      if ($past(!ctrl_enable)) begin
        a_disable_to_off : assert (f_off);
      end
      if (!$past(f_frozen) && f_frozen) begin
        a_frozen_from_active : assert ($past(trace_active && ctrl_enable));
      end
`ifdef FV_FREEZE
      if (!$past(f_frozen) && f_frozen) begin
        a_frozen_only_at_freeze_point : assert ($past(f_last_by_freeze && ctrl_enable));
      end
      if ($past(f_last_by_freeze && ctrl_enable)) begin
        a_freeze_on_time : assert (f_frozen);
      end
`endif
    end
    if (f_past_valid && !$past(rst_n)) begin
      a_reset_to_off : assert (f_off && !session_end && !frozen_event);
    end
  end

`ifdef FV_FREEZE
  // Lemmas for k-induction: the shadow count is the unit's own count register (a hierarchical
  // reference, read by read_slang). They are proved with the rest, so they assume nothing.
  always @(*) begin
    if (f_past_valid && rst_n) begin
      a_lemma_count_running : assert (f_count_running == u_arm_ctrl.freeze_pending_reg);
      a_lemma_cycles_left : assert (!f_count_running || f_cycles_left == u_arm_ctrl.post_left_reg);
      a_lemma_running_armed : assert (!f_count_running || f_armed);
      a_lemma_cycles_nonzero : assert (!f_count_running || f_cycles_left != 16'd0);
    end
  end
`endif

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_freeze_end : cover (session_end && end_is_freeze);
      c_disable_end : cover (session_end && !end_is_freeze);
      c_second_session : cover (arm_start && f_sessions == 2'd1 && f_ends == 2'd1);
      c_freeze_after_two : cover (frozen_event && $past(mode_post_count) == 16'd2);
      c_arming_is_last : cover (session_end && $past(arm_start));
      c_trigger_in_frozen : cover (f_frozen && check_active && freeze_trigger && $past(f_frozen));
    end
  end

endmodule
