// apron_watch comparator: picks one source of the capture cycle (a PC, a redirect target, a
// writeback or a store) and matches its value against A and B under a mask or a range.
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_cmp #(
    parameter integer XLEN = 32
) (
    input  wire                             enable,
    input  wire [   `APRON_WATCH_SRC_W-1:0] cfg_src,
    input  wire [  `APRON_WATCH_MODE_W-1:0] cfg_mode,
    input  wire [`APRON_WATCH_CFG_RD_W-1:0] cfg_rd,
    input  wire [                 XLEN-1:0] cfg_a,
    input  wire [                 XLEN-1:0] cfg_b,
    input  wire                             cap_fetch_valid,
    input  wire [                 XLEN-1:0] cap_fetch_pc,
    input  wire                             cap_decode_fire,
    input  wire [                 XLEN-1:0] cap_decode_pc,
    input  wire                             retire_valid,
    input  wire                             head_valid,
    input  wire [                 XLEN-1:0] head_pc,
    input  wire                             cap_exec_fire,
    input  wire                             cap_exec_kill,
    input  wire                             cap_exec_redirect,
    input  wire [                 XLEN-1:0] cap_exec_target,
    input  wire                             cap_wb_en,
    input  wire [                      4:0] cap_wb_rd,
    input  wire [                 XLEN-1:0] cap_wb_data,
    input  wire                             cap_dmem_valid,
    input  wire                             cap_dmem_write,
    output wire                             hit,
    output wire [                 XLEN-1:0] event_pc,
    output wire                             event_pc_valid
);

  // ---------------------------------------------------------------- source events
  // A writeback to x0 is not a register write, so a watched rd of 0 never has an event.
  wire wb_watched;
  wire redirect_event;
  wire dmem_event;

  assign wb_watched = cap_wb_en && (cap_wb_rd == cfg_rd) && (cfg_rd != `APRON_REG_X0);
  assign redirect_event = cap_exec_fire && cap_exec_redirect && !cap_exec_kill;
  // The tap carries no data address: a store is known by the PC of the storing instruction.
  assign dmem_event = cap_dmem_valid && cap_dmem_write && head_valid;

  reg            source_event;
  reg [XLEN-1:0] source_value;
  reg            match_any;
  reg            pc_known;
  reg [XLEN-1:0] pc_value;

  always @* begin
    source_event = 1'b0;
    source_value = head_pc;
    match_any    = 1'b0;
    pc_known     = 1'b0;
    pc_value     = head_pc;
    case (cfg_src)
      `APRON_WATCH_SRC_FETCH_PC: begin
        source_event = cap_fetch_valid;
        source_value = cap_fetch_pc;
        pc_known     = cap_fetch_valid;
        pc_value     = cap_fetch_pc;
      end
      `APRON_WATCH_SRC_ISSUE_PC: begin
        source_event = cap_decode_fire;
        source_value = cap_decode_pc;
        pc_known     = cap_decode_fire;
        pc_value     = cap_decode_pc;
      end
      `APRON_WATCH_SRC_RETIRE_PC: begin
        source_event = retire_valid;
        pc_known     = retire_valid;
      end
      `APRON_WATCH_SRC_REDIRECT: begin
        source_event = redirect_event;
        source_value = cap_exec_target;
        pc_known     = redirect_event && head_valid;
      end
      // The pc of a writeback is that of the instruction completing in the same cycle.
      `APRON_WATCH_SRC_WB_DATA: begin
        source_event = wb_watched;
        source_value = cap_wb_data;
        pc_known     = wb_watched && retire_valid;
      end
      `APRON_WATCH_SRC_WB_ANY: begin
        source_event = wb_watched;
        source_value = cap_wb_data;
        match_any    = 1'b1;
        pc_known     = wb_watched && retire_valid;
      end
      `APRON_WATCH_SRC_DMEM_WRITE: begin
        source_event = dmem_event;
        pc_known     = dmem_event;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------- match
  reg value_match;

  always @* begin
    case (cfg_mode)
      `APRON_WATCH_MODE_MASKED_EQ: value_match = ((source_value ^ cfg_a) & cfg_b) == {XLEN{1'b0}};
      `APRON_WATCH_MODE_IN_RANGE:  value_match = (source_value >= cfg_a) && (source_value < cfg_b);
      `APRON_WATCH_MODE_OUT_RANGE: value_match = (source_value < cfg_a) || (source_value >= cfg_b);
      default:                     value_match = 1'b0;
    endcase
  end

  assign hit            = enable && source_event && (match_any || value_match);
  assign event_pc_valid = pc_known;
  assign event_pc       = pc_known ? pc_value : {XLEN{1'b0}};

endmodule
