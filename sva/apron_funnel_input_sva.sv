// Bound checker for apron_funnel_input: the funnel's side of s_axis (tready 0 in reset, the tready
// rule, the FIFO written exactly with the records taken), FIFO order and capacity against a shadow
// queue, q_final, the enable gate, the check with the MALFORMED rewrite of the stored type, and
// the counters. The source's side is not checked: a monitor reset withdraws a stalled record.
module apron_funnel_input_sva #(
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_axis_tvalid,
    input wire                   s_axis_tready,
    input wire [TDATA_WIDTH-1:0] s_axis_tdata,
    input wire                   s_axis_tlast,
    input wire                   enable,
    input wire                   counter_clear,
    input wire                   q_valid,
    input wire [TDATA_WIDTH-1:0] q_data,
    input wire                   q_last,
    input wire                   q_final,
    input wire                   q_pop,
    input wire                   in_session,
    input wire                   err_type,
    input wire                   err_first,
    input wire                   err_end_no_last,
    input wire [           31:0] passed_count,
    input wire [           31:0] discarded_count,
    input wire [           31:0] stall_count,
    input wire [           31:0] malformed_count,
    // the FIFO's storage write port
    input wire                   fifo_wr_en,
    input wire [  TDATA_WIDTH:0] fifo_wr_data
);

  wire write = s_axis_tvalid && s_axis_tready && enable;
  wire discard = s_axis_tvalid && s_axis_tready && !enable;
  wire any_err = err_type || err_first || err_end_no_last;
  localparam [3:0] RecMalformed = 4'd15;
  // the record as the FIFO must store it: a malformed one with TYPE 15, the rest as taken
  wire [TDATA_WIDTH-1:0] expected_stored = any_err ?
      {s_axis_tdata[TDATA_WIDTH-1:4], RecMalformed} : s_axis_tdata;
  wire [TDATA_WIDTH:0] expected_word = {s_axis_tlast, expected_stored};

  // The monitor and this input have separate resets, so the source's hold rule does not bind:
  // a monitor reset drops tvalid of a record held off by tready, without a handshake, and tdata
  // may change. The funnel's side: its storage is written exactly with the records taken while
  // enabled, each as the FIFO must store it, so a withdrawn record, never taken, is never
  // written; the shadow FIFO below follows the takes alone.
  a_write_is_take :
  assert property (@(posedge clk) fifo_wr_en == write)
  else $error("funnel_input: FIFO write %0b, record taken while enabled %0b", fifo_wr_en, write);

  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |-> fifo_wr_data == expected_word)
  else $error("funnel_input: FIFO write %h, record taken %h", fifo_wr_data, expected_word);

  a_disabled_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> s_axis_tready)
  else $error("funnel_input: a disabled input holds tready low");

  // In every reset cycle, the first included: a record taken then would be cleared.
  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("funnel_input: s_axis_tready high with rst_n low");

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> q_valid)
  else $error("funnel_input: q_pop without q_valid");

  a_err_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {err_type, err_first, err_end_no_last}
  ))
  else $error("funnel_input: more than one check kind in a cycle");

  a_err_taken :
  assert property (@(posedge clk) disable iff (!rst_n) any_err |-> write)
  else $error("funnel_input: a check error without a record taken while enabled");

  // Shadow FIFO: every record written comes out once, in order, with its tlast.
  logic [TDATA_WIDTH:0] shadow[$];
  bit defined = 1'b0;
  logic [31:0] exp_passed, exp_discarded, exp_stalled, exp_malformed;

  function automatic logic [31:0] count_next(logic [31:0] value, bit event_now, bit clear);
    if (clear) return 32'(event_now);
    if (!event_now) return value;
    return (value == 32'hFFFF_FFFF) ? value : value + 32'd1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      defined <= 1'b1;
      exp_passed <= 0;
      exp_discarded <= 0;
      exp_stalled <= 0;
      exp_malformed <= 0;
    end else if (defined) begin
      a_level :
      assert (shadow.size() <= IN_DEPTH)
      else $error("funnel_input: more than IN_DEPTH records queued");
      a_queued :
      assert (q_valid == (shadow.size() > 0))
      else $error("funnel_input: q_valid %0b with %0d records queued", q_valid, shadow.size());
      // from the enable and the records queued alone: a withdrawal takes no room
      a_ready_rule :
      assert (s_axis_tready == (!enable || shadow.size() < IN_DEPTH))
      else
        $error(
            "funnel_input: s_axis_tready %0b with %0d records queued", s_axis_tready, shadow.size()
        );
      a_final :
      assert (q_final == (shadow.size() == 1 && !write))
      else
        $error(
            "funnel_input: q_final %0b with %0d queued, write %0b", q_final, shadow.size(), write
        );
      if (shadow.size() > 0) begin
        a_head :
        assert ({q_last, q_data} == shadow[0])
        else $error("funnel_input: head record %h expected %h", {q_last, q_data}, shadow[0]);
      end
      a_passed :
      assert (passed_count == exp_passed)
      else $error("funnel_input: PASSED %0d expected %0d", passed_count, exp_passed);
      a_discarded :
      assert (discarded_count == exp_discarded)
      else $error("funnel_input: DISCARDED %0d expected %0d", discarded_count, exp_discarded);
      a_stalled :
      assert (stall_count == exp_stalled)
      else $error("funnel_input: STALLED %0d expected %0d", stall_count, exp_stalled);
      a_malformed :
      assert (malformed_count == exp_malformed)
      else $error("funnel_input: MALFORMED %0d expected %0d", malformed_count, exp_malformed);
      if (q_pop && shadow.size() > 0) void'(shadow.pop_front());
      if (write) shadow.push_back(expected_word);
      exp_passed <= count_next(passed_count, write, counter_clear);
      exp_discarded <= count_next(discarded_count, discard, counter_clear);
      exp_stalled <= count_next(stall_count, s_axis_tvalid && !s_axis_tready, counter_clear);
      exp_malformed <= count_next(malformed_count, any_err, counter_clear);
    end
  end

  // the head never carries a type outside the table but MALFORMED, nor a SOURCE record
  a_head_type :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |->
      (q_data[3:0] >= 4'd1 && q_data[3:0] <= 4'd7) || q_data[3:0] == RecMalformed)
  else $error("funnel_input: head record of type %0d", q_data[3:0]);

  c_malformed_stored :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && q_data[3:0] == RecMalformed);
  c_full_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) !s_axis_tready && q_pop);
  // a record held off by tready, then withdrawn by its monitor's reset
  c_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready ##1
      !s_axis_tvalid);

endmodule

bind apron_funnel_input apron_funnel_input_sva #(
    .TDATA_WIDTH(TDATA_WIDTH),
    .IN_DEPTH(IN_DEPTH)
) u_funnel_input_sva (
    .*,
    .fifo_wr_en  (u_ram.wr_en),
    .fifo_wr_data(u_ram.wr_data)
);
