// Bound checker of apron_arm_ctrl: only the arcs of the arming state diagram, the
// checking-active, tracing-active and arming cycles, the session end and freeze pulses, and the
// freeze point set by the first freeze trigger of a session (a later one does not move it).
`include "apron_defs.vh"
module apron_arm_ctrl_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      ctrl_enable,
    input wire                      mode_freeze_en,
    input wire [              15:0] mode_post_count,
    input wire                      cap_pipe_empty,
    input wire                      trace_start_ok,
    input wire                      freeze_trigger,
    input wire [`APRON_STATE_W-1:0] arm_state,
    input wire                      check_active,
    input wire                      trace_active,
    input wire                      arm_start,
    input wire                      session_end,
    input wire                      end_is_freeze,
    input wire                      frozen_event
);

  wire state_off = (arm_state == `APRON_ST_OFF);
  wire state_wait = (arm_state == `APRON_ST_WAIT_EMPTY);
  wire state_armed = (arm_state == `APRON_ST_ARMED);
  wire state_frozen = (arm_state == `APRON_ST_FROZEN);

  // A reset edge leaves OFF with no session end; deliberately not disabled by reset.
  a_reset_to_off :
  assert property (@(posedge clk) !rst_n |=> state_off && !session_end && !frozen_event)
  else $error("arm_ctrl: not OFF, or an end pulse, after reset");

  // Arcs of the state diagram. OFF -> WAIT_EMPTY needs ENABLE; disable goes to OFF from anywhere.
  a_off_arcs :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_off |=> (state_off || (state_wait && $past(
      ctrl_enable
  ))))
  else $error("arm_ctrl: illegal arc out of OFF");

  // WAIT_EMPTY -> ARMED only through an arming cycle. WAIT_EMPTY -> FROZEN only for a trigger
  // in the arming cycle with FREEZE_EN and POST_COUNT 0 (the arming cycle is the last active one).
  a_wait_arcs :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_wait |=> (state_wait || state_off ||
                      (state_armed && $past(
      arm_start
  )) || (state_frozen && $past(
      arm_start && freeze_trigger && mode_freeze_en && mode_post_count == 16'd0
  ))))
  else $error("arm_ctrl: illegal arc out of WAIT_EMPTY");

  a_armed_arcs :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_armed |=> (state_armed || state_off || (state_frozen && $past(
      mode_freeze_en
  ))))
  else $error("arm_ctrl: illegal arc out of ARMED");

  a_frozen_arcs :
  assert property (@(posedge clk) disable iff (!rst_n) state_frozen |=> (state_frozen || state_off))
  else $error("arm_ctrl: illegal arc out of FROZEN");

  a_disable_to_off :
  assert property (@(posedge clk) disable iff (!rst_n) !ctrl_enable |=> state_off)
  else $error("arm_ctrl: ENABLE 0 did not lead to OFF");

  a_frozen_left_by_disable_only :
  assert property (@(posedge clk) disable iff (!rst_n) state_frozen && ctrl_enable |=> state_frozen)
  else $error("arm_ctrl: FROZEN left while enabled");

  // The freeze stops the trace, not the checker: checking-active is tracing-active or FROZEN.
  a_check_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active == (trace_active || state_frozen))
  else $error("arm_ctrl: check_active is not tracing-active or FROZEN");

  // Tracing-active cycles: ARMED, or the arming cycle (WAIT_EMPTY, ENABLE, pipe_empty and
  // start_ok).
  a_active_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace_active |-> (state_armed ||
                        (state_wait && ctrl_enable && cap_pipe_empty && trace_start_ok)))
  else $error("arm_ctrl: trace_active outside ARMED and the arming cycle");

  a_armed_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) state_armed |-> trace_active)
  else $error("arm_ctrl: an ARMED cycle is not active");

  a_arm_start_is_arming_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_start |-> (state_wait && trace_active && ctrl_enable && cap_pipe_empty &&
                     trace_start_ok))
  else $error("arm_ctrl: arm_start outside an arming cycle");

  a_wait_active_is_arm_start :
  assert property (@(posedge clk) disable iff (!rst_n) state_wait && trace_active |-> arm_start)
  else $error("arm_ctrl: an active WAIT_EMPTY cycle without arm_start");

  a_arm_start_then_armed :
  assert property (@(posedge clk) disable iff (!rst_n) arm_start |=> (state_armed || state_frozen))
  else $error("arm_ctrl: the cycle after arming is not ARMED");

  a_wait_arms_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_wait && ctrl_enable && cap_pipe_empty && trace_start_ok |-> arm_start)
  else $error("arm_ctrl: an enabled WAIT_EMPTY cycle with pipe_empty and start_ok did not arm");

  // The end cycle is the first inactive cycle after an active one, and lasts one cycle.
  a_session_end_after_active :
  assert property (@(posedge clk) disable iff (!rst_n) session_end |-> ($past(
      trace_active
  ) && !trace_active && (state_off || state_frozen)))
  else $error("arm_ctrl: session_end not in the first inactive cycle after a session");

  a_session_end_when_active_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace_active ##1 (rst_n && (state_off || state_frozen)) |-> session_end)
  else $error("arm_ctrl: a session ended without session_end");

  a_session_end_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) session_end |=> !session_end)
  else $error("arm_ctrl: session_end longer than one cycle");

  a_end_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_end |-> (end_is_freeze == state_frozen))
  else $error("arm_ctrl: end_is_freeze does not match the end state");

  a_frozen_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen_event |-> (session_end && end_is_freeze && state_frozen))
  else $error("arm_ctrl: frozen_event outside the end cycle of a freeze");

  a_frozen_event_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !state_frozen ##1 (rst_n && state_frozen) |-> frozen_event)
  else $error("arm_ctrl: FROZEN entered without frozen_event");

  // Freeze timing: a freeze trigger in cycle t leaves POST_COUNT more active cycles, then
  // FROZEN; triggers while the count runs, and in inactive cycles, are ignored.
  // A shadow count of the cycles since the trigger; MODE is stable while enabled.
  reg freeze_pending;
  reg [16:0] since_trigger;
  wire count_start = trace_active && freeze_trigger && mode_freeze_en && !freeze_pending;
  wire last_active_cycle = trace_active &&
      ((count_start && (mode_post_count == 16'd0)) ||
       (freeze_pending && (since_trigger == {1'b0, mode_post_count})));

  always @(posedge clk) begin
    if (!rst_n || !trace_active) begin
      freeze_pending <= 1'b0;
      since_trigger  <= 17'd0;
    end else if (count_start) begin
      freeze_pending <= 1'b1;
      since_trigger  <= 17'd1;
    end else if (freeze_pending && !since_trigger[16]) begin
      since_trigger <= since_trigger + 17'd1;
    end
  end

  a_freeze_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_active_cycle && ctrl_enable |=> state_frozen)
  else $error("arm_ctrl: not FROZEN after the trigger cycle plus POST_COUNT active cycles");

  a_freeze_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      !state_frozen ##1 (rst_n && state_frozen) |-> $past(
      last_active_cycle
  ))
  else $error("arm_ctrl: FROZEN before the trigger cycle plus POST_COUNT active cycles");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arm_state, check_active, trace_active, arm_start, session_end, frozen_event}
  ))
  else $error("arm_ctrl: an output is unknown");

  c_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) frozen_event);
  c_disable_end :
  cover property (@(posedge clk) disable iff (!rst_n) session_end && !end_is_freeze);

endmodule

bind apron_arm_ctrl apron_arm_ctrl_sva u_apron_arm_ctrl_sva (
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
