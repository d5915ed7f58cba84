// Bound checker of apron_funnel_input's proved properties (formal/apron_funnel_input_fv.sv
// proves them unbounded): tready low in reset and from the level alone, the level is writes
// minus reads, no overflow or underflow, order and data kept with a malformed record stored as
// MALFORMED (here on every record, against a queue), the record-sequence check and the four
// counters (doc/funnel.rst, "Flow control", "The MALFORMED record").
module apron_funnel_input_props_sva #(
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic [TDATA_WIDTH-1:0] s_axis_tdata,
    input logic                   s_axis_tlast,
    input logic                   enable,
    input logic                   counter_clear,
    input logic                   q_valid,
    input logic [TDATA_WIDTH-1:0] q_data,
    input logic                   q_last,
    input logic                   q_final,
    input logic                   q_pop,
    input logic                   in_session,
    input logic                   err_type,
    input logic                   err_first,
    input logic                   err_end_no_last,
    input logic [           31:0] passed_count,
    input logic [           31:0] discarded_count,
    input logic [           31:0] stall_count,
    input logic [           31:0] malformed_count
);

  localparam logic [3:0] RecStart = 4'd1;
  localparam logic [3:0] RecEnd = 4'd7;

  // Records written and not yet read, oldest first, with their tlast.
  logic [TDATA_WIDTH:0] stored[$];
  logic [TDATA_WIDTH:0] expected_head;
  // The check from its table: in_session, and the kind of this cycle's record.
  logic session;
  // Checking starts at the first reset: the shadow state is defined from there.
  logic reset_seen = 1'b0;

  wire take = s_axis_tvalid && s_axis_tready;
  wire write = take && enable;
  wire [3:0] rec_type = s_axis_tdata[3:0];
  wire type_known = rec_type >= RecStart && rec_type <= RecEnd;
  wire kind_type = write && !type_known;
  wire kind_first = write && type_known && !session && rec_type != RecStart;
  wire kind_end = write && type_known && !kind_first && rec_type == RecEnd && !s_axis_tlast;
  wire checking = rst_n && reset_seen;

  always_comb expected_head = (stored.size() != 0) ? stored[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (!rst_n || !enable) session <= 1'b0;
    else if (kind_first) session <= (rec_type != RecEnd);
    else if (kind_end) session <= 1'b0;
    else if (write && type_known) session <= (rec_type != RecEnd);
    if (!rst_n) begin
      stored.delete();
    end else begin
      if (q_pop && stored.size() != 0) void'(stored.pop_front());
      // a malformed record is stored with its type rewritten to MALFORMED
      if (write)
        stored.push_back({
                         s_axis_tlast,
                         (kind_type || kind_first || kind_end) ?
              {s_axis_tdata[TDATA_WIDTH-1:4], 4'd15} : s_axis_tdata
                         });
    end
  end

  function automatic logic [31:0] count_next(logic [31:0] value, logic event_now, logic clear);
    if (clear) return {31'd0, event_now};
    if (event_now && value != 32'hFFFF_FFFF) return value + 32'd1;
    return value;
  endfunction

  // The arbiter's duty, assumed by the proof: a pop only with q_valid.
  m_props_pop_queued :
  assume property (@(posedge clk) disable iff (!checking) q_pop |-> q_valid)
  else $error("funnel_input: q_pop without q_valid");

  // In every reset cycle, the first one included.
  a_props_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("funnel_input: s_axis_tready high in reset");

  a_props_ready_rule :
  assert property (@(posedge clk) disable iff (!checking)
      s_axis_tready == (!enable || stored.size() < IN_DEPTH))
  else $error("funnel_input: tready %0b with %0d records held", s_axis_tready, stored.size());

  a_props_queued_rule :
  assert property (@(posedge clk) disable iff (!checking) q_valid == (stored.size() != 0))
  else $error("funnel_input: q_valid %0b with %0d records held", q_valid, stored.size());

  a_props_final_rule :
  assert property (@(posedge clk) disable iff (!checking) q_final == (stored.size() == 1 && !write))
  else $error("funnel_input: q_final %0b with %0d records held", q_final, stored.size());

  a_props_no_overflow :
  assert property (@(posedge clk) disable iff (!checking) stored.size() <= IN_DEPTH)
  else $error("funnel_input: %0d records held, above %0d", stored.size(), IN_DEPTH);

  // Order and data: every pop takes the oldest record written, with its tlast.
  a_props_order_kept :
  assert property (@(posedge clk) disable iff (!checking) q_pop |->
      {q_last, q_data} == expected_head)
  else $error("funnel_input: popped a record out of order");

  a_props_check :
  assert property (@(posedge clk) disable iff (!checking)
      err_type == kind_type && err_first == kind_first && err_end_no_last == kind_end &&
      in_session == session)
  else
    $error(
        "funnel_input: check kinds %b session %0b, expected %b session %0b",
        {
          err_type, err_first, err_end_no_last
        },
        in_session,
        {
          kind_type, kind_first, kind_end
        },
        session
    );

  a_props_counts_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=>
      passed_count == 0 && discarded_count == 0 && stall_count == 0 && malformed_count == 0)
  else $error("funnel_input: a counter not zero after reset");

  a_props_passed_count :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> passed_count == count_next(
      $past(passed_count), $past(write), $past(counter_clear)
  ))
  else $error("funnel_input: PASSED %0d", passed_count);

  a_props_discarded_count :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> discarded_count == count_next(
      $past(discarded_count), $past(take && !enable), $past(counter_clear)
  ))
  else $error("funnel_input: DISCARDED %0d", discarded_count);

  a_props_stall_count :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> stall_count == count_next(
      $past(stall_count), $past(s_axis_tvalid && !s_axis_tready), $past(counter_clear)
  ))
  else $error("funnel_input: STALLED %0d", stall_count);

  a_props_malformed_count :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> malformed_count == count_next(
      $past(malformed_count), $past(kind_type || kind_first || kind_end), $past(counter_clear)
  ))
  else $error("funnel_input: MALFORMED %0d", malformed_count);

endmodule

bind apron_funnel_input apron_funnel_input_props_sva #(
    .TDATA_WIDTH(TDATA_WIDTH),
    .IN_DEPTH(IN_DEPTH)
) u_funnel_input_props_sva (.*);
