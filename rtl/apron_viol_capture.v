// apron-trace violation capture: class mask, pulse vector, offender by priority, first
// capture and trigger, the cross-trigger, sticky bits, saturating per-class counters and the
// interrupt.
`include "apron_defs.vh"

module apron_viol_capture #(
    parameter integer XLEN = 32
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             check_active,
    input  wire                             raw_flag,
    input  wire                             stale_reg_flag,
    input  wire                             stale_mem_flag,
    input  wire                             redirect_miss_flag,
    input  wire                             pcseq_flag,
    input  wire                             orphan_flag,
    input  wire                             overrun_flag,
    input  wire                             lost_wb_flag,
    input  wire                             underrun_flag,
    input  wire [                 XLEN-1:0] issue_pc,
    input  wire [                     31:0] issue_instr,
    input  wire [                 XLEN-1:0] ev_pc,
    input  wire [                     31:0] ev_instr,
    input  wire [                 XLEN-1:0] old_pc,
    input  wire [                     31:0] old_instr,
    input  wire [                 XLEN-1:0] miss_pc,
    input  wire [                     31:0] miss_instr,
    input  wire [                     63:0] cycle_count,
    input  wire [   `APRON_NUM_CLASSES-1:0] mode_class_en,
    input  wire                             mode_trig_in_en,
    input  wire                             cap_trig_in,
    input  wire                             ctrl_clear_capture,
    input  wire                             ctrl_clear_counters,
    input  wire [   `APRON_NUM_CLASSES-1:0] sticky_clear,
    input  wire                             sticky_underrun_clear,
    input  wire [         `APRON_IRQ_W-1:0] irq_enable,
    input  wire [         `APRON_IRQ_W-1:0] irq_clear,
    input  wire                             drop_event,
    input  wire                             frozen_event,
    output wire [       `APRON_CLASS_W-1:0] violation_pulse,
    output wire [   `APRON_NUM_CLASSES-1:0] cycle_class,
    output wire                             cycle_underrun,
    output reg  [                 XLEN-1:0] cycle_pc,
    output reg  [                     31:0] cycle_instr,
    output wire                             freeze_trigger,
    output wire                             trigger,
    output wire                             cap_valid,
    output wire [                     63:0] cap_cycle,
    output wire [                 XLEN-1:0] cap_pc,
    output wire [                     31:0] cap_instr,
    output wire [   `APRON_NUM_CLASSES-1:0] cap_class,
    output wire                             cap_underrun,
    output wire [   `APRON_NUM_CLASSES-1:0] sticky_classes,
    output wire                             sticky_underrun,
    output wire [`APRON_NUM_CLASSES*32-1:0] class_counts,
    output wire [         `APRON_IRQ_W-1:0] irq_status,
    output wire                             irq
);

  localparam integer NUM_CLASSES = `APRON_NUM_CLASSES;
  localparam integer COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // ---------------------------------------------------------------- class vector
  // An underrun is reported in the overrun class with the UNDERRUN sub-code. The mask comes
  // before everything else: a masked class is not pulsed, captured, counted or sticky.
  wire [NUM_CLASSES-1:0] raised_class;

  assign raised_class[`APRON_CLASS_RAW] = raw_flag;
  assign raised_class[`APRON_CLASS_STALE_REG] = stale_reg_flag;
  assign raised_class[`APRON_CLASS_STALE_MEM] = stale_mem_flag;
  assign raised_class[`APRON_CLASS_REDIRECT] = redirect_miss_flag;
  assign raised_class[`APRON_CLASS_PCSEQ] = pcseq_flag;
  assign raised_class[`APRON_CLASS_ORPHAN] = orphan_flag;
  assign raised_class[`APRON_CLASS_OVERRUN] = overrun_flag || underrun_flag;
  assign raised_class[`APRON_CLASS_LOST_WB] = lost_wb_flag;

  assign cycle_class = raised_class & mode_class_en & {NUM_CLASSES{check_active}};
  assign cycle_underrun = check_active && mode_class_en[`APRON_CLASS_OVERRUN] && underrun_flag;

  // Offender: the pc and instr of the lowest-numbered class raised in this cycle. The ev pair
  // is the completing instruction, or the expected PC and instr 0 without a stored entry.
  always @* begin
    cycle_pc    = {XLEN{1'b0}};
    cycle_instr = 32'd0;
    if (cycle_class[`APRON_CLASS_RAW]) begin
      cycle_pc    = issue_pc;
      cycle_instr = issue_instr;
    end else if (cycle_class[`APRON_CLASS_STALE_REG]) begin
      cycle_pc    = ev_pc;
      cycle_instr = ev_instr;
    end else if (cycle_class[`APRON_CLASS_STALE_MEM]) begin
      cycle_pc    = old_pc;
      cycle_instr = old_instr;
    end else if (cycle_class[`APRON_CLASS_REDIRECT]) begin
      cycle_pc    = miss_pc;
      cycle_instr = miss_instr;
    end else if (cycle_class[`APRON_CLASS_PCSEQ]) begin
      cycle_pc    = ev_pc;
      cycle_instr = ev_instr;
    end else if (cycle_class[`APRON_CLASS_ORPHAN]) begin
      cycle_pc    = ev_pc;
      cycle_instr = ev_instr;
    end else if (cycle_class[`APRON_CLASS_OVERRUN]) begin
      // A duplicated completion has no instruction of its own: ev is the expected PC and 0.
      cycle_pc    = underrun_flag ? ev_pc : issue_pc;
      cycle_instr = underrun_flag ? ev_instr : issue_instr;
    end else if (cycle_class[`APRON_CLASS_LOST_WB]) begin
      cycle_pc    = ev_pc;
      cycle_instr = ev_instr;
    end
  end

  // ---------------------------------------------------------------- state
  reg  [   NUM_CLASSES-1:0] pulse_reg;
  wire [   NUM_CLASSES-1:0] pulse_next;
  reg                       trigger_reg;
  wire                      trigger_next;
  reg                       cap_valid_reg;
  reg                       cap_valid_next;
  reg  [              63:0] cap_cycle_reg;
  reg  [              63:0] cap_cycle_next;
  reg  [          XLEN-1:0] cap_pc_reg;
  reg  [          XLEN-1:0] cap_pc_next;
  reg  [              31:0] cap_instr_reg;
  reg  [              31:0] cap_instr_next;
  reg  [   NUM_CLASSES-1:0] cap_class_reg;
  reg  [   NUM_CLASSES-1:0] cap_class_next;
  reg                       cap_underrun_reg;
  reg                       cap_underrun_next;
  reg  [   NUM_CLASSES-1:0] sticky_reg;
  reg  [   NUM_CLASSES-1:0] sticky_next;
  reg                       sticky_underrun_reg;
  reg                       sticky_underrun_next;
  reg  [NUM_CLASSES*32-1:0] count_reg;
  reg  [NUM_CLASSES*32-1:0] count_next;
  reg  [  `APRON_IRQ_W-1:0] irq_status_reg;
  reg  [  `APRON_IRQ_W-1:0] irq_status_next;
  reg                       irq_reg;
  reg                       irq_next;

  // ---------------------------------------------------------------- first capture
  // The capture is armed while CAPTURE_VALID is 0 at the start of the cycle; a clear in the
  // same cycle as a capture loses to it, as every event wins over its own clear.
  wire                      trigger_now;
  wire                      cross_trigger;

  assign trigger_now = (|cycle_class) && !cap_valid_reg;
  // A cross-trigger only starts the freeze and raises its own interrupt bit: it never touches
  // the capture, and never pulses the trigger output, so two monitors wired trigger to
  // trig_in cannot echo a trigger back and forth.
  assign cross_trigger = check_active && cap_trig_in && mode_trig_in_en;
  assign freeze_trigger = trigger_now || cross_trigger;
  assign trigger_next = trigger_now;
  assign pulse_next = cycle_class;

  always @* begin
    cap_valid_next    = cap_valid_reg;
    cap_cycle_next    = cap_cycle_reg;
    cap_pc_next       = cap_pc_reg;
    cap_instr_next    = cap_instr_reg;
    cap_class_next    = cap_class_reg;
    cap_underrun_next = cap_underrun_reg;
    if (trigger_now) begin
      cap_valid_next    = 1'b1;
      cap_cycle_next    = cycle_count;
      cap_pc_next       = cycle_pc;
      cap_instr_next    = cycle_instr;
      cap_class_next    = cycle_class;
      cap_underrun_next = cycle_underrun;
    end else if (ctrl_clear_capture) begin
      cap_valid_next    = 1'b0;
      cap_cycle_next    = 64'd0;
      cap_pc_next       = {XLEN{1'b0}};
      cap_instr_next    = 32'd0;
      cap_class_next    = {NUM_CLASSES{1'b0}};
      cap_underrun_next = 1'b0;
    end
  end

  // ---------------------------------------------------------------- sticky bits and counters
  always @* begin
    sticky_next          = (sticky_reg & ~sticky_clear) | cycle_class;
    sticky_underrun_next = (sticky_underrun_reg && !sticky_underrun_clear) || cycle_underrun;
  end

  // A violation in the same cycle as CLEAR_COUNTERS is counted after the clear (the event
  // wins), so its counter reads 1.
  integer i;
  always @* begin
    count_next = count_reg;
    for (i = 0; i < NUM_CLASSES; i = i + 1) begin
      if (ctrl_clear_counters) begin
        count_next[i*COUNT_W+:COUNT_W] = cycle_class[i] ? COUNT_ONE : {COUNT_W{1'b0}};
      end else if (cycle_class[i] && (count_reg[i*COUNT_W+:COUNT_W] != COUNT_MAX)) begin
        count_next[i*COUNT_W+:COUNT_W] = count_reg[i*COUNT_W+:COUNT_W] + COUNT_ONE;
      end
    end
  end

  // ---------------------------------------------------------------- interrupt
  wire [`APRON_IRQ_W-1:0] irq_event;

  assign irq_event[`APRON_IRQ_VIOLATION] = trigger_now;
  assign irq_event[`APRON_IRQ_OVERFLOW]  = drop_event;
  assign irq_event[`APRON_IRQ_FROZEN]    = frozen_event;
  assign irq_event[`APRON_IRQ_TRIG_IN]   = cross_trigger;

  always @* begin
    irq_status_next = (irq_status_reg & ~irq_clear) | irq_event;
    irq_next        = |(irq_status_reg & irq_enable);
  end

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_reg           <= {NUM_CLASSES{1'b0}};
      trigger_reg         <= 1'b0;
      cap_valid_reg       <= 1'b0;
      cap_cycle_reg       <= 64'd0;
      cap_pc_reg          <= {XLEN{1'b0}};
      cap_instr_reg       <= 32'd0;
      cap_class_reg       <= {NUM_CLASSES{1'b0}};
      cap_underrun_reg    <= 1'b0;
      sticky_reg          <= {NUM_CLASSES{1'b0}};
      sticky_underrun_reg <= 1'b0;
      count_reg           <= {(NUM_CLASSES * COUNT_W) {1'b0}};
      irq_status_reg      <= {`APRON_IRQ_W{1'b0}};
      irq_reg             <= 1'b0;
    end else begin
      pulse_reg           <= pulse_next;
      trigger_reg         <= trigger_next;
      cap_valid_reg       <= cap_valid_next;
      cap_cycle_reg       <= cap_cycle_next;
      cap_pc_reg          <= cap_pc_next;
      cap_instr_reg       <= cap_instr_next;
      cap_class_reg       <= cap_class_next;
      cap_underrun_reg    <= cap_underrun_next;
      sticky_reg          <= sticky_next;
      sticky_underrun_reg <= sticky_underrun_next;
      count_reg           <= count_next;
      irq_status_reg      <= irq_status_next;
      irq_reg             <= irq_next;
    end
  end

  assign violation_pulse = pulse_reg;
  assign trigger         = trigger_reg;
  assign cap_valid       = cap_valid_reg;
  assign cap_cycle       = cap_cycle_reg;
  assign cap_pc          = cap_pc_reg;
  assign cap_instr       = cap_instr_reg;
  assign cap_class       = cap_class_reg;
  assign cap_underrun    = cap_underrun_reg;
  assign sticky_classes  = sticky_reg;
  assign sticky_underrun = sticky_underrun_reg;
  assign class_counts    = count_reg;
  assign irq_status      = irq_status_reg;
  assign irq             = irq_reg;

endmodule
