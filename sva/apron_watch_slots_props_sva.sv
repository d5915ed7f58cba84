// Bound checker of apron_watch_slots' proved properties (formal/apron_watch_slots_fv.sv proves
// them unbounded): a disabled slot never fires, is not armed and counts nothing; a second step
// fires only after its first step and inside its window; the Kth-hit rule with the saturating
// hit count since enable; trig_pulse, trig_out and the capture candidate, against a model of
// doc/watch.rst, "Trigger slots".
`include "apron_watch_defs.vh"

module apron_watch_slots_props_sva #(
    parameter integer NUM_CMP = 4,
    parameter integer XLEN    = 32
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                      NUM_CMP-1:0] cmp_hit,
    input logic [                 NUM_CMP*XLEN-1:0] event_pc,
    input logic [                      NUM_CMP-1:0] event_pc_valid,
    input logic [                      NUM_CMP-1:0] slot_enable,
    input logic [                   NUM_CMP*32-1:0] slot_cfg,
    input logic [NUM_CMP*`APRON_WATCH_WINDOW_W-1:0] slot_window,
    input logic [                      NUM_CMP-1:0] slot_qual_hit,
    input logic [                      NUM_CMP-1:0] slot_fire,
    input logic [                      NUM_CMP-1:0] slot_hit,
    input logic [                      NUM_CMP-1:0] trig_pulse,
    input logic                                     trig_out,
    input logic                                     cand_valid,
    input logic [                      NUM_CMP-1:0] cand_mask,
    input logic [      `APRON_WATCH_SLOT_IDX_W-1:0] cand_slot,
    input logic [                         XLEN-1:0] cand_pc,
    input logic                                     cand_pc_valid,
    input logic [ NUM_CMP*`APRON_WATCH_SINCE_W-1:0] hits_since_enable,
    input logic [                      NUM_CMP-1:0] slot_armed
);

  localparam int WindowW = `APRON_WATCH_WINDOW_W;
  localparam int SinceW = `APRON_WATCH_SINCE_W;
  localparam int SinceSat = 65535;

  // The model's state is valid once a reset has been seen.
  bit model_valid = 1'b0;
  wire [NUM_CMP-1:0] model_fire;
  wire [NUM_CMP-1:0] model_hit;
  logic [NUM_CMP-1:0] model_fire_prev;
  logic [NUM_CMP-1:0] model_hit_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= 1'b1;
      model_fire_prev <= '0;
      model_hit_prev <= '0;
    end else begin
      model_fire_prev <= model_fire;
      model_hit_prev  <= model_hit;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_CMP; g = g + 1) begin : g_slot
      wire and_next = slot_cfg[g*32+`APRON_WATCH_SLOT_AND_NEXT];
      wire seq_en = slot_cfg[g*32+`APRON_WATCH_SLOT_SEQ_EN];
      wire out_en = slot_cfg[g*32+`APRON_WATCH_SLOT_OUT_EN];
      wire [2:0] arm_slot = slot_cfg[g*32+`APRON_WATCH_SLOT_ARM_LSB+:3];
      wire [15:0] count = slot_cfg[g*32+`APRON_WATCH_SLOT_COUNT_LSB+:16];
      wire [WindowW-1:0] window = slot_window[g*WindowW+:WindowW];
      wire [SinceW-1:0] hits_out = hits_since_enable[g*SinceW+:SinceW];

      // Hits since enable (saturating), a first step seen and not yet consumed, the cycles
      // left of its window, a counted fire seen since enable.
      int unsigned since;
      bit first_step;
      int unsigned cycles_left;
      bit fired_once;
      logic armed;
      logic qual;
      logic fire;
      logic arm_fire;

      assign model_fire[g] = fire;
      assign model_hit[g]  = fire && out_en;

      always_comb begin
        armed = slot_enable[g] && seq_en && first_step && (window == '0 || cycles_left != 0);
        qual = slot_enable[g] && cmp_hit[g] && (!and_next || cmp_hit[(g+1)%NUM_CMP]) &&
            (!seq_en || armed);
        // The Kth qualified hit since enable finds K - 1 hits before it.
        fire = qual && (count == 16'd0 || since == 32'(count) - 1);
        arm_fire = 1'b0;
        for (int first = 0; first < NUM_CMP; first++) begin
          if (int'(arm_slot) == first) arm_fire = model_fire[first];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !slot_enable[g]) begin
          since <= 0;
          fired_once <= 1'b0;
        end else begin
          if (qual && since != SinceSat) since <= since + 1;
          if (fire && count != 16'd0) fired_once <= 1'b1;
        end
        if (!rst_n || !slot_enable[g] || !seq_en) begin
          first_step  <= 1'b0;
          cycles_left <= 0;
        end else if (arm_fire) begin
          first_step  <= 1'b1;
          cycles_left <= 32'(window);
        end else begin
          if (fire) first_step <= 1'b0;
          if (cycles_left != 0) cycles_left <= cycles_left - 1;
        end
      end

      // The register map's write lock, which the proof takes as given: the configuration
      // changes only into a cycle in which the slot is disabled (compared with the previous
      // cycle's copy, taken outside reset).
      logic [31:0] cfg_prev;
      logic [WindowW-1:0] window_prev;
      bit prev_valid = 1'b0;

      always_ff @(posedge clk) begin
        prev_valid  <= rst_n;
        cfg_prev    <= slot_cfg[g*32+:32];
        window_prev <= window;
      end

      a_props_cfg_locked :
      assert property (@(posedge clk) disable iff (!rst_n)
          prev_valid && slot_enable[g] |-> slot_cfg[g*32+:32] == cfg_prev && window == window_prev)
      else $error("watch slots: slot %0d configuration changed while enabled", g);

      a_props_arm_slot_legal :
      assert property (@(posedge clk) disable iff (!rst_n) int'(arm_slot) < NUM_CMP)
      else $error("watch slots: slot %0d ARM_SLOT %0d", g, arm_slot);

      a_props_disabled_never_fires :
      assert property (@(posedge clk) disable iff (!rst_n) !slot_enable[g] |-> !slot_fire[g])
      else $error("watch slots: slot %0d fired while disabled", g);

      a_props_disabled_state_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          !slot_enable[g] |-> !slot_armed[g] && hits_out == '0)
      else $error("watch slots: slot %0d disabled but armed or counting", g);

      a_props_second_step_after_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid && slot_fire[g] && seq_en |-> first_step)
      else $error("watch slots: second step %0d fired before its first step", g);

      a_props_second_step_in_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid && slot_fire[g] && seq_en && window != '0 |-> cycles_left != 0)
      else $error("watch slots: second step %0d fired outside its window", g);

      a_props_armed_exact :
      assert property (@(posedge clk) disable iff (!rst_n) model_valid |-> slot_armed[g] == armed)
      else $error("watch slots: slot %0d armed %b, expected %b", g, slot_armed[g], armed);

      a_props_kth_hit_fires :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid && qual && count != 16'd0 && since == 32'(count) - 1 |-> slot_fire[g])
      else $error("watch slots: slot %0d missed its hit %0d", g, count);

      a_props_fires_only_on_kth :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid && slot_fire[g] && count != 16'd0 |-> since == 32'(count) - 1)
      else $error("watch slots: slot %0d fired on hit %0d, COUNT %0d", g, since + 1, count);

      a_props_counted_fires_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid && slot_fire[g] && count != 16'd0 |-> !fired_once)
      else $error("watch slots: slot %0d with COUNT %0d fired twice in one enable", g, count);

      a_props_since_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid |-> 32'(hits_out) == (slot_enable[g] ? since : 0))
      else $error("watch slots: slot %0d hits since enable %0d, expected %0d", g, hits_out, since);

      a_props_since_stays_saturated :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_enable[g] && hits_out == 16'hFFFF ##1 slot_enable[g] |-> hits_out == 16'hFFFF)
      else $error("watch slots: slot %0d hit count left saturation", g);

      a_props_qual_exact :
      assert property (@(posedge clk) disable iff (!rst_n) model_valid |-> slot_qual_hit[g] == qual)
      else $error("watch slots: slot %0d qualified hit %b, expected %b", g, slot_qual_hit[g], qual);

      a_props_fire_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid |-> slot_fire[g] == model_fire[g])
      else $error("watch slots: slot %0d fire %b, expected %b", g, slot_fire[g], model_fire[g]);

      a_props_hit_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          model_valid |-> slot_hit[g] == model_hit[g])
      else $error("watch slots: slot %0d hit %b, expected %b", g, slot_hit[g], model_hit[g]);
    end
  endgenerate

  // The capture candidate: the lowest-numbered slot hit, with its event pc.
  int lowest;
  always_comb begin
    lowest = 0;
    for (int pick = NUM_CMP - 1; pick >= 0; pick--) if (model_hit[pick]) lowest = pick;
  end

  a_props_pulse_is_last_fire :
  assert property (@(posedge clk) model_valid |-> trig_pulse == model_fire_prev)
  else $error("watch slots: trig_pulse %b, expected %b", trig_pulse, model_fire_prev);

  a_props_out_is_last_hit :
  assert property (@(posedge clk) model_valid |-> trig_out == (model_hit_prev != '0))
  else $error("watch slots: trig_out %b, hits of the previous cycle %b", trig_out, model_hit_prev);

  a_props_cand_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid |-> cand_valid == (model_hit != '0))
  else $error("watch slots: cand_valid %b", cand_valid);

  a_props_cand_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid && cand_valid |-> cand_mask == model_hit && int'(cand_slot) == lowest &&
      cand_pc == event_pc[lowest*XLEN+:XLEN] && cand_pc_valid == event_pc_valid[lowest])
  else $error("watch slots: capture candidate slot %0d, expected %0d", cand_slot, lowest);

endmodule

bind apron_watch_slots apron_watch_slots_props_sva #(
    .NUM_CMP(NUM_CMP),
    .XLEN   (XLEN)
) u_watch_slots_props_sva (.*);
