// Bound checker of apron_scoreboard's in-flight count at saturation, proved from any state by
// formal/apron_scoreboard_sat_fv.sv: an issue adds one, a completion removes one, both in one
// cycle leave it unchanged, an underrun removes nothing, 255 is held and never wrapped, and the
// count is zero after every inactive cycle (doc/spec.rst, "The shadow scoreboard").
`include "apron_defs.vh"

module apron_scoreboard_sat_props_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         check_active,
    input logic                         cap_decode_fire,
    input logic                         cap_exec_fire,
    input logic                         comp_valid,
    input logic                         underrun_flag,
    input logic [`APRON_INFLIGHT_W-1:0] inflight_count
);

  localparam integer CntW = `APRON_INFLIGHT_W;
  localparam logic [CntW-1:0] CntZero = '0;
  localparam logic [CntW-1:0] CntOne = CntW'(1);
  localparam logic [CntW-1:0] CntMax = '1;

  wire issue = check_active && cap_decode_fire;
  wire fire = check_active && cap_exec_fire;
  wire underrun = fire && inflight_count == CntZero && !issue;
  wire complete = fire && !underrun;

  logic prev_run;
  logic prev_active;
  logic prev_issue;
  logic prev_complete;
  logic [CntW-1:0] prev_count;
  always_ff @(posedge clk) begin
    prev_run      <= rst_n;
    prev_active   <= check_active;
    prev_issue    <= issue;
    prev_complete <= complete;
    prev_count    <= inflight_count;
  end
  wire [CntW-1:0] expect_count = (!prev_run || !prev_active) ? CntZero :
      (prev_issue && !prev_complete) ? ((prev_count == CntMax) ? CntMax : prev_count + CntOne) :
      (!prev_issue && prev_complete) ? prev_count - CntOne : prev_count;
  wire prev_counting = prev_run && prev_active;

  a_sat_inflight_exact :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count == expect_count)
  else $error("scoreboard: in-flight count %0d, expected %0d", inflight_count, expect_count);

  a_sat_inflight_held_at_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_counting && prev_count == CntMax && prev_issue |-> inflight_count == CntMax)
  else $error("scoreboard: an issue at 255 in flight left %0d", inflight_count);

  a_sat_inflight_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_counting && prev_count == CntMax |-> inflight_count >= CntMax - CntOne)
  else $error("scoreboard: the in-flight count went from 255 to %0d", inflight_count);

  a_sat_inflight_never_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_counting && prev_count == CntZero |-> inflight_count <= CntOne)
  else $error("scoreboard: the in-flight count went from 0 to %0d", inflight_count);

  a_sat_underrun_flag :
  assert property (@(posedge clk) disable iff (!rst_n) underrun_flag == underrun)
  else $error("scoreboard: underrun_flag %0b, an underrun %0b", underrun_flag, underrun);

  a_sat_comp_valid :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid == complete)
  else $error("scoreboard: comp_valid %0b, a completion %0b", comp_valid, complete);

endmodule

bind apron_scoreboard apron_scoreboard_sat_props_sva u_scoreboard_sat_props_sva (.*);
