// Formal harness of apron_watch_slots (doc/watch.rst, "Trigger slots"): free comparator hits,
// event pcs and enables, a slot configuration that changes only while its slot is disabled
// (the register map refuses other writes), a shadow model of every slot written from the
// document, and the properties as immediate assertions for sby on the ports; lemmas for
// k-induction read the unit's counts, armed bits and windows.
`include "apron_watch_defs.vh"

module apron_watch_slots_fv #(
    parameter integer NUM_CMP = 3,
    parameter integer XLEN    = 32
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire [                      NUM_CMP-1:0] cmp_hit,
    input wire [                 NUM_CMP*XLEN-1:0] event_pc,
    input wire [                      NUM_CMP-1:0] event_pc_valid,
    input wire [                      NUM_CMP-1:0] slot_enable,
    input wire [                   NUM_CMP*32-1:0] slot_cfg,
    input wire [NUM_CMP*`APRON_WATCH_WINDOW_W-1:0] slot_window
);

  localparam integer SINCE_W = `APRON_WATCH_SINCE_W;
  localparam integer WINDOW_W = `APRON_WATCH_WINDOW_W;
  localparam integer IDX_W = `APRON_WATCH_SLOT_IDX_W;
  localparam [SINCE_W-1:0] SinceZero = {SINCE_W{1'b0}};
  localparam [SINCE_W-1:0] SinceOne = {{(SINCE_W - 1) {1'b0}}, 1'b1};
  localparam [SINCE_W-1:0] SinceSat = {SINCE_W{1'b1}};
  localparam [WINDOW_W-1:0] WindowZero = {WINDOW_W{1'b0}};
  localparam [WINDOW_W-1:0] WindowOne = {{(WINDOW_W - 1) {1'b0}}, 1'b1};
  localparam [IDX_W:0] NumCmpWide = NUM_CMP[IDX_W:0];

  wire [        NUM_CMP-1:0] slot_qual_hit;
  wire [        NUM_CMP-1:0] slot_fire;
  wire [        NUM_CMP-1:0] slot_hit;
  wire [        NUM_CMP-1:0] trig_pulse;
  wire                       trig_out;
  wire                       cand_valid;
  wire [        NUM_CMP-1:0] cand_mask;
  wire [          IDX_W-1:0] cand_slot;
  wire [           XLEN-1:0] cand_pc;
  wire                       cand_pc_valid;
  wire [NUM_CMP*SINCE_W-1:0] hits_since_enable;
  wire [        NUM_CMP-1:0] slot_armed;

  apron_watch_slots #(
      .NUM_CMP(NUM_CMP),
      .XLEN   (XLEN)
  ) u_watch_slots (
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

  // ------------------------------------------------------------------ environment
  // The run starts in reset; reset in operation is free. A slot's SLOT_CFG and SLOT_WINDOW
  // take a write only while its enable is 0, and the write takes effect at the end of that
  // cycle, so both change only into a cycle in which the slot is still disabled. ARM_SLOT is
  // below NUM_CMP (the register map refuses other values; the reset value is 0).
  reg                        f_past_valid = 1'b0;
  reg [      NUM_CMP*32-1:0] f_cfg_prev;
  reg [NUM_CMP*WINDOW_W-1:0] f_window_prev;

  always @(posedge clk) begin
    f_past_valid  <= 1'b1;
    f_cfg_prev    <= slot_cfg;
    f_window_prev <= slot_window;
  end

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // Per slot: the hits since enable (16 bits, saturating), a first step seen and not yet
  // consumed, the cycles left of its window (counted down from W), and a counted fire seen.
  reg  [ NUM_CMP*SINCE_W-1:0] f_since;
  reg  [         NUM_CMP-1:0] f_first_step;
  reg  [NUM_CMP*WINDOW_W-1:0] f_left;
  reg  [         NUM_CMP-1:0] f_fired_once;
  reg  [         NUM_CMP-1:0] f_fire_prev;
  reg  [         NUM_CMP-1:0] f_hit_prev;

  wire [         NUM_CMP-1:0] f_enable = slot_enable;
  wire [         NUM_CMP-1:0] f_armed;
  wire [         NUM_CMP-1:0] f_qual;
  wire [         NUM_CMP-1:0] f_fire;
  wire [         NUM_CMP-1:0] f_hit;
  wire [         NUM_CMP-1:0] f_arm_fire;

  genvar index;
  generate
    for (index = 0; index < NUM_CMP; index = index + 1) begin : g_slot
      wire [        31:0] cfg = slot_cfg[index*32+:32];
      wire                and_next = cfg[`APRON_WATCH_SLOT_AND_NEXT];
      wire                seq_en = cfg[`APRON_WATCH_SLOT_SEQ_EN];
      wire                out_en = cfg[`APRON_WATCH_SLOT_OUT_EN];
      wire [   IDX_W-1:0] arm_slot = cfg[`APRON_WATCH_SLOT_ARM_LSB+:IDX_W];
      wire [ SINCE_W-1:0] count = cfg[`APRON_WATCH_SLOT_COUNT_LSB+:SINCE_W];
      wire [WINDOW_W-1:0] window = slot_window[index*WINDOW_W+:WINDOW_W];
      wire [ SINCE_W-1:0] since = f_since[index*SINCE_W+:SINCE_W];
      wire [WINDOW_W-1:0] left = f_left[index*WINDOW_W+:WINDOW_W];
      wire [ SINCE_W-1:0] hits_out = hits_since_enable[index*SINCE_W+:SINCE_W];
      // The first step armed the slot in an earlier cycle, and the window (if set) is open.
      wire                in_window = window == WindowZero || left != WindowZero;
      // The Kth qualified hit since enable finds K - 1 before it; a saturated count is never
      // K - 1, as K is at most 65535.
      wire                kth_hit = since == count - SinceOne;

      always @(*) begin
        if (f_past_valid) begin
          assume ({1'b0, arm_slot} < NumCmpWide);
          if (slot_enable[index]) begin
            assume (cfg == f_cfg_prev[index*32+:32]);
            assume (window == f_window_prev[index*WINDOW_W+:WINDOW_W]);
          end
        end
      end

      assign f_armed[index] = f_enable[index] && seq_en && f_first_step[index] && in_window;
      assign f_qual[index] = f_enable[index] && cmp_hit[index]
          && (!and_next || cmp_hit[(index+1)%NUM_CMP]) && (!seq_en || f_armed[index]);
      assign f_fire[index] = f_qual[index] && (count == SinceZero || kth_hit);
      assign f_hit[index] = f_fire[index] && out_en;
      // The fire of ARM_SLOT, by a loop so that no index leaves the vector.
      reg arm_fire_pick;
      integer first;
      always @(*) begin
        arm_fire_pick = 1'b0;
        for (first = 0; first < NUM_CMP; first = first + 1) begin
          if (arm_slot == first[IDX_W-1:0]) arm_fire_pick = f_fire[first];
        end
      end
      assign f_arm_fire[index] = arm_fire_pick;

      always @(posedge clk) begin
        if (!rst_n || !f_enable[index]) begin
          f_since[index*SINCE_W+:SINCE_W] <= SinceZero;
          f_fired_once[index] <= 1'b0;
        end else begin
          if (f_qual[index] && since != SinceSat) begin
            f_since[index*SINCE_W+:SINCE_W] <= since + SinceOne;
          end
          if (f_fire[index] && count != SinceZero) f_fired_once[index] <= 1'b1;
        end
        // A disabled slot, or one without SEQ_EN, is never armed and ignores ARM_SLOT; the
        // arming wins over the disarming by the slot's own fire.
        if (!rst_n || !f_enable[index] || !seq_en) begin
          f_first_step[index] <= 1'b0;
          f_left[index*WINDOW_W+:WINDOW_W] <= WindowZero;
        end else if (f_arm_fire[index]) begin
          f_first_step[index] <= 1'b1;
          f_left[index*WINDOW_W+:WINDOW_W] <= window;
        end else begin
          if (f_fire[index]) f_first_step[index] <= 1'b0;
          if (left != WindowZero) f_left[index*WINDOW_W+:WINDOW_W] <= left - WindowOne;
        end
      end

      // ---------------------------------------------------------------- properties
      always @(*) begin
        if (f_past_valid && rst_n) begin
          // A disabled slot never fires, is not armed and has no hits since enable.
          a_disabled_never_fires : assert (slot_enable[index] || !slot_fire[index]);
          a_disabled_state_zero :
          assert (slot_enable[index] || !slot_armed[index] && hits_out == SinceZero);
          // A second step fires only after a first step of an earlier cycle, and inside its
          // window when one is set.
          a_second_step_after_first : assert (!(slot_fire[index] && seq_en) || f_first_step[index]);
          a_second_step_in_window :
          assert (!(slot_fire[index] && seq_en && window != WindowZero) || left != WindowZero);
          a_armed_exact : assert (slot_armed[index] == f_armed[index]);
          // The Kth hit rule: a counted slot fires on its Kth qualified hit since enable, and
          // only then, once per enable.
          a_kth_hit_fires :
          assert (!(f_qual[index] && count != SinceZero && kth_hit) || slot_fire[index]);
          a_fires_only_on_kth : assert (!(slot_fire[index] && count != SinceZero) || kth_hit);
          a_counted_fires_once :
          assert (!(slot_fire[index] && count != SinceZero) || !f_fired_once[index]);
          // The hit count since enable, saturating at 65535.
          a_since_exact : assert (hits_out == (slot_enable[index] ? since : SinceZero));
          a_qual_exact : assert (slot_qual_hit[index] == f_qual[index]);
          a_fire_exact : assert (slot_fire[index] == f_fire[index]);
          a_hit_exact : assert (slot_hit[index] == f_hit[index]);
        end
      end

      // Lemmas for k-induction (hierarchical references to the unit's state): abc pdr does not
      // find the 16-bit counts' invariants through the ports. The hit count and the armed bit
      // are the model's; while armed, the window register is the model's cycles left; a counted
      // fire seen leaves the count past K. Proved with the rest, so they assume nothing.
      wire [SINCE_W-1:0] since_reg = u_watch_slots.since_reg[index*SINCE_W+:SINCE_W];
      wire [WINDOW_W-1:0] window_reg = u_watch_slots.window_reg[index*WINDOW_W+:WINDOW_W];
      wire armed_reg = u_watch_slots.armed_reg[index];
      wire [WINDOW_W-1:0] window_prev = f_window_prev[index*WINDOW_W+:WINDOW_W];

      always @(*) begin
        if (f_past_valid) begin
          a_lemma_since : assert (since_reg == since);
          a_lemma_armed :
          assert (armed_reg == (f_first_step[index] && (window_prev == WindowZero ||
                                                        left != WindowZero)));
          a_lemma_window : assert (!armed_reg || window_reg == left);
          a_lemma_fired_once :
          assert (!(slot_enable[index] && f_fired_once[index]) ||
                  count != SinceZero && since >= count);
        end
      end

      // Once saturated, the count stays at 65535 while the slot stays enabled.
      reg f_saturated_prev;
      always @(posedge clk) f_saturated_prev <= rst_n && slot_enable[index] && since == SinceSat;

      always @(*) begin
        if (f_past_valid && rst_n && f_saturated_prev && slot_enable[index]) begin
          a_since_stays_saturated : assert (hits_out == SinceSat);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      f_fire_prev <= {NUM_CMP{1'b0}};
      f_hit_prev  <= {NUM_CMP{1'b0}};
    end else begin
      f_fire_prev <= f_fire;
      f_hit_prev  <= f_hit;
    end
  end

  // The capture candidate: the lowest-numbered slot hit, with its event pc.
  reg     [IDX_W-1:0] f_lowest;
  reg     [ XLEN-1:0] f_lowest_pc;
  reg                 f_lowest_pc_valid;
  integer             pick;
  always @(*) begin
    f_lowest          = {IDX_W{1'b0}};
    f_lowest_pc       = {XLEN{1'b0}};
    f_lowest_pc_valid = 1'b0;
    for (pick = NUM_CMP - 1; pick >= 0; pick = pick - 1) begin
      if (f_hit[pick]) begin
        f_lowest          = pick[IDX_W-1:0];
        f_lowest_pc       = event_pc[pick*XLEN+:XLEN];
        f_lowest_pc_valid = event_pc_valid[pick];
      end
    end
  end

  // Registered outputs hold from the first cycle after the initial reset on.
  always @(posedge clk) begin
    if (f_past_valid) begin
      // trig_pulse is the previous cycle's fires; trig_out the OR of its hits (OUT_EN fires).
      a_pulse_is_last_fire : assert (trig_pulse == f_fire_prev);
      a_out_is_last_hit : assert (trig_out == |f_hit_prev);
    end
  end

  always @(*) begin
    if (f_past_valid && rst_n) begin
      a_cand_valid : assert (cand_valid == |f_hit);
      if (cand_valid) begin
        a_cand_mask : assert (cand_mask == f_hit);
        a_cand_slot : assert (cand_slot == f_lowest);
        a_cand_pc : assert (cand_pc == f_lowest_pc);
        a_cand_pc_valid : assert (cand_pc_valid == f_lowest_pc_valid);
      end
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_kth_hit : cover (slot_fire[0] && slot_cfg[16+:16] == 16'd3);
      c_and_pair : cover (slot_fire[0] && slot_cfg[0] && !slot_cfg[1]);
      c_trig_out : cover (trig_out);
    end
  end

  // Sequences: slot 1 armed by another slot, and a three-step chain where slot 2 is armed by
  // slot 1, itself a second step.
  wire f_seq_1 = slot_cfg[(32+`APRON_WATCH_SLOT_SEQ_EN)%(NUM_CMP*32)];
  wire f_seq_2 = slot_cfg[(64+`APRON_WATCH_SLOT_SEQ_EN)%(NUM_CMP*32)];

  generate
    if (NUM_CMP > 1) begin : g_sequence
      always @(posedge clk) begin
        if (f_past_valid && rst_n) begin
          c_second_step : cover (slot_fire[1] && f_seq_1);
          c_window_closes : cover (f_first_step[1] && !slot_armed[1] && slot_enable[1] && f_seq_1);
          c_rearm_on_own_fire : cover (slot_fire[1] && f_arm_fire[1] && f_seq_1);
        end
      end
    end
    if (NUM_CMP > 2) begin : g_chain
      always @(posedge clk) begin
        if (f_past_valid && rst_n) begin
          c_third_step : cover (slot_fire[2] && f_seq_2 && slot_cfg[68+:3] == 3'd1 && f_seq_1);
        end
      end
    end
  endgenerate

endmodule
