// apron_watch trigger slots and sequencer: qualifies each comparator hit (neighbour AND, Kth
// hit, second step of a sequence within a window), registers the trigger outputs and picks
// the first-hit capture candidate.
`include "apron_watch_defs.vh"

module apron_watch_slots #(
    parameter integer NUM_CMP = 4,
    parameter integer XLEN    = 32
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                      NUM_CMP-1:0] cmp_hit,
    input  wire [                 NUM_CMP*XLEN-1:0] event_pc,
    input  wire [                      NUM_CMP-1:0] event_pc_valid,
    input  wire [                      NUM_CMP-1:0] slot_enable,
    // Only the named SLOT_CFG fields are read; the other bits are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   NUM_CMP*32-1:0] slot_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_CMP*`APRON_WATCH_WINDOW_W-1:0] slot_window,
    output wire [                      NUM_CMP-1:0] slot_qual_hit,
    output wire [                      NUM_CMP-1:0] slot_fire,
    output wire [                      NUM_CMP-1:0] slot_hit,
    output wire [                      NUM_CMP-1:0] trig_pulse,
    output wire                                     trig_out,
    output wire                                     cand_valid,
    output wire [                      NUM_CMP-1:0] cand_mask,
    output reg  [      `APRON_WATCH_SLOT_IDX_W-1:0] cand_slot,
    output reg  [                         XLEN-1:0] cand_pc,
    output reg                                      cand_pc_valid,
    output wire [ NUM_CMP*`APRON_WATCH_SINCE_W-1:0] hits_since_enable,
    output wire [                      NUM_CMP-1:0] slot_armed
);

  localparam integer SINCE_W = `APRON_WATCH_SINCE_W;
  localparam integer WINDOW_W = `APRON_WATCH_WINDOW_W;
  localparam integer IDX_W = `APRON_WATCH_SLOT_IDX_W;
  localparam [SINCE_W-1:0] SINCE_ZERO = {SINCE_W{1'b0}};
  localparam [SINCE_W-1:0] SINCE_ONE = {{(SINCE_W - 1) {1'b0}}, 1'b1};
  localparam [SINCE_W-1:0] SINCE_SAT = {SINCE_W{1'b1}};
  localparam [SINCE_W:0] SINCE_WIDE_ONE = {{SINCE_W{1'b0}}, 1'b1};
  localparam [WINDOW_W-1:0] WINDOW_ZERO = {WINDOW_W{1'b0}};
  localparam [WINDOW_W-1:0] WINDOW_ONE = {{(WINDOW_W - 1) {1'b0}}, 1'b1};

  // ---------------------------------------------------------------- state
  reg  [ NUM_CMP*SINCE_W-1:0] since_reg;
  reg  [ NUM_CMP*SINCE_W-1:0] since_next;
  reg  [         NUM_CMP-1:0] armed_reg;
  reg  [         NUM_CMP-1:0] armed_next;
  reg  [NUM_CMP*WINDOW_W-1:0] window_reg;
  reg  [NUM_CMP*WINDOW_W-1:0] window_next;
  reg  [         NUM_CMP-1:0] trig_pulse_reg;
  reg                         trig_out_reg;

  // ---------------------------------------------------------------- qualified hits and fires
  wire [         NUM_CMP-1:0] and_next;
  wire [         NUM_CMP-1:0] seq_en;
  wire [         NUM_CMP-1:0] out_en;
  wire [         NUM_CMP-1:0] armed_now;
  wire [         NUM_CMP-1:0] neighbour_hit;
  wire [         NUM_CMP-1:0] count_reached;
  wire [   NUM_CMP*IDX_W-1:0] arm_slots;
  reg  [         NUM_CMP-1:0] arm_fire;

  genvar index;
  generate
    for (index = 0; index < NUM_CMP; index = index + 1) begin : g_slot
      wire [SINCE_W-1:0] count_target;
      wire [SINCE_W-1:0] since_now;
      wire [  SINCE_W:0] since_plus_one;

      assign and_next[index] = slot_cfg[index*32+`APRON_WATCH_SLOT_AND_NEXT];
      assign seq_en[index] = slot_cfg[index*32+`APRON_WATCH_SLOT_SEQ_EN];
      assign out_en[index] = slot_cfg[index*32+`APRON_WATCH_SLOT_OUT_EN];
      assign arm_slots[index*IDX_W+:IDX_W] = slot_cfg[index*32+`APRON_WATCH_SLOT_ARM_LSB+:IDX_W];
      assign count_target = slot_cfg[index*32+`APRON_WATCH_SLOT_COUNT_LSB+:SINCE_W];
      assign since_now = since_reg[index*SINCE_W+:SINCE_W];

      // The neighbour of the last slot is slot 0 (with one slot, itself).
      assign neighbour_hit[index] = cmp_hit[(index+1)%NUM_CMP];
      // State of a disabled slot reads zero even in the first cycle after its disable.
      assign armed_now[index] = slot_enable[index] && seq_en[index] && armed_reg[index];
      assign slot_qual_hit[index] = slot_enable[index] && cmp_hit[index]
                                 && (!and_next[index] || neighbour_hit[index])
                                 && (!seq_en[index] || armed_now[index]);
      // Compared one bit wider, so a saturated count never equals a target again.
      assign since_plus_one = {1'b0, since_now} + SINCE_WIDE_ONE;
      assign count_reached[index] = (count_target == SINCE_ZERO)
                                 || (since_plus_one == {1'b0, count_target});
      assign slot_fire[index] = slot_qual_hit[index] && count_reached[index];
      assign slot_hit[index] = slot_fire[index] && out_en[index];
      assign hits_since_enable[index*SINCE_W+:SINCE_W] = slot_enable[index] ? since_now
                                                                            : SINCE_ZERO;
      assign slot_armed[index] = armed_now[index];
    end
  endgenerate

  // The fire of each slot's ARM_SLOT (ARM_SLOT < NUM_CMP is enforced by the register map).
  integer step;
  integer first;

  always @* begin
    arm_fire = {NUM_CMP{1'b0}};
    for (step = 0; step < NUM_CMP; step = step + 1) begin
      for (first = 0; first < NUM_CMP; first = first + 1) begin
        if (arm_slots[step*IDX_W+:IDX_W] == first[IDX_W-1:0]) begin
          arm_fire[step] = slot_fire[first];
        end
      end
    end
  end

  // ---------------------------------------------------------------- counts and sequencer
  // A fire of ARM_SLOT arms the slot from the next cycle for W cycles (W = 0: until its own
  // fire); a new arming restarts the window and wins over the disarming by the own fire.
  integer slot;
  reg [SINCE_W-1:0] since_slot;
  reg [WINDOW_W-1:0] window_slot;
  reg [WINDOW_W-1:0] window_cfg;

  always @* begin
    since_next  = since_reg;
    armed_next  = armed_reg;
    window_next = window_reg;
    for (slot = 0; slot < NUM_CMP; slot = slot + 1) begin
      since_slot  = since_reg[slot*SINCE_W+:SINCE_W];
      window_slot = window_reg[slot*WINDOW_W+:WINDOW_W];
      window_cfg  = slot_window[slot*WINDOW_W+:WINDOW_W];
      if (!slot_enable[slot]) begin
        since_next[slot*SINCE_W+:SINCE_W] = SINCE_ZERO;
      end else if (slot_qual_hit[slot] && (since_slot != SINCE_SAT)) begin
        since_next[slot*SINCE_W+:SINCE_W] = since_slot + SINCE_ONE;
      end
      if (!slot_enable[slot] || !seq_en[slot]) begin
        armed_next[slot] = 1'b0;
        window_next[slot*WINDOW_W+:WINDOW_W] = WINDOW_ZERO;
      end else if (arm_fire[slot]) begin
        armed_next[slot] = 1'b1;
        window_next[slot*WINDOW_W+:WINDOW_W] = window_cfg;
      end else if (slot_fire[slot]) begin
        armed_next[slot] = 1'b0;
      end else if (armed_reg[slot] && (window_cfg != WINDOW_ZERO)) begin
        // The last cycle of the window is the one that finds one cycle left.
        window_next[slot*WINDOW_W+:WINDOW_W] = window_slot - WINDOW_ONE;
        if (window_slot == WINDOW_ONE) begin
          armed_next[slot] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- capture candidate
  // The lowest-numbered slot hit gives the capture its slot and pc.
  assign cand_valid = |slot_hit;
  assign cand_mask  = slot_hit;

  integer pick;

  always @* begin
    cand_slot     = {IDX_W{1'b0}};
    cand_pc       = {XLEN{1'b0}};
    cand_pc_valid = 1'b0;
    for (pick = NUM_CMP - 1; pick >= 0; pick = pick - 1) begin
      if (slot_hit[pick]) begin
        cand_slot     = pick[IDX_W-1:0];
        cand_pc       = event_pc[pick*XLEN+:XLEN];
        cand_pc_valid = event_pc_valid[pick];
      end
    end
  end

  assign trig_pulse = trig_pulse_reg;
  assign trig_out   = trig_out_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg      <= {(NUM_CMP * SINCE_W) {1'b0}};
      armed_reg      <= {NUM_CMP{1'b0}};
      window_reg     <= {(NUM_CMP * WINDOW_W) {1'b0}};
      trig_pulse_reg <= {NUM_CMP{1'b0}};
      trig_out_reg   <= 1'b0;
    end else begin
      since_reg      <= since_next;
      armed_reg      <= armed_next;
      window_reg     <= window_next;
      trig_pulse_reg <= slot_fire;
      trig_out_reg   <= |slot_hit;
    end
  end

endmodule
