// Bound checkers of the trackers (doc/axi_check.rst, "Write tracker", "Read tracker"): the
// tracked counts stay within the capacity, the address and data positions are prefixes of the
// write list, a paused direction holds no list, and every tracker rule and completion needs
// its beat and a tracking cycle.
module apron_axi_check_wtrack_sva #(
    parameter integer MAX_WRITES = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       cap_aresetn,
    input wire       aw_fire,
    input wire       w_fire,
    input wire       b_fire,
    input wire [4:0] count_reg,
    input wire [4:0] addr_pos_reg,
    input wire [4:0] data_pos_reg,
    input wire       paused_reg,
    input wire       rule_last_lead,
    input wire       rule_no_burst,
    input wire       rule_last,
    input wire       rule_strb,
    input wire       rule_b_no_write,
    input wire       rule_b_exokay,
    input wire       rule_overflow,
    input wire       overflow_on_aw,
    input wire       rule_timeout,
    input wire       complete
);
  wire tracking = cap_aresetn && !paused_reg;

  a_count_in_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 5'(MAX_WRITES))
  else $error("axi_check wtrack: %0d writes tracked", count_reg);

  a_positions_are_prefixes :
  assert property (@(posedge clk) disable iff (!rst_n)
      addr_pos_reg <= count_reg && data_pos_reg <= count_reg)
  else $error("axi_check wtrack: positions %0d, %0d of %0d", addr_pos_reg, data_pos_reg, count_reg);

  // Every tracked write has its address or data, or is the one whose data has begun.
  a_no_empty_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg <= ((addr_pos_reg > data_pos_reg) ? addr_pos_reg : data_pos_reg) + 5'd1)
  else $error("axi_check wtrack: a tracked write with neither address nor data");

  a_paused_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      paused_reg |-> count_reg == 5'd0 && addr_pos_reg == 5'd0 && data_pos_reg == 5'd0)
  else $error("axi_check wtrack: a list while paused");

  a_rules_need_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rule_last_lead || rule_no_burst || rule_last || rule_strb || rule_b_no_write
       || rule_b_exokay || rule_overflow || rule_timeout || complete) |-> tracking)
  else $error("axi_check wtrack: a tracker rule in a port-reset or paused cycle");

  a_rules_need_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(rule_last || rule_strb || rule_no_burst) || w_fire)
      && (!(rule_b_no_write || rule_b_exokay || complete) || b_fire)
      && (!(rule_last_lead || overflow_on_aw) || aw_fire)
      && (!rule_overflow || aw_fire || w_fire))
  else $error("axi_check wtrack: a beat rule without its beat");

  a_overflow_pauses :
  assert property (@(posedge clk) disable iff (!rst_n) rule_overflow |=> paused_reg)
  else $error("axi_check wtrack: an overflow that did not pause");

  a_one_fate_per_w_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rule_no_burst && (rule_last || rule_strb || rule_overflow)))
  else $error("axi_check wtrack: a dropped W beat also judged");

  a_port_reset_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cap_aresetn |=> count_reg == 5'd0 && !paused_reg)
  else $error("axi_check wtrack: a port reset left writes tracked");

  c_paused :
  cover property (@(posedge clk) disable iff (!rst_n) rule_overflow);
  c_lead :
  cover property (@(posedge clk) disable iff (!rst_n) data_pos_reg > addr_pos_reg);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg == 5'(MAX_WRITES));

endmodule

module apron_axi_check_rtrack_sva #(
    parameter integer MAX_READS = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       cap_aresetn,
    input wire       ar_fire,
    input wire       r_fire,
    input wire       cap_rlast,
    input wire [4:0] count_reg,
    input wire       paused_reg,
    input wire       rule_no_read,
    input wire       rule_last,
    input wire       rule_exokay,
    input wire       rule_overflow,
    input wire       rule_timeout,
    input wire       complete
);
  wire tracking = cap_aresetn && !paused_reg;

  a_count_in_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 5'(MAX_READS))
  else $error("axi_check rtrack: %0d reads tracked", count_reg);

  a_paused_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) paused_reg |-> count_reg == 5'd0)
  else $error("axi_check rtrack: a list while paused");

  a_rules_need_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rule_no_read || rule_last || rule_exokay || rule_overflow || rule_timeout || complete)
      |-> tracking)
  else $error("axi_check rtrack: a tracker rule in a port-reset or paused cycle");

  a_rules_need_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(rule_no_read || rule_last || rule_exokay) || r_fire)
      && (!complete || (r_fire && cap_rlast)) && (!rule_overflow || ar_fire))
  else $error("axi_check rtrack: a beat rule without its beat");

  a_no_read_not_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_no_read |-> !(rule_last || rule_exokay || complete))
  else $error("axi_check rtrack: a dropped R beat also judged");

  a_overflow_pauses :
  assert property (@(posedge clk) disable iff (!rst_n) rule_overflow |=> paused_reg)
  else $error("axi_check rtrack: an overflow that did not pause");

  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      tracking
  ) && !$past(
      rule_overflow
  ) |-> count_reg == $past(
      count_reg
  ) + 5'($past(
      ar_fire
  )) - 5'($past(
      complete
  )))
  else $error("axi_check rtrack: count %0d does not follow the beats", count_reg);

  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg >= 5'd2 && complete);
  c_paused :
  cover property (@(posedge clk) disable iff (!rst_n) rule_overflow);

endmodule
