// Bound checker of apron_watch_slots (doc/watch.rst, "Trigger slots"): a disabled slot never
// fires and is not armed, a second step never fires in the cycle of its first step or before
// it (nor after its window), a counted slot fires once per enable, and the registered
// outputs follow the fires of the previous cycle.
`include "apron_watch_defs.vh"

module apron_watch_slots_sva #(
    parameter integer NUM_CMP = 4,
    parameter integer XLEN    = 32
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire [                      NUM_CMP-1:0] cmp_hit,
    input wire [                      NUM_CMP-1:0] slot_enable,
    input wire [                   NUM_CMP*32-1:0] slot_cfg,
    input wire [NUM_CMP*`APRON_WATCH_WINDOW_W-1:0] slot_window,
    input wire [                      NUM_CMP-1:0] slot_qual_hit,
    input wire [                      NUM_CMP-1:0] slot_fire,
    input wire [                      NUM_CMP-1:0] slot_hit,
    input wire [                      NUM_CMP-1:0] trig_pulse,
    input wire                                     trig_out,
    input wire [ NUM_CMP*`APRON_WATCH_SINCE_W-1:0] hits_since_enable,
    input wire [                      NUM_CMP-1:0] slot_armed
);
  localparam integer WindowW = `APRON_WATCH_WINDOW_W;
  localparam integer SinceW = `APRON_WATCH_SINCE_W;
  localparam integer SlotIndexW = (NUM_CMP > 1) ? $clog2(NUM_CMP) : 1;

  a_pulse_is_last_fire :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> trig_pulse == $past(
      slot_fire
  ))
  else
    $error(
        "watch slots: trig_pulse %b, fires of the previous cycle %b", trig_pulse, $past(slot_fire)
    );

  a_out_is_last_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> trig_out == ($past(
      slot_hit
  ) != 0))
  else $error("watch slots: trig_out %b", trig_out);

  a_outputs_after_reset :
  assert property (@(posedge clk) !rst_n |=> trig_pulse == '0 && !trig_out)
  else $error("watch slots: outputs after reset");

  genvar g;
  generate
    for (g = 0; g < NUM_CMP; g = g + 1) begin : g_slot
      wire seq_en = slot_cfg[g*32+`APRON_WATCH_SLOT_SEQ_EN];
      wire out_en = slot_cfg[g*32+`APRON_WATCH_SLOT_OUT_EN];
      wire [2:0] arm_slot = slot_cfg[g*32+`APRON_WATCH_SLOT_ARM_LSB+:3];
      wire [15:0] count = slot_cfg[g*32+`APRON_WATCH_SLOT_COUNT_LSB+:16];
      wire [WindowW-1:0] window = slot_window[g*WindowW+:WindowW];
      // ARM_SLOT is 3 bits at every NUM_CMP: the index keeps the low bits, used only in range
      wire [SlotIndexW-1:0] arm_index = arm_slot[SlotIndexW-1:0];
      wire arm_fire = int'(arm_slot) < NUM_CMP && slot_fire[arm_index];

      // The first step as the document defines it: a fire of ARM_SLOT in an earlier cycle
      // while the slot was enabled, not yet consumed by the slot's own fire, inside the window.
      bit first_step_seen;
      int unsigned cycles_left;
      bit fired_since_enable;

      a_disabled_never_fires :
      assert property (@(posedge clk) disable iff (!rst_n) slot_fire[g] |-> slot_enable[g])
      else $error("watch slots: slot %0d fired while disabled", g);

      a_disabled_not_armed :
      assert property (@(posedge clk) disable iff (!rst_n)
          !slot_enable[g] |-> !slot_armed[g] && hits_since_enable[g*SinceW+:SinceW] == '0)
      else $error("watch slots: slot %0d disabled but armed or counting", g);

      a_fire_is_qualified_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_fire[g] |-> slot_qual_hit[g] && cmp_hit[g])
      else $error("watch slots: slot %0d fired without a qualified hit", g);

      a_hit_is_fire_with_out_en :
      assert property (@(posedge clk) disable iff (!rst_n) slot_hit[g] == (slot_fire[g] && out_en))
      else $error("watch slots: slot %0d hit %b", g, slot_hit[g]);

      a_unarmed_without_seq :
      assert property (@(posedge clk) disable iff (!rst_n) !seq_en |-> !slot_armed[g])
      else $error("watch slots: slot %0d armed without SEQ_EN", g);

      a_second_step_after_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_fire[g] && seq_en |-> first_step_seen && slot_armed[g])
      else $error("watch slots: second step %0d fired before its first step", g);

      a_armed_only_after_first :
      assert property (@(posedge clk) disable iff (!rst_n) slot_armed[g] |-> first_step_seen)
      else $error("watch slots: slot %0d armed with no first step", g);

      a_count_fires_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_fire[g] && count != 16'd0 |-> !fired_since_enable)
      else $error("watch slots: slot %0d with COUNT %0d fired twice in one enable", g, count);

      c_second_step :
      cover property (@(posedge clk) disable iff (!rst_n) slot_fire[g] && seq_en);

      always @(posedge clk) begin
        if (!rst_n || !slot_enable[g]) begin
          first_step_seen <= 1'b0;
          cycles_left <= 0;
          fired_since_enable <= 1'b0;
        end else begin
          if (slot_fire[g]) fired_since_enable <= 1'b1;
          if (seq_en && arm_fire) begin
            first_step_seen <= 1'b1;
            cycles_left <= 32'(window);
          end else if (slot_fire[g]) begin
            first_step_seen <= 1'b0;
          end else if (first_step_seen && window != 0) begin
            cycles_left <= cycles_left - 1;
            if (cycles_left == 1) first_step_seen <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule

bind apron_watch_slots apron_watch_slots_sva #(
    .NUM_CMP(NUM_CMP),
    .XLEN   (XLEN)
) u_watch_slots_sva (.*);
