// Formal harness of apron_packer (doc/spec.rst, "Record rules"), driven by apron_arm_ctrl, with
// the timebase and the FIFO as free inputs (room free, full its complement: the FIFO's contract).
// Immediate assertions for sby: no record lost silently (each cycle record is written or counted
// in the next marker), the marker's count equals the records dropped since the last written
// record, END is never dropped and always carries tlast, and in FROZEN, where the checking path
// still offers events, nothing but a waiting marker and the END is written.
`include "apron_defs.vh"

module apron_packer_fv #(
    parameter integer XLEN        = 32,
    parameter integer TDATA_WIDTH = 128
) (
    input wire                          clk,
    input wire                          rst_n,
    // Arming inputs
    input wire                          ctrl_enable,
    input wire                          mode_freeze_en,
    input wire [                  15:0] mode_post_count,
    input wire                          cap_pipe_empty,
    input wire                          freeze_trigger,
    // Event of the capture cycle
    input wire [                   0:0] cap_fetch_epoch,
    input wire [                  31:0] param_word,
    input wire                          ev_valid,
    input wire                          ev_killed,
    input wire [              XLEN-1:0] ev_pc,
    input wire [                  31:0] ev_instr,
    input wire                          ev_wb,
    input wire [              XLEN-1:0] ev_wb_data,
    input wire                          ev_redirect,
    input wire                          ev_untracked,
    input wire [`APRON_NUM_CLASSES-1:0] cycle_class,
    input wire                          cycle_underrun,
    input wire [              XLEN-1:0] cycle_pc,
    input wire [                  31:0] cycle_instr,
    input wire                          mode_trace_killed,
    input wire                          mode_viol_records,
    input wire [                   3:0] mode_packet_log2,
    // Timebase and FIFO, abstracted
    input wire [                  63:0] cycle_count,
    input wire [                  63:0] elapsed,
    input wire                          delta_sat,
    input wire                          fifo_wr_room
);

  wire [`APRON_STATE_W-1:0] arm_state;
  wire                      check_active;
  wire                      trace_active;
  wire                      arm_start;
  wire                      session_end;
  wire                      end_is_freeze;
  wire                      frozen_event;
  wire                      trace_start_ok;
  wire                      fifo_full = !fifo_wr_room;
  wire                      fifo_wr_en;
  wire [   TDATA_WIDTH-1:0] fifo_wr_data;
  wire                      fifo_wr_last;
  wire                      start_write;
  wire                      pack_write;
  wire                      drop_event;
  wire                      drops_pending;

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

  apron_packer #(
      .XLEN       (XLEN),
      .TDATA_WIDTH(TDATA_WIDTH),
      .EPOCH_W    (1)
  ) u_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      // The top wires the tracing-active cycle to the packer's check_active.
      .check_active     (trace_active),
      .arm_start        (arm_start),
      .session_end      (session_end),
      .end_is_freeze    (end_is_freeze),
      .cycle_count      (cycle_count),
      .cap_fetch_epoch  (cap_fetch_epoch),
      .param_word       (param_word),
      .ev_valid         (ev_valid),
      .ev_killed        (ev_killed),
      .ev_pc            (ev_pc),
      .ev_instr         (ev_instr),
      .ev_wb            (ev_wb),
      .ev_wb_data       (ev_wb_data),
      .ev_redirect      (ev_redirect),
      .ev_untracked     (ev_untracked),
      .cycle_class      (cycle_class),
      .cycle_underrun   (cycle_underrun),
      .cycle_pc         (cycle_pc),
      .cycle_instr      (cycle_instr),
      .mode_trace_killed(mode_trace_killed),
      .mode_viol_records(mode_viol_records),
      .mode_packet_log2 (mode_packet_log2),
      .elapsed          (elapsed),
      .delta_sat        (delta_sat),
      .fifo_wr_room     (fifo_wr_room),
      .fifo_full        (fifo_full),
      .fifo_wr_en       (fifo_wr_en),
      .fifo_wr_data     (fifo_wr_data),
      .fifo_wr_last     (fifo_wr_last),
      .start_write      (start_write),
      .pack_write       (pack_write),
      .drop_event       (drop_event),
      .drops_pending    (drops_pending),
      .trace_start_ok   (trace_start_ok)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset and MODE included (not even the register map's MODE lock is
  // needed). The run starts in reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // The packer stage: the event of the previous cycle, as the record rules read it.
  reg f_stage_valid;
  reg f_active;
  reg f_ev_valid;
  reg f_ev_killed;
  reg [`APRON_NUM_CLASSES-1:0] f_class;
  reg f_end;
  reg f_end_freeze;
  // The event cycle was FROZEN: checking goes on, so events and classes still arrive.
  reg f_frozen;
  // Records dropped since the last written record (saturating), an END owed and its reason.
  reg [31:0] f_dropped;
  reg f_end_owed;
  reg f_end_owed_freeze;

  wire [3:0] f_type = fifo_wr_data[`APRON_HDR_TYPE_LSB+:4];
  wire [31:0] f_word = fifo_wr_data[`APRON_REC_INSTR_LSB+:32];
  wire [3:0] f_reason = fifo_wr_data[`APRON_HDR_CLASS_LSB+:4];
  wire f_in_stage = f_stage_valid && f_active;

  // The cycle record of the event cycle, in order of choice (rule 1).
  wire f_retire = f_in_stage && f_ev_valid && !f_ev_killed;
  wire f_killed = f_in_stage && f_ev_valid && f_ev_killed && mode_trace_killed;
  wire f_violation = f_in_stage && mode_viol_records && f_class != 0 && !f_retire && !f_killed;
  wire f_extension = f_in_stage && delta_sat && f_dropped == 32'd0 && !f_retire && !f_killed &&
      !f_violation;
  wire f_cycle_record = f_retire || f_killed || f_violation || f_extension;
  wire [3:0] f_cycle_type = f_retire ? `APRON_REC_RETIRE : f_killed ? `APRON_REC_KILLED :
      f_violation ? `APRON_REC_VIOLATION : `APRON_REC_EXTENSION;

  wire f_write_start = fifo_wr_en && f_type == `APRON_REC_START;
  wire f_write_marker = fifo_wr_en && f_type == `APRON_REC_MARKER;
  wire f_write_end = fifo_wr_en && f_type == `APRON_REC_END;
  wire f_write_cycle = fifo_wr_en && f_cycle_record && f_type == f_cycle_type;
  // A cycle record not written as itself is dropped (or displaced by the marker): counted.
  wire f_lost = f_cycle_record && !f_write_cycle;
  wire [31:0] f_dropped_plus = (f_dropped == 32'hFFFF_FFFF) ? f_dropped : f_dropped + 32'd1;
  wire [31:0] f_count_now = f_lost ? f_dropped_plus : f_dropped;
  // The END of a session owed in this cycle: the end cycle's, or one still waiting.
  wire f_end_due = f_end_owed || (f_stage_valid && f_end);
  wire f_end_due_freeze = f_end_owed ? f_end_owed_freeze : f_end_freeze;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_stage_valid <= 1'b0;
      f_dropped     <= 32'd0;
      f_end_owed    <= 1'b0;
    end else begin
      f_stage_valid <= 1'b1;
      f_dropped     <= f_write_marker ? 32'd0 : f_count_now;
      f_end_owed    <= f_end_due && !f_write_end;
      if (!f_end_owed) f_end_owed_freeze <= f_end_freeze;
    end
    f_active     <= trace_active;
    f_frozen     <= arm_state == `APRON_ST_FROZEN;
    f_ev_valid   <= ev_valid;
    f_ev_killed  <= ev_killed;
    f_class      <= cycle_class;
    f_end        <= session_end;
    f_end_freeze <= end_is_freeze;
  end

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid && rst_n && f_stage_valid) begin
      // Every write has room: the packer never breaks the FIFO's contract.
      a_write_has_room : assert (!fifo_wr_en || fifo_wr_room);
      a_known_type :
      assert (!fifo_wr_en || f_write_start || f_write_marker || f_write_end || f_write_cycle);
      // No record lost silently: written as itself, or dropped and counted.
      a_drop_exact : assert (drop_event == f_lost);
      a_drops_pending : assert (drops_pending == (f_dropped != 32'd0));
      // Drops waiting: only the marker is written, first thing with room (rule 4).
      a_marker_first : assert (f_dropped == 32'd0 || !fifo_wr_en || f_write_marker);
      a_marker_when_room :
      assert (!(f_dropped != 32'd0 && fifo_wr_room && !arm_start) || f_write_marker);
      a_marker_only_for_drops : assert (!f_write_marker || f_dropped != 32'd0);
      // The marker's count: every record dropped since the last written one, this cycle's
      // displaced record included.
      a_marker_count : assert (!f_write_marker || f_word == f_count_now);
      // No drop while the FIFO has room and nothing waits (rule 3).
      a_written_when_room :
      assert (!(f_cycle_record && f_dropped == 32'd0 && fifo_wr_room && !arm_start) ||
              f_write_cycle);
      // END: never dropped, written once per session end, with its reason and tlast.
      a_end_only_when_due : assert (!f_write_end || f_end_due);
      a_end_when_free :
      assert (!(f_end_due && f_dropped == 32'd0 && !f_cycle_record && fifo_wr_room &&
                !arm_start) || f_write_end);
      a_end_tlast : assert (!f_write_end || fifo_wr_last);
      a_end_reason :
      assert (!f_write_end ||
              f_reason == (f_end_due_freeze ? `APRON_END_FREEZE : `APRON_END_DISABLE));
      a_end_not_lost : assert (!(f_end_owed && f_stage_valid && f_end));
      // FROZEN stops the trace: an event cycle that is not tracing-active (FROZEN, where the
      // checking path still offers events) gets no cycle record; only the START of an arming
      // cycle, a waiting marker or the END is written then.
      a_inactive_no_record :
      assert (f_active || !fifo_wr_en || f_write_start || f_write_marker || f_write_end);
      // A new session starts only with the trace path idle.
      a_start_idle : assert (!arm_start || (!f_end_due && f_dropped == 32'd0 && fifo_wr_room));
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n && f_stage_valid) begin
      c_marker_displaces : cover (f_write_marker && f_lost && f_dropped == 32'd2);
      c_marker_without_record : cover (f_write_marker && !f_cycle_record);
      c_end_waits_for_marker : cover (f_write_end && $past(f_write_marker) && $past(f_end_due));
      c_extension : cover (f_write_cycle && f_extension);
      c_killed_dropped : cover (f_lost && f_killed);
      c_frozen_event_offered : cover (f_frozen && f_ev_valid && f_class != 0 && check_active);
    end
  end

endmodule
