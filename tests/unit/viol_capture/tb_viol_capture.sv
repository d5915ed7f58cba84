// Unit test of apron_viol_capture: class mask, registered pulse, offender priority, first
// capture, trigger, cross-trigger, sticky bits, counters, irq and the clear strobes, directed
// and seeded random, against a reference written from doc/spec.rst ("Violation capture,
// interrupt and trigger"). Counter saturation at 2^32 - 1 is not reached here.
`timescale 1ns / 1ps
`include "apron_defs.vh"

module tb_viol_capture #(
    parameter integer XLEN = 32
);
  localparam integer WatchdogCycles = 400000;
  localparam integer RandomCycles = 30000;
  // Eight classes, LOST_WB in bit 7; four interrupt bits, TRIG_IN in bit 3.
  localparam integer NumClasses = 8;
  localparam integer IrqW = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------ DUT
  logic check_active;
  logic raw_flag;
  logic stale_reg_flag;
  logic stale_mem_flag;
  logic redirect_miss_flag;
  logic pcseq_flag;
  logic orphan_flag;
  logic overrun_flag;
  logic lost_wb_flag;
  logic underrun_flag;
  logic [XLEN-1:0] issue_pc;
  logic [31:0] issue_instr;
  logic [XLEN-1:0] ev_pc;
  logic [31:0] ev_instr;
  logic [XLEN-1:0] old_pc;
  logic [31:0] old_instr;
  logic [XLEN-1:0] miss_pc;
  logic [31:0] miss_instr;
  wire [63:0] cycle_count;
  logic [NumClasses-1:0] mode_class_en;
  logic mode_trig_in_en;
  logic cap_trig_in;
  logic ctrl_clear_capture;
  logic ctrl_clear_counters;
  logic [NumClasses-1:0] sticky_clear;
  logic sticky_underrun_clear;
  logic [IrqW-1:0] irq_enable;
  logic [IrqW-1:0] irq_clear;
  logic drop_event;
  logic frozen_event;
  wire [NumClasses-1:0] violation_pulse;
  wire [NumClasses-1:0] cycle_class;
  wire cycle_underrun;
  wire [XLEN-1:0] cycle_pc;
  wire [31:0] cycle_instr;
  wire freeze_trigger;
  wire trigger;
  wire cap_valid;
  wire [63:0] cap_cycle;
  wire [XLEN-1:0] cap_pc;
  wire [31:0] cap_instr;
  wire [NumClasses-1:0] cap_class;
  wire cap_underrun;
  wire [NumClasses-1:0] sticky_classes;
  wire sticky_underrun;
  wire [NumClasses*32-1:0] class_counts;
  wire [IrqW-1:0] irq_status;
  wire irq;

  apron_viol_capture #(
      .XLEN(XLEN)
  ) dut (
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

  // ------------------------------------------------------------------ seeded generator
  logic [63:0] rng_state = 64'hB5AD_4ECE_DA1C_E2A9;

  function automatic logic [31:0] rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic logic [XLEN-1:0] rnd_xlen();
    logic [63:0] wide;
    wide = {rnd32(), rnd32()};
    return wide[XLEN-1:0];
  endfunction

  function automatic bit chance(input integer percent);
    return (rnd32() % 100) < percent;
  endfunction

  // ------------------------------------------------------------------ reference model
  logic [NumClasses-1:0] ref_pulse;
  logic ref_trigger;
  logic ref_cap_valid;
  logic ref_cap_known;  // capture contents are defined (after reset or a capture)
  logic [63:0] ref_cap_cycle;
  logic [XLEN-1:0] ref_cap_pc;
  logic [31:0] ref_cap_instr;
  logic [NumClasses-1:0] ref_cap_class;
  logic ref_cap_underrun;
  logic [NumClasses-1:0] ref_sticky;
  logic ref_sticky_underrun;
  logic [31:0] ref_count[NumClasses];
  logic [IrqW-1:0] ref_irq_status;
  logic ref_irq;
  integer cycle_index = 0;
  integer trigger_count = 0;
  integer cross_count = 0;
  integer cross_with_violation = 0;
  integer class_seen[NumClasses];

  // Combinational expectations of the current cycle.
  logic [NumClasses-1:0] want_class;
  logic want_underrun;
  logic want_trigger_now;
  logic want_cross;
  logic want_freeze_trigger;
  logic [XLEN-1:0] want_pc;
  logic [31:0] want_instr;

  task automatic ref_reset();
    ref_pulse = '0;
    ref_trigger = 1'b0;
    ref_cap_valid = 1'b0;
    ref_cap_known = 1'b1;
    ref_cap_cycle = '0;
    ref_cap_pc = '0;
    ref_cap_instr = '0;
    ref_cap_class = '0;
    ref_cap_underrun = 1'b0;
    ref_sticky = '0;
    ref_sticky_underrun = 1'b0;
    for (int i = 0; i < NumClasses; i++) ref_count[i] = '0;
    ref_irq_status = '0;
    ref_irq = 1'b0;
  endtask

  initial begin
    ref_reset();
    for (int i = 0; i < NumClasses; i++) class_seen[i] = 0;
  end

  // The offender of the lowest-numbered enabled class (table "Violation classes").
  task automatic ref_combinational();
    logic [NumClasses-1:0] raised;
    raised = {
      lost_wb_flag,
      overrun_flag || underrun_flag,
      orphan_flag,
      pcseq_flag,
      redirect_miss_flag,
      stale_mem_flag,
      stale_reg_flag,
      raw_flag
    };
    want_class = check_active ? (raised & mode_class_en) : '0;
    want_underrun = check_active && underrun_flag && mode_class_en[`APRON_CLASS_OVERRUN];
    want_trigger_now = (want_class != '0) && !ref_cap_valid;
    // A cross-trigger: an active cycle with trig_in and TRIG_IN_EN; it is a freeze trigger
    // and sets IRQ TRIG_IN, nothing else.
    want_cross = check_active && cap_trig_in && mode_trig_in_en;
    want_freeze_trigger = want_trigger_now || want_cross;
    want_pc = '0;
    want_instr = '0;
    if (want_class[`APRON_CLASS_RAW]) begin
      want_pc = issue_pc;
      want_instr = issue_instr;
    end else if (want_class[`APRON_CLASS_STALE_REG]) begin
      want_pc = ev_pc;
      want_instr = ev_instr;
    end else if (want_class[`APRON_CLASS_STALE_MEM]) begin
      want_pc = old_pc;
      want_instr = old_instr;
    end else if (want_class[`APRON_CLASS_REDIRECT]) begin
      want_pc = miss_pc;
      want_instr = miss_instr;
    end else if (want_class[`APRON_CLASS_PCSEQ] || want_class[`APRON_CLASS_ORPHAN]) begin
      want_pc = ev_pc;
      want_instr = ev_instr;
    end else if (want_class[`APRON_CLASS_OVERRUN]) begin
      want_pc = overrun_flag ? issue_pc : ev_pc;
      want_instr = overrun_flag ? issue_instr : ev_instr;
    end else if (want_class[7]) begin
      want_pc = ev_pc;
      want_instr = ev_instr;
    end
  endtask

  task automatic fail(input string signal_name, input logic [63:0] want, input logic [63:0] got);
    $fatal(1, "cycle %0d: %s expected %h got %h", cycle_index, signal_name, want, got);
  endtask

  always @(posedge clk) begin
    logic [NumClasses-1:0] next_sticky;
    cycle_index <= cycle_index + 1;
    if (cycle_index > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
    if (!rst_n) begin
      ref_reset();
    end else begin
      ref_combinational();
      // Combinational outputs of this cycle.
      if (cycle_class !== want_class) fail("cycle_class", 64'(want_class), 64'(cycle_class));
      if (cycle_underrun !== want_underrun)
        fail("cycle_underrun", 64'(want_underrun), 64'(cycle_underrun));
      if (freeze_trigger !== want_freeze_trigger)
        fail("freeze_trigger", 64'(want_freeze_trigger), 64'(freeze_trigger));
      if (want_class != '0) begin
        if (cycle_pc !== want_pc) fail("cycle_pc", 64'(want_pc), 64'(cycle_pc));
        if (cycle_instr !== want_instr) fail("cycle_instr", 64'(want_instr), 64'(cycle_instr));
      end
      // Registers, as left by the previous cycle.
      if (violation_pulse !== ref_pulse)
        fail("violation_pulse", 64'(ref_pulse), 64'(violation_pulse));
      if (trigger !== ref_trigger) fail("trigger", 64'(ref_trigger), 64'(trigger));
      if (cap_valid !== ref_cap_valid) fail("cap_valid", 64'(ref_cap_valid), 64'(cap_valid));
      if (ref_cap_known) begin
        if (cap_cycle !== ref_cap_cycle) fail("cap_cycle", ref_cap_cycle, cap_cycle);
        if (cap_pc !== ref_cap_pc) fail("cap_pc", 64'(ref_cap_pc), 64'(cap_pc));
        if (cap_instr !== ref_cap_instr) fail("cap_instr", 64'(ref_cap_instr), 64'(cap_instr));
        if (cap_class !== ref_cap_class) fail("cap_class", 64'(ref_cap_class), 64'(cap_class));
        if (cap_underrun !== ref_cap_underrun)
          fail("cap_underrun", 64'(ref_cap_underrun), 64'(cap_underrun));
      end
      if (sticky_classes !== ref_sticky)
        fail("sticky_classes", 64'(ref_sticky), 64'(sticky_classes));
      if (sticky_underrun !== ref_sticky_underrun)
        fail("sticky_underrun", 64'(ref_sticky_underrun), 64'(sticky_underrun));
      for (int i = 0; i < NumClasses; i++)
      if (class_counts[i*32+:32] !== ref_count[i])
        fail($sformatf("class_counts[%0d]", i), 64'(ref_count[i]), 64'(class_counts[i*32+:32]));
      if (irq_status !== ref_irq_status) fail("irq_status", 64'(ref_irq_status), 64'(irq_status));
      if (irq !== ref_irq) fail("irq", 64'(ref_irq), 64'(irq));

      // State update at the end of the cycle; an event wins over its clear.
      ref_pulse   = want_class;
      ref_trigger = want_trigger_now;
      if (want_trigger_now) begin
        ref_cap_valid = 1'b1;
        ref_cap_known = 1'b1;
        ref_cap_cycle = cycle_count;
        ref_cap_pc = want_pc;
        ref_cap_instr = want_instr;
        ref_cap_class = want_class;
        ref_cap_underrun = want_underrun;
        trigger_count++;
      end else if (ctrl_clear_capture) begin
        ref_cap_valid = 1'b0;
        ref_cap_known = 1'b0;
      end
      next_sticky = (ref_sticky & ~sticky_clear) | want_class;
      ref_sticky = next_sticky;
      ref_sticky_underrun = (ref_sticky_underrun && !sticky_underrun_clear) || want_underrun;
      for (int i = 0; i < NumClasses; i++) begin
        if (ctrl_clear_counters) ref_count[i] = 32'(want_class[i]);
        else if (want_class[i] && ref_count[i] != 32'hFFFF_FFFF) ref_count[i] = ref_count[i] + 1;
        if (want_class[i]) class_seen[i]++;
      end
      ref_irq = |(ref_irq_status & irq_enable);
      ref_irq_status = (ref_irq_status & ~irq_clear) |
          {want_cross, frozen_event, drop_event, want_trigger_now};
      if (want_cross) cross_count++;
      if (want_cross && want_trigger_now) cross_with_violation++;
    end
  end

  // The cycle counter input: a base chosen by the test plus the cycles run.
  logic [63:0] cycle_base = 64'h0000_0001_2345_6789;
  assign cycle_count = cycle_base + 64'(cycle_index);

  // ------------------------------------------------------------------ stimulus tasks
  task automatic set_idle();
    check_active = 1'b1;
    {raw_flag, stale_reg_flag, stale_mem_flag, redirect_miss_flag} = 4'b0000;
    {pcseq_flag, orphan_flag, overrun_flag, lost_wb_flag, underrun_flag} = 5'b00000;
    issue_pc = rnd_xlen();
    issue_instr = rnd32();
    ev_pc = rnd_xlen();
    ev_instr = rnd32();
    old_pc = rnd_xlen();
    old_instr = rnd32();
    miss_pc = rnd_xlen();
    miss_instr = rnd32();
    cap_trig_in = 1'b0;
    ctrl_clear_capture = 1'b0;
    ctrl_clear_counters = 1'b0;
    sticky_clear = '0;
    sticky_underrun_clear = 1'b0;
    irq_clear = '0;
    drop_event = 1'b0;
    frozen_event = 1'b0;
  endtask

  // Raises class flags (bit 6 = overrun, bit 7 = lost writeback), with underrun on request.
  task automatic set_flags(input logic [NumClasses-1:0] flags, input logic underrun);
    raw_flag = flags[`APRON_CLASS_RAW];
    stale_reg_flag = flags[`APRON_CLASS_STALE_REG];
    stale_mem_flag = flags[`APRON_CLASS_STALE_MEM];
    redirect_miss_flag = flags[`APRON_CLASS_REDIRECT];
    pcseq_flag = flags[`APRON_CLASS_PCSEQ];
    orphan_flag = flags[`APRON_CLASS_ORPHAN];
    overrun_flag = flags[`APRON_CLASS_OVERRUN];
    lost_wb_flag = flags[7];
    underrun_flag = underrun;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    set_idle();
  endtask

  task automatic expect_now(input string what, input logic [NumClasses-1:0] classes,
                            input logic want_tn, input logic [XLEN-1:0] pc,
                            input logic [31:0] instr);
    #1;
    if (cycle_class !== classes || freeze_trigger !== want_tn)
      $fatal(
          1,
          "cycle %0d (%s): cycle_class/freeze_trigger expected %b/%0b got %b/%0b",
          cycle_index,
          what,
          classes,
          want_tn,
          cycle_class,
          freeze_trigger
      );
    if (classes != '0 && (cycle_pc !== pc || cycle_instr !== instr))
      $fatal(
          1,
          "cycle %0d (%s): offender expected %h/%h got %h/%h",
          cycle_index,
          what,
          pc,
          instr,
          cycle_pc,
          cycle_instr
      );
  endtask

  task automatic expect_regs(input string what, input logic [NumClasses-1:0] pulse,
                             input logic want_trigger, input logic want_cap_valid,
                             input logic [NumClasses-1:0] want_sticky);
    #1;
    if (violation_pulse !== pulse || trigger !== want_trigger || cap_valid !== want_cap_valid ||
        sticky_classes !== want_sticky)
      $fatal(
          1,
          "cycle %0d (%s): pulse/trigger/cap_valid/sticky expected %b/%0b/%0b/%b got %b/%0b/%0b/%b",
          cycle_index,
          what,
          pulse,
          want_trigger,
          want_cap_valid,
          want_sticky,
          violation_pulse,
          trigger,
          cap_valid,
          sticky_classes
      );
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (2) next_cycle();
    rst_n = 1'b1;
  endtask

  task automatic clear_all();
    ctrl_clear_capture = 1'b1;
    ctrl_clear_counters = 1'b1;
    sticky_clear = '1;
    sticky_underrun_clear = 1'b1;
    irq_clear = '1;
    next_cycle();
  endtask

  // ------------------------------------------------------------------ directed
  task automatic test_reset_values();
    #1;
    if (violation_pulse !== '0 || trigger !== 1'b0 || cap_valid !== 1'b0 || cap_cycle !== '0 ||
        cap_pc !== '0 || cap_instr !== '0 || cap_class !== '0 || cap_underrun !== 1'b0 ||
        sticky_classes !== '0 || sticky_underrun !== 1'b0 || class_counts !== '0 ||
        irq_status !== '0 || irq !== 1'b0)
      $fatal(1, "cycle %0d: outputs after reset are not all zero", cycle_index);
  endtask

  task automatic test_pulse_and_capture();
    logic [XLEN-1:0] pc;
    logic [31:0] instr;
    logic [63:0] event_cycle;
    mode_class_en = '1;
    irq_enable = '0;
    // RAW in cycle c: combinational class now, registered pulse and trigger in c + 1 only.
    set_flags(8'b00000001, 1'b0);
    pc = issue_pc;
    instr = issue_instr;
    event_cycle = cycle_count;
    expect_now("RAW raised", 8'b00000001, 1'b1, pc, instr);
    next_cycle();
    expect_regs("pulse one cycle later", 8'b00000001, 1'b1, 1'b1, 8'b00000001);
    #1;
    if (cap_cycle !== event_cycle || cap_pc !== pc || cap_instr !== instr || cap_class !== 8'd1)
      $fatal(
          1,
          "cycle %0d: capture expected %h/%h/%h/1 got %h/%h/%h/%b",
          cycle_index,
          event_cycle,
          pc,
          instr,
          cap_cycle,
          cap_pc,
          cap_instr,
          cap_class
      );
    if (irq_status !== 4'b0001) $fatal(1, "cycle %0d: IRQ VIOLATION not set", cycle_index);
    next_cycle();
    expect_regs("pulse gone", 8'b0, 1'b0, 1'b1, 8'b00000001);
    // A second violation: counted and sticky, no new capture, no trigger.
    set_flags(8'b00001000, 1'b0);
    expect_now("second violation", 8'b00001000, 1'b0, miss_pc, miss_instr);
    next_cycle();
    expect_regs("second pulse", 8'b00001000, 1'b0, 1'b1, 8'b00001001);
    #1;
    if (cap_pc !== pc || cap_class !== 8'd1) $fatal(1, "cycle %0d: capture not held", cycle_index);
    // Clear capture, then the next violation is captured and triggers.
    ctrl_clear_capture = 1'b1;
    next_cycle();
    expect_regs("capture cleared", 8'b0, 1'b0, 1'b0, 8'b00001001);
    set_flags(8'b00100000, 1'b0);
    expect_now("orphan", 8'b00100000, 1'b1, ev_pc, ev_instr);
    next_cycle();
    expect_regs("second capture", 8'b00100000, 1'b1, 1'b1, 8'b00101001);
    // Clear capture in the same cycle as a violation while nothing is captured: the event
    // wins and is captured.
    ctrl_clear_capture = 1'b1;
    next_cycle();
    set_flags(8'b00000100, 1'b0);
    ctrl_clear_capture = 1'b1;
    expect_now("violation with clear", 8'b00000100, 1'b1, old_pc, old_instr);
    next_cycle();
    expect_regs("event wins over clear capture", 8'b00000100, 1'b1, 1'b1, 8'b00101101);
  endtask

  task automatic test_mask();
    do_reset();
    for (int cls = 0; cls < NumClasses; cls++) begin
      // Masked: nothing at all.
      mode_class_en = ~(8'd1 << cls);
      set_flags(8'd1 << cls, 1'b0);
      expect_now("masked class", 8'd0, 1'b0, '0, '0);
      next_cycle();
      expect_regs("masked class leaves nothing", 8'd0, 1'b0, 1'b0, 8'd0);
      #1;
      if (class_counts[cls*32+:32] !== 32'd0 || irq_status !== 4'b0000)
        $fatal(1, "cycle %0d: masked class %0d counted or raised irq", cycle_index, cls);
    end
    // Masked underrun: no class 6, no UNDERRUN sub-code.
    mode_class_en = 8'b10111111;
    set_flags(8'd0, 1'b1);
    expect_now("masked underrun", 8'd0, 1'b0, '0, '0);
    #1;
    if (cycle_underrun !== 1'b0) $fatal(1, "cycle %0d: masked underrun reported", cycle_index);
    next_cycle();
    #1;
    if (sticky_underrun !== 1'b0) $fatal(1, "cycle %0d: masked underrun sticky", cycle_index);
    // Inactive cycle: flags ignored whatever the mask.
    mode_class_en = '1;
    check_active  = 1'b0;
    set_flags('1, 1'b0);
    expect_now("inactive", 8'd0, 1'b0, '0, '0);
    next_cycle();
    expect_regs("inactive leaves nothing", 8'd0, 1'b0, 1'b0, 8'd0);
  endtask

  task automatic test_priority();
    logic [XLEN-1:0] pc;
    logic [31:0] instr;
    mode_class_en = '1;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int higher = cls; higher < NumClasses; higher++) begin
        do_reset();
        set_flags((8'd1 << cls) | (8'd1 << higher), 1'b0);
        case (cls)
          `APRON_CLASS_RAW, `APRON_CLASS_OVERRUN: begin
            pc = issue_pc;
            instr = issue_instr;
          end
          `APRON_CLASS_STALE_REG, `APRON_CLASS_PCSEQ: begin
            pc = ev_pc;
            instr = ev_instr;
          end
          `APRON_CLASS_STALE_MEM: begin
            pc = old_pc;
            instr = old_instr;
          end
          `APRON_CLASS_REDIRECT: begin
            pc = miss_pc;
            instr = miss_instr;
          end
          default: begin  // ORPHAN and LOST_WB
            pc = ev_pc;
            instr = ev_instr;
          end
        endcase
        expect_now($sformatf("classes %0d and %0d", cls, higher), (8'd1 << cls) | (8'd1 << higher),
                   1'b1, pc, instr);
        next_cycle();
        #1;
        if (cap_pc !== pc || cap_instr !== instr || cap_class !== ((8'd1 << cls) | (8'd1 << higher)))
          $fatal(1, "cycle %0d: capture of classes %0d and %0d wrong", cycle_index, cls, higher);
      end
    end
    // Underrun: overrun class with the sub-code and the ev pair (the expected PC and instr 0,
    // as the retire unit reports a cycle without a completion).
    do_reset();
    set_flags(8'd0, 1'b1);
    ev_instr = 32'd0;
    expect_now("underrun", 8'b01000000, 1'b1, ev_pc, 32'd0);
    #1;
    if (cycle_underrun !== 1'b1) $fatal(1, "cycle %0d: cycle_underrun not set", cycle_index);
    next_cycle();
    #1;
    if (cap_underrun !== 1'b1 || sticky_underrun !== 1'b1 || cap_instr !== 32'd0)
      $fatal(1, "cycle %0d: underrun capture/sticky wrong", cycle_index);
    // Underrun with a lower class: that class names the offender, sub-code still reported.
    do_reset();
    set_flags(8'b00010000, 1'b1);
    expect_now("pcseq and underrun", 8'b01010000, 1'b1, ev_pc, ev_instr);
    // LOST_WB alone names the completing entry; with OVERRUN the issuing instruction wins.
    do_reset();
    set_flags(8'b10000000, 1'b0);
    expect_now("lost writeback", 8'b10000000, 1'b1, ev_pc, ev_instr);
    next_cycle();
    #1;
    if (cap_class !== 8'h80 || cap_underrun !== 1'b0)
      $fatal(1, "cycle %0d: LOST_WB capture class %b", cycle_index, cap_class);
    do_reset();
    set_flags(8'b11000000, 1'b0);
    expect_now("overrun and lost writeback", 8'b11000000, 1'b1, issue_pc, issue_instr);
  endtask

  task automatic test_sticky_counters();
    do_reset();
    mode_class_en = '1;
    // Three RAW, two ORPHAN.
    repeat (3) begin
      set_flags(8'b00000001, 1'b0);
      next_cycle();
    end
    repeat (2) begin
      set_flags(8'b00100000, 1'b0);
      next_cycle();
    end
    #1;
    if (class_counts[0+:32] !== 32'd3 || class_counts[5*32+:32] !== 32'd2)
      $fatal(
          1,
          "cycle %0d: counts expected 3/2 got %0d/%0d",
          cycle_index,
          class_counts[0+:32],
          class_counts[5*32+:32]
      );
    // Sticky clear of RAW while ORPHAN is raised again: ORPHAN stays, RAW clears.
    sticky_clear = 8'b00100001;
    set_flags(8'b00100000, 1'b0);
    next_cycle();
    expect_regs("sticky clear, event wins", 8'b00100000, 1'b0, 1'b1, 8'b00100000);
    // Clear counters in the same cycle as a RAW: the event wins, RAW counts 1.
    ctrl_clear_counters = 1'b1;
    set_flags(8'b00000001, 1'b0);
    next_cycle();
    #1;
    if (class_counts[0+:32] !== 32'd1 || class_counts[5*32+:32] !== 32'd0)
      $fatal(
          1,
          "cycle %0d: counts after clear with event expected 1/0 got %0d/%0d",
          cycle_index,
          class_counts[0+:32],
          class_counts[5*32+:32]
      );
    ctrl_clear_counters = 1'b1;
    next_cycle();
    #1;
    if (class_counts !== '0) $fatal(1, "cycle %0d: counters not cleared", cycle_index);
    // Sticky underrun clear with an underrun in the same cycle: stays set.
    set_flags(8'd0, 1'b1);
    next_cycle();
    sticky_underrun_clear = 1'b1;
    set_flags(8'd0, 1'b1);
    next_cycle();
    #1;
    if (sticky_underrun !== 1'b1)
      $fatal(1, "cycle %0d: sticky underrun lost to its clear", cycle_index);
    sticky_underrun_clear = 1'b1;
    next_cycle();
    #1;
    if (sticky_underrun !== 1'b0) $fatal(1, "cycle %0d: sticky underrun not cleared", cycle_index);
  endtask

  // irq is a register loaded from IRQ_STATUS and IRQ_ENABLE as they stand in a cycle, so it
  // follows a status bit one cycle later, in rising and in falling.
  task automatic expect_irq(input string what, input logic [IrqW-1:0] want_status,
                            input logic want_irq);
    #1;
    if (irq_status !== want_status || irq !== want_irq)
      $fatal(
          1,
          "cycle %0d (%s): irq_status/irq expected %b/%0b got %b/%0b",
          cycle_index,
          what,
          want_status,
          want_irq,
          irq_status,
          irq
      );
  endtask

  task automatic test_irq();
    do_reset();
    mode_class_en = '1;
    irq_enable = 4'b0000;
    drop_event = 1'b1;
    next_cycle();
    expect_irq("drop, not enabled", 4'b0010, 1'b0);
    irq_enable = 4'b0010;
    next_cycle();
    expect_irq("OVERFLOW enabled", 4'b0010, 1'b1);
    // Clear with a new drop in the same cycle: stays set.
    irq_clear  = 4'b0010;
    drop_event = 1'b1;
    next_cycle();
    expect_irq("OVERFLOW clear with a drop", 4'b0010, 1'b1);
    irq_clear = 4'b0010;
    next_cycle();
    expect_irq("OVERFLOW cleared", 4'b0000, 1'b1);
    next_cycle();
    expect_irq("irq follows the clear", 4'b0000, 1'b0);
    // Frozen, enabled.
    irq_enable   = 4'b0101;
    frozen_event = 1'b1;
    next_cycle();
    expect_irq("FROZEN set", 4'b0100, 1'b0);
    next_cycle();
    expect_irq("FROZEN irq", 4'b0100, 1'b1);
    // Clear FROZEN in the trigger cycle of a violation.
    irq_clear = 4'b0100;
    set_flags(8'b00000010, 1'b0);
    next_cycle();
    expect_irq("VIOLATION set, FROZEN cleared", 4'b0001, 1'b1);
    #1;
    if (trigger !== 1'b1) $fatal(1, "cycle %0d: trigger missing", cycle_index);
    irq_enable = 4'b0110;
    next_cycle();
    expect_irq("VIOLATION enable off", 4'b0001, 1'b0);
    clear_all();
  endtask

  // Cross-trigger: a freeze trigger and IRQ TRIG_IN in an active cycle with TRIG_IN_EN, and
  // nothing else: no capture, no trigger pulse, no class; ignored when inactive or disabled.
  task automatic expect_capture_untouched(input string what);
    #1;
    if (cap_valid !== 1'b0 || trigger !== 1'b0 || cap_cycle !== '0 || cap_pc !== '0 ||
        cap_instr !== '0 || cap_class !== '0 || violation_pulse !== '0 || class_counts !== '0)
      $fatal(
          1, "cycle %0d (%s): a cross-trigger touched the capture or the pulses", cycle_index, what
      );
  endtask

  task automatic test_cross_trigger();
    do_reset();
    mode_class_en = '1;
    irq_enable = 4'b1000;
    // TRIG_IN_EN 0: ignored completely.
    mode_trig_in_en = 1'b0;
    cap_trig_in = 1'b1;
    expect_now("trig_in with TRIG_IN_EN 0", 8'd0, 1'b0, '0, '0);
    next_cycle();
    expect_irq("trig_in with TRIG_IN_EN 0", 4'b0000, 1'b0);
    // Inactive cycle: ignored.
    mode_trig_in_en = 1'b1;
    check_active = 1'b0;
    cap_trig_in = 1'b1;
    expect_now("trig_in inactive", 8'd0, 1'b0, '0, '0);
    next_cycle();
    expect_irq("trig_in inactive", 4'b0000, 1'b0);
    // Active and enabled: freeze trigger now, TRIG_IN set at the end of the cycle, irq after.
    cap_trig_in = 1'b1;
    expect_now("cross-trigger", 8'd0, 1'b1, '0, '0);
    next_cycle();
    expect_irq("TRIG_IN set", 4'b1000, 1'b0);
    expect_capture_untouched("cross-trigger");
    next_cycle();
    expect_irq("TRIG_IN irq", 4'b1000, 1'b1);
    expect_capture_untouched("cycle after a cross-trigger");
    // Several cycles high: every one counts; a clear in one of them keeps the bit.
    repeat (3) begin
      cap_trig_in = 1'b1;
      irq_clear   = 4'b1000;
      expect_now("held trig_in", 8'd0, 1'b1, '0, '0);
      next_cycle();
      expect_irq("TRIG_IN clear with a cross-trigger", 4'b1000, 1'b1);
    end
    irq_clear = 4'b1000;
    next_cycle();
    expect_irq("TRIG_IN cleared", 4'b0000, 1'b1);
    next_cycle();
    expect_irq("irq follows", 4'b0000, 1'b0);
    expect_capture_untouched("after the cross-triggers");
    // With a violation trigger in the same cycle: one freeze trigger, the capture is the
    // violation's, both VIOLATION and TRIG_IN set.
    cap_trig_in = 1'b1;
    set_flags(8'b00010000, 1'b0);
    expect_now("cross-trigger with a violation", 8'b00010000, 1'b1, ev_pc, ev_instr);
    next_cycle();
    expect_irq("VIOLATION and TRIG_IN", 4'b1001, 1'b0);
    expect_regs("violation with cross-trigger", 8'b00010000, 1'b1, 1'b1, 8'b00010000);
    // Capture held: a violation is no trigger, a cross-trigger still is a freeze trigger.
    set_flags(8'b00000001, 1'b0);
    expect_now("violation while captured", 8'b00000001, 1'b0, issue_pc, issue_instr);
    next_cycle();
    cap_trig_in = 1'b1;
    expect_now("cross-trigger while captured", 8'd0, 1'b1, '0, '0);
    next_cycle();
    expect_regs("no trigger pulse from a cross-trigger", 8'd0, 1'b0, 1'b1, 8'b00010001);
    #1;
    if (cap_class !== 8'b00010000) $fatal(1, "cycle %0d: capture overwritten", cycle_index);
    // Masked classes and a cross-trigger: the freeze trigger still comes.
    mode_class_en = 8'd0;
    set_flags(8'hFF, 1'b1);
    cap_trig_in = 1'b1;
    expect_now("cross-trigger with every class masked", 8'd0, 1'b1, '0, '0);
    next_cycle();
    mode_class_en = '1;
    mode_trig_in_en = 1'b0;
    irq_enable = '0;
    clear_all();
  endtask

  task automatic test_reset_in_operation();
    mode_class_en = '1;
    irq_enable = '1;
    set_flags(8'b11111111, 1'b1);
    cap_trig_in = 1'b1;
    mode_trig_in_en = 1'b1;
    drop_event = 1'b1;
    frozen_event = 1'b1;
    next_cycle();
    set_flags(8'b00011000, 1'b0);
    rst_n = 1'b0;
    next_cycle();
    // Flags keep coming during reset.
    set_flags(8'b11100001, 1'b0);
    cap_trig_in = 1'b1;
    drop_event  = 1'b1;
    next_cycle();
    rst_n = 1'b1;
    test_reset_values();
    mode_trig_in_en = 1'b0;
  endtask

  // ------------------------------------------------------------------ random
  task automatic random_cycle(input integer density);
    logic [NumClasses-1:0] flags;
    set_idle();
    if (chance(3)) check_active = 1'b0;
    for (int i = 0; i < NumClasses; i++) flags[i] = chance(density);
    // Overrun needs an issue and no completion, underrun a fire with nothing in flight.
    set_flags(flags, !flags[`APRON_CLASS_OVERRUN] && chance(density / 2));
    if (chance(2)) mode_class_en = 8'(rnd32());
    if (chance(2)) mode_trig_in_en = chance(60);
    cap_trig_in = chance(density / 3 + 1);
    if (chance(5)) irq_enable = 4'(rnd32());
    // A clear of a held capture in a cycle with an enabled violation is left out: the
    // specification does not say which violation the capture then holds.
    if (chance(
            4
        ) && !(ref_cap_valid && (check_active && (mode_class_en &{flags[7], flags[6] | underrun_flag
                                                                  , flags[5:0]}) != '0)))
      ctrl_clear_capture = 1'b1;
    if (chance(2)) ctrl_clear_counters = 1'b1;
    if (chance(5)) sticky_clear = 8'(rnd32());
    if (chance(5)) sticky_underrun_clear = 1'b1;
    if (chance(5)) irq_clear = 4'(rnd32());
    drop_event   = chance(3);
    frozen_event = chance(1);
  endtask

  task automatic random_phase(input logic [63:0] seed);
    integer density;
    rng_state  = seed;
    cycle_base = {rnd32(), 32'hFFFF_F000} - 64'(cycle_index);  // crosses 2^32 early
    for (int n = 0; n < RandomCycles; n++) begin
      if (n % 1000 == 0) density = 1 + rnd32() % 30;
      random_cycle(density);
      if (chance(1) && chance(20)) begin
        rst_n = 1'b0;
        repeat (1 + rnd32() % 3) begin
          @(negedge clk);
          random_cycle(density);
        end
        rst_n = 1'b1;
      end
      @(negedge clk);
    end
    set_idle();
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    mode_class_en = 8'hFF;
    mode_trig_in_en = 1'b0;
    irq_enable = '0;
    set_idle();
    @(negedge clk);
    do_reset();
    test_reset_values();
    test_pulse_and_capture();
    test_mask();
    test_priority();
    test_sticky_counters();
    test_irq();
    test_cross_trigger();
    test_reset_in_operation();
    random_phase(64'hC0FF_EE00_1234_5678);
    random_phase(64'h8BAD_F00D_DEAD_10CC);
    random_phase(64'h0000_0000_0000_0001);
    for (int i = 0; i < NumClasses; i++)
    if (class_seen[i] < 200) $fatal(1, "class %0d raised only %0d times", i, class_seen[i]);
    if (trigger_count < 200 || cross_count < 200 || cross_with_violation < 20)
      $fatal(
          1,
          "only %0d triggers, %0d cross-triggers, %0d of them with a violation trigger",
          trigger_count,
          cross_count,
          cross_with_violation
      );
    $display("viol_capture XLEN=%0d: %0d triggers, %0d cross-triggers (%0d with a violation)",
             XLEN, trigger_count, cross_count, cross_with_violation);
    $display("TEST PASSED");
    $finish;
  end
endmodule
