// Unit test of apron_viol_capture: class mask, registered pulse, offender priority, first
// capture, trigger, sticky bits, counters, irq and the clear strobes, directed and seeded
// random, against a reference written from doc/spec.rst ("Violation capture, interrupt and
// trigger"). Counter saturation at 2^32 - 1 needs 2^32 violations and is not reached here.
`timescale 1ns / 1ps
`include "apron_defs.vh"

module tb_viol_capture #(
    parameter integer XLEN = 32
);
  localparam integer WatchdogCycles = 400000;
  localparam integer RandomCycles = 30000;
  localparam integer NumClasses = `APRON_NUM_CLASSES;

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
  logic underrun_flag;
  logic [XLEN-1:0] issue_pc;
  logic [31:0] issue_instr;
  logic comp_valid;
  logic [XLEN-1:0] comp_pc;
  logic [31:0] comp_instr;
  logic [XLEN-1:0] old_pc;
  logic [31:0] old_instr;
  logic [XLEN-1:0] miss_pc;
  logic [31:0] miss_instr;
  logic [XLEN-1:0] expected_pc;
  wire [63:0] cycle_count;
  logic [NumClasses-1:0] mode_class_en;
  logic ctrl_clear_capture;
  logic ctrl_clear_counters;
  logic [NumClasses-1:0] sticky_clear;
  logic sticky_underrun_clear;
  logic [`APRON_IRQ_W-1:0] irq_enable;
  logic [`APRON_IRQ_W-1:0] irq_clear;
  logic drop_event;
  logic frozen_event;
  wire [`APRON_CLASS_W-1:0] violation_pulse;
  wire [NumClasses-1:0] cycle_class;
  wire cycle_underrun;
  wire [XLEN-1:0] cycle_pc;
  wire [31:0] cycle_instr;
  wire trigger_now;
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
  wire [`APRON_IRQ_W-1:0] irq_status;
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
      .underrun_flag        (underrun_flag),
      .issue_pc             (issue_pc),
      .issue_instr          (issue_instr),
      .comp_valid           (comp_valid),
      .comp_pc              (comp_pc),
      .comp_instr           (comp_instr),
      .old_pc               (old_pc),
      .old_instr            (old_instr),
      .miss_pc              (miss_pc),
      .miss_instr           (miss_instr),
      .expected_pc          (expected_pc),
      .cycle_count          (cycle_count),
      .mode_class_en        (mode_class_en),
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
      .trigger_now          (trigger_now),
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
  logic [`APRON_IRQ_W-1:0] ref_irq_status;
  logic ref_irq;
  integer cycle_index = 0;
  integer trigger_count = 0;
  integer class_seen[NumClasses];

  // Combinational expectations of the current cycle.
  logic [NumClasses-1:0] want_class;
  logic want_underrun;
  logic want_trigger_now;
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
    want_pc = '0;
    want_instr = '0;
    if (want_class[`APRON_CLASS_RAW]) begin
      want_pc = issue_pc;
      want_instr = issue_instr;
    end else if (want_class[`APRON_CLASS_STALE_REG]) begin
      want_pc = comp_pc;
      want_instr = comp_instr;
    end else if (want_class[`APRON_CLASS_STALE_MEM]) begin
      want_pc = old_pc;
      want_instr = old_instr;
    end else if (want_class[`APRON_CLASS_REDIRECT]) begin
      want_pc = miss_pc;
      want_instr = miss_instr;
    end else if (want_class[`APRON_CLASS_PCSEQ]) begin
      want_pc = comp_pc;
      want_instr = comp_instr;
    end else if (want_class[`APRON_CLASS_ORPHAN]) begin
      want_pc = comp_valid ? comp_pc : expected_pc;
      want_instr = comp_valid ? comp_instr : 32'd0;
    end else if (want_class[`APRON_CLASS_OVERRUN]) begin
      want_pc = overrun_flag ? issue_pc : expected_pc;
      want_instr = overrun_flag ? issue_instr : 32'd0;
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
      if (trigger_now !== want_trigger_now)
        fail("trigger_now", 64'(want_trigger_now), 64'(trigger_now));
      if (want_class != '0) begin
        if (cycle_pc !== want_pc) fail("cycle_pc", 64'(want_pc), 64'(cycle_pc));
        if (cycle_instr !== want_instr) fail("cycle_instr", 64'(want_instr), 64'(cycle_instr));
      end
      // Registers, as left by the previous cycle.
      if (violation_pulse !== {1'b0, ref_pulse})
        fail("violation_pulse", 64'({1'b0, ref_pulse}), 64'(violation_pulse));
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
      ref_irq_status = (ref_irq_status & ~irq_clear) | {frozen_event, drop_event, want_trigger_now};
    end
  end

  // The cycle counter input: a base chosen by the test plus the cycles run.
  logic [63:0] cycle_base = 64'h0000_0001_2345_6789;
  assign cycle_count = cycle_base + 64'(cycle_index);

  // ------------------------------------------------------------------ stimulus tasks
  task automatic set_idle();
    check_active = 1'b1;
    {raw_flag, stale_reg_flag, stale_mem_flag, redirect_miss_flag} = 4'b0000;
    {pcseq_flag, orphan_flag, overrun_flag, underrun_flag} = 4'b0000;
    issue_pc = rnd_xlen();
    issue_instr = rnd32();
    comp_valid = 1'b0;
    comp_pc = rnd_xlen();
    comp_instr = rnd32();
    old_pc = rnd_xlen();
    old_instr = rnd32();
    miss_pc = rnd_xlen();
    miss_instr = rnd32();
    expected_pc = rnd_xlen();
    ctrl_clear_capture = 1'b0;
    ctrl_clear_counters = 1'b0;
    sticky_clear = '0;
    sticky_underrun_clear = 1'b0;
    irq_clear = '0;
    drop_event = 1'b0;
    frozen_event = 1'b0;
  endtask

  // Raises class flags (bit 6 = overrun), with underrun on request.
  task automatic set_flags(input logic [NumClasses-1:0] flags, input logic underrun);
    raw_flag = flags[`APRON_CLASS_RAW];
    stale_reg_flag = flags[`APRON_CLASS_STALE_REG];
    stale_mem_flag = flags[`APRON_CLASS_STALE_MEM];
    redirect_miss_flag = flags[`APRON_CLASS_REDIRECT];
    pcseq_flag = flags[`APRON_CLASS_PCSEQ];
    orphan_flag = flags[`APRON_CLASS_ORPHAN];
    overrun_flag = flags[`APRON_CLASS_OVERRUN];
    underrun_flag = underrun;
    // Classes that name the completing entry come with a completion.
    if (stale_reg_flag || pcseq_flag) comp_valid = 1'b1;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    set_idle();
  endtask

  task automatic expect_now(input string what, input logic [NumClasses-1:0] classes,
                            input logic want_tn, input logic [XLEN-1:0] pc,
                            input logic [31:0] instr);
    #1;
    if (cycle_class !== classes || trigger_now !== want_tn)
      $fatal(
          1,
          "cycle %0d (%s): cycle_class/trigger_now expected %b/%0b got %b/%0b",
          cycle_index,
          what,
          classes,
          want_tn,
          cycle_class,
          trigger_now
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

  task automatic expect_regs(input string what, input logic [`APRON_CLASS_W-1:0] pulse,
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
    set_flags(7'b0000001, 1'b0);
    pc = issue_pc;
    instr = issue_instr;
    event_cycle = cycle_count;
    expect_now("RAW raised", 7'b0000001, 1'b1, pc, instr);
    next_cycle();
    expect_regs("pulse one cycle later", 8'b00000001, 1'b1, 1'b1, 7'b0000001);
    #1;
    if (cap_cycle !== event_cycle || cap_pc !== pc || cap_instr !== instr || cap_class !== 7'd1)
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
    if (irq_status !== 3'b001) $fatal(1, "cycle %0d: IRQ VIOLATION not set", cycle_index);
    next_cycle();
    expect_regs("pulse gone", 8'b0, 1'b0, 1'b1, 7'b0000001);
    // A second violation: counted and sticky, no new capture, no trigger.
    set_flags(7'b0001000, 1'b0);
    expect_now("second violation", 7'b0001000, 1'b0, miss_pc, miss_instr);
    next_cycle();
    expect_regs("second pulse", 8'b00001000, 1'b0, 1'b1, 7'b0001001);
    #1;
    if (cap_pc !== pc || cap_class !== 7'd1) $fatal(1, "cycle %0d: capture not held", cycle_index);
    // Clear capture, then the next violation is captured and triggers.
    ctrl_clear_capture = 1'b1;
    next_cycle();
    expect_regs("capture cleared", 8'b0, 1'b0, 1'b0, 7'b0001001);
    set_flags(7'b0100000, 1'b0);
    comp_valid = 1'b0;
    expect_now("orphan without completion", 7'b0100000, 1'b1, expected_pc, 32'd0);
    next_cycle();
    expect_regs("second capture", 8'b00100000, 1'b1, 1'b1, 7'b0101001);
    // Clear capture in the same cycle as a violation while nothing is captured: the event
    // wins and is captured.
    ctrl_clear_capture = 1'b1;
    next_cycle();
    set_flags(7'b0000100, 1'b0);
    ctrl_clear_capture = 1'b1;
    expect_now("violation with clear", 7'b0000100, 1'b1, old_pc, old_instr);
    next_cycle();
    expect_regs("event wins over clear capture", 8'b00000100, 1'b1, 1'b1, 7'b0101101);
  endtask

  task automatic test_mask();
    do_reset();
    for (int cls = 0; cls < NumClasses; cls++) begin
      // Masked: nothing at all.
      mode_class_en = ~(7'd1 << cls);
      set_flags(7'd1 << cls, 1'b0);
      expect_now("masked class", 7'd0, 1'b0, '0, '0);
      next_cycle();
      expect_regs("masked class leaves nothing", 8'd0, 1'b0, 1'b0, 7'd0);
      #1;
      if (class_counts[cls*32+:32] !== 32'd0 || irq_status !== 3'b000)
        $fatal(1, "cycle %0d: masked class %0d counted or raised irq", cycle_index, cls);
    end
    // Masked underrun: no class 6, no UNDERRUN sub-code.
    mode_class_en = 7'b0111111;
    set_flags(7'd0, 1'b1);
    expect_now("masked underrun", 7'd0, 1'b0, '0, '0);
    #1;
    if (cycle_underrun !== 1'b0) $fatal(1, "cycle %0d: masked underrun reported", cycle_index);
    next_cycle();
    #1;
    if (sticky_underrun !== 1'b0) $fatal(1, "cycle %0d: masked underrun sticky", cycle_index);
    // Inactive cycle: flags ignored whatever the mask.
    mode_class_en = '1;
    check_active  = 1'b0;
    set_flags('1, 1'b0);
    expect_now("inactive", 7'd0, 1'b0, '0, '0);
    next_cycle();
    expect_regs("inactive leaves nothing", 8'd0, 1'b0, 1'b0, 7'd0);
  endtask

  task automatic test_priority();
    logic [XLEN-1:0] pc;
    logic [31:0] instr;
    mode_class_en = '1;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int higher = cls; higher < NumClasses; higher++) begin
        do_reset();
        set_flags((7'd1 << cls) | (7'd1 << higher), 1'b0);
        case (cls)
          `APRON_CLASS_RAW, `APRON_CLASS_OVERRUN: begin
            pc = issue_pc;
            instr = issue_instr;
          end
          `APRON_CLASS_STALE_REG, `APRON_CLASS_PCSEQ: begin
            pc = comp_pc;
            instr = comp_instr;
          end
          `APRON_CLASS_STALE_MEM: begin
            pc = old_pc;
            instr = old_instr;
          end
          `APRON_CLASS_REDIRECT: begin
            pc = miss_pc;
            instr = miss_instr;
          end
          default: begin
            comp_valid = 1'b1;
            pc = comp_pc;
            instr = comp_instr;
          end
        endcase
        expect_now($sformatf("classes %0d and %0d", cls, higher), (7'd1 << cls) | (7'd1 << higher),
                   1'b1, pc, instr);
        next_cycle();
        #1;
        if (cap_pc !== pc || cap_instr !== instr || cap_class !== ((7'd1 << cls) | (7'd1 << higher)))
          $fatal(1, "cycle %0d: capture of classes %0d and %0d wrong", cycle_index, cls, higher);
      end
    end
    // Underrun: overrun class with the sub-code, expected PC and instr 0.
    do_reset();
    set_flags(7'd0, 1'b1);
    expect_now("underrun", 7'b1000000, 1'b1, expected_pc, 32'd0);
    #1;
    if (cycle_underrun !== 1'b1) $fatal(1, "cycle %0d: cycle_underrun not set", cycle_index);
    next_cycle();
    #1;
    if (cap_underrun !== 1'b1 || sticky_underrun !== 1'b1 || cap_instr !== 32'd0)
      $fatal(1, "cycle %0d: underrun capture/sticky wrong", cycle_index);
    // Underrun with a lower class: that class names the offender, sub-code still reported.
    do_reset();
    set_flags(7'b0010000, 1'b1);
    expect_now("pcseq and underrun", 7'b1010000, 1'b1, comp_pc, comp_instr);
  endtask

  task automatic test_sticky_counters();
    do_reset();
    mode_class_en = '1;
    // Three RAW, two ORPHAN.
    repeat (3) begin
      set_flags(7'b0000001, 1'b0);
      next_cycle();
    end
    repeat (2) begin
      set_flags(7'b0100000, 1'b0);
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
    sticky_clear = 7'b0100001;
    set_flags(7'b0100000, 1'b0);
    next_cycle();
    expect_regs("sticky clear, event wins", 8'b00100000, 1'b0, 1'b1, 7'b0100000);
    // Clear counters in the same cycle as a RAW: the event wins, RAW counts 1.
    ctrl_clear_counters = 1'b1;
    set_flags(7'b0000001, 1'b0);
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
    set_flags(7'd0, 1'b1);
    next_cycle();
    sticky_underrun_clear = 1'b1;
    set_flags(7'd0, 1'b1);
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
  task automatic expect_irq(input string what, input logic [`APRON_IRQ_W-1:0] want_status,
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
    irq_enable = 3'b000;
    drop_event = 1'b1;
    next_cycle();
    expect_irq("drop, not enabled", 3'b010, 1'b0);
    irq_enable = 3'b010;
    next_cycle();
    expect_irq("OVERFLOW enabled", 3'b010, 1'b1);
    // Clear with a new drop in the same cycle: stays set.
    irq_clear  = 3'b010;
    drop_event = 1'b1;
    next_cycle();
    expect_irq("OVERFLOW clear with a drop", 3'b010, 1'b1);
    irq_clear = 3'b010;
    next_cycle();
    expect_irq("OVERFLOW cleared", 3'b000, 1'b1);
    next_cycle();
    expect_irq("irq follows the clear", 3'b000, 1'b0);
    // Frozen, enabled.
    irq_enable   = 3'b101;
    frozen_event = 1'b1;
    next_cycle();
    expect_irq("FROZEN set", 3'b100, 1'b0);
    next_cycle();
    expect_irq("FROZEN irq", 3'b100, 1'b1);
    // Clear FROZEN in the trigger cycle of a violation.
    irq_clear = 3'b100;
    set_flags(7'b0000010, 1'b0);
    next_cycle();
    expect_irq("VIOLATION set, FROZEN cleared", 3'b001, 1'b1);
    #1;
    if (trigger !== 1'b1) $fatal(1, "cycle %0d: trigger missing", cycle_index);
    irq_enable = 3'b110;
    next_cycle();
    expect_irq("VIOLATION enable off", 3'b001, 1'b0);
    clear_all();
  endtask

  task automatic test_reset_in_operation();
    mode_class_en = '1;
    irq_enable = '1;
    set_flags(7'b1111111, 1'b1);
    drop_event   = 1'b1;
    frozen_event = 1'b1;
    next_cycle();
    set_flags(7'b0011000, 1'b0);
    rst_n = 1'b0;
    next_cycle();
    // Flags keep coming during reset.
    set_flags(7'b1100001, 1'b0);
    drop_event = 1'b1;
    next_cycle();
    rst_n = 1'b1;
    test_reset_values();
  endtask

  // ------------------------------------------------------------------ random
  task automatic random_cycle(input integer density);
    logic [NumClasses-1:0] flags;
    set_idle();
    if (chance(3)) check_active = 1'b0;
    for (int i = 0; i < NumClasses; i++) flags[i] = chance(density);
    // Overrun needs an issue and no completion, underrun a fire with nothing in flight.
    set_flags(flags, !flags[`APRON_CLASS_OVERRUN] && chance(density / 2));
    if (chance(50)) comp_valid = 1'b1;
    if (chance(2)) mode_class_en = 7'(rnd32());
    if (chance(5)) irq_enable = 3'(rnd32());
    // A clear of a held capture in a cycle with an enabled violation is left out: the
    // specification does not say which violation the capture then holds.
    if (chance(
            4
        ) && !(ref_cap_valid &&
               (check_active && (mode_class_en &{flags[6] | underrun_flag, flags[5:0]}) != '0)))
      ctrl_clear_capture = 1'b1;
    if (chance(2)) ctrl_clear_counters = 1'b1;
    if (chance(5)) sticky_clear = 7'(rnd32());
    if (chance(5)) sticky_underrun_clear = 1'b1;
    if (chance(5)) irq_clear = 3'(rnd32());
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
    mode_class_en = 7'h7F;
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
    test_reset_in_operation();
    random_phase(64'hC0FF_EE00_1234_5678);
    random_phase(64'h8BAD_F00D_DEAD_10CC);
    random_phase(64'h0000_0000_0000_0001);
    for (int i = 0; i < NumClasses; i++)
    if (class_seen[i] < 200) $fatal(1, "class %0d raised only %0d times", i, class_seen[i]);
    if (trigger_count < 200) $fatal(1, "only %0d triggers", trigger_count);
    $display("viol_capture XLEN=%0d: %0d triggers", XLEN, trigger_count);
    $display("TEST PASSED");
    $finish;
  end
endmodule
