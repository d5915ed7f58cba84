// Bound checker of apron_viol_capture: masked class vector, registered pulse and trigger,
// offender priority, first capture held until clear, the cross-trigger (a freeze trigger
// that never writes the capture), sticky bits, saturating counters and the interrupt status,
// written from doc/spec.rst, "Violation capture, interrupt and trigger".
`include "apron_defs.vh"

module apron_viol_capture_sva #(
    parameter integer XLEN = 32
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             check_active,
    input logic                             raw_flag,
    input logic                             stale_reg_flag,
    input logic                             stale_mem_flag,
    input logic                             redirect_miss_flag,
    input logic                             pcseq_flag,
    input logic                             orphan_flag,
    input logic                             overrun_flag,
    input logic                             lost_wb_flag,
    input logic                             underrun_flag,
    input logic [                 XLEN-1:0] issue_pc,
    input logic [                     31:0] issue_instr,
    input logic [                 XLEN-1:0] ev_pc,
    input logic [                     31:0] ev_instr,
    input logic [                 XLEN-1:0] old_pc,
    input logic [                     31:0] old_instr,
    input logic [                 XLEN-1:0] miss_pc,
    input logic [                     31:0] miss_instr,
    input logic [                     63:0] cycle_count,
    input logic [   `APRON_NUM_CLASSES-1:0] mode_class_en,
    input logic                             mode_trig_in_en,
    input logic                             cap_trig_in,
    input logic                             ctrl_clear_capture,
    input logic                             ctrl_clear_counters,
    input logic [   `APRON_NUM_CLASSES-1:0] sticky_clear,
    input logic                             sticky_underrun_clear,
    input logic [         `APRON_IRQ_W-1:0] irq_enable,
    input logic [         `APRON_IRQ_W-1:0] irq_clear,
    input logic                             drop_event,
    input logic                             frozen_event,
    input logic [       `APRON_CLASS_W-1:0] violation_pulse,
    input logic [   `APRON_NUM_CLASSES-1:0] cycle_class,
    input logic                             cycle_underrun,
    input logic [                 XLEN-1:0] cycle_pc,
    input logic [                     31:0] cycle_instr,
    input logic                             freeze_trigger,
    input logic                             trigger,
    input logic                             cap_valid,
    input logic [                     63:0] cap_cycle,
    input logic [                 XLEN-1:0] cap_pc,
    input logic [                     31:0] cap_instr,
    input logic [   `APRON_NUM_CLASSES-1:0] cap_class,
    input logic                             cap_underrun,
    input logic [   `APRON_NUM_CLASSES-1:0] sticky_classes,
    input logic                             sticky_underrun,
    input logic [`APRON_NUM_CLASSES*32-1:0] class_counts,
    input logic [         `APRON_IRQ_W-1:0] irq_status,
    input logic                             irq
);
  wire [`APRON_NUM_CLASSES-1:0] raised = {
    lost_wb_flag,
    overrun_flag | underrun_flag,
    orphan_flag,
    pcseq_flag,
    redirect_miss_flag,
    stale_mem_flag,
    stale_reg_flag,
    raw_flag
  };
  wire [`APRON_NUM_CLASSES-1:0] want_class = check_active ? (raised & mode_class_en) : '0;
  // The violation trigger (first enabled violation while nothing is captured) and the
  // cross-trigger (an active cycle with trig_in and TRIG_IN_EN).
  wire violation_trigger = (cycle_class != '0) && !cap_valid;
  wire cross_trigger = check_active && cap_trig_in && mode_trig_in_en;

  // Offender of the lowest-numbered class in the vector (table "Violation classes").
  logic [XLEN-1:0] want_pc;
  logic [31:0] want_instr;
  always_comb begin
    want_pc = '0;
    want_instr = '0;
    if (cycle_class[`APRON_CLASS_RAW]) {want_pc, want_instr} = {issue_pc, issue_instr};
    else if (cycle_class[`APRON_CLASS_STALE_REG]) {want_pc, want_instr} = {ev_pc, ev_instr};
    else if (cycle_class[`APRON_CLASS_STALE_MEM]) {want_pc, want_instr} = {old_pc, old_instr};
    else if (cycle_class[`APRON_CLASS_REDIRECT]) {want_pc, want_instr} = {miss_pc, miss_instr};
    else if (cycle_class[`APRON_CLASS_PCSEQ]) {want_pc, want_instr} = {ev_pc, ev_instr};
    else if (cycle_class[`APRON_CLASS_ORPHAN]) {want_pc, want_instr} = {ev_pc, ev_instr};
    else if (cycle_class[`APRON_CLASS_OVERRUN])
      {want_pc, want_instr} = overrun_flag ? {issue_pc, issue_instr} : {ev_pc, ev_instr};
    else if (cycle_class[`APRON_CLASS_LOST_WB]) {want_pc, want_instr} = {ev_pc, ev_instr};
  end

  // ---------------------------------------------------------------- this cycle
  a_class_vector :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_class == want_class);

  a_underrun_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycle_underrun == (check_active && underrun_flag && mode_class_en[`APRON_CLASS_OVERRUN]));

  a_offender :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycle_class != '0 |-> cycle_pc == want_pc && cycle_instr == want_instr);

  a_freeze_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      freeze_trigger == (violation_trigger || cross_trigger));

  // ---------------------------------------------------------------- registered outputs
  a_pulse_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> violation_pulse == $past(
      cycle_class
  ));

  // trigger is the violation trigger alone: a cross-trigger never pulses it.
  a_trigger_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> trigger == $past(
      violation_trigger
  ));

  a_capture_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      violation_trigger |=> cap_valid && cap_cycle == $past(
      cycle_count
  ) && cap_pc == $past(
      cycle_pc
  ) && cap_instr == $past(
      cycle_instr
  ) && cap_class == $past(
      cycle_class
  ) && cap_underrun == $past(
      cycle_underrun
  ));

  a_capture_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid && !ctrl_clear_capture |=> cap_valid && $stable(
      cap_cycle
  ) && $stable(
      cap_pc
  ) && $stable(
      cap_instr
  ) && $stable(
      cap_class
  ) && $stable(
      cap_underrun
  ));

  a_capture_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_clear_capture && cycle_class == '0 |=> !cap_valid);

  a_capture_not_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cap_valid && !violation_trigger |=> !cap_valid);

  // The cross-trigger never writes the capture registers: without a violation trigger and
  // a clear, every capture register holds, whatever trig_in does.
  a_cross_never_captures :
  assert property (@(posedge clk) disable iff (!rst_n)
      !violation_trigger && !ctrl_clear_capture |=> $stable(
      cap_valid
  ) && $stable(
      cap_cycle
  ) && $stable(
      cap_pc
  ) && $stable(
      cap_instr
  ) && $stable(
      cap_class
  ) && $stable(
      cap_underrun
  ));

  a_sticky_classes :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> sticky_classes == (($past(
      sticky_classes
  ) & ~$past(
      sticky_clear
  )) | $past(
      cycle_class
  )));

  a_sticky_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> sticky_underrun == (($past(
      sticky_underrun
  ) && !$past(
      sticky_underrun_clear
  )) || $past(
      cycle_underrun
  )));

  a_irq_status :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_status == (($past(
      irq_status
  ) & ~$past(
      irq_clear
  )) | {$past(
      cross_trigger
  ), $past(
      frozen_event
  ), $past(
      drop_event
  ), $past(
      violation_trigger
  )}));

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(
      |(irq_status & irq_enable)
  ));

  // Counters: one step from the previous cycle's values, kept in sampled copies (a $past
  // inside a generate loop is not kept per iteration by Verilator 5.052).
  logic                             past_valid;
  logic [`APRON_NUM_CLASSES*32-1:0] past_counts;
  logic [   `APRON_NUM_CLASSES-1:0] past_class;
  logic                             past_clear;
  logic [`APRON_NUM_CLASSES*32-1:0] want_counts;

  always_ff @(posedge clk) begin
    past_valid  <= rst_n;
    past_counts <= class_counts;
    past_class  <= cycle_class;
    past_clear  <= ctrl_clear_counters;
  end

  always_comb begin
    for (int cls = 0; cls < `APRON_NUM_CLASSES; cls++) begin
      if (past_clear) want_counts[cls*32+:32] = 32'(past_class[cls]);
      else if (past_counts[cls*32+:32] == 32'hFFFF_FFFF) want_counts[cls*32+:32] = 32'hFFFF_FFFF;
      else want_counts[cls*32+:32] = past_counts[cls*32+:32] + 32'(past_class[cls]);
    end
  end

  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> class_counts == want_counts);

  c_cross_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) cross_trigger && !violation_trigger);
  c_lost_wb_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      violation_trigger && (cycle_class == (8'd1 << `APRON_CLASS_LOST_WB)));

endmodule

bind apron_viol_capture apron_viol_capture_sva #(.XLEN(XLEN)) u_viol_capture_sva (.*);
