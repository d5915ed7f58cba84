// Formal harness of the trace path at saturation (doc/spec.rst, "Trace records", "Record rules"):
// apron_packer with apron_timebase, every input free and the run started in any state. The drop
// count carried in the marker saturates at all ones, never wraps and the marker still carries
// it; the elapsed count's saturation at DELTA_MAX gives the EXTENSION record; and in a session
// begun by its start record no written DELTA ever wraps.
`include "apron_defs.vh"

module apron_packer_sat_fv #(
    parameter integer XLEN        = 32,
    parameter integer TDATA_WIDTH = 128
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          check_active,
    input wire                          arm_start,
    input wire                          session_end,
    input wire                          end_is_freeze,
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
    input wire [                  63:0] ts_value,
    input wire                          ts_step_clear,
    input wire                          fifo_wr_room
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [31:0] COUNT_ONE = 32'd1;
  localparam [63:0] ELAPSED_MAX = {48'd0, `APRON_DELTA_MAX};

  wire [           63:0] cycle_count;
  wire [           63:0] elapsed;
  wire                   delta_sat;
  wire                   ts_step_err;
  wire                   fifo_full = !fifo_wr_room;
  wire                   fifo_wr_en;
  wire [TDATA_WIDTH-1:0] fifo_wr_data;
  wire                   fifo_wr_last;
  wire                   start_write;
  wire                   pack_write;
  wire                   drop_event;
  wire                   drops_pending;
  wire                   trace_start_ok;

  apron_timebase #(
      .EXT_TIMEBASE(0)
  ) u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .ts_value     (ts_value),
      .ts_step_clear(ts_step_clear),
      .start_write  (start_write),
      .pack_write   (pack_write),
      .cycle_count  (cycle_count),
      .elapsed      (elapsed),
      .delta_sat    (delta_sat),
      .ts_step_err  (ts_step_err)
  );

  apron_packer #(
      .XLEN       (XLEN),
      .TDATA_WIDTH(TDATA_WIDTH),
      .EPOCH_W    (1)
  ) u_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (check_active),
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
  // Every input is free, reset included, and nothing is assumed about the first cycle: the
  // drop count and the elapsed count start anywhere, all ones and DELTA_MAX included. Only the
  // harness's own flags below have an initial value.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  // The drop count lives inside the packer; the marker is its only output (read_slang resolves
  // the hierarchical reference).
  wire [31:0] f_count = u_packer.drop_count_reg;
  wire [31:0] f_count_plus = (f_count == COUNT_MAX) ? COUNT_MAX : f_count + COUNT_ONE;
  wire [3:0] f_type = fifo_wr_data[`APRON_HDR_TYPE_LSB+:4];
  wire [31:0] f_word = fifo_wr_data[`APRON_REC_INSTR_LSB+:32];
  wire [15:0] f_delta = fifo_wr_data[`APRON_HDR_DELTA_LSB+:`APRON_DELTA_W];
  wire f_write_marker = fifo_wr_en && f_type == `APRON_REC_MARKER;
  wire f_write_extension = fifo_wr_en && f_type == `APRON_REC_EXTENSION;
  wire f_write_delta = fifo_wr_en && (f_type == `APRON_REC_RETIRE || f_type == `APRON_REC_KILLED ||
      f_type == `APRON_REC_VIOLATION || f_type == `APRON_REC_EXTENSION);

  // The packer stage (the previous cycle's event, cleared by reset) and the cycle record it
  // gives, in the order of choice of rule 1; valid from the second cycle on.
  reg f_active;
  reg f_ev_valid;
  reg f_ev_killed;
  reg [`APRON_NUM_CLASSES-1:0] f_class;
  always @(posedge clk) begin
    f_active    <= rst_n && check_active;
    f_ev_valid  <= rst_n && ev_valid;
    f_ev_killed <= rst_n && ev_killed;
    f_class     <= rst_n ? cycle_class : {`APRON_NUM_CLASSES{1'b0}};
  end
  wire f_retire = f_active && f_ev_valid && !f_ev_killed;
  wire f_killed = f_active && f_ev_valid && f_ev_killed && mode_trace_killed;
  wire f_violation = f_active && mode_viol_records && f_class != 0 && !f_retire && !f_killed;
  wire f_extension_due = f_active && delta_sat && !drops_pending && !f_retire && !f_killed &&
      !f_violation;
  wire f_cycle_record = f_retire || f_killed || f_violation || f_extension_due;
  // Rules 3 and 4: a cycle record is dropped without room, and displaced by a waiting marker.
  wire f_dropped = f_cycle_record && (!(fifo_wr_room && !arm_start) || drops_pending);

  // A session begun by its start record: the arming cycle and the active cycles after it, up to
  // the first inactive cycle or reset. f_session holds this for the packer stage's event cycle.
  reg f_session = 1'b0;
  always @(posedge clk) f_session <= rst_n && check_active && (arm_start || f_session);

  // The previous cycle.
  reg f_prev_run;
  reg f_prev_marker;
  reg f_prev_drop;
  reg f_prev_extension;
  reg [31:0] f_prev_count;
  always @(posedge clk) begin
    f_prev_run       <= rst_n;
    f_prev_marker    <= f_write_marker;
    f_prev_drop      <= drop_event;
    f_prev_extension <= f_write_extension;
    f_prev_count     <= f_count;
  end
  wire [31:0] f_prev_count_plus = (f_prev_count == COUNT_MAX) ? COUNT_MAX :
      f_prev_count + COUNT_ONE;
  wire [31:0] f_count_expect = !f_prev_run ? 32'd0 : f_prev_marker ? 32'd0 :
      f_prev_drop ? f_prev_count_plus : f_prev_count;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid) begin
      // Each dropped record is one drop event: the count's input.
      a_drop_event_exact : assert (drop_event == f_dropped);
      // The drop count: one per dropped (or displaced) record, all ones held, zero after the
      // marker that carried it.
      a_drop_count_exact : assert (f_count == f_count_expect);
      a_drop_count_never_wraps :
      assert (!(f_prev_run && !f_prev_marker && f_prev_count == COUNT_MAX) || f_count == COUNT_MAX);
      // A drop leaves the marker owed, at saturation too.
      a_drop_leaves_marker_owed :
      assert (!(f_prev_run && f_prev_drop && !f_prev_marker) || drops_pending);
      // The marker carries the count, the record it displaces included, saturated.
      a_marker_count : assert (!f_write_marker || f_word == (drop_event ? f_count_plus : f_count));
      a_marker_saturated :
      assert (!(f_write_marker && f_count == COUNT_MAX) || f_word == COUNT_MAX);
      // DELTA saturation: delta_sat is elapsed = DELTA_MAX; an active event cycle with no other
      // record and no drops waiting then gives the EXTENSION record, DELTA = DELTA_MAX, written
      // with room or else dropped and counted; it comes at no other time; and the next DELTA
      // counts from it.
      a_delta_sat_is_max : assert (delta_sat == (elapsed == ELAPSED_MAX));
      a_extension_written :
      assert (!(f_extension_due && fifo_wr_room && !arm_start) ||
              (f_write_extension && f_delta == `APRON_DELTA_MAX));
      a_extension_dropped_counted :
      assert (!(f_extension_due && !(fifo_wr_room && !arm_start)) || drop_event);
      a_extension_only_when_due : assert (!f_write_extension || f_extension_due);
      a_extension_restarts_delta : assert (!(f_prev_run && f_prev_extension) || elapsed == 64'd1);
      // In a session begun by its start record no written DELTA wraps: it is the elapsed count,
      // which never passes DELTA_MAX while no drops wait.
      a_delta_never_wraps :
      assert (!(f_session && f_write_delta) ||
              (elapsed <= ELAPSED_MAX && {48'd0, f_delta} == elapsed));
      a_lemma_elapsed_bounded : assert (!(f_session && !drops_pending) || elapsed <= ELAPSED_MAX);
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid) begin
      c_drop_at_max :
      cover (f_prev_run && f_prev_drop && !f_prev_marker &&
                             f_prev_count == COUNT_MAX && f_count == COUNT_MAX);
      c_marker_saturated_displacing : cover (f_write_marker && drop_event && f_count == COUNT_MAX);
      c_delta_record_in_session : cover (f_session && f_write_delta);
      c_extension_dropped_at_max : cover (f_extension_due && drop_event && f_count == COUNT_MAX);
    end
  end

endmodule
