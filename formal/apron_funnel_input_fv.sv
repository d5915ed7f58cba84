// Formal harness of apron_funnel_input (doc/funnel.rst, "Flow control", "Record-sequence
// check", "Disabled inputs", "Register map"): free source, enable, clear and reset; the reader
// pops only with q_valid. Immediate assertions for sby: tready low in reset, the level is writes
// minus reads (through tready, q_valid and q_final), no overflow or underflow, order and data
// kept (tagged record; a malformed one stored as MALFORMED), the check table and the PASSED,
// DISCARDED, STALLED, MALFORMED counts.
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel_input_fv #(
    parameter integer TDATA_WIDTH = 4,
    parameter integer IN_DEPTH    = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_axis_tvalid,
    input wire [TDATA_WIDTH-1:0] s_axis_tdata,
    input wire                   s_axis_tlast,
    input wire                   enable,
    input wire                   counter_clear,
    input wire                   q_pop,
    // Chooses the record to follow.
    input wire                   f_pick
);

  wire                   s_axis_tready;
  wire                   q_valid;
  wire [TDATA_WIDTH-1:0] q_data;
  wire                   q_last;
  wire                   q_final;
  wire                   in_session;
  wire                   err_type;
  wire                   err_first;
  wire                   err_end_no_last;
  wire [           31:0] passed_count;
  wire [           31:0] discarded_count;
  wire [           31:0] stall_count;
  wire [           31:0] malformed_count;

  apron_funnel_input #(
      .TDATA_WIDTH(TDATA_WIDTH),
      .IN_DEPTH   (IN_DEPTH)
  ) u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .enable         (enable),
      .counter_clear  (counter_clear),
      .q_valid        (q_valid),
      .q_data         (q_data),
      .q_last         (q_last),
      .q_final        (q_final),
      .q_pop          (q_pop),
      .in_session     (in_session),
      .err_type       (err_type),
      .err_first      (err_first),
      .err_end_no_last(err_end_no_last),
      .passed_count   (passed_count),
      .discarded_count(discarded_count),
      .stall_count    (stall_count),
      .malformed_count(malformed_count)
  );

  // ------------------------------------------------------------------ environment
  // The source is free (no AXI4-Stream rule is needed); the arbiter's one duty, a pop only with
  // q_valid, is the only assumption. The run starts in reset; reset in operation is free.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) begin
    if (!f_past_valid) assume (!rst_n);
    if (q_pop) assume (q_valid);
  end

  // ------------------------------------------------------------------ shadow model
  // Records written minus records read (7 bits, so that an underflow shows as a bound breach),
  // and the followed record: its tlast and data, and the number of records ahead of it.
  localparam [6:0] F_DEPTH = IN_DEPTH[6:0];

  reg  [            6:0] f_level;
  reg  [TDATA_WIDTH-1:0] f_stored_data;
  reg                    f_following;
  reg  [  TDATA_WIDTH:0] f_record;
  reg  [            6:0] f_ahead;
  // For the covers only: records ahead of the followed one when written, and writes since reset.
  reg  [            6:0] f_start_ahead;
  reg  [            6:0] f_writes;
  reg  [            6:0] f_start_writes;

  wire                   f_take = s_axis_tvalid && s_axis_tready;
  wire                   f_write = f_take && enable;
  wire                   f_read = q_pop;
  wire                   f_start = f_write && f_pick && !f_following;
  // No write-through: a record written in this cycle is queued from the next one, so the
  // followed record is read at the earliest one cycle after its write.
  wire                   f_its_turn = f_following && f_read && f_ahead == 7'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_level     <= 7'd0;
      f_following <= 1'b0;
      f_ahead     <= 7'd0;
    end else begin
      f_level <= f_level + {6'd0, f_write} - {6'd0, f_read};
      if (f_its_turn) begin
        f_following <= 1'b0;
      end else if (f_following) begin
        f_ahead <= f_ahead - {6'd0, f_read};
      end else if (f_start) begin
        f_following <= 1'b1;
        f_ahead     <= f_level - {6'd0, f_read};
      end
    end
    if (f_start) begin
      f_record       <= {s_axis_tlast, f_stored_data};
      f_start_ahead  <= f_level;
      f_start_writes <= f_writes;
    end
    if (!rst_n) f_writes <= 7'd0;
    else if (f_write && f_writes != 7'h7F) f_writes <= f_writes + 7'd1;
  end

  // The record-sequence check as its table states it: the kind of a taken record, judged in
  // order (TYPE, FIRST, END_NO_LAST), and in_session afterwards.
  reg f_session;
  wire [3:0] f_type = s_axis_tdata[`APRON_HDR_TYPE_LSB+:4];
  wire f_type_known = (f_type >= `APRON_REC_START) && (f_type <= `APRON_REC_END);
  wire f_kind_type = f_write && !f_type_known;
  wire f_kind_first = f_write && f_type_known && !f_session && f_type != `APRON_REC_START;
  wire       f_kind_end = f_write && f_type_known && !f_kind_first && f_type == `APRON_REC_END &&
      !s_axis_tlast;

  // The record as the FIFO stores it: a malformed one with its type rewritten to MALFORMED.
  always @(*) begin
    f_stored_data = s_axis_tdata;
    if (f_kind_type || f_kind_first || f_kind_end) begin
      f_stored_data[`APRON_HDR_TYPE_LSB+:4] = `APRON_FUNNEL_REC_MALFORMED;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !enable) f_session <= 1'b0;
    else if (f_kind_first) f_session <= (f_type != `APRON_REC_END);
    else if (f_kind_end) f_session <= 1'b0;
    else if (f_write && f_type_known) f_session <= (f_type != `APRON_REC_END);
  end

  // Counter rule: 32 bits, saturating, cleared by CLEAR_COUNTERS with the event of the clear
  // cycle kept, zero after reset.
  function [31:0] f_count_next;
    input [31:0] value;
    input event_now;
    input clear;
    begin
      if (clear) f_count_next = {31'd0, event_now};
      else if (event_now && value != 32'hFFFF_FFFF) f_count_next = value + 32'd1;
      else f_count_next = value;
    end
  endfunction

  // ------------------------------------------------------------------ properties
  // The check: at most one kind, only for a record taken while enabled, in_session as the
  // table moves it.
  always @(*) begin
    if (f_past_valid && rst_n) begin
      a_err_type : assert (err_type == f_kind_type);
      a_err_first : assert (err_first == f_kind_first);
      a_err_end_no_last : assert (err_end_no_last == f_kind_end);
      a_session : assert (in_session == f_session);
    end
  end

  // The counters form a task of their own (FV_COUNTS): their rule is one step of the counter,
  // which k-induction proves at once and abc pdr only slowly through 32-bit adders.
`ifndef FV_COUNTS
  always @(*) begin
    // tready is low in every reset cycle, the first one included.
    if (!rst_n) a_not_ready_in_reset : assert (!s_axis_tready);
    if (f_past_valid && rst_n) begin
      // tready from the registered level alone (never from q_pop); a disabled input takes all.
      a_ready_rule : assert (s_axis_tready == (!enable || f_level < F_DEPTH));
      // Level is writes minus reads, seen through q_valid and q_final; never above IN_DEPTH
      // (no overflow) and, with a pop only when queued, never below zero (no underflow).
      a_queued_rule : assert (q_valid == (f_level != 7'd0));
      a_final_rule : assert (q_final == (f_level == 7'd1 && !f_write));
      a_no_overflow : assert (f_level <= F_DEPTH);
      // Order and data: the read whose ordinal is the followed record's returns it.
      a_order_kept : assert (!f_its_turn || {q_last, q_data} == f_record);
      a_followed_stored : assert (!f_following || f_ahead < f_level);
    end
  end
`else
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      if (!$past(rst_n)) begin
        a_counts_reset :
        assert (passed_count == 32'd0 && discarded_count == 32'd0 && stall_count == 32'd0 &&
                malformed_count == 32'd0);
      end else begin
        a_passed_count :
        assert (passed_count == f_count_next(
            $past(passed_count), $past(f_write), $past(counter_clear)
        ));
        a_discarded_count :
        assert (discarded_count == f_count_next(
            $past(discarded_count), $past(f_take && !enable), $past(counter_clear)
        ));
        a_stall_count :
        assert (stall_count == f_count_next(
            $past(stall_count), $past(s_axis_tvalid && !s_axis_tready), $past(counter_clear)
        ));
        a_malformed_count :
        assert (malformed_count == f_count_next(
            $past(
                malformed_count
            ),
            $past(
                f_kind_type || f_kind_first || f_kind_end
            ),
            $past(
                counter_clear)
        ));
      end
    end
  end
`endif

`ifdef FV_LEMMAS
  // Lemmas for k-induction at the largest depth, where abc pdr does not find the invariant
  // through the ports: the level register, the pointers and the followed record's storage slot
  // (hierarchical references, read by read_slang). They are proved with the rest.
  reg  [5:0] f_slot;
  wire [6:0] f_rd_ptr = {1'b0, u_input.rd_ptr_reg};
  wire [6:0] f_wr_ptr = {1'b0, u_input.wr_ptr_reg};
  wire [6:0] f_wr_sum = f_rd_ptr + f_level;
  wire [6:0] f_slot_sum = f_rd_ptr + f_ahead;

  always @(posedge clk) if (f_start) f_slot <= u_input.wr_ptr_reg;

  always @(*) begin
    if (f_past_valid && rst_n) begin
      a_lemma_level : assert ({1'b0, u_input.level_reg} == f_level);
      a_lemma_rd_ptr : assert (f_rd_ptr < F_DEPTH);
      a_lemma_wr_ptr : assert (f_wr_ptr == (f_wr_sum >= F_DEPTH ? f_wr_sum - F_DEPTH : f_wr_sum));
      if (f_following) begin
        a_lemma_slot :
        assert ({1'b0, f_slot} == (f_slot_sum >= F_DEPTH ? f_slot_sum - F_DEPTH : f_slot_sum));
        a_lemma_stored : assert (u_input.u_ram.mem_reg[f_slot] == f_record);
      end
    end
  end
`endif

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_full_and_pop : cover (!s_axis_tready && q_pop);
      c_followed_last_slot : cover (f_its_turn && f_start_ahead == F_DEPTH - 7'd1);
      // The followed record sits in a slot used before: the pointers have wrapped.
      c_wrap : cover (f_its_turn && f_start_writes >= F_DEPTH);
      c_discard_while_queued : cover (f_take && !enable && q_valid);
      c_end_no_last : cover (f_kind_end);
      c_first : cover (f_kind_first);
      c_type : cover (f_kind_type);
    end
  end

endmodule
