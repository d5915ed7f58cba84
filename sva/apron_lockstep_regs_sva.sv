// Bound checker of apron_lockstep_regs: legal arming states, comparison only in active
// cycles, the self-test's pending, injection and judging cycles in order, one capture held
// until its clear, and the error pair's two registers always complementary.
module apron_lockstep_regs_sva (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] state_reg,
    input wire       enable_reg,
    input wire       active,
    input wire       inject_valid,
    input wire       st_pending_reg,
    input wire       st_judge_reg,
    input wire       st_done_reg,
    input wire       cap_valid_reg,
    input wire       clear_capture,
    input wire       take,
    input wire [6:0] mismatch,
    input wire       err_reg,
    input wire       err_n_reg,
    input wire       trigger
);

  localparam [1:0] StateOff = 2'd0;
  localparam [1:0] StateWait = 2'd1;
  localparam [1:0] StateArmed = 2'd2;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != 2'd3)
  else $error("lockstep_regs: arming state %0d", state_reg);

  a_off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_reg |=> state_reg == StateOff)
  else $error("lockstep_regs: not OFF after a cycle with ENABLE 0");

  a_armed_from_wait :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == StateArmed && $past(
      state_reg
  ) != StateArmed && $past(
      rst_n
  ) |-> $past(
      state_reg
  ) == StateWait && $past(
      active
  ))
  else $error("lockstep_regs: ARMED without an arming cycle");

  a_active_state :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> state_reg != StateOff)
  else $error("lockstep_regs: an active cycle while OFF");

  a_compare_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> mismatch == 7'd0)
  else $error("lockstep_regs: a mismatch outside an active cycle");

  a_inject_pending :
  assert property (@(posedge clk) disable iff (!rst_n) inject_valid |-> st_pending_reg && active)
  else $error("lockstep_regs: a self-test injection without a pending self-test");

  a_judge_after_inject :
  assert property (@(posedge clk) disable iff (!rst_n) inject_valid |=> st_judge_reg &&
      !st_pending_reg)
  else $error("lockstep_regs: the injection cycle is not followed by the judging cycle");

  a_pending_or_judge :
  assert property (@(posedge clk) disable iff (!rst_n) !(st_pending_reg && st_judge_reg))
  else $error("lockstep_regs: a self-test both pending and judged");

  a_done_after_judge :
  assert property (@(posedge clk) disable iff (!rst_n) st_judge_reg |=> st_done_reg)
  else $error("lockstep_regs: ST_DONE not set by the judging cycle");

  a_capture_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !cap_valid_reg)
  else $error("lockstep_regs: a capture over a held one");

  a_capture_held :
  assert property (@(posedge clk) disable iff (!rst_n) cap_valid_reg && !clear_capture |=>
      cap_valid_reg)
  else $error("lockstep_regs: the capture was dropped without a clear");

  a_trigger_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) trigger == $past(take) || !$past(rst_n))
  else $error("lockstep_regs: trigger is not the previous cycle's capture");

  a_err_complementary :
  assert property (@(posedge clk) disable iff (!rst_n) err_reg != err_n_reg)
  else $error("lockstep_regs: error pair %b%b", err_reg, err_n_reg);

  c_selftest_judged :
  cover property (@(posedge clk) disable iff (!rst_n) st_judge_reg);
  c_armed :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == StateArmed);
  c_wait_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == StateWait && !enable_reg);

endmodule

bind apron_lockstep_regs apron_lockstep_regs_sva u_lockstep_regs_sva (.*);
