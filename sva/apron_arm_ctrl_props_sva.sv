// Bound checker of apron_arm_ctrl's proved properties (formal/apron_arm_ctrl_fv.sv proves them
// unbounded): checking-active exactly in ARMED, FROZEN and the arming cycle, tracing-active in
// ARMED and the arming cycle, FROZEN left only by disable, exactly one session end per session,
// and the freeze point in tracing-active cycles (doc/spec.rst, "Arming").
`include "apron_defs.vh"

module apron_arm_ctrl_props_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctrl_enable,
    input logic                      mode_freeze_en,
    input logic [              15:0] mode_post_count,
    input logic                      cap_pipe_empty,
    input logic                      trace_start_ok,
    input logic                      freeze_trigger,
    input logic [`APRON_STATE_W-1:0] arm_state,
    input logic                      check_active,
    input logic                      trace_active,
    input logic                      arm_start,
    input logic                      session_end,
    input logic                      end_is_freeze,
    input logic                      frozen_event
);

  wire state_off = (arm_state == `APRON_ST_OFF);
  wire state_wait = (arm_state == `APRON_ST_WAIT_EMPTY);
  wire state_armed = (arm_state == `APRON_ST_ARMED);
  wire state_frozen = (arm_state == `APRON_ST_FROZEN);
  wire arming_cycle = state_wait && ctrl_enable && cap_pipe_empty && trace_start_ok;

  // A session is open from its first tracing-active cycle to its end cycle; sessions started and
  // ends seen, modulo 4. The freeze count as the specification counts it: a trigger leaves
  // POST_COUNT more tracing-active cycles; the session's end stops it.
  logic session_open;
  logic [1:0] sessions_started;
  logic [1:0] sessions_ended;
  logic count_running;
  logic [15:0] cycles_left;

  wire trigger_starts = trace_active && mode_freeze_en && freeze_trigger && !count_running;
  wire last_by_freeze = trace_active &&
      ((trigger_starts && mode_post_count == 16'd0) || (count_running && cycles_left == 16'd1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_open     <= 1'b0;
      sessions_started <= 2'd0;
      sessions_ended   <= 2'd0;
    end else begin
      if (trace_active) session_open <= 1'b1;
      else if (session_end) session_open <= 1'b0;
      sessions_started <= sessions_started + 2'(arm_start);
      sessions_ended   <= sessions_ended + 2'(session_end);
    end
    if (!rst_n || !trace_active || !ctrl_enable || last_by_freeze) begin
      count_running <= 1'b0;
      cycles_left   <= 16'd0;
    end else if (trigger_starts) begin
      count_running <= 1'b1;
      cycles_left   <= mode_post_count;
    end else if (count_running) begin
      cycles_left <= cycles_left - 16'd1;
    end
  end

  a_props_active_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active == (state_armed || state_frozen || arming_cycle))
  else $error("arm_ctrl: check_active %0b in state %0d", check_active, arm_state);

  a_props_trace_active_exact :
  assert property (@(posedge clk) disable iff (!rst_n) trace_active == (state_armed || arming_cycle))
  else $error("arm_ctrl: trace_active %0b in state %0d", trace_active, arm_state);

  a_props_arm_start_exact :
  assert property (@(posedge clk) disable iff (!rst_n) arm_start == arming_cycle)
  else $error("arm_ctrl: arm_start %0b, arming cycle %0b", arm_start, arming_cycle);

  // One end per session: an end only for an open session, in its first cycle that is not
  // tracing-active.
  a_props_end_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) session_end |-> session_open && !trace_active)
  else $error("arm_ctrl: session_end without an open session");

  a_props_end_when_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) session_open && !trace_active |-> session_end)
  else $error("arm_ctrl: a session stopped tracing without session_end");

  a_props_ends_match_sessions :
  assert property (@(posedge clk) disable iff (!rst_n)
      sessions_started - sessions_ended == 2'(session_open))
  else $error("arm_ctrl: %0d sessions started, %0d ended", sessions_started, sessions_ended);

  a_props_session_starts_by_arming :
  assert property (@(posedge clk) disable iff (!rst_n) trace_active && !session_open |-> arm_start)
  else $error("arm_ctrl: a session started without its arming cycle");

  a_props_end_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!session_end || end_is_freeze == state_frozen) &&
      frozen_event == (session_end && state_frozen))
  else $error("arm_ctrl: end reason or frozen_event wrong");

  // FROZEN is left only by disable, and entered only at the freeze point.
  a_props_frozen_left_by_disable_only :
  assert property (@(posedge clk) disable iff (!rst_n) state_frozen && ctrl_enable |=> state_frozen)
  else $error("arm_ctrl: FROZEN left while enabled");

  a_props_disable_to_off :
  assert property (@(posedge clk) disable iff (!rst_n) !ctrl_enable |=> state_off)
  else $error("arm_ctrl: not OFF after a disabled cycle");

  a_props_frozen_only_at_freeze_point :
  assert property (@(posedge clk) disable iff (!rst_n) !state_frozen ##1 state_frozen |-> $past(
      last_by_freeze && ctrl_enable
  ))
  else $error("arm_ctrl: FROZEN entered away from the freeze point");

  a_props_freeze_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) last_by_freeze && ctrl_enable |=> state_frozen)
  else $error("arm_ctrl: not FROZEN after the trigger cycle plus POST_COUNT active cycles");

  a_props_reset_to_off :
  assert property (@(posedge clk) !rst_n |=> state_off && !session_end && !frozen_event)
  else $error("arm_ctrl: not OFF, or an end pulse, after reset");

endmodule

bind apron_arm_ctrl apron_arm_ctrl_props_sva u_arm_ctrl_props_sva (.*);
