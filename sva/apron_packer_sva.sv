// Bound checker for apron_packer: at most one FIFO write a cycle, no write without room,
// no START without arm_start, every drop counted until a marker, and fixed record fields.
`include "apron_defs.vh"

module apron_packer_sva #(
    parameter integer XLEN        = 32,
    parameter integer TDATA_WIDTH = 128,
    parameter integer EPOCH_W     = 1
) (
    // The checker takes the unit's whole port list, for bind by name; not every port is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                   clk,
    input wire                   rst_n,
    input wire                   check_active,
    input wire                   arm_start,
    input wire                   session_end,
    input wire                   end_is_freeze,
    input wire [           63:0] cycle_count,
    input wire [    EPOCH_W-1:0] cap_fetch_epoch,
    input wire [           31:0] param_word,
    input wire                   ev_valid,
    input wire                   ev_killed,
    input wire [       XLEN-1:0] ev_pc,
    input wire [           31:0] ev_instr,
    input wire                   ev_wb,
    input wire [       XLEN-1:0] ev_wb_data,
    input wire                   ev_redirect,
    input wire                   ev_untracked,
    input wire [            7:0] cycle_class,
    input wire                   cycle_underrun,
    input wire [       XLEN-1:0] cycle_pc,
    input wire [           31:0] cycle_instr,
    input wire                   mode_trace_killed,
    input wire                   mode_viol_records,
    input wire [            3:0] mode_packet_log2,
    input wire [           63:0] elapsed,
    input wire                   delta_sat,
    input wire                   fifo_wr_room,
    input wire                   fifo_wr_en,
    input wire [TDATA_WIDTH-1:0] fifo_wr_data,
    input wire                   fifo_wr_last,
    input wire                   start_write,
    input wire                   pack_write,
    input wire                   drop_event,
    input wire                   drops_pending,
    input wire                   trace_start_ok
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam integer RecordTop = 64 + 2 * XLEN;

  wire  [3:0] wr_type = fifo_wr_data[3:0];
  wire        marker_write = fifo_wr_en && (wr_type == `APRON_REC_MARKER);
  wire        end_write = fifo_wr_en && (wr_type == `APRON_REC_END);

  // The packer stage holds the capture-stage event of the previous cycle; so does the checker,
  // to tell which cycle record (record rule 1) the stage has.
  logic       stage_active;
  logic       stage_ev_valid;
  logic       stage_ev_killed;
  logic [7:0] stage_class;
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_active    <= 1'b0;
      stage_ev_valid  <= 1'b0;
      stage_ev_killed <= 1'b0;
      stage_class     <= 8'd0;
    end else begin
      stage_active    <= check_active;
      stage_ev_valid  <= ev_valid;
      stage_ev_killed <= ev_killed;
      stage_class     <= cycle_class;
    end
  end
  wire event_record = stage_active && ((stage_ev_valid && (!stage_ev_killed || mode_trace_killed))
      || (mode_viol_records && (stage_class != 8'd0)));
  wire extension_due = stage_active && delta_sat && !drops_pending && !event_record;
  wire cycle_record = event_record || extension_due;

  a_pending_after_reset :
  assert property (@(posedge clk) !rst_n |=> !drops_pending)
  else $error("packer: drops_pending high after reset");

  // One FIFO write port: the start record and a packer-stage record never share a cycle.
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_write && pack_write))
  else $error("packer: start_write and pack_write in the same cycle");

  a_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en == (start_write || pack_write))
  else
    $error(
        "packer: fifo_wr_en %0b with start_write %0b pack_write %0b",
        fifo_wr_en,
        start_write,
        pack_write
    );

  a_write_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |-> fifo_wr_room)
  else $error("packer: FIFO write without room");

  a_type_legal :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |->
      (wr_type >= `APRON_REC_START) && (wr_type <= `APRON_REC_END))
  else $error("packer: record type %0d written", wr_type);

  // The arming controller only arms when the trace path can take the start record.
  a_arm_contract :
  assert property (@(posedge clk) disable iff (!rst_n) arm_start |-> trace_start_ok)
  else $error("packer: arm_start without trace_start_ok");

  a_start_only_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) start_write |-> arm_start)
  else $error("packer: start record without arm_start");

  a_start_type :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en && (wr_type == `APRON_REC_START)
      |-> start_write && arm_start)
  else $error("packer: START record written without arm_start");

  a_arm_writes_start :
  assert property (@(posedge clk) disable iff (!rst_n) arm_start |-> start_write &&
      (wr_type == `APRON_REC_START))
  else $error("packer: arm_start without the start record");

  a_start_ok_idle :
  assert property (@(posedge clk) disable iff (!rst_n) trace_start_ok |->
      fifo_wr_room && !drops_pending && !marker_write && !end_write)
  else $error("packer: trace_start_ok with a marker or end record due or without room");

  a_start_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) start_write |->
      fifo_wr_data[7:4] == 4'(cap_fetch_epoch))
  else $error("packer: START epoch %0d, cap_fetch_epoch %0d", fifo_wr_data[7:4], cap_fetch_epoch);

  // A cycle record belongs to an active event cycle, the cycle before its write.
  a_cycle_record_active :
  assert property (@(posedge clk) disable iff (!rst_n) pack_write &&
      (wr_type >= `APRON_REC_RETIRE) && (wr_type <= `APRON_REC_EXTENSION) |-> $past(
      check_active
  ))
  else $error("packer: type %0d record of an inactive event cycle", wr_type);

  a_end_last :
  assert property (@(posedge clk) disable iff (!rst_n) end_write |-> fifo_wr_last)
  else $error("packer: END record without tlast");

  // Every drop is counted: drops stay pending from the drop until a marker reports them.
  a_drop_sets_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drop_event && !marker_write |=>
      drops_pending)
  else $error("packer: a drop left drops_pending low");

  a_pending_until_marker :
  assert property (@(posedge clk) disable iff (!rst_n) drops_pending && !marker_write |=>
      drops_pending)
  else $error("packer: drops_pending fell without a marker");

  a_pending_needs_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !drops_pending && !drop_event |=>
      !drops_pending)
  else $error("packer: drops_pending rose without a drop");

  a_marker_clears :
  assert property (@(posedge clk) disable iff (!rst_n) marker_write |=> !drops_pending)
  else $error("packer: drops_pending still high after the marker");

  a_marker_needs_drops :
  assert property (@(posedge clk) disable iff (!rst_n) marker_write |-> drops_pending)
  else $error("packer: marker without drops pending");

  // The marker's count is every drop since the last marker, the displaced record included.
  localparam logic [32:0] CountMax = 33'h0_FFFF_FFFF;
  logic [32:0] drops_since_marker;
  wire  [32:0] drops_with_this = (drops_since_marker + {32'd0, drop_event} > CountMax) ? CountMax
                                 : drops_since_marker + {32'd0, drop_event};
  always @(posedge clk) begin
    if (!rst_n || marker_write) drops_since_marker <= 33'd0;
    else drops_since_marker <= drops_with_this;
  end

  a_marker_counts_drops :
  assert property (@(posedge clk) disable iff (!rst_n) marker_write |->
      {1'b0, fifo_wr_data[63:32]} == drops_with_this)
  else $error("packer: marker count %0d, drops counted %0d", fifo_wr_data[63:32], drops_with_this);

  // Cycle accounting: every DELTA and elapsed field is the timebase's elapsed count.
  a_delta_is_elapsed :
  assert property (@(posedge clk) disable iff (!rst_n) pack_write &&
      (wr_type >= `APRON_REC_RETIRE) && (wr_type <= `APRON_REC_EXTENSION) |->
      (elapsed <= 64'(`APRON_DELTA_MAX)) && (fifo_wr_data[31:16] == elapsed[15:0]))
  else $error("packer: DELTA %0d with elapsed %0d", fifo_wr_data[31:16], elapsed);

  a_elapsed_field :
  assert property (@(posedge clk) disable iff (!rst_n) marker_write || end_write |->
      fifo_wr_data[127:64] == elapsed)
  else $error("packer: marker or END elapsed %0d, timebase %0d", fifo_wr_data[127:64], elapsed);

  a_start_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) start_write |->
      (fifo_wr_data[127:64] == cycle_count) && (fifo_wr_data[63:32] == param_word))
  else $error("packer: START cycle or parameter word differs from the inputs");

  // Drops waiting: the first cycle with room writes the marker, so markers never wait.
  a_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n) drops_pending && fifo_wr_room |->
      marker_write)
  else $error("packer: room with drops pending but no marker");

  // Only a cycle record can be dropped, and every cycle record is written, displaced or dropped.
  a_drop_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) drop_event |-> cycle_record)
  else $error("packer: drop_event without a cycle record");

  a_record_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_record |->
      drop_event || (pack_write && !marker_write && !end_write))
  else $error("packer: a cycle record was neither written nor dropped");

  a_drop_only_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_event |-> !fifo_wr_room || marker_write)
  else $error("packer: record dropped although the FIFO had room");

  a_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n) marker_write |->
      (fifo_wr_data[63:32] != 32'd0) && (fifo_wr_data[31:4] == 28'd0))
  else $error("packer: marker with a zero count or nonzero header fields");

  a_fixed_header_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en && ((wr_type == `APRON_REC_START)
      || (wr_type == `APRON_REC_END)) |-> fifo_wr_data[31:8] == 24'd0)
  else $error("packer: START or END with nonzero header bits");

  a_extension_fields :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en &&
      (wr_type == `APRON_REC_EXTENSION) |-> (fifo_wr_data[31:16] == `APRON_DELTA_MAX) &&
      (fifo_wr_data[15:4] == 12'd0) && (fifo_wr_data[RecordTop-1:32] == '0))
  else $error("packer: EXTENSION with DELTA other than DELTA_MAX or nonzero fields");

  // Header with the eight-bit CLASS in [11:4]: the completion flags WB, REDIRECT and UNTRACKED
  // ([15:13]) ride only on RETIRE and KILLED records.
  a_completion_flags :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en &&
      (wr_type != `APRON_REC_RETIRE) && (wr_type != `APRON_REC_KILLED) |->
      fifo_wr_data[15:13] == 3'd0)
  else $error("packer: WB, REDIRECT or UNTRACKED set on a type %0d record", wr_type);

  a_violation_class :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en &&
      (wr_type == `APRON_REC_VIOLATION) |-> (fifo_wr_data[11:4] == stage_class) &&
      (stage_class != 8'd0))
  else
    $error("packer: VIOLATION record CLASS %0h, stage class %0h", fifo_wr_data[11:4], stage_class);

  generate
    if (TDATA_WIDTH > RecordTop) begin : g_upper_zero
      a_upper_zero :
      assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |->
          fifo_wr_data[TDATA_WIDTH-1:RecordTop] == '0)
      else $error("packer: record bits above the WB DATA field are not zero");
    end
  endgenerate

endmodule

bind apron_packer apron_packer_sva #(
    .XLEN       (XLEN),
    .TDATA_WIDTH(TDATA_WIDTH),
    .EPOCH_W    (EPOCH_W)
) u_packer_sva (.*);
