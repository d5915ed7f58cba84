// Unit test of apron_watch_slots against a reference of doc/watch.rst, "Trigger slots": AND
// pairs, Kth hits, sequences with and without a window, chains, disable and reset in operation,
// the 16-bit hit count since enable through its saturation, the registered outputs and the
// capture candidate; directed sequences, then random traffic on a fixed seed.
`include "apron_watch_defs.vh"

module tb_watch_slots;
  parameter int NUM_CMP = 3;
  parameter int XLEN = 32;

  localparam int WindowW = `APRON_WATCH_WINDOW_W;
  localparam int SinceW = `APRON_WATCH_SINCE_W;
  localparam int IdxW = `APRON_WATCH_SLOT_IDX_W;
  localparam logic [31:0] CfgReset = `APRON_WATCH_SLOT_CFG_RESET;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic [        NUM_CMP-1:0] cmp_hit = '0;
  logic [   NUM_CMP*XLEN-1:0] event_pc = '0;
  logic [        NUM_CMP-1:0] event_pc_valid = '0;
  logic [        NUM_CMP-1:0] slot_enable = '0;
  logic [     NUM_CMP*32-1:0] slot_cfg = {NUM_CMP{CfgReset}};
  logic [NUM_CMP*WindowW-1:0] slot_window = '0;
  wire  [        NUM_CMP-1:0] slot_qual_hit;
  wire  [        NUM_CMP-1:0] slot_fire;
  wire  [        NUM_CMP-1:0] slot_hit;
  wire  [        NUM_CMP-1:0] trig_pulse;
  wire                        trig_out;
  wire                        cand_valid;
  wire  [        NUM_CMP-1:0] cand_mask;
  wire  [           IdxW-1:0] cand_slot;
  wire  [           XLEN-1:0] cand_pc;
  wire                        cand_pc_valid;
  wire  [ NUM_CMP*SinceW-1:0] hits_since_enable;
  wire  [        NUM_CMP-1:0] slot_armed;

  always #5 clk = ~clk;

  apron_watch_slots #(
      .NUM_CMP(NUM_CMP),
      .XLEN   (XLEN)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmp_hit          (cmp_hit),
      .event_pc         (event_pc),
      .event_pc_valid   (event_pc_valid),
      .slot_enable      (slot_enable),
      .slot_cfg         (slot_cfg),
      .slot_window      (slot_window),
      .slot_qual_hit    (slot_qual_hit),
      .slot_fire        (slot_fire),
      .slot_hit         (slot_hit),
      .trig_pulse       (trig_pulse),
      .trig_out         (trig_out),
      .cand_valid       (cand_valid),
      .cand_mask        (cand_mask),
      .cand_slot        (cand_slot),
      .cand_pc          (cand_pc),
      .cand_pc_valid    (cand_pc_valid),
      .hits_since_enable(hits_since_enable),
      .slot_armed       (slot_armed)
  );

  // ------------------------------------------------------------------ configuration
  // The register map's view: SLOT_CFG and SLOT_WINDOW change only while the slot is disabled.
  typedef struct {
    bit and_next;
    bit seq_en;
    bit out_en;
    int arm_slot;
    int count;
    int window;
  } slot_cfg_t;

  // The configuration and enables of the next cycle: driven at its falling edge, so that
  // every input of a cycle is in place before its rising edge.
  slot_cfg_t cfg[NUM_CMP];
  logic [NUM_CMP-1:0] drive_enable = '0;

  function automatic void apply_cfg();
    for (int i = 0; i < NUM_CMP; i++) begin
      logic [31:0] word;
      word = '0;
      word[`APRON_WATCH_SLOT_AND_NEXT] = cfg[i].and_next;
      word[`APRON_WATCH_SLOT_SEQ_EN] = cfg[i].seq_en;
      word[`APRON_WATCH_SLOT_OUT_EN] = cfg[i].out_en;
      word[`APRON_WATCH_SLOT_ARM_LSB+:IdxW] = IdxW'(cfg[i].arm_slot);
      word[`APRON_WATCH_SLOT_COUNT_LSB+:SinceW] = SinceW'(cfg[i].count);
      slot_cfg[i*32+:32] = word;
      slot_window[i*WindowW+:WindowW] = WindowW'(cfg[i].window);
    end
  endfunction

  function automatic void cfg_reset();
    for (int i = 0; i < NUM_CMP; i++) cfg[i] = '{0, 0, 1, 0, 0, 0};
  endfunction

  // ------------------------------------------------------------------ reference
  // Per slot: qualified hits since enable (not saturated here), the cycle of the last arming
  // fire and whether it still stands; the fires and hits of the previous cycle.
  longint now = 0;
  longint unsigned ref_hits[NUM_CMP];
  bit ref_arm_seen[NUM_CMP];
  longint ref_arm_cycle[NUM_CMP];
  bit [NUM_CMP-1:0] ref_fire_prev, ref_hit_prev;
  bit ref_defined = 1'b0;
  // this cycle's expected values
  bit [NUM_CMP-1:0] e_armed, e_qual, e_fire, e_hit;

  function automatic void ref_reset();
    for (int i = 0; i < NUM_CMP; i++) begin
      ref_hits[i] = 0;
      ref_arm_seen[i] = 1'b0;
      ref_arm_cycle[i] = 0;
    end
    ref_fire_prev = '0;
    ref_hit_prev  = '0;
    ref_defined   = 1'b1;
  endfunction

  function automatic void ref_eval();
    for (int i = 0; i < NUM_CMP; i++) begin
      bit window_open;
      window_open = cfg[i].window == 0 || (now - ref_arm_cycle[i]) <= longint'(cfg[i].window);
      e_armed[i] = slot_enable[i] && cfg[i].seq_en && ref_arm_seen[i] && window_open;
      e_qual[i] = slot_enable[i] && cmp_hit[i] && (!cfg[i].and_next || cmp_hit[(i+1)%NUM_CMP])
          && (!cfg[i].seq_en || e_armed[i]);
      e_fire[i] = e_qual[i] && (cfg[i].count == 0 || ref_hits[i] == longint'(cfg[i].count) - 1);
      e_hit[i] = e_fire[i] && cfg[i].out_en;
    end
  endfunction

  function automatic void ref_commit();
    for (int i = 0; i < NUM_CMP; i++) begin
      if (!slot_enable[i]) begin
        ref_hits[i] = 0;
        ref_arm_seen[i] = 1'b0;
      end else begin
        if (e_qual[i]) ref_hits[i]++;
        if (!cfg[i].seq_en) ref_arm_seen[i] = 1'b0;
        else if (e_fire[cfg[i].arm_slot]) begin
          ref_arm_seen[i]  = 1'b1;
          ref_arm_cycle[i] = now;
        end else if (e_fire[i]) ref_arm_seen[i] = 1'b0;
      end
    end
    ref_fire_prev = e_fire;
    ref_hit_prev  = e_hit;
  endfunction

  // ------------------------------------------------------------------ checks
  int errors = 0, cycles = 0;
  int n_fire = 0, n_second = 0, n_third = 0, n_kth = 0, n_window_closed = 0, n_and = 0;
  int n_rearm = 0, n_resets = 0, n_saturated = 0, n_multi_hit = 0, n_disabled_arm = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  function automatic int lowest_hit();
    for (int i = 0; i < NUM_CMP; i++) if (e_hit[i]) return i;
    return 0;
  endfunction

  function automatic void check_cycle();
    int lowest;
    ref_eval();
    if (trig_pulse !== ref_fire_prev)
      fail($sformatf("trig_pulse %b, expected %b", trig_pulse, ref_fire_prev));
    if (trig_out !== (ref_hit_prev != '0))
      fail($sformatf("trig_out %b, hits of the previous cycle %b", trig_out, ref_hit_prev));
    if (slot_armed !== e_armed) fail($sformatf("slot_armed %b, expected %b", slot_armed, e_armed));
    if (slot_qual_hit !== e_qual)
      fail($sformatf("slot_qual_hit %b, expected %b", slot_qual_hit, e_qual));
    if (slot_fire !== e_fire) fail($sformatf("slot_fire %b, expected %b", slot_fire, e_fire));
    if (slot_hit !== e_hit) fail($sformatf("slot_hit %b, expected %b", slot_hit, e_hit));
    for (int i = 0; i < NUM_CMP; i++) begin
      longint unsigned since;
      since = !slot_enable[i] ? 0 : ref_hits[i] > 65535 ? 65535 : ref_hits[i];
      if (64'(hits_since_enable[i*SinceW+:SinceW]) !== since)
        fail($sformatf(
             "slot %0d hits since enable %0d, expected %0d",
             i,
             hits_since_enable[i*SinceW+:SinceW],
             since
             ));
    end
    if (cand_valid !== (e_hit != '0)) fail($sformatf("cand_valid %b", cand_valid));
    lowest = lowest_hit();
    if (e_hit != '0) begin
      if (cand_mask !== e_hit) fail($sformatf("cand_mask %b, expected %b", cand_mask, e_hit));
      if (int'(cand_slot) != lowest)
        fail($sformatf("cand_slot %0d, expected %0d", cand_slot, lowest));
      if (cand_pc !== event_pc[lowest*XLEN+:XLEN] || cand_pc_valid !== event_pc_valid[lowest])
        fail($sformatf("cand_pc %h/%b of slot %0d", cand_pc, cand_pc_valid, lowest));
    end
  endfunction

  function automatic void count_cases();
    for (int i = 0; i < NUM_CMP; i++) begin
      if (e_fire[i]) n_fire++;
      if (e_fire[i] && cfg[i].seq_en) n_second++;
      if (e_fire[i] && cfg[i].seq_en && cfg[cfg[i].arm_slot].seq_en && cfg[i].arm_slot != i)
        n_third++;
      if (e_fire[i] && cfg[i].count > 1) n_kth++;
      if (e_fire[i] && cfg[i].and_next) n_and++;
      if (slot_enable[i] && cfg[i].seq_en && ref_arm_seen[i] && !e_armed[i]) n_window_closed++;
      if (e_fire[i] && cfg[i].seq_en && e_fire[cfg[i].arm_slot]) n_rearm++;
      if (!slot_enable[i] && cfg[i].seq_en && e_fire[cfg[i].arm_slot] === 1'b1) n_disabled_arm++;
      if (slot_enable[i] && ref_hits[i] > 65535) n_saturated++;
    end
    if ($countones(e_hit) > 1) n_multi_hit++;
  endfunction

  // ------------------------------------------------------------------ one cycle
  int unsigned rng_state = 32'h5EED_0A17;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  // Drives one cycle's hits (inputs at the falling edge), checks it and steps the reference.
  // An event pc is zero when not valid, as apron_watch_cmp gives it.
  task automatic cycle(input logic [NUM_CMP-1:0] hits, input bit reset = 1'b0);
    @(negedge clk);
    rst_n = !reset;
    slot_enable = drive_enable;
    apply_cfg();
    cmp_hit = hits;
    for (int i = 0; i < NUM_CMP; i++) begin
      event_pc_valid[i] = (rnd() % 4) != 0;
      event_pc[i*XLEN+:XLEN] = event_pc_valid[i] ? XLEN'({rnd(), rnd()}) : '0;
    end
    #1;
    if (reset) begin
      ref_reset();
      n_resets++;
    end else if (ref_defined) begin
      check_cycle();
      count_cases();
      ref_commit();
    end
    now++;
    cycles++;
  endtask

  // A reset also resets the register map: every slot disabled, SLOT_CFG at its reset value.
  task automatic reset_cycles(input int count);
    drive_enable = '0;
    cfg_reset();
    repeat (count) cycle('0, 1'b1);
  endtask

  // Configuration writes take one cycle each and find the slot disabled.
  task automatic write_cfg(input int slot, input bit and_next, input bit seq_en, input bit out_en,
                           input int arm_slot, input int count, input int window);
    if (drive_enable[slot]) begin
      fail($sformatf("test: slot %0d configured while enabled", slot));
      return;
    end
    cfg[slot] = '{and_next, seq_en, out_en, arm_slot, count, window};
    cycle('0);
  endtask

  task automatic write_enable(input logic [NUM_CMP-1:0] enables);
    drive_enable = enables;
    cycle('0);
  endtask

  task automatic expect_fire(input int slot, input bit fire, input string what);
    if (slot_fire[slot] !== fire)
      fail($sformatf("%s: slot %0d fire %b", what, slot, slot_fire[slot]));
  endtask

  function automatic logic [NUM_CMP-1:0] one(input int slot);
    return NUM_CMP'(1) << slot;
  endfunction

  // ------------------------------------------------------------------ the test
  initial begin
    reset_cycles(3);

    // ---- a disabled slot never fires, counts nothing and hits pass through unseen
    repeat (4) cycle('1);
    // ---- Kth hit: COUNT 3 fires on the third qualified hit only, once per enable
    write_cfg(0, 0, 0, 1, 0, 3, 0);
    write_enable(one(0));
    for (int k = 1; k <= 6; k++) begin
      cycle(one(0));
      expect_fire(0, k == 3, "COUNT 3");
      cycle('0);
    end
    write_enable('0);
    write_enable(one(0));
    for (int k = 1; k <= 4; k++) begin
      cycle(one(0));
      expect_fire(0, k == 3, "COUNT 3 after re-enable");
    end
    write_enable('0);

    if (NUM_CMP > 1) begin
      // ---- AND pair: slot 0 needs its neighbour's hit too
      write_cfg(0, 1, 0, 1, 0, 0, 0);
      write_enable(one(0));
      cycle(one(0));
      expect_fire(0, 0, "AND_NEXT alone");
      cycle(one(0) | one(1));
      expect_fire(0, 1, "AND_NEXT pair");
      write_enable('0);
      // the last slot pairs with slot 0
      write_cfg(NUM_CMP - 1, 1, 0, 1, 0, 0, 0);
      write_enable(one(NUM_CMP - 1));
      cycle(one(NUM_CMP - 1) | one(0));
      expect_fire(NUM_CMP - 1, 1, "AND_NEXT wrap");
      write_enable('0);

      // ---- sequence with W = 3: never in the arming cycle, armed t+1 .. t+3
      write_cfg(0, 0, 0, 1, 0, 0, 0);
      write_cfg(1, 0, 1, 1, 0, 0, 3);
      write_enable(one(0) | one(1));
      cycle(one(1));
      expect_fire(1, 0, "second step before its first");
      cycle(one(0) | one(1));
      expect_fire(1, 0, "second step in its first step's cycle");
      cycle('0);
      cycle('0);
      cycle(one(1));
      expect_fire(1, 1, "second step in the last window cycle");
      cycle(one(1));
      expect_fire(1, 0, "second step after its own fire");
      // the window closes after W cycles
      cycle(one(0));
      repeat (3) cycle('0);
      cycle(one(1));
      expect_fire(1, 0, "second step after its window");
      // a new first step restarts the window; the arming wins over the own fire
      cycle(one(0));
      cycle('0);
      cycle(one(0));
      cycle('0);
      cycle('0);
      cycle(one(0) | one(1));
      expect_fire(1, 1, "second step in a restarted window");
      cycle(one(1));
      expect_fire(1, 1, "second step re-armed in its own fire cycle");
      write_enable('0);
      // ---- W = 0: armed until the fire; a first step while disabled does not arm
      write_cfg(1, 0, 1, 1, 0, 0, 0);
      write_enable(one(0));
      cycle(one(0));
      write_enable(one(0) | one(1));
      cycle(one(1));
      expect_fire(1, 0, "first step while disabled");
      cycle(one(0));
      repeat (20) cycle('0);
      cycle(one(1));
      expect_fire(1, 1, "W 0 armed until the fire");
      // disable in the window disarms
      cycle(one(0));
      write_enable(one(0));
      write_enable(one(0) | one(1));
      cycle(one(1));
      expect_fire(1, 0, "second step after a disable");
      write_enable('0);
    end

    if (NUM_CMP > 2) begin
      // ---- a chain of three steps: 0 arms 1, 1 arms 2
      write_cfg(0, 0, 0, 1, 0, 0, 0);
      write_cfg(1, 0, 1, 1, 0, 0, 2);
      write_cfg(2, 0, 1, 1, 1, 0, 2);
      write_enable(one(0) | one(1) | one(2));
      cycle(one(2));
      cycle(one(0) | one(2));
      expect_fire(2, 0, "third step before its second");
      cycle(one(1) | one(2));
      expect_fire(1, 1, "second step of the chain");
      expect_fire(2, 0, "third step in the cycle of its second");
      cycle(one(2));
      expect_fire(2, 1, "third step of the chain");
      write_enable('0);
    end

    // ---- the hit count since enable through saturation: COUNT 65535 fires on that hit only,
    // the count holds at 65535
    write_cfg(0, 0, 0, 1, 0, 65535, 0);
    write_enable(one(0));
    for (int k = 1; k <= 65540; k++) begin
      cycle(one(0));
      expect_fire(0, k == 65535, "COUNT 65535");
    end
    if (hits_since_enable[SinceW-1:0] !== 16'hFFFF) fail("the hit count did not hold at 65535");
    write_enable('0);
    // ---- reset in operation while armed and counting
    write_cfg(0, 0, 0, 1, 0, 0, 0);
    if (NUM_CMP > 1) write_cfg(1, 0, 1, 1, 0, 2, 0);
    write_enable('1);
    cycle(one(0));
    cycle('1);
    reset_cycles(2);
    write_enable('1);
    cycle('1);

    // ---- random traffic: configurations written while a slot is disabled, enables toggled,
    // hits at random, rare resets
    for (int k = 0; k < 40000; k++) begin
      int unsigned op;
      logic [NUM_CMP-1:0] hits;
      op = rnd() % 100;
      if (op < 8) begin
        logic [NUM_CMP-1:0] enables;
        for (int i = 0; i < NUM_CMP; i++) enables[i] = (rnd() % 4) != 0;
        drive_enable = enables;
      end else if (op < 16) begin
        int slot;
        slot = int'(rnd() % NUM_CMP);
        // a write to an enabled slot is refused by the register map: nothing changes
        if (!drive_enable[slot]) begin
          cfg[slot].and_next = (rnd() % 4) == 0;
          cfg[slot].seq_en = (rnd() % 2) == 0;
          cfg[slot].out_en = (rnd() % 4) != 0;
          cfg[slot].arm_slot = int'(rnd() % NUM_CMP);
          cfg[slot].count = (rnd() % 2) == 0 ? 0 : int'(1 + rnd() % 4);
          cfg[slot].window = (rnd() % 3) == 0 ? 0 : int'(1 + rnd() % 6);
        end
      end
      for (int i = 0; i < NUM_CMP; i++) hits[i] = (rnd() % 100) < 40;
      if ((rnd() % 3000) == 0) reset_cycles(1 + int'(rnd() % 2));
      else cycle(hits);
    end
    cycle('0);

    $display(
        "tb_watch_slots NUM_CMP %0d XLEN %0d: %0d cycles, %0d fires, %0d second steps, %0d chained, %0d Kth hits, %0d AND fires, %0d closed windows, %0d re-arms, %0d arms while disabled, %0d saturated, %0d multi-hit cycles, %0d resets",
        NUM_CMP, XLEN, cycles, n_fire, n_second, n_third, n_kth, n_and, n_window_closed, n_rearm,
        n_disabled_arm, n_saturated, n_multi_hit, n_resets);
    if (n_fire == 0 || n_kth == 0 || n_saturated == 0 || n_resets < 3 ||
        (NUM_CMP > 1 && (n_second == 0 || n_and == 0 || n_window_closed == 0 || n_rearm == 0 ||
                         n_disabled_arm == 0 || n_multi_hit == 0)) ||
        (NUM_CMP > 2 && n_third == 0))
      fail("a case of the slots was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
