// Trace funnel input: tready from the registered level, an IN_DEPTH-record FIFO over
// apron_ram_1r1w, the enable gate, the record-sequence check with the MALFORMED rewrite and
// the per-input counters.
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_input #(
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             s_axis_tvalid,
    output wire                             s_axis_tready,
    input  wire [          TDATA_WIDTH-1:0] s_axis_tdata,
    input  wire                             s_axis_tlast,
    input  wire                             enable,
    input  wire                             counter_clear,
    output wire                             q_valid,
    output wire [          TDATA_WIDTH-1:0] q_data,
    output wire                             q_last,
    output wire                             q_final,
    input  wire                             q_pop,
    output wire                             in_session,
    output wire                             err_type,
    output wire                             err_first,
    output wire                             err_end_no_last,
    output wire [`APRON_FUNNEL_COUNT_W-1:0] passed_count,
    output wire [`APRON_FUNNEL_COUNT_W-1:0] discarded_count,
    output wire [`APRON_FUNNEL_COUNT_W-1:0] stall_count,
    output wire [`APRON_FUNNEL_COUNT_W-1:0] malformed_count
);

  localparam integer WORD_W = TDATA_WIDTH + 1;
  localparam integer ADDR_W = $clog2(IN_DEPTH);
  localparam integer LAST_INDEX = IN_DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ADDR_ZERO = {ADDR_W{1'b0}};
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [5:0] LEVEL_ZERO = 6'd0;
  localparam [5:0] LEVEL_ONE = 6'd1;
  localparam [5:0] LEVEL_FULL = IN_DEPTH[5:0];
  localparam [`APRON_FUNNEL_COUNT_W-1:0] COUNT_ZERO = {`APRON_FUNNEL_COUNT_W{1'b0}};
  localparam [`APRON_FUNNEL_COUNT_W-1:0] COUNT_ONE = {{(`APRON_FUNNEL_COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [`APRON_FUNNEL_COUNT_W-1:0] COUNT_MAX = {`APRON_FUNNEL_COUNT_W{1'b1}};

  // ---------------------------------------------------------------- FIFO state
  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] wr_ptr_next;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_next;
  reg  [       5:0] level_reg;
  reg  [       5:0] level_next;

  wire              taken;
  wire              push;
  wire              pop;
  wire [WORD_W-1:0] ram_rd_data;
  wire [WORD_W-1:0] ram_wr_data;

  // Room comes from the level register alone, so the output's tready never reaches a
  // monitor's stream through the funnel. In a reset cycle tready is low: a record taken then
  // would be cleared with the FIFO, and the monitor, held off instead, keeps or counts it.
  assign s_axis_tready = rst_n && (!enable || (level_reg != LEVEL_FULL));
  assign taken = s_axis_tvalid && s_axis_tready;
  assign push = taken && enable;
  assign pop = q_pop && q_valid;

  assign q_valid = (level_reg != LEVEL_ZERO);
  assign q_data = ram_rd_data[TDATA_WIDTH-1:0];
  assign q_last = ram_rd_data[TDATA_WIDTH];
  // A pop of the head empties the FIFO: the arbiter can end the run on this very record.
  assign q_final = (level_reg == LEVEL_ONE) && !push;

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    level_next  = level_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_ADDR) ? ADDR_ZERO : wr_ptr_reg + ADDR_ONE;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ADDR) ? ADDR_ZERO : rd_ptr_reg + ADDR_ONE;
    end
    if (push && !pop) begin
      level_next = level_reg + LEVEL_ONE;
    end else if (pop && !push) begin
      level_next = level_reg - LEVEL_ONE;
    end
  end

  apron_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (IN_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(ram_wr_data),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------- record-sequence check
  reg                             in_session_reg;
  reg                             in_session_next;
  wire [`APRON_FUNNEL_TYPE_W-1:0] rec_type;
  wire                            type_known;
  wire                            is_start;
  wire                            is_end;

  assign rec_type = s_axis_tdata[`APRON_HDR_TYPE_LSB+:`APRON_FUNNEL_TYPE_W];
  assign type_known = (rec_type >= `APRON_REC_START) && (rec_type <= `APRON_REC_END);
  assign is_start = (rec_type == `APRON_REC_START);
  assign is_end = (rec_type == `APRON_REC_END);

  // One kind at most per record, in the order of the check table.
  assign err_type = push && !type_known;
  assign err_first = push && type_known && !in_session_reg && !is_start;
  assign err_end_no_last = push && type_known && in_session_reg && is_end && !s_axis_tlast;

  always @* begin
    in_session_next = in_session_reg;
    if (!enable) begin
      in_session_next = 1'b0;
    end else if (push && type_known) begin
      in_session_next = !is_end;
    end
  end

  assign in_session = in_session_reg;

  // ---------------------------------------------------------------- counters
  reg  [`APRON_FUNNEL_COUNT_W-1:0] passed_reg;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] passed_next;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] discarded_reg;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] discarded_next;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] stall_reg;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] stall_next;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] malformed_reg;
  reg  [`APRON_FUNNEL_COUNT_W-1:0] malformed_next;

  wire                             discard;
  wire                             stall;
  wire                             malformed;

  assign discard = taken && !enable;
  assign stall = s_axis_tvalid && !s_axis_tready;
  assign malformed = err_type || err_first || err_end_no_last;

  // ---------------------------------------------------------------- MALFORMED rewrite
  // A malformed record leaves with a type only the funnel writes, so no input can forge a
  // SOURCE record or pass a type outside the table; the rest of the record is kept.
  reg [TDATA_WIDTH-1:0] stored_record;

  always @* begin
    stored_record = s_axis_tdata;
    if (malformed) begin
      stored_record[`APRON_HDR_TYPE_LSB+:`APRON_FUNNEL_TYPE_W] = `APRON_FUNNEL_REC_MALFORMED;
    end
  end

  assign ram_wr_data = {s_axis_tlast, stored_record};

  // An event in the cycle of the clear is kept: the counter restarts from zero and counts it.
  always @* begin
    passed_next    = counter_clear ? COUNT_ZERO : passed_reg;
    discarded_next = counter_clear ? COUNT_ZERO : discarded_reg;
    stall_next     = counter_clear ? COUNT_ZERO : stall_reg;
    malformed_next = counter_clear ? COUNT_ZERO : malformed_reg;
    if (push && (passed_next != COUNT_MAX)) begin
      passed_next = passed_next + COUNT_ONE;
    end
    if (discard && (discarded_next != COUNT_MAX)) begin
      discarded_next = discarded_next + COUNT_ONE;
    end
    if (stall && (stall_next != COUNT_MAX)) begin
      stall_next = stall_next + COUNT_ONE;
    end
    if (malformed && (malformed_next != COUNT_MAX)) begin
      malformed_next = malformed_next + COUNT_ONE;
    end
  end

  assign passed_count = passed_reg;
  assign discarded_count = discarded_reg;
  assign stall_count = stall_reg;
  assign malformed_count = malformed_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= ADDR_ZERO;
      rd_ptr_reg     <= ADDR_ZERO;
      level_reg      <= LEVEL_ZERO;
      in_session_reg <= 1'b0;
      passed_reg     <= COUNT_ZERO;
      discarded_reg  <= COUNT_ZERO;
      stall_reg      <= COUNT_ZERO;
      malformed_reg  <= COUNT_ZERO;
    end else begin
      wr_ptr_reg     <= wr_ptr_next;
      rd_ptr_reg     <= rd_ptr_next;
      level_reg      <= level_next;
      in_session_reg <= in_session_next;
      passed_reg     <= passed_next;
      discarded_reg  <= discarded_next;
      stall_reg      <= stall_next;
      malformed_reg  <= malformed_next;
    end
  end

endmodule
