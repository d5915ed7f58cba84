// apron-trace arming control: OFF, WAIT_EMPTY, ARMED and FROZEN, with the session end, the
// post-trigger freeze and the checking-active and tracing-active cycles (block specification,
// section "Arming").
`include "apron_defs.vh"

module apron_arm_ctrl (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      ctrl_enable,
    input  wire                      mode_freeze_en,
    input  wire [              15:0] mode_post_count,
    input  wire                      cap_pipe_empty,
    input  wire                      trace_start_ok,
    input  wire                      freeze_trigger,
    output wire [`APRON_STATE_W-1:0] arm_state,
    output wire                      check_active,
    output wire                      trace_active,
    output wire                      arm_start,
    output wire                      session_end,
    output wire                      end_is_freeze,
    output wire                      frozen_event
);

  localparam integer POST_W = 16;
  localparam [POST_W-1:0] POST_ZERO = {POST_W{1'b0}};
  localparam [POST_W-1:0] POST_ONE = {{(POST_W - 1) {1'b0}}, 1'b1};

  reg  [`APRON_STATE_W-1:0] state_reg;
  reg  [`APRON_STATE_W-1:0] state_next;
  // A trigger has started the freeze count; post_left_reg active cycles remain after this one
  // is decided.
  reg                       freeze_pending_reg;
  reg                       freeze_pending_next;
  reg  [        POST_W-1:0] post_left_reg;
  reg  [        POST_W-1:0] post_left_next;
  reg                       session_end_reg;
  reg                       session_end_next;
  reg                       frozen_event_reg;
  reg                       frozen_event_next;

  wire                      in_wait_empty;
  wire                      in_armed;
  wire                      in_frozen;
  wire                      arming_cycle;
  wire                      active_cycle;
  wire                      freeze_start;
  wire                      last_active;

  assign in_wait_empty = (state_reg == `APRON_ST_WAIT_EMPTY);
  assign in_armed = (state_reg == `APRON_ST_ARMED);
  assign in_frozen = (state_reg == `APRON_ST_FROZEN);
  // The arming cycle is itself active, for both notions: the packer writes the start record in
  // it. Once a disable is in force no session may start, even for the cycle before the state
  // is OFF.
  assign arming_cycle = in_wait_empty && ctrl_enable && cap_pipe_empty && trace_start_ok;
  // Tracing-active: the session's cycles, which the packer traces and the freeze count counts.
  assign active_cycle = in_armed || arming_cycle;

  // The first freeze trigger of a session (violation trigger or cross-trigger) starts the
  // count; a later one does not move the freeze point.
  assign freeze_start = active_cycle && mode_freeze_en && freeze_trigger && !freeze_pending_reg;
  // This active cycle is the last one of the session by the freeze rule.
  assign last_active   = (freeze_start && (mode_post_count == POST_ZERO))
                      || (active_cycle && freeze_pending_reg && (post_left_reg == POST_ONE));

  always @* begin
    state_next          = state_reg;
    freeze_pending_next = freeze_pending_reg;
    post_left_next      = post_left_reg;
    if (!ctrl_enable) begin
      // Disable wins over arming and freeze.
      state_next          = `APRON_ST_OFF;
      freeze_pending_next = 1'b0;
      post_left_next      = POST_ZERO;
    end else begin
      case (state_reg)
        `APRON_ST_OFF: begin
          state_next = `APRON_ST_WAIT_EMPTY;
        end
        `APRON_ST_WAIT_EMPTY, `APRON_ST_ARMED: begin
          if (active_cycle) begin
            if (last_active) begin
              state_next          = `APRON_ST_FROZEN;
              freeze_pending_next = 1'b0;
              post_left_next      = POST_ZERO;
            end else begin
              state_next = `APRON_ST_ARMED;
              if (freeze_start) begin
                freeze_pending_next = 1'b1;
                post_left_next      = mode_post_count;
              end else if (freeze_pending_reg) begin
                post_left_next = post_left_reg - POST_ONE;
              end
            end
          end
        end
        default: begin
          // FROZEN is left only by disable.
          state_next = `APRON_ST_FROZEN;
        end
      endcase
    end
  end

  // The end cycle is the first inactive cycle after an active one; FROZEN is never active,
  // so a disable out of FROZEN ends no second session.
  always @* begin
    session_end_next  = active_cycle && (state_next != `APRON_ST_ARMED);
    frozen_event_next = active_cycle && (state_next == `APRON_ST_FROZEN);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= `APRON_ST_OFF;
      freeze_pending_reg <= 1'b0;
      post_left_reg      <= POST_ZERO;
      session_end_reg    <= 1'b0;
      frozen_event_reg   <= 1'b0;
    end else begin
      state_reg          <= state_next;
      freeze_pending_reg <= freeze_pending_next;
      post_left_reg      <= post_left_next;
      session_end_reg    <= session_end_next;
      frozen_event_reg   <= frozen_event_next;
    end
  end

  assign arm_state     = state_reg;
  // The freeze stops the trace, not the checker: FROZEN cycles are checked as ARMED ones.
  assign check_active  = active_cycle || in_frozen;
  assign trace_active  = active_cycle;
  assign arm_start     = arming_cycle;
  assign session_end   = session_end_reg;
  assign end_is_freeze = frozen_event_reg;
  assign frozen_event  = frozen_event_reg;

endmodule
