// Bound checkers of the trackers (doc/axi_check.rst, "Write tracker", "Read tracker",
// "Synchronisation"): the tracked counts stay within the capacity, the address and data
// positions are prefixes of the write list, a paused or unsynchronised direction holds no list,
// every tracker rule and completion needs its beat and a tracking cycle, and the sync wait is
// entered and left only as specified, with its quiet count.
module apron_axi_check_wtrack_sva #(
    parameter integer ADDR_W     = 32,
    parameter integer ID_W       = 4,
    parameter integer MAX_WRITES = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              cap_aresetn,
    input wire              cap_awvalid,
    input wire              cap_wvalid,
    input wire              cap_bvalid,
    input wire              cap_wlast,
    input wire              aw_fire,
    input wire              w_fire,
    input wire              b_fire,
    input wire [      15:0] resp_timeout,
    input wire [       4:0] count_reg,
    input wire [       4:0] addr_pos_reg,
    input wire [       4:0] data_pos_reg,
    input wire              paused_reg,
    input wire [       7:0] addr_pend_reg,
    input wire [       8:0] data_pend_reg,
    input wire              w_open_reg,
    input wire              sync_wait_reg,
    input wire [      15:0] quiet_reg,
    input wire              rule_last_lead,
    input wire              rule_no_burst,
    input wire              rule_last,
    input wire              rule_strb,
    input wire              rule_b_no_write,
    input wire              rule_b_exokay,
    input wire              rule_overflow,
    input wire              overflow_on_aw,
    input wire              rule_timeout,
    input wire [  ID_W-1:0] w_info_id,
    input wire [ADDR_W-1:0] w_info_addr,
    input wire [       8:0] w_info_beat,
    input wire [ADDR_W-1:0] b_info_addr,
    input wire              complete
);
  wire tracking = cap_aresetn && !paused_reg && !sync_wait_reg;

  // The specification's quiet run and pending ranges, recomputed in integers.
  wire [15:0] quiet_len = (resp_timeout != 16'd0) ? resp_timeout : 16'd256;
  wire any_valid = cap_awvalid || cap_wvalid || cap_bvalid;
  wire quiet_complete = !any_valid && (int'(quiet_reg) + 1 >= int'(quiet_len));
  int addr_pend_after;
  int data_pend_after;
  assign addr_pend_after = int'(addr_pend_reg) + int'(aw_fire) - int'(b_fire);
  assign data_pend_after = int'($signed(data_pend_reg)) + int'(aw_fire) - int'(w_fire && cap_wlast);
  wire pend_leaves = addr_pend_after < 0 || addr_pend_after > 255
                  || data_pend_after < -255 || data_pend_after > 255;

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
  else $error("axi_check wtrack: a tracker rule in a port-reset, paused or sync-wait cycle");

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
      !cap_aresetn |=> count_reg == 5'd0 && !paused_reg && !sync_wait_reg)
  else $error("axi_check wtrack: a port reset left writes tracked or unsynchronised");

  a_not_paused_and_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !(paused_reg && sync_wait_reg))
  else $error("axi_check wtrack: paused and in the sync wait at once");

  a_sync_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg |-> count_reg == 5'd0 && addr_pos_reg == 5'd0 && data_pos_reg == 5'd0
      && addr_pend_reg == 8'd0 && data_pend_reg == 9'd0 && !w_open_reg)
  else $error("axi_check wtrack: a list or pending count in the sync wait");

  a_sync_info_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg |-> w_info_id == '0 && w_info_addr == '0 && w_info_beat == 9'd0
      && b_info_addr == '0)
  else $error("axi_check wtrack: a tracker-derived info field in the sync wait");

  a_sync_starts_after_reset :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> sync_wait_reg && !paused_reg)
  else $error("axi_check wtrack: not in the sync wait after reset");

  a_sync_leaves_only_when_synchronised :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg && cap_aresetn && !quiet_complete |=> sync_wait_reg)
  else $error("axi_check wtrack: left the sync wait without a port reset or a quiet run");

  a_sync_leaves_when_synchronised :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg && (!cap_aresetn || quiet_complete) |=> !sync_wait_reg && !paused_reg)
  else $error("axi_check wtrack: stayed in the sync wait after a port reset or a quiet run");

  a_sync_entered_by_leaving_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sync_wait_reg && !(paused_reg && cap_aresetn && pend_leaves) |=> !sync_wait_reg)
  else $error("axi_check wtrack: entered the sync wait with every pending count in range");

  a_range_leaves_to_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      paused_reg && cap_aresetn && pend_leaves |=> sync_wait_reg && !paused_reg)
  else $error("axi_check wtrack: a pending count left its range and the direction stayed paused");

  a_quiet_only_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_wait_reg |-> quiet_reg == 16'd0)
  else $error("axi_check wtrack: quiet count %0d outside the sync wait", quiet_reg);

  a_quiet_restarts_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n) any_valid |=> quiet_reg == 16'd0)
  else $error("axi_check wtrack: quiet count %0d after a VALID", quiet_reg);

  a_quiet_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg && cap_aresetn && !any_valid && !quiet_complete |=> quiet_reg == $past(
      quiet_reg
  ) + 16'd1)
  else $error("axi_check wtrack: quiet count %0d did not count a quiet cycle", quiet_reg);

  c_paused :
  cover property (@(posedge clk) disable iff (!rst_n) rule_overflow);
  c_lead :
  cover property (@(posedge clk) disable iff (!rst_n) data_pos_reg > addr_pos_reg);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg == 5'(MAX_WRITES));
  c_sync_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) sync_wait_reg && cap_aresetn && quiet_complete);
  c_range_to_sync :
  cover property (@(posedge clk) disable iff (!rst_n) paused_reg && cap_aresetn && pend_leaves);

