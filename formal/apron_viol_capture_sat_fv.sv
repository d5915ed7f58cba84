// Formal harness of apron_viol_capture's per-class counters at saturation (doc/spec.rst,
// "Violation capture, interrupt and trigger"): from any state, each counter adds one for every
// cycle with an enabled violation of its class in an active cycle, holds at all ones and never
// wraps, and CTRL.CLEAR_COUNTERS clears it (a violation in the cycle of the clear reads 1).
`include "apron_defs.vh"

module apron_viol_capture_sat_fv #(
    parameter integer XLEN = 32
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          check_active,
    input wire                          raw_flag,
    input wire                          stale_reg_flag,
    input wire                          stale_mem_flag,
    input wire                          redirect_miss_flag,
    input wire                          pcseq_flag,
    input wire                          orphan_flag,
    input wire                          overrun_flag,
    input wire                          lost_wb_flag,
    input wire                          underrun_flag,
    input wire [              XLEN-1:0] issue_pc,
    input wire [                  31:0] issue_instr,
    input wire [              XLEN-1:0] ev_pc,
    input wire [                  31:0] ev_instr,
    input wire [              XLEN-1:0] old_pc,
    input wire [                  31:0] old_instr,
    input wire [              XLEN-1:0] miss_pc,
    input wire [                  31:0] miss_instr,
    input wire [                  63:0] cycle_count,
    input wire [`APRON_NUM_CLASSES-1:0] mode_class_en,
    input wire                          mode_trig_in_en,
    input wire                          cap_trig_in,
    input wire                          ctrl_clear_capture,
    input wire                          ctrl_clear_counters,
    input wire [`APRON_NUM_CLASSES-1:0] sticky_clear,
    input wire                          sticky_underrun_clear,
    input wire [      `APRON_IRQ_W-1:0] irq_enable,
    input wire [      `APRON_IRQ_W-1:0] irq_clear,
    input wire                          drop_event,
    input wire                          frozen_event
);

  localparam integer NUM_CLASSES = `APRON_NUM_CLASSES;
  localparam integer COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  wire [     `APRON_CLASS_W-1:0] violation_pulse;
  wire [        NUM_CLASSES-1:0] cycle_class;
  wire                           cycle_underrun;
  wire [               XLEN-1:0] cycle_pc;
  wire [                   31:0] cycle_instr;
  wire                           freeze_trigger;
  wire                           trigger;
  wire                           cap_valid;
  wire [                   63:0] cap_cycle;
  wire [               XLEN-1:0] cap_pc;
  wire [                   31:0] cap_instr;
  wire [        NUM_CLASSES-1:0] cap_class;
  wire                           cap_underrun;
  wire [        NUM_CLASSES-1:0] sticky_classes;
  wire                           sticky_underrun;
  wire [NUM_CLASSES*COUNT_W-1:0] class_counts;
  wire [       `APRON_IRQ_W-1:0] irq_status;
  wire                           irq;

  apron_viol_capture #(
      .XLEN(XLEN)
  ) u_viol_capture (
      .clk                  (clk),
      .rst_n                (rst_n),
      .check_active         (check_active),
      .raw_flag             (raw_flag),
      .stale_reg_flag       (stale_reg_flag),
      .stale_mem_flag       (stale_mem_flag),
      .redirect_miss_flag   (redirect_miss_flag),
      .pcseq_flag           (pcseq_flag),
      .orphan_flag          (orphan_flag),
      .overrun_flag         (overrun_flag),
      .lost_wb_flag         (lost_wb_flag),
      .underrun_flag        (underrun_flag),
      .issue_pc             (issue_pc),
      .issue_instr          (issue_instr),
      .ev_pc                (ev_pc),
      .ev_instr             (ev_instr),
      .old_pc               (old_pc),
      .old_instr            (old_instr),
      .miss_pc              (miss_pc),
      .miss_instr           (miss_instr),
      .cycle_count          (cycle_count),
      .mode_class_en        (mode_class_en),
      .mode_trig_in_en      (mode_trig_in_en),
      .cap_trig_in          (cap_trig_in),
      .ctrl_clear_capture   (ctrl_clear_capture),
      .ctrl_clear_counters  (ctrl_clear_counters),
      .sticky_clear         (sticky_clear),
      .sticky_underrun_clear(sticky_underrun_clear),
      .irq_enable           (irq_enable),
      .irq_clear            (irq_clear),
      .drop_event           (drop_event),
      .frozen_event         (frozen_event),
      .violation_pulse      (violation_pulse),
      .cycle_class          (cycle_class),
      .cycle_underrun       (cycle_underrun),
      .cycle_pc             (cycle_pc),
      .cycle_instr          (cycle_instr),
      .freeze_trigger       (freeze_trigger),
      .trigger              (trigger),
      .cap_valid            (cap_valid),
      .cap_cycle            (cap_cycle),
      .cap_pc               (cap_pc),
      .cap_instr            (cap_instr),
      .cap_class            (cap_class),
      .cap_underrun         (cap_underrun),
      .sticky_classes       (sticky_classes),
      .sticky_underrun      (sticky_underrun),
      .class_counts         (class_counts),
      .irq_status           (irq_status),
      .irq                  (irq)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset included, and nothing is assumed about the first cycle: the
  // run starts in any state, so every counter starts anywhere, all ones included, and the
  // proof reaches saturation without counting up to it.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  // The violations of this cycle, from the class flags as the specification defines them: an
  // underrun is counted in the overrun class, once with an overrun in the same cycle.
  wire [NUM_CLASSES-1:0] f_raised;
  assign f_raised[`APRON_CLASS_RAW]       = raw_flag;
  assign f_raised[`APRON_CLASS_STALE_REG] = stale_reg_flag;
  assign f_raised[`APRON_CLASS_STALE_MEM] = stale_mem_flag;
  assign f_raised[`APRON_CLASS_REDIRECT]  = redirect_miss_flag;
  assign f_raised[`APRON_CLASS_PCSEQ]     = pcseq_flag;
  assign f_raised[`APRON_CLASS_ORPHAN]    = orphan_flag;
  assign f_raised[`APRON_CLASS_OVERRUN]   = overrun_flag || underrun_flag;
  assign f_raised[`APRON_CLASS_LOST_WB]   = lost_wb_flag;
  wire [NUM_CLASSES-1:0] f_counted = f_raised & mode_class_en & {NUM_CLASSES{check_active}};

  // The previous cycle: out of reset, clear and the counted violations.
  reg                    f_prev_run;
  reg                    f_prev_clear;
  reg  [NUM_CLASSES-1:0] f_prev_counted;
  always @(posedge clk) begin
    f_prev_run     <= rst_n;
    f_prev_clear   <= ctrl_clear_counters;
    f_prev_counted <= f_counted;
  end

  // ------------------------------------------------------------------ properties
  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_class
      wire [COUNT_W-1:0] f_count = class_counts[class_index*COUNT_W+:COUNT_W];
      reg [COUNT_W-1:0] f_prev_count;
      wire f_event = f_prev_counted[class_index];
      // The value the specification gives after the previous cycle.
      wire [COUNT_W-1:0] f_expect = !f_prev_run ? {COUNT_W{1'b0}} :
          f_prev_clear ? (f_event ? COUNT_ONE : {COUNT_W{1'b0}}) :
          !f_event ? f_prev_count : (f_prev_count == COUNT_MAX) ? COUNT_MAX :
          f_prev_count + COUNT_ONE;

      always @(posedge clk) f_prev_count <= f_count;

      always @(*) begin
        if (f_past_valid) begin
          a_count_exact : assert (f_count == f_expect);
          // Stated on its own: out of reset and without a clear, all ones stays all ones.
          a_count_never_wraps :
          assert (!(f_prev_run && !f_prev_clear && f_prev_count == COUNT_MAX) ||
                  f_count == COUNT_MAX);
        end
      end

      always @(posedge clk) begin
        if (f_past_valid) begin
          c_count_reaches_max :
          cover (f_prev_count == COUNT_MAX - COUNT_ONE && f_count == COUNT_MAX);
          c_count_held_at_max :
          cover (f_prev_run && !f_prev_clear && f_event && f_prev_count == COUNT_MAX);
          c_clear_at_max_with_event :
          cover (f_prev_run && f_prev_clear && f_event && f_prev_count == COUNT_MAX);
        end
      end
    end
  endgenerate

endmodule
