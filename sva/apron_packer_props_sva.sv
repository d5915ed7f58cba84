// Bound checker of apron_packer's proved record accounting (formal/apron_packer_fv.sv proves
// it unbounded with apron_arm_ctrl driving it): no record lost silently (each cycle record is
// written or counted in the next marker), the marker's count equals the records dropped since
// the last written record, END is never dropped and always carries tlast, and an event cycle
// that is not traced (FROZEN) gets no cycle record (doc/spec.rst, "Record rules").
`include "apron_defs.vh"

module apron_packer_props_sva #(
    parameter integer TDATA_WIDTH = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          check_active,
    input logic                          arm_start,
    input logic                          session_end,
    input logic                          end_is_freeze,
    input logic                          ev_valid,
    input logic                          ev_killed,
    input logic [`APRON_NUM_CLASSES-1:0] cycle_class,
    input logic                          mode_trace_killed,
    input logic                          mode_viol_records,
    input logic                          delta_sat,
    input logic                          fifo_wr_room,
    input logic                          fifo_wr_en,
    input logic [       TDATA_WIDTH-1:0] fifo_wr_data,
    input logic                          fifo_wr_last,
    input logic                          drop_event,
    input logic                          drops_pending
);

  // The packer stage: the event of the previous cycle, as the record rules read it.
  logic stage_valid;
  logic stage_active;
  logic stage_ev_valid;
  logic stage_ev_killed;
  logic [`APRON_NUM_CLASSES-1:0] stage_class;
  logic stage_end;
  logic stage_end_freeze;
  // Records dropped since the last written record (saturating), an END owed and its reason.
  logic [31:0] dropped;
  logic end_owed;
  logic end_owed_freeze;

  wire [3:0] rec_type = fifo_wr_data[`APRON_HDR_TYPE_LSB+:4];
  wire [31:0] rec_word = fifo_wr_data[`APRON_REC_INSTR_LSB+:32];
  wire [3:0] rec_reason = fifo_wr_data[`APRON_HDR_CLASS_LSB+:4];
  wire in_stage = stage_valid && stage_active;

  wire rec_retire = in_stage && stage_ev_valid && !stage_ev_killed;
  wire rec_killed = in_stage && stage_ev_valid && stage_ev_killed && mode_trace_killed;
  wire rec_violation = in_stage && mode_viol_records && stage_class != '0 && !rec_retire &&
      !rec_killed;
  wire rec_extension = in_stage && delta_sat && dropped == 32'd0 && !rec_retire && !rec_killed &&
      !rec_violation;
  wire cycle_record = rec_retire || rec_killed || rec_violation || rec_extension;
  wire [3:0] cycle_type = rec_retire ? `APRON_REC_RETIRE : rec_killed ? `APRON_REC_KILLED :
      rec_violation ? `APRON_REC_VIOLATION : `APRON_REC_EXTENSION;

  wire write_start = fifo_wr_en && rec_type == `APRON_REC_START;
  wire write_marker = fifo_wr_en && rec_type == `APRON_REC_MARKER;
  wire write_end = fifo_wr_en && rec_type == `APRON_REC_END;
  wire write_cycle = fifo_wr_en && cycle_record && rec_type == cycle_type;
  wire record_lost = cycle_record && !write_cycle;
  wire [31:0] dropped_plus = (dropped == 32'hFFFF_FFFF) ? dropped : dropped + 32'd1;
  wire [31:0] count_now = record_lost ? dropped_plus : dropped;
  wire end_due = end_owed || (stage_valid && stage_end);
  wire end_due_freeze = end_owed ? end_owed_freeze : stage_end_freeze;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      dropped     <= 32'd0;
      end_owed    <= 1'b0;
    end else begin
      stage_valid <= 1'b1;
      dropped     <= write_marker ? 32'd0 : count_now;
      end_owed    <= end_due && !write_end;
      if (!end_owed) end_owed_freeze <= stage_end_freeze;
    end
    stage_active     <= check_active;
    stage_ev_valid   <= ev_valid;
    stage_ev_killed  <= ev_killed;
    stage_class      <= cycle_class;
    stage_end        <= session_end;
    stage_end_freeze <= end_is_freeze;
  end

  a_props_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid) fifo_wr_en |-> fifo_wr_room)
  else $error("packer: a FIFO write without room");

  a_props_known_type :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      fifo_wr_en |-> write_start || write_marker || write_end || write_cycle)
  else $error("packer: record type %0d written where the rules name none", rec_type);

  // An event cycle that is not tracing-active (FROZEN, where the checking path still offers
  // events) gets no cycle record: only the START of an arming cycle, a marker or the END.
  a_props_inactive_no_record :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      fifo_wr_en && !stage_active |-> write_start || write_marker || write_end)
  else $error("packer: record type %0d written for an event cycle that is not traced", rec_type);

  // No record lost silently: written as itself, or dropped and counted.
  a_props_drop_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid) drop_event == record_lost)
  else $error("packer: drop_event %0b, cycle record lost %0b", drop_event, record_lost);

  a_props_drops_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      drops_pending == (dropped != 32'd0))
  else $error("packer: drops_pending %0b with %0d drops counted", drops_pending, dropped);

  // Drops waiting: only the marker is written, first thing with room.
  a_props_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      dropped != 32'd0 && fifo_wr_en |-> write_marker)
  else $error("packer: record type %0d written before the marker", rec_type);

  a_props_marker_when_room :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      dropped != 32'd0 && fifo_wr_room && !arm_start |-> write_marker)
  else $error("packer: room with drops waiting and no marker");

  a_props_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      write_marker |-> dropped != 32'd0 && rec_word == count_now)
  else $error("packer: marker count %0d, records dropped %0d", rec_word, count_now);

  a_props_written_when_room :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      cycle_record && dropped == 32'd0 && fifo_wr_room && !arm_start |-> write_cycle)
  else $error("packer: a cycle record not written although the FIFO had room");

  // END: never dropped, one per session end, with its reason and tlast.
  a_props_end_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid) write_end |-> end_due)
  else $error("packer: an END record with no session end owed");

  a_props_end_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      end_due && dropped == 32'd0 && !cycle_record && fifo_wr_room && !arm_start |-> write_end)
  else $error("packer: an owed END record not written with the FIFO free");

  a_props_end_tlast :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid)
      write_end |-> fifo_wr_last &&
      rec_reason == (end_due_freeze ? `APRON_END_FREEZE : `APRON_END_DISABLE))
  else $error("packer: END record without tlast or with the wrong reason");

  a_props_end_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_valid) !(end_owed && stage_end))
  else $error("packer: a second session end while an END record is still owed");

endmodule

bind apron_packer apron_packer_props_sva #(.TDATA_WIDTH(TDATA_WIDTH)) u_packer_props_sva (.*);