endmodule

module apron_axi_check_rtrack_sva #(
    parameter integer ADDR_W    = 32,
    parameter integer MAX_READS = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              cap_aresetn,
    input wire              cap_arvalid,
    input wire              cap_rvalid,
    input wire              ar_fire,
    input wire              r_fire,
    input wire              cap_rlast,
    input wire [      15:0] resp_timeout,
    input wire [       4:0] count_reg,
    input wire              paused_reg,
    input wire [       7:0] pend_reg,
    input wire              sync_wait_reg,
    input wire [      15:0] quiet_reg,
    input wire              rule_no_read,
    input wire              rule_last,
    input wire              rule_exokay,
    input wire              rule_overflow,
    input wire              rule_timeout,
    input wire [ADDR_W-1:0] r_info_addr,
    input wire [       8:0] r_info_beat,
    input wire              complete
);
  wire tracking = cap_aresetn && !paused_reg && !sync_wait_reg;

  // The specification's quiet run and READ_PENDING range, recomputed in integers.
  wire [15:0] quiet_len = (resp_timeout != 16'd0) ? resp_timeout : 16'd256;
  wire any_valid = cap_arvalid || cap_rvalid;
  wire quiet_complete = !any_valid && (int'(quiet_reg) + 1 >= int'(quiet_len));
  int pend_after;
  assign pend_after = int'(pend_reg) + int'(ar_fire) - int'(r_fire && cap_rlast);
  wire pend_leaves = pend_after < 0 || pend_after > 255;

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
  else $error("axi_check rtrack: a tracker rule in a port-reset, paused or sync-wait cycle");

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

  a_paused_pending :
  assert property (@(posedge clk) disable iff (!rst_n) paused_reg |-> pend_reg != 8'd0)
  else $error("axi_check rtrack: paused with READ_PENDING 0");

  a_port_reset_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cap_aresetn |=> count_reg == 5'd0 && !paused_reg && !sync_wait_reg)
  else $error("axi_check rtrack: a port reset left reads tracked or unsynchronised");

  a_not_paused_and_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !(paused_reg && sync_wait_reg))
  else $error("axi_check rtrack: paused and in the sync wait at once");

  a_sync_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg |-> count_reg == 5'd0 && pend_reg == 8'd0)
  else $error("axi_check rtrack: a list or READ_PENDING in the sync wait");

  a_sync_info_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg |-> r_info_addr == '0 && r_info_beat == 9'd0)
  else $error("axi_check rtrack: a tracker-derived info field in the sync wait");

  a_sync_starts_after_reset :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> sync_wait_reg && !paused_reg)
  else $error("axi_check rtrack: not in the sync wait after reset");

  a_sync_leaves_only_when_synchronised :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg && cap_aresetn && !quiet_complete |=> sync_wait_reg)
  else $error("axi_check rtrack: left the sync wait without a port reset or a quiet run");

  a_sync_leaves_when_synchronised :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg && (!cap_aresetn || quiet_complete) |=> !sync_wait_reg && !paused_reg)
  else $error("axi_check rtrack: stayed in the sync wait after a port reset or a quiet run");

  a_sync_entered_by_leaving_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sync_wait_reg && !(paused_reg && cap_aresetn && pend_leaves) |=> !sync_wait_reg)
  else $error("axi_check rtrack: entered the sync wait with READ_PENDING in range");

  a_range_leaves_to_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      paused_reg && cap_aresetn && pend_leaves |=> sync_wait_reg && !paused_reg)
  else $error("axi_check rtrack: READ_PENDING left its range and the direction stayed paused");

  a_quiet_only_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_wait_reg |-> quiet_reg == 16'd0)
  else $error("axi_check rtrack: quiet count %0d outside the sync wait", quiet_reg);

  a_quiet_restarts_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n) any_valid |=> quiet_reg == 16'd0)
  else $error("axi_check rtrack: quiet count %0d after a VALID", quiet_reg);

  a_quiet_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_wait_reg && cap_aresetn && !any_valid && !quiet_complete |=> quiet_reg == $past(
      quiet_reg
  ) + 16'd1)
  else $error("axi_check rtrack: quiet count %0d did not count a quiet cycle", quiet_reg);

  c_sync_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) sync_wait_reg && cap_aresetn && quiet_complete);
  c_range_to_sync :
  cover property (@(posedge clk) disable iff (!rst_n) paused_reg && cap_aresetn && pend_leaves);
  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg >= 5'd2 && complete);
  c_paused :
  cover property (@(posedge clk) disable iff (!rst_n) rule_overflow);

endmodule
