// Test-plan cover points of apron_axi_check (doc/testplan.rst), bound to it: every rule of
// the rule vector, the shapes of the observed traffic (burst types, narrow, unaligned,
// exclusive, data before address, interleaved reads), the paused modes and their drains, the
// sync wait's entries, exits and quiet runs, resets in operation, bus errors by case and clears
// in the cycle of an event. `make coverage` requires each by name.
`include "apron_defs.vh"

module apron_axi_check_cover #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 64,
    parameter integer ID_W   = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     port_aresetn,
    input wire [       ADDR_W-1:0] axi_awaddr,
    input wire [              7:0] axi_awlen,
    input wire [              2:0] axi_awsize,
    input wire [              1:0] axi_awburst,
    input wire                     axi_awlock,
    input wire                     axi_awvalid,
    input wire                     axi_awready,
    input wire                     axi_wlast,
    input wire                     axi_wvalid,
    input wire                     axi_wready,
    input wire                     axi_bvalid,
    input wire                     axi_bready,
    input wire [       ADDR_W-1:0] axi_araddr,
    input wire [              2:0] axi_arsize,
    input wire [              1:0] axi_arburst,
    input wire                     axi_arlock,
    input wire                     axi_arvalid,
    input wire                     axi_arready,
    input wire [         ID_W-1:0] axi_rid,
    input wire                     axi_rlast,
    input wire                     axi_rvalid,
    input wire                     axi_rready,
    // the rule vector of the capture cycle and the trackers' state
    input wire [             48:0] rules,
    input wire                     w_paused,
    input wire                     r_paused,
    input wire                     w_sync_wait,
    input wire                     r_sync_wait,
    input wire [              4:0] w_tracked,
    input wire [              4:0] r_tracked,
    // the quiet run's inputs: RESP_TIMEOUT, CTRL.ENABLE and each direction's quiet count
    input wire [             15:0] resp_timeout,
    input wire                     ctrl_enable,
    input wire [             15:0] w_quiet_count,
    input wire [             15:0] r_quiet_count,
    // the register bus behind the AXI4-Lite slave
    input wire                     reg_wr_en,
    input wire [`APRON_ADDR_W-1:0] reg_wr_addr,
    input wire [             31:0] reg_wr_data,
    input wire [              3:0] reg_wr_strb,
    input wire                     reg_wr_err,
    input wire                     reg_rd_en,
    input wire [`APRON_ADDR_W-1:0] reg_rd_addr,
    input wire                     reg_rd_err,
    input wire                     irq
);

  localparam integer FULL_SIZE = (DATA_W == 32) ? 2 : (DATA_W == 64) ? 3 : 4;

  // The pins as the capture cycle judges them (one register stage, VALIDs reset to 0 and ARESETn
  // to 1), and whether the cycle before was a port-reset cycle.
  logic              c_aresetn;
  logic              c_aresetn_before;
  logic              c_awvalid;
  logic              c_wvalid;
  logic              c_bvalid;
  logic              c_arvalid;
  logic              c_rvalid;
  logic              c_aw_beat;
  logic [ADDR_W-1:0] c_awaddr;
  logic [       7:0] c_awlen;
  logic [       2:0] c_awsize;
  logic [       1:0] c_awburst;
  logic              c_awlock;
  logic              c_w_beat;
  logic              c_wlast;
  logic              c_b_beat;
  logic              c_ar_beat;
  logic [ADDR_W-1:0] c_araddr;
  logic [       2:0] c_arsize;
  logic [       1:0] c_arburst;
  logic              c_arlock;
  logic              c_r_beat;
  logic [  ID_W-1:0] c_rid;
  logic              c_rlast;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_aresetn <= 1'b1;
      c_aresetn_before <= 1'b1;
      c_awvalid <= 1'b0;
      c_wvalid <= 1'b0;
      c_bvalid <= 1'b0;
      c_arvalid <= 1'b0;
      c_rvalid <= 1'b0;
      c_aw_beat <= 1'b0;
      c_w_beat <= 1'b0;
      c_b_beat <= 1'b0;
      c_ar_beat <= 1'b0;
      c_r_beat <= 1'b0;
    end else begin
      c_aresetn <= port_aresetn;
      c_aresetn_before <= c_aresetn;
      c_awvalid <= axi_awvalid;
      c_wvalid <= axi_wvalid;
      c_bvalid <= axi_bvalid;
      c_arvalid <= axi_arvalid;
      c_rvalid <= axi_rvalid;
      c_aw_beat <= port_aresetn && axi_awvalid && axi_awready;
      c_w_beat <= port_aresetn && axi_wvalid && axi_wready;
      c_b_beat <= port_aresetn && axi_bvalid && axi_bready;
      c_ar_beat <= port_aresetn && axi_arvalid && axi_arready;
      c_r_beat <= port_aresetn && axi_rvalid && axi_rready;
    end
    c_awaddr <= axi_awaddr;
    c_awlen <= axi_awlen;
    c_awsize <= axi_awsize;
    c_awburst <= axi_awburst;
    c_awlock <= axi_awlock;
    c_wlast <= axi_wlast;
    c_araddr <= axi_araddr;
    c_arsize <= axi_arsize;
    c_arburst <= axi_arburst;
    c_arlock <= axi_arlock;
    c_rid <= axi_rid;
    c_rlast <= axi_rlast;
  end

  // Data before address: AW beats not yet met by the start of their data burst. A W beat that
  // starts a burst with none waiting (and no AW beat in its cycle) leads its address.
  logic signed [9:0] aw_ahead;
  logic              w_in_burst;
  logic              w_start;
  logic              w_leads;
  assign w_start = c_w_beat && !w_in_burst;
  assign w_leads = w_start && (aw_ahead + (c_aw_beat ? 10'sd1 : 10'sd0)) <= 10'sd0;
  // Interleaved reads: an R beat of another ID than the beat before, which had no RLAST.
  logic            r_open;
  logic [ID_W-1:0] r_open_id;
  always_ff @(posedge clk) begin
    if (!rst_n || !c_aresetn) begin
      aw_ahead <= 10'sd0;
      w_in_burst <= 1'b0;
      r_open <= 1'b0;
      r_open_id <= '0;
    end else begin
      aw_ahead <= aw_ahead + (c_aw_beat ? 10'sd1 : 10'sd0) - (w_start ? 10'sd1 : 10'sd0);
      if (c_w_beat) w_in_burst <= !c_wlast;
      if (c_r_beat) begin
        r_open <= !c_rlast;
        r_open_id <= c_rid;
      end
    end
  end

  // Random initial state: the reset and drain points count only after a first reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // register classes of the map (word addresses)
  function automatic bit is_cfg(input logic [`APRON_ADDR_W-1:0] addr);
    return addr[11:2] == 10'h006 || addr[11:2] == 10'h007 || addr[11:2] == 10'h00A ||
        addr[11:2] == 10'h00B;
  endfunction
  function automatic bit is_read_only(input logic [`APRON_ADDR_W-1:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    return (word >= 12'h100 && word <= 12'h1C0) || word == 12'h000 || word == 12'h004 ||
        word == 12'h008 || word == 12'h014 || (word >= 12'h040 && word <= 12'h064) ||
        (word >= 12'h080 && word <= 12'h090) || (word >= 12'h0A0 && word <= 12'h0B0);
  endfunction
  // The quiet run (Synchronisation): QUIET is RESP_TIMEOUT, else 256; a cycle of the sync wait
  // that is not a port-reset cycle and has none of the direction's VALIDs 1 counts, and the run
  // completes when the count, that cycle included, is QUIET or more.
  wire [16:0] quiet_len = {1'b0, (resp_timeout != 16'd0) ? resp_timeout : 16'd256};
  wire [16:0] w_quiet_with = {1'b0, w_quiet_count} + 17'd1;
  wire [16:0] r_quiet_with = {1'b0, r_quiet_count} + 17'd1;
  wire w_dir_valid = c_awvalid || c_wvalid || c_bvalid;
  wire r_dir_valid = c_arvalid || c_rvalid;
  wire w_run_done = w_sync_wait && c_aresetn && !w_dir_valid && w_quiet_with >= quiet_len;
  wire r_run_done = r_sync_wait && c_aresetn && !r_dir_valid && r_quiet_with >= quiet_len;
  // The handshake rules (reset VALID, VALID drop, payload, READY time-out) of each channel.
  wire [4:0] hs_rules = rules[4:0] | rules[9:5] | rules[14:10] | rules[19:15];
  wire ctrl_write = reg_wr_en && reg_wr_addr[11:2] == 10'h004 && reg_wr_strb[0];
  wire any_rule = |rules;

  // ---------------------------------------------------------------- every rule
  c_rule_aw_reset_valid :
  cover property (@(posedge clk) disable iff (!rst_n) rules[0]);
  c_rule_w_reset_valid :
  cover property (@(posedge clk) disable iff (!rst_n) rules[1]);
  c_rule_b_reset_valid :
  cover property (@(posedge clk) disable iff (!rst_n) rules[2]);
  c_rule_ar_reset_valid :
  cover property (@(posedge clk) disable iff (!rst_n) rules[3]);
  c_rule_r_reset_valid :
  cover property (@(posedge clk) disable iff (!rst_n) rules[4]);
  c_rule_aw_valid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rules[5]);
  c_rule_w_valid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rules[6]);
  c_rule_b_valid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rules[7]);
  c_rule_ar_valid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rules[8]);
  c_rule_r_valid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rules[9]);
  c_rule_aw_payload :
  cover property (@(posedge clk) disable iff (!rst_n) rules[10]);
  c_rule_w_payload :
  cover property (@(posedge clk) disable iff (!rst_n) rules[11]);
  c_rule_b_payload :
  cover property (@(posedge clk) disable iff (!rst_n) rules[12]);
  c_rule_ar_payload :
  cover property (@(posedge clk) disable iff (!rst_n) rules[13]);
  c_rule_r_payload :
  cover property (@(posedge clk) disable iff (!rst_n) rules[14]);
  c_rule_aw_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[15]);
  c_rule_w_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[16]);
  c_rule_b_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[17]);
  c_rule_ar_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[18]);
  c_rule_r_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[19]);
  c_rule_aw_burst_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) rules[20]);
  c_rule_aw_wrap_len :
  cover property (@(posedge clk) disable iff (!rst_n) rules[21]);
  c_rule_aw_wrap_align :
  cover property (@(posedge clk) disable iff (!rst_n) rules[22]);
  c_rule_aw_fixed_len :
  cover property (@(posedge clk) disable iff (!rst_n) rules[23]);
  c_rule_aw_size_wide :
  cover property (@(posedge clk) disable iff (!rst_n) rules[24]);
  c_rule_aw_cross_4k :
  cover property (@(posedge clk) disable iff (!rst_n) rules[25]);
  c_rule_aw_excl :
  cover property (@(posedge clk) disable iff (!rst_n) rules[26]);
  c_rule_aw_cache_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) rules[27]);
  c_rule_ar_burst_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) rules[28]);
  c_rule_ar_wrap_len :
  cover property (@(posedge clk) disable iff (!rst_n) rules[29]);
  c_rule_ar_wrap_align :
  cover property (@(posedge clk) disable iff (!rst_n) rules[30]);
  c_rule_ar_fixed_len :
  cover property (@(posedge clk) disable iff (!rst_n) rules[31]);
  c_rule_ar_size_wide :
  cover property (@(posedge clk) disable iff (!rst_n) rules[32]);
  c_rule_ar_cross_4k :
  cover property (@(posedge clk) disable iff (!rst_n) rules[33]);
  c_rule_ar_excl :
  cover property (@(posedge clk) disable iff (!rst_n) rules[34]);
  c_rule_ar_cache_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) rules[35]);
  c_rule_w_last_lead :
  cover property (@(posedge clk) disable iff (!rst_n) rules[36]);
  c_rule_w_no_burst :
  cover property (@(posedge clk) disable iff (!rst_n) rules[37]);
  c_rule_w_last :
  cover property (@(posedge clk) disable iff (!rst_n) rules[38]);
  c_rule_w_strb :
  cover property (@(posedge clk) disable iff (!rst_n) rules[39]);
  c_rule_b_no_write :
  cover property (@(posedge clk) disable iff (!rst_n) rules[40]);
  c_rule_b_exokay :
  cover property (@(posedge clk) disable iff (!rst_n) rules[41]);
  c_rule_r_no_read :
  cover property (@(posedge clk) disable iff (!rst_n) rules[42]);
  c_rule_r_last :
  cover property (@(posedge clk) disable iff (!rst_n) rules[43]);
  c_rule_r_exokay :
  cover property (@(posedge clk) disable iff (!rst_n) rules[44]);
  c_rule_w_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) rules[45]);
  c_rule_r_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) rules[46]);
  c_rule_w_resp_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[47]);
  c_rule_r_resp_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rules[48]);

  // ---------------------------------------------------------------- traffic shapes
  c_aw_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) c_aw_beat && c_awburst == 2'b00);
  c_aw_incr :
  cover property (@(posedge clk) disable iff (!rst_n) c_aw_beat && c_awburst == 2'b01);
  c_aw_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) c_aw_beat && c_awburst == 2'b10);
  c_ar_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) c_ar_beat && c_arburst == 2'b00);
  c_ar_incr :
  cover property (@(posedge clk) disable iff (!rst_n) c_ar_beat && c_arburst == 2'b01);
  c_ar_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) c_ar_beat && c_arburst == 2'b10);
  c_aw_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) c_aw_beat && 32'(c_awsize) < FULL_SIZE);
  c_ar_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) c_ar_beat && 32'(c_arsize) < FULL_SIZE);
  c_aw_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
      c_aw_beat && c_awburst != 2'b10 && c_awsize != 3'd0 &&
      (c_awaddr[6:0] & 7'((1 << c_awsize) - 1)) != 7'd0);
  c_ar_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
      c_ar_beat && c_arburst != 2'b10 && c_arsize != 3'd0 &&
      (c_araddr[6:0] & 7'((1 << c_arsize) - 1)) != 7'd0);
  c_aw_exclusive :
  cover property (@(posedge clk) disable iff (!rst_n) c_aw_beat && c_awlock && !rules[26]);
  c_ar_exclusive :
  cover property (@(posedge clk) disable iff (!rst_n) c_ar_beat && c_arlock && !rules[34]);
  c_aw_long :
  cover property (@(posedge clk) disable iff (!rst_n) c_aw_beat && c_awburst == 2'b01 && c_awlen > 8'd15);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_leads);
  c_r_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) c_r_beat && r_open && c_rid != r_open_id);

  // ---------------------------------------------------------------- capacity and resets
  c_w_paused :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(w_paused));
  c_r_paused :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(r_paused));
  c_w_drain :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      w_paused
  ) && c_aresetn_before && !w_sync_wait);
  c_r_drain :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      r_paused
  ) && c_aresetn_before && !r_sync_wait);
  // The sync wait: entered from the paused mode by a pending count leaving its range, and left
  // by a quiet run or by a port-reset cycle.
  c_w_pending_range :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      w_paused
  ) && w_sync_wait);
  c_r_pending_range :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      r_paused
  ) && r_sync_wait);
  c_w_sync_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(w_sync_wait) && c_aresetn_before);
  c_r_sync_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(r_sync_wait) && c_aresetn_before);
  c_w_sync_port_reset :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(w_sync_wait) && !c_aresetn_before);
  c_r_sync_port_reset :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(r_sync_wait) && !c_aresetn_before);
  c_port_reset_in_operation :
  cover property (@(posedge clk) disable iff (!rst_n)
      !c_aresetn && c_aresetn_before && (w_tracked != 5'd0 || r_tracked != 5'd0));
  c_checker_reset_in_operation :
  cover property (@(posedge clk) reset_seen && !rst_n && $past(
      rst_n
  ) && (w_tracked != 5'd0 || r_tracked != 5'd0));
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_checker_reset_w_paused :
  cover property (@(posedge clk) reset_seen && !rst_n && $past(rst_n) && w_paused);
  c_checker_reset_r_paused :
  cover property (@(posedge clk) reset_seen && !rst_n && $past(rst_n) && r_paused);

  // ---------------------------------------------------------------- quiet runs of the sync wait
  // One direction synchronised by its quiet run while the other stays in the sync wait.
  c_w_sync_left_r_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) w_run_done && r_sync_wait && !r_run_done);
  c_r_sync_left_w_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) r_run_done && w_sync_wait && !w_run_done);
  // A VALID in the cycle that would have completed the run restarts it.
  c_w_valid_at_quiet_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_sync_wait && c_aresetn && w_dir_valid && w_quiet_with == quiet_len);
  c_r_valid_at_quiet_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_sync_wait && c_aresetn && r_dir_valid && r_quiet_with == quiet_len);
  // Runs completed at the ends of RESP_TIMEOUT's range.
  c_w_quiet_timeout_1 :
  cover property (@(posedge clk) disable iff (!rst_n) w_run_done && resp_timeout == 16'd1);
  c_r_quiet_timeout_1 :
  cover property (@(posedge clk) disable iff (!rst_n) r_run_done && resp_timeout == 16'd1);
  c_w_quiet_timeout_max :
  cover property (@(posedge clk) disable iff (!rst_n) w_run_done && resp_timeout == 16'hFFFF);
  c_r_quiet_timeout_max :
  cover property (@(posedge clk) disable iff (!rst_n) r_run_done && resp_timeout == 16'hFFFF);
  // A run completed with its count past QUIET: QUIET was lowered during it (RESP_TIMEOUT
  // lowered, or set from 0 to less than 256).
  c_w_quiet_past_len :
  cover property (@(posedge clk) disable iff (!rst_n) w_run_done && w_quiet_with > quiet_len);
  c_r_quiet_past_len :
  cover property (@(posedge clk) disable iff (!rst_n) r_run_done && r_quiet_with > quiet_len);
  // A port-reset cycle ends a run already under way.
  c_w_port_reset_mid_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      !c_aresetn && w_sync_wait && w_quiet_count != 16'd0);
  c_r_port_reset_mid_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      !c_aresetn && r_sync_wait && r_quiet_count != 16'd0);
  // Reporting off does not stop the run.
  c_w_quiet_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) w_run_done && !ctrl_enable);
  c_r_quiet_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) r_run_done && !ctrl_enable);
  // Handshake rules and READY time-outs of a direction's channels are judged in its sync wait.
  c_w_sync_hs_rule :
  cover property (@(posedge clk) disable iff (!rst_n) w_sync_wait && (|hs_rules[2:0]));
  c_r_sync_hs_rule :
  cover property (@(posedge clk) disable iff (!rst_n) r_sync_wait && (|hs_rules[4:3]));
  c_w_sync_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) w_sync_wait && (|rules[17:15]));
  c_r_sync_ready_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) r_sync_wait && (|rules[19:18]));

  // ---------------------------------------------------------------- bus errors
  c_slverr_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n) reg_rd_en && reg_rd_err);
  c_slverr_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) reg_wr_en && reg_wr_err && !is_cfg(
      reg_wr_addr
  ) && !is_read_only(
      reg_wr_addr
  ));
  c_slverr_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) reg_wr_en && reg_wr_err && is_read_only(
      reg_wr_addr
  ));
  c_slverr_cfg_enabled :
  cover property (@(posedge clk) disable iff (!rst_n) reg_wr_en && reg_wr_err && is_cfg(
      reg_wr_addr
  ));

  // ---------------------------------------------------------------- clears racing events
  c_clear_capture_with_error :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_write && reg_wr_data[1] && any_rule);
  c_clear_counters_with_error :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_write && reg_wr_data[2] && any_rule);
  c_clear_stats_with_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && reg_wr_data[3] && (c_b_beat || (c_r_beat && c_rlast)));
  c_sticky_clear_with_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en && !reg_wr_err && reg_wr_addr[11:3] == 9'h006 && any_rule);

endmodule

bind apron_axi_check apron_axi_check_cover #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .ID_W  (ID_W)
) u_axi_check_cover (
    .*,
    .ctrl_enable  (u_regs.enable_reg),
    .w_quiet_count(u_wtrack.u_quiet.quiet_reg),
    .r_quiet_count(u_rtrack.u_quiet.quiet_reg)
);
