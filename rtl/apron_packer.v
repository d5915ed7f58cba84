// Trace record packer: one register stage behind the capture stage and at most one FIFO write a
// cycle. It picks the cycle record, applies the room, drop, marker and end rules, numbers the
// records of a session for stream packets, and writes the start record in the arming cycle.
`include "apron_defs.vh"

module apron_packer #(
    parameter integer XLEN        = 32,
    parameter integer TDATA_WIDTH = 128,
    parameter integer EPOCH_W     = 1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          check_active,
    input  wire                          arm_start,
    input  wire                          session_end,
    input  wire                          end_is_freeze,
    input  wire [                  63:0] cycle_count,
    input  wire [           EPOCH_W-1:0] cap_fetch_epoch,
    input  wire [                  31:0] param_word,
    input  wire                          ev_valid,
    input  wire                          ev_killed,
    input  wire [              XLEN-1:0] ev_pc,
    input  wire [                  31:0] ev_instr,
    input  wire                          ev_wb,
    input  wire [              XLEN-1:0] ev_wb_data,
    input  wire                          ev_redirect,
    input  wire                          ev_untracked,
    input  wire [`APRON_NUM_CLASSES-1:0] cycle_class,
    input  wire                          cycle_underrun,
    input  wire [              XLEN-1:0] cycle_pc,
    input  wire [                  31:0] cycle_instr,
    input  wire                          mode_trace_killed,
    input  wire                          mode_viol_records,
    input  wire [                   3:0] mode_packet_log2,
    input  wire [                  63:0] elapsed,
    input  wire                          delta_sat,
    input  wire                          fifo_wr_room,
    input  wire                          fifo_full,
    output wire                          fifo_wr_en,
    output wire [       TDATA_WIDTH-1:0] fifo_wr_data,
    output wire                          fifo_wr_last,
    output wire                          start_write,
    output wire                          pack_write,
    output wire                          drop_event,
    output wire                          drops_pending,
    output wire                          trace_start_ok
);

  // START, MARKER and END carry their 64-bit value where the other records carry PC, and
  // their 32-bit word where the others carry INSTR.
  localparam integer VALUE_LSB = `APRON_REC_PC_LSB;
  localparam integer WORD_LSB = `APRON_REC_INSTR_LSB;
  localparam integer WB_DATA_LSB = `APRON_REC_PC_LSB + XLEN;
  localparam integer CLASS_W = `APRON_NUM_CLASSES;
  localparam [CLASS_W-1:0] CLASS_NONE = {CLASS_W{1'b0}};
  localparam [31:0] DROP_COUNT_ZERO = 32'd0;
  localparam [31:0] DROP_COUNT_ONE = 32'd1;
  localparam [31:0] DROP_COUNT_MAX = 32'hFFFF_FFFF;
  localparam [15:0] RECORD_INDEX_ZERO = 16'd0;
  localparam [15:0] RECORD_INDEX_ONE = 16'd1;
  localparam [15:0] PACKET_MASK_ALL = 16'hFFFF;
  localparam [3:0] PACKET_LOG2_OFF = 4'd0;
  localparam [3:0] TYPE_START = `APRON_REC_START;
  localparam [3:0] TYPE_RETIRE = `APRON_REC_RETIRE;
  localparam [3:0] TYPE_KILLED = `APRON_REC_KILLED;
  localparam [3:0] TYPE_VIOLATION = `APRON_REC_VIOLATION;
  localparam [3:0] TYPE_EXTENSION = `APRON_REC_EXTENSION;
  localparam [3:0] TYPE_MARKER = `APRON_REC_MARKER;
  localparam [3:0] TYPE_END = `APRON_REC_END;
  localparam [3:0] REASON_DISABLE = `APRON_END_DISABLE;
  localparam [3:0] REASON_FREEZE = `APRON_END_FREEZE;
  localparam [15:0] DELTA_MAX = `APRON_DELTA_MAX;

  // ---------------------------------------------------------------- stage register
  reg                    stage_active_reg;
  reg                    stage_active_next;
  reg                    stage_ev_valid_reg;
  reg                    stage_ev_valid_next;
  reg                    stage_ev_killed_reg;
  reg                    stage_ev_killed_next;
  reg  [       XLEN-1:0] stage_ev_pc_reg;
  reg  [       XLEN-1:0] stage_ev_pc_next;
  reg  [           31:0] stage_ev_instr_reg;
  reg  [           31:0] stage_ev_instr_next;
  reg                    stage_ev_wb_reg;
  reg                    stage_ev_wb_next;
  reg  [       XLEN-1:0] stage_ev_wb_data_reg;
  reg  [       XLEN-1:0] stage_ev_wb_data_next;
  reg                    stage_ev_redirect_reg;
  reg                    stage_ev_redirect_next;
  reg                    stage_ev_untracked_reg;
  reg                    stage_ev_untracked_next;
  reg  [    CLASS_W-1:0] stage_class_reg;
  reg  [    CLASS_W-1:0] stage_class_next;
  reg                    stage_underrun_reg;
  reg                    stage_underrun_next;
  reg  [       XLEN-1:0] stage_viol_pc_reg;
  reg  [       XLEN-1:0] stage_viol_pc_next;
  reg  [           31:0] stage_viol_instr_reg;
  reg  [           31:0] stage_viol_instr_next;
  reg                    stage_end_reg;
  reg                    stage_end_next;
  reg                    stage_end_freeze_reg;
  reg                    stage_end_freeze_next;

  // ---------------------------------------------------------------- drop, end and packet state
  reg                    drops_pending_reg;
  reg                    drops_pending_next;
  reg  [           31:0] drop_count_reg;
  reg  [           31:0] drop_count_next;
  reg                    end_pending_reg;
  reg                    end_pending_next;
  reg                    end_freeze_reg;
  reg                    end_freeze_next;
  reg  [           15:0] record_index_reg;
  reg  [           15:0] record_index_next;

  // ---------------------------------------------------------------- decisions and record
  wire                   retire_record;
  wire                   killed_record;
  wire                   violation_record;
  wire                   extension_record;
  wire                   cycle_record;
  wire                   end_wanted;
  wire                   end_freeze_sel;
  wire                   stage_room;
  wire                   write_marker;
  wire                   write_cycle;
  wire                   write_end;
  wire [           31:0] drop_count_inc;
  wire [           31:0] marker_count;
  wire [           15:0] record_number_plus1;
  wire [           15:0] packet_mask;
  wire                   packet_last;
  reg  [TDATA_WIDTH-1:0] record_data;

  always @* begin
    stage_active_next       = check_active;
    stage_ev_valid_next     = ev_valid;
    stage_ev_killed_next    = ev_killed;
    stage_ev_pc_next        = ev_pc;
    stage_ev_instr_next     = ev_instr;
    stage_ev_wb_next        = ev_wb;
    stage_ev_wb_data_next   = ev_wb_data;
    stage_ev_redirect_next  = ev_redirect;
    stage_ev_untracked_next = ev_untracked;
    stage_class_next        = cycle_class;
    stage_underrun_next     = cycle_underrun;
    stage_viol_pc_next      = cycle_pc;
    stage_viol_instr_next   = cycle_instr;
    stage_end_next          = session_end;
    stage_end_freeze_next   = end_is_freeze;
  end

  // Control and flag bits reset; pc, instr and data fields are qualified by them.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_active_reg       <= 1'b0;
      stage_ev_valid_reg     <= 1'b0;
      stage_ev_killed_reg    <= 1'b0;
      stage_ev_wb_reg        <= 1'b0;
      stage_ev_redirect_reg  <= 1'b0;
      stage_ev_untracked_reg <= 1'b0;
      stage_class_reg        <= CLASS_NONE;
      stage_underrun_reg     <= 1'b0;
      stage_end_reg          <= 1'b0;
      stage_end_freeze_reg   <= 1'b0;
    end else begin
      stage_active_reg       <= stage_active_next;
      stage_ev_valid_reg     <= stage_ev_valid_next;
      stage_ev_killed_reg    <= stage_ev_killed_next;
      stage_ev_wb_reg        <= stage_ev_wb_next;
      stage_ev_redirect_reg  <= stage_ev_redirect_next;
      stage_ev_untracked_reg <= stage_ev_untracked_next;
      stage_class_reg        <= stage_class_next;
      stage_underrun_reg     <= stage_underrun_next;
      stage_end_reg          <= stage_end_next;
      stage_end_freeze_reg   <= stage_end_freeze_next;
    end
  end

  always @(posedge clk) begin
    stage_ev_pc_reg      <= stage_ev_pc_next;
    stage_ev_instr_reg   <= stage_ev_instr_next;
    stage_ev_wb_data_reg <= stage_ev_wb_data_next;
    stage_viol_pc_reg    <= stage_viol_pc_next;
    stage_viol_instr_reg <= stage_viol_instr_next;
  end

  // The cycle record of an active event cycle, in order of choice; at most one.
  assign retire_record = stage_active_reg && stage_ev_valid_reg && !stage_ev_killed_reg;
  assign killed_record = stage_active_reg && stage_ev_valid_reg && stage_ev_killed_reg
      && mode_trace_killed;
  assign violation_record = stage_active_reg && mode_viol_records
      && (stage_class_reg != CLASS_NONE) && !retire_record && !killed_record;
  assign extension_record = stage_active_reg && delta_sat && !drops_pending_reg
      && !retire_record && !killed_record && !violation_record;
  assign cycle_record = retire_record || killed_record || violation_record || extension_record;

  assign end_wanted = end_pending_reg || stage_end_reg;
  assign end_freeze_sel = stage_end_reg ? stage_end_freeze_reg : end_freeze_reg;

  // The FIFO's room comes from its level register alone, so the stream's tready reaches none
  // of the decisions below nor the record written. The start record takes the one write of
  // the arming cycle. Arming waits for an idle trace
  // path, so the stage has nothing to write then; if it had, its record would be dropped and
  // counted rather than lost.
  assign stage_room = fifo_wr_room && !arm_start;

  // Drops waiting: the marker goes first, in place of the cycle record. The end record waits
  // for room and no drops waiting, and is never dropped.
  assign write_marker = drops_pending_reg && stage_room;
  assign write_cycle = !drops_pending_reg && cycle_record && stage_room;
  assign write_end = !drops_pending_reg && !cycle_record && end_wanted && stage_room;

  // A cycle record is lost when there is no room, or displaced by the marker; either way it
  // is counted.
  assign drop_event = cycle_record && (!stage_room || drops_pending_reg);

  assign drop_count_inc = (drop_count_reg == DROP_COUNT_MAX) ? DROP_COUNT_MAX
      : drop_count_reg + DROP_COUNT_ONE;
  assign marker_count = cycle_record ? drop_count_inc : drop_count_reg;

  assign start_write = arm_start;
  assign pack_write = write_marker || write_cycle || write_end;
  assign fifo_wr_en = start_write || pack_write;

  // Record k of a session (k = 0 is the start record) closes a packet when k + 1 is a
  // multiple of 2^PACKET_LOG2; a 16-bit index is exact for every PACKET_LOG2 up to 15.
  assign record_number_plus1 = record_index_reg + RECORD_INDEX_ONE;
  assign packet_mask = ~(PACKET_MASK_ALL << mode_packet_log2);
  assign packet_last = (mode_packet_log2 != PACKET_LOG2_OFF)
      && ((record_number_plus1 & packet_mask) == RECORD_INDEX_ZERO);

  // The start record is record 0, which never closes a packet of two or more records.
  assign fifo_wr_last = !start_write && (write_end || packet_last);

  always @* begin
    drops_pending_next = drops_pending_reg;
    drop_count_next    = drop_count_reg;
    end_pending_next   = end_pending_reg;
    end_freeze_next    = end_freeze_reg;
    record_index_next  = record_index_reg;
    if (write_marker) begin
      drops_pending_next = 1'b0;
      drop_count_next    = DROP_COUNT_ZERO;
    end else if (drop_event) begin
      drops_pending_next = 1'b1;
      drop_count_next    = drop_count_inc;
    end
    if (stage_end_reg) begin
      end_pending_next = 1'b1;
      end_freeze_next  = stage_end_freeze_reg;
    end
    if (write_end) begin
      end_pending_next = 1'b0;
    end
    if (start_write) begin
      record_index_next = RECORD_INDEX_ONE;
    end else if (pack_write) begin
      record_index_next = record_number_plus1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drops_pending_reg <= 1'b0;
      drop_count_reg    <= DROP_COUNT_ZERO;
      end_pending_reg   <= 1'b0;
      end_freeze_reg    <= 1'b0;
      record_index_reg  <= RECORD_INDEX_ZERO;
    end else begin
      drops_pending_reg <= drops_pending_next;
      drop_count_reg    <= drop_count_next;
      end_pending_reg   <= end_pending_next;
      end_freeze_reg    <= end_freeze_next;
      record_index_reg  <= record_index_next;
    end
  end

  // Fields not named for a record type are zero.
  always @* begin
    record_data = {TDATA_WIDTH{1'b0}};
    if (start_write) begin
      record_data[`APRON_HDR_TYPE_LSB+:4] = TYPE_START;
      record_data[`APRON_HDR_CLASS_LSB+:EPOCH_W] = cap_fetch_epoch;
      record_data[WORD_LSB+:32] = param_word;
      record_data[VALUE_LSB+:64] = cycle_count;
    end else if (write_marker) begin
      record_data[`APRON_HDR_TYPE_LSB+:4] = TYPE_MARKER;
      record_data[WORD_LSB+:32] = marker_count;
      record_data[VALUE_LSB+:64] = elapsed;
    end else if (write_end) begin
      record_data[`APRON_HDR_TYPE_LSB+:4] = TYPE_END;
      record_data[`APRON_HDR_CLASS_LSB+:4] = end_freeze_sel ? REASON_FREEZE : REASON_DISABLE;
      record_data[VALUE_LSB+:64] = elapsed;
    end else if (retire_record || killed_record) begin
      record_data[`APRON_HDR_TYPE_LSB+:4] = retire_record ? TYPE_RETIRE : TYPE_KILLED;
      record_data[`APRON_HDR_CLASS_LSB+:CLASS_W] = stage_class_reg;
      record_data[`APRON_HDR_UNDERRUN] = stage_underrun_reg;
      record_data[`APRON_HDR_WB] = stage_ev_wb_reg;
      record_data[`APRON_HDR_REDIRECT] = stage_ev_redirect_reg;
      record_data[`APRON_HDR_UNTRACKED] = stage_ev_untracked_reg;
      record_data[`APRON_HDR_DELTA_LSB+:`APRON_DELTA_W] = elapsed[`APRON_DELTA_W-1:0];
      record_data[WORD_LSB+:32] = stage_ev_instr_reg;
      record_data[`APRON_REC_PC_LSB+:XLEN] = stage_ev_pc_reg;
      if (stage_ev_wb_reg) begin
        record_data[WB_DATA_LSB+:XLEN] = stage_ev_wb_data_reg;
      end
    end else if (violation_record) begin
      record_data[`APRON_HDR_TYPE_LSB+:4] = TYPE_VIOLATION;
      record_data[`APRON_HDR_CLASS_LSB+:CLASS_W] = stage_class_reg;
      record_data[`APRON_HDR_UNDERRUN] = stage_underrun_reg;
      record_data[`APRON_HDR_DELTA_LSB+:`APRON_DELTA_W] = elapsed[`APRON_DELTA_W-1:0];
      record_data[WORD_LSB+:32] = stage_viol_instr_reg;
      record_data[`APRON_REC_PC_LSB+:XLEN] = stage_viol_pc_reg;
    end else begin
      record_data[`APRON_HDR_TYPE_LSB+:4] = TYPE_EXTENSION;
      record_data[`APRON_HDR_DELTA_LSB+:`APRON_DELTA_W] = DELTA_MAX;
    end
  end

  assign fifo_wr_data   = record_data;
  assign drops_pending  = drops_pending_reg;

  // The trace path is idle: no end record waiting or in the stage, no marker waiting, and the
  // FIFO not full. Fullness is a register, so the stream's tready never reaches arming and,
  // through it, the whole checking path.
  assign trace_start_ok = !end_pending_reg && !stage_end_reg && !drops_pending_reg && !fifo_full;

endmodule
