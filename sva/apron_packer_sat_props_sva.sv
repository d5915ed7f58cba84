// Bound checker of the trace path at saturation, proved from any state by
// formal/apron_packer_sat_fv.sv: the marker's drop count saturates at all ones and never wraps,
// DELTA_MAX gives the EXTENSION record, and no written DELTA wraps within a session begun by its
// start record (doc/spec.rst, "Trace records", "Record rules").
`include "apron_defs.vh"

module apron_packer_sat_props_sva #(
    parameter integer TDATA_WIDTH = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          check_active,
    input logic                          arm_start,
    input logic                          ev_valid,
    input logic                          ev_killed,
    input logic [`APRON_NUM_CLASSES-1:0] cycle_class,
    input logic                          mode_trace_killed,
    input logic                          mode_viol_records,
    input logic [                  63:0] elapsed,
    input logic                          delta_sat,
    input logic                          fifo_wr_room,
    input logic                          fifo_wr_en,
    input logic [       TDATA_WIDTH-1:0] fifo_wr_data,
    input logic                          drop_event,
    input logic                          drops_pending,
    // The drop count register: the marker is its only output.
    input logic [                  31:0] drop_count_reg
);

  localparam logic [31:0] CountMax = '1;
  localparam logic [31:0] CountOne = 32'd1;
  localparam logic [63:0] ElapsedMax = {48'd0, `APRON_DELTA_MAX};

  wire [31:0] count = drop_count_reg;
  wire [31:0] count_plus = (count == CountMax) ? CountMax : count + CountOne;
  wire [3:0] rec_type = fifo_wr_data[`APRON_HDR_TYPE_LSB+:4];
  wire [31:0] rec_word = fifo_wr_data[`APRON_REC_INSTR_LSB+:32];
  wire [15:0] rec_delta = fifo_wr_data[`APRON_HDR_DELTA_LSB+:`APRON_DELTA_W];
  wire write_marker = fifo_wr_en && rec_type == `APRON_REC_MARKER;
  wire write_extension = fifo_wr_en && rec_type == `APRON_REC_EXTENSION;
  wire write_delta = fifo_wr_en && (rec_type == `APRON_REC_RETIRE ||
      rec_type == `APRON_REC_KILLED || rec_type == `APRON_REC_VIOLATION ||
      rec_type == `APRON_REC_EXTENSION);

  // The packer stage (the previous cycle's event, cleared by reset) and its cycle record.
  logic stage_active;
  logic stage_ev_valid;
  logic stage_ev_killed;
  logic [`APRON_NUM_CLASSES-1:0] stage_class;
  always_ff @(posedge clk) begin
    stage_active    <= rst_n && check_active;
    stage_ev_valid  <= rst_n && ev_valid;
    stage_ev_killed <= rst_n && ev_killed;
    stage_class     <= rst_n ? cycle_class : '0;
  end
  wire rec_retire = stage_active && stage_ev_valid && !stage_ev_killed;
  wire rec_killed = stage_active && stage_ev_valid && stage_ev_killed && mode_trace_killed;
  wire rec_violation = stage_active && mode_viol_records && stage_class != '0 && !rec_retire &&
      !rec_killed;
  wire extension_due = stage_active && delta_sat && !drops_pending && !rec_retire &&
      !rec_killed && !rec_violation;
  wire cycle_record = rec_retire || rec_killed || rec_violation || extension_due;
  wire stage_room = fifo_wr_room && !arm_start;
  wire record_dropped = cycle_record && (!stage_room || drops_pending);

  // A session begun by its start record, for the packer stage's event cycle.
  logic in_session;
  always_ff @(posedge clk) in_session <= rst_n && check_active && (arm_start || in_session);

  logic prev_run;
  logic prev_marker;
  logic prev_drop;
  logic prev_extension;
  logic [31:0] prev_count;
  always_ff @(posedge clk) begin
    prev_run       <= rst_n;
    prev_marker    <= write_marker;
    prev_drop      <= drop_event;
    prev_extension <= write_extension;
    prev_count     <= count;
  end
  wire [31:0] prev_count_plus = (prev_count == CountMax) ? CountMax : prev_count + CountOne;
  wire [31:0] expect_count = !prev_run ? '0 : prev_marker ? '0 :
      prev_drop ? prev_count_plus : prev_count;

  a_sat_drop_event_exact :
  assert property (@(posedge clk) disable iff (!rst_n) drop_event == record_dropped)
  else $error("packer: drop_event %0b, a record dropped %0b", drop_event, record_dropped);

  a_sat_drop_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) count == expect_count)
  else $error("packer: drop count %0h, expected %0h", count, expect_count);

  a_sat_drop_count_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_run && !prev_marker && prev_count == CountMax |-> count == CountMax)
  else $error("packer: the drop count left all ones without a marker");

  a_sat_drop_leaves_marker_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_run && prev_drop && !prev_marker |-> drops_pending)
  else $error("packer: a drop left no marker owed");

  a_sat_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_marker |-> rec_word == (drop_event ? count_plus : count))
  else $error("packer: marker count %0h, drop count %0h", rec_word, count);

  a_sat_marker_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_marker && count == CountMax |-> rec_word == CountMax)
  else $error("packer: a saturated drop count not carried as all ones");

  a_sat_delta_sat_is_max :
  assert property (@(posedge clk) disable iff (!rst_n) delta_sat == (elapsed == ElapsedMax))
  else $error("packer: delta_sat %0b at elapsed %0d", delta_sat, elapsed);

  a_sat_extension_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      extension_due && stage_room |-> write_extension && rec_delta == `APRON_DELTA_MAX)
  else $error("packer: DELTA_MAX reached with room and no EXTENSION record");

  a_sat_extension_dropped_counted :
  assert property (@(posedge clk) disable iff (!rst_n) extension_due && !stage_room |-> drop_event)
  else $error("packer: an EXTENSION record without room not counted as dropped");

  a_sat_extension_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) write_extension |-> extension_due)
  else $error("packer: an EXTENSION record before DELTA_MAX or with drops waiting");

  a_sat_extension_restarts_delta :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_run && prev_extension |-> elapsed == 64'd1)
  else $error("packer: elapsed %0d after an EXTENSION record", elapsed);

  a_sat_delta_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_session && write_delta |-> elapsed <= ElapsedMax && {48'd0, rec_delta} == elapsed)
  else $error("packer: DELTA %0d written at elapsed %0d", rec_delta, elapsed);

endmodule

bind apron_packer apron_packer_sat_props_sva #(
    .TDATA_WIDTH(TDATA_WIDTH)
) u_packer_sat_props_sva (.*);
