// apron_axi_check top level: passive AXI4 protocol checker on one port, with an error pulse,
// a first-error trigger and an interrupt. Ports, parameter legality and wiring only
// (doc/axi_check.rst).
`include "apron_defs.vh"
`include "apron_axi_check_defs.vh"

module apron_axi_check #(
    parameter integer ADDR_W     = 32,
    parameter integer DATA_W     = 64,
    parameter integer ID_W       = 4,
    parameter integer MAX_WRITES = 4,
    parameter integer MAX_READS  = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    // Observed AXI4 port (inputs only)
    input  wire                port_aresetn,
    input  wire [    ID_W-1:0] axi_awid,
    input  wire [  ADDR_W-1:0] axi_awaddr,
    input  wire [         7:0] axi_awlen,
    input  wire [         2:0] axi_awsize,
    input  wire [         1:0] axi_awburst,
    input  wire                axi_awlock,
    input  wire [         3:0] axi_awcache,
    input  wire [         2:0] axi_awprot,
    input  wire [         3:0] axi_awqos,
    input  wire [         3:0] axi_awregion,
    input  wire                axi_awvalid,
    input  wire                axi_awready,
    input  wire [  DATA_W-1:0] axi_wdata,
    input  wire [DATA_W/8-1:0] axi_wstrb,
    input  wire                axi_wlast,
    input  wire                axi_wvalid,
    input  wire                axi_wready,
    input  wire [    ID_W-1:0] axi_bid,
    input  wire [         1:0] axi_bresp,
    input  wire                axi_bvalid,
    input  wire                axi_bready,
    input  wire [    ID_W-1:0] axi_arid,
    input  wire [  ADDR_W-1:0] axi_araddr,
    input  wire [         7:0] axi_arlen,
    input  wire [         2:0] axi_arsize,
    input  wire [         1:0] axi_arburst,
    input  wire                axi_arlock,
    input  wire [         3:0] axi_arcache,
    input  wire [         2:0] axi_arprot,
    input  wire [         3:0] axi_arqos,
    input  wire [         3:0] axi_arregion,
    input  wire                axi_arvalid,
    input  wire                axi_arready,
    input  wire [    ID_W-1:0] axi_rid,
    input  wire [  DATA_W-1:0] axi_rdata,
    input  wire [         1:0] axi_rresp,
    input  wire                axi_rlast,
    input  wire                axi_rvalid,
    input  wire                axi_rready,
    // AXI4-Lite slave
    input  wire                s_axil_awvalid,
    output wire                s_axil_awready,
    input  wire [        11:0] s_axil_awaddr,
    input  wire [         2:0] s_axil_awprot,
    input  wire                s_axil_wvalid,
    output wire                s_axil_wready,
    input  wire [        31:0] s_axil_wdata,
    input  wire [         3:0] s_axil_wstrb,
    output wire                s_axil_bvalid,
    input  wire                s_axil_bready,
    output wire [         1:0] s_axil_bresp,
    input  wire                s_axil_arvalid,
    output wire                s_axil_arready,
    input  wire [        11:0] s_axil_araddr,
    input  wire [         2:0] s_axil_arprot,
    output wire                s_axil_rvalid,
    input  wire                s_axil_rready,
    output wire [        31:0] s_axil_rdata,
    output wire [         1:0] s_axil_rresp,
    // Error outputs
    output wire                error_pulse,
    output wire                trigger,
    output wire                irq
);

  // Elaboration fails on an illegal combination: the module below does not exist.
  localparam LEGAL = ((ADDR_W == 32) || (ADDR_W == 64))
                  && ((DATA_W == 32) || (DATA_W == 64) || (DATA_W == 128))
                  && (ID_W >= 1) && (ID_W <= `APRON_AXC_MAX_ID_W)
                  && (MAX_WRITES >= 1) && (MAX_WRITES <= `APRON_AXC_MAX_TRACK)
                  && (MAX_READS >= 1) && (MAX_READS <= `APRON_AXC_MAX_TRACK);

  generate
    if (!LEGAL) begin : g_illegal
      apron_illegal_parameter_combination u_illegal ();
    end
  endgenerate

  localparam integer STRB_W = DATA_W / 8;
  localparam integer RULE_W = `APRON_AXC_RULE_W;
  localparam integer TO_W = `APRON_AXC_TIMEOUT_W;
  localparam integer BEAT_W = `APRON_AXC_BEAT_W;
  localparam integer AGE_W = `APRON_AXC_AGE_W;
  localparam integer TRACK_W = `APRON_AXC_TRACK_W;
  localparam integer NUM_ADDR_RULES = `APRON_AXC_NUM_ADDR_RULES;
  // Payload widths of the handshake units: every observed signal but VALID and READY.
  localparam integer A_PAYLOAD_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4;
  localparam integer W_PAYLOAD_W = DATA_W + STRB_W + 1;
  localparam integer B_PAYLOAD_W = ID_W + 2;
  localparam integer R_PAYLOAD_W = ID_W + DATA_W + 2 + 1;

  // ---------------------------------------------------------------- capture
  wire              cap_aresetn;
  wire [  ID_W-1:0] cap_awid;
  wire [ADDR_W-1:0] cap_awaddr;
  wire [       7:0] cap_awlen;
  wire [       2:0] cap_awsize;
  wire [       1:0] cap_awburst;
  wire              cap_awlock;
  wire [       3:0] cap_awcache;
  wire [       2:0] cap_awprot;
  wire [       3:0] cap_awqos;
  wire [       3:0] cap_awregion;
  wire              cap_awvalid;
  wire              cap_awready;
  wire [DATA_W-1:0] cap_wdata;
  wire [STRB_W-1:0] cap_wstrb;
  wire              cap_wlast;
  wire              cap_wvalid;
  wire              cap_wready;
  wire [  ID_W-1:0] cap_bid;
  wire [       1:0] cap_bresp;
  wire              cap_bvalid;
  wire              cap_bready;
  wire [  ID_W-1:0] cap_arid;
  wire [ADDR_W-1:0] cap_araddr;
  wire [       7:0] cap_arlen;
  wire [       2:0] cap_arsize;
  wire [       1:0] cap_arburst;
  wire              cap_arlock;
  wire [       3:0] cap_arcache;
  wire [       2:0] cap_arprot;
  wire [       3:0] cap_arqos;
  wire [       3:0] cap_arregion;
  wire              cap_arvalid;
  wire              cap_arready;
  wire [  ID_W-1:0] cap_rid;
  wire [DATA_W-1:0] cap_rdata;
  wire [       1:0] cap_rresp;
  wire              cap_rlast;
  wire              cap_rvalid;
  wire              cap_rready;

  apron_axi_check_capture #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_aresetn(port_aresetn),
      .axi_awid    (axi_awid),
      .axi_awaddr  (axi_awaddr),
      .axi_awlen   (axi_awlen),
      .axi_awsize  (axi_awsize),
      .axi_awburst (axi_awburst),
      .axi_awlock  (axi_awlock),
      .axi_awcache (axi_awcache),
      .axi_awprot  (axi_awprot),
      .axi_awqos   (axi_awqos),
      .axi_awregion(axi_awregion),
      .axi_awvalid (axi_awvalid),
      .axi_awready (axi_awready),
      .axi_wdata   (axi_wdata),
      .axi_wstrb   (axi_wstrb),
      .axi_wlast   (axi_wlast),
      .axi_wvalid  (axi_wvalid),
      .axi_wready  (axi_wready),
      .axi_bid     (axi_bid),
      .axi_bresp   (axi_bresp),
      .axi_bvalid  (axi_bvalid),
      .axi_bready  (axi_bready),
      .axi_arid    (axi_arid),
      .axi_araddr  (axi_araddr),
      .axi_arlen   (axi_arlen),
      .axi_arsize  (axi_arsize),
      .axi_arburst (axi_arburst),
      .axi_arlock  (axi_arlock),
      .axi_arcache (axi_arcache),
      .axi_arprot  (axi_arprot),
      .axi_arqos   (axi_arqos),
      .axi_arregion(axi_arregion),
      .axi_arvalid (axi_arvalid),
      .axi_arready (axi_arready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (axi_rready),
      .cap_aresetn (cap_aresetn),
      .cap_awid    (cap_awid),
      .cap_awaddr  (cap_awaddr),
      .cap_awlen   (cap_awlen),
      .cap_awsize  (cap_awsize),
      .cap_awburst (cap_awburst),
      .cap_awlock  (cap_awlock),
      .cap_awcache (cap_awcache),
      .cap_awprot  (cap_awprot),
      .cap_awqos   (cap_awqos),
      .cap_awregion(cap_awregion),
      .cap_awvalid (cap_awvalid),
      .cap_awready (cap_awready),
      .cap_wdata   (cap_wdata),
      .cap_wstrb   (cap_wstrb),
      .cap_wlast   (cap_wlast),
      .cap_wvalid  (cap_wvalid),
      .cap_wready  (cap_wready),
      .cap_bid     (cap_bid),
      .cap_bresp   (cap_bresp),
      .cap_bvalid  (cap_bvalid),
      .cap_bready  (cap_bready),
      .cap_arid    (cap_arid),
      .cap_araddr  (cap_araddr),
      .cap_arlen   (cap_arlen),
      .cap_arsize  (cap_arsize),
      .cap_arburst (cap_arburst),
      .cap_arlock  (cap_arlock),
      .cap_arcache (cap_arcache),
      .cap_arprot  (cap_arprot),
      .cap_arqos   (cap_arqos),
      .cap_arregion(cap_arregion),
      .cap_arvalid (cap_arvalid),
      .cap_arready (cap_arready),
      .cap_rid     (cap_rid),
      .cap_rdata   (cap_rdata),
      .cap_rresp   (cap_rresp),
      .cap_rlast   (cap_rlast),
      .cap_rvalid  (cap_rvalid),
      .cap_rready  (cap_rready)
  );

  // ---------------------------------------------------------------- handshake rules
  wire [TO_W-1:0] ready_timeout;
  wire [TO_W-1:0] resp_timeout;
  wire            aw_fire;
  wire            w_fire;
  wire            b_fire;
  wire            ar_fire;
  wire            r_fire;
  wire [     4:0] rule_reset_valid;
  wire [     4:0] rule_valid_drop;
  wire [     4:0] rule_payload;
  wire [     4:0] rule_ready_timeout;

  apron_axi_check_hs #(
      .PAYLOAD_W(A_PAYLOAD_W)
  ) u_hs_aw (
      .clk(clk),
      .rst_n(rst_n),
      .cap_aresetn(cap_aresetn),
      .cap_valid(cap_awvalid),
      .cap_ready(cap_awready),
      .cap_payload({
        cap_awid,
        cap_awaddr,
        cap_awlen,
        cap_awsize,
        cap_awburst,
        cap_awlock,
        cap_awcache,
        cap_awprot,
        cap_awqos,
        cap_awregion
      }),
      .ready_timeout(ready_timeout),
      .fire(aw_fire),
      .rule_reset_valid(rule_reset_valid[`APRON_AXC_CH_AW]),
      .rule_valid_drop(rule_valid_drop[`APRON_AXC_CH_AW]),
      .rule_payload(rule_payload[`APRON_AXC_CH_AW]),
      .rule_ready_timeout(rule_ready_timeout[`APRON_AXC_CH_AW])
  );

  apron_axi_check_hs #(
      .PAYLOAD_W(W_PAYLOAD_W)
  ) u_hs_w (
      .clk               (clk),
      .rst_n             (rst_n),
      .cap_aresetn       (cap_aresetn),
      .cap_valid         (cap_wvalid),
      .cap_ready         (cap_wready),
      .cap_payload       ({cap_wdata, cap_wstrb, cap_wlast}),
      .ready_timeout     (ready_timeout),
      .fire              (w_fire),
      .rule_reset_valid  (rule_reset_valid[`APRON_AXC_CH_W]),
      .rule_valid_drop   (rule_valid_drop[`APRON_AXC_CH_W]),
      .rule_payload      (rule_payload[`APRON_AXC_CH_W]),
      .rule_ready_timeout(rule_ready_timeout[`APRON_AXC_CH_W])
  );

  apron_axi_check_hs #(
      .PAYLOAD_W(B_PAYLOAD_W)
  ) u_hs_b (
      .clk               (clk),
      .rst_n             (rst_n),
      .cap_aresetn       (cap_aresetn),
      .cap_valid         (cap_bvalid),
      .cap_ready         (cap_bready),
      .cap_payload       ({cap_bid, cap_bresp}),
      .ready_timeout     (ready_timeout),
      .fire              (b_fire),
      .rule_reset_valid  (rule_reset_valid[`APRON_AXC_CH_B]),
      .rule_valid_drop   (rule_valid_drop[`APRON_AXC_CH_B]),
      .rule_payload      (rule_payload[`APRON_AXC_CH_B]),
      .rule_ready_timeout(rule_ready_timeout[`APRON_AXC_CH_B])
  );

  apron_axi_check_hs #(
      .PAYLOAD_W(A_PAYLOAD_W)
  ) u_hs_ar (
      .clk(clk),
      .rst_n(rst_n),
      .cap_aresetn(cap_aresetn),
      .cap_valid(cap_arvalid),
      .cap_ready(cap_arready),
      .cap_payload({
        cap_arid,
        cap_araddr,
        cap_arlen,
        cap_arsize,
        cap_arburst,
        cap_arlock,
        cap_arcache,
        cap_arprot,
        cap_arqos,
        cap_arregion
      }),
      .ready_timeout(ready_timeout),
      .fire(ar_fire),
      .rule_reset_valid(rule_reset_valid[`APRON_AXC_CH_AR]),
      .rule_valid_drop(rule_valid_drop[`APRON_AXC_CH_AR]),
      .rule_payload(rule_payload[`APRON_AXC_CH_AR]),
      .rule_ready_timeout(rule_ready_timeout[`APRON_AXC_CH_AR])
  );

  apron_axi_check_hs #(
      .PAYLOAD_W(R_PAYLOAD_W)
  ) u_hs_r (
      .clk               (clk),
      .rst_n             (rst_n),
      .cap_aresetn       (cap_aresetn),
      .cap_valid         (cap_rvalid),
      .cap_ready         (cap_rready),
      .cap_payload       ({cap_rid, cap_rdata, cap_rresp, cap_rlast}),
      .ready_timeout     (ready_timeout),
      .fire              (r_fire),
      .rule_reset_valid  (rule_reset_valid[`APRON_AXC_CH_R]),
      .rule_valid_drop   (rule_valid_drop[`APRON_AXC_CH_R]),
      .rule_payload      (rule_payload[`APRON_AXC_CH_R]),
      .rule_ready_timeout(rule_ready_timeout[`APRON_AXC_CH_R])
  );

  // ---------------------------------------------------------------- address rules
  wire [NUM_ADDR_RULES-1:0] aw_addr_rules;
  wire                      aw_lane_ok;
  wire [NUM_ADDR_RULES-1:0] ar_addr_rules;
  // Reads have no strobes to check.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      ar_lane_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  apron_axi_check_addr #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_addr_aw (
      .addr   (cap_awaddr),
      .len    (cap_awlen),
      .size   (cap_awsize),
      .burst  (cap_awburst),
      .lock   (cap_awlock),
      .cache  (cap_awcache),
      .rules  (aw_addr_rules),
      .lane_ok(aw_lane_ok)
  );

  apron_axi_check_addr #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_addr_ar (
      .addr   (cap_araddr),
      .len    (cap_arlen),
      .size   (cap_arsize),
      .burst  (cap_arburst),
      .lock   (cap_arlock),
      .cache  (cap_arcache),
      .rules  (ar_addr_rules),
      .lane_ok(ar_lane_ok)
  );

  // ---------------------------------------------------------------- write tracker
  wire               w_rule_last_lead;
  wire               w_rule_no_burst;
  wire               w_rule_last;
  wire               w_rule_strb;
  wire               w_rule_b_no_write;
  wire               w_rule_b_exokay;
  wire               w_rule_overflow;
  wire               w_overflow_on_aw;
  wire               w_rule_timeout;
  wire [   ID_W-1:0] w_info_id;
  wire [ ADDR_W-1:0] w_info_addr;
  wire [ BEAT_W-1:0] w_info_beat;
  wire [ ADDR_W-1:0] b_info_addr;
  wire [   ID_W-1:0] wto_id;
  wire [ ADDR_W-1:0] wto_addr;
  wire               w_complete;
  wire [  AGE_W-1:0] w_complete_latency;
  wire               w_paused;
  wire               w_sync_wait;
  wire [TRACK_W-1:0] w_tracked;
  wire [TRACK_W-1:0] w_tracked_next;

  apron_axi_check_wtrack #(
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .ID_W      (ID_W),
      .MAX_WRITES(MAX_WRITES)
  ) u_wtrack (
      .clk             (clk),
      .rst_n           (rst_n),
      .cap_aresetn     (cap_aresetn),
      .cap_awvalid     (cap_awvalid),
      .cap_wvalid      (cap_wvalid),
      .cap_bvalid      (cap_bvalid),
      .aw_fire         (aw_fire),
      .cap_awid        (cap_awid),
      .cap_awaddr      (cap_awaddr),
      .cap_awlen       (cap_awlen),
      .cap_awsize      (cap_awsize),
      .cap_awburst     (cap_awburst),
      .cap_awlock      (cap_awlock),
      .aw_lane_ok      (aw_lane_ok),
      .w_fire          (w_fire),
      .cap_wstrb       (cap_wstrb),
      .cap_wlast       (cap_wlast),
      .b_fire          (b_fire),
      .cap_bid         (cap_bid),
      .cap_bresp       (cap_bresp),
      .resp_timeout    (resp_timeout),
      .rule_last_lead  (w_rule_last_lead),
      .rule_no_burst   (w_rule_no_burst),
      .rule_last       (w_rule_last),
      .rule_strb       (w_rule_strb),
      .rule_b_no_write (w_rule_b_no_write),
      .rule_b_exokay   (w_rule_b_exokay),
      .rule_overflow   (w_rule_overflow),
      .overflow_on_aw  (w_overflow_on_aw),
      .rule_timeout    (w_rule_timeout),
      .w_info_id       (w_info_id),
      .w_info_addr     (w_info_addr),
      .w_info_beat     (w_info_beat),
      .b_info_addr     (b_info_addr),
      .timeout_id      (wto_id),
      .timeout_addr    (wto_addr),
      .complete        (w_complete),
      .complete_latency(w_complete_latency),
      .paused          (w_paused),
      .sync_wait       (w_sync_wait),
      .tracked_count   (w_tracked),
      .tracked_next    (w_tracked_next)
  );

  // ---------------------------------------------------------------- read tracker
  wire               r_rule_no_read;
  wire               r_rule_last;
  wire               r_rule_exokay;
  wire               r_rule_overflow;
  wire               r_rule_timeout;
  wire [ ADDR_W-1:0] r_info_addr;
  wire [ BEAT_W-1:0] r_info_beat;
  wire [   ID_W-1:0] rto_id;
  wire [ ADDR_W-1:0] rto_addr;
  wire               r_complete;
  wire [  AGE_W-1:0] r_complete_latency;
  wire               r_paused;
  wire               r_sync_wait;
  wire [TRACK_W-1:0] r_tracked;
  wire [TRACK_W-1:0] r_tracked_next;

  apron_axi_check_rtrack #(
      .ADDR_W   (ADDR_W),
      .ID_W     (ID_W),
      .MAX_READS(MAX_READS)
  ) u_rtrack (
      .clk             (clk),
      .rst_n           (rst_n),
      .cap_aresetn     (cap_aresetn),
      .cap_arvalid     (cap_arvalid),
      .cap_rvalid      (cap_rvalid),
      .ar_fire         (ar_fire),
      .cap_arid        (cap_arid),
      .cap_araddr      (cap_araddr),
      .cap_arlen       (cap_arlen),
      .cap_arlock      (cap_arlock),
      .r_fire          (r_fire),
      .cap_rid         (cap_rid),
      .cap_rresp       (cap_rresp),
      .cap_rlast       (cap_rlast),
      .resp_timeout    (resp_timeout),
      .rule_no_read    (r_rule_no_read),
      .rule_last       (r_rule_last),
      .rule_exokay     (r_rule_exokay),
      .rule_overflow   (r_rule_overflow),
      .rule_timeout    (r_rule_timeout),
      .r_info_addr     (r_info_addr),
      .r_info_beat     (r_info_beat),
      .timeout_id      (rto_id),
      .timeout_addr    (rto_addr),
      .complete        (r_complete),
      .complete_latency(r_complete_latency),
      .paused          (r_paused),
      .sync_wait       (r_sync_wait),
      .tracked_count   (r_tracked),
      .tracked_next    (r_tracked_next)
  );

  // ---------------------------------------------------------------- rule vector
  // The address rules judge a beat: a payload without its handshake is free.
  wire [NUM_ADDR_RULES-1:0] aw_addr_judged;
  wire [NUM_ADDR_RULES-1:0] ar_addr_judged;
  wire [        RULE_W-1:0] rules;

  assign aw_addr_judged = aw_addr_rules & {NUM_ADDR_RULES{aw_fire}};
  assign ar_addr_judged = ar_addr_rules & {NUM_ADDR_RULES{ar_fire}};

  assign rules = {
    r_rule_timeout,
    w_rule_timeout,
    r_rule_overflow,
    w_rule_overflow,
    r_rule_exokay,
    r_rule_last,
    r_rule_no_read,
    w_rule_b_exokay,
    w_rule_b_no_write,
    w_rule_strb,
    w_rule_last,
    w_rule_no_burst,
    w_rule_last_lead,
    ar_addr_judged,
    aw_addr_judged,
    rule_ready_timeout,
    rule_payload,
    rule_valid_drop,
    rule_reset_valid
  };

  // ---------------------------------------------------------------- statistics
  wire               clear_stats;
  wire [       31:0] w_completed;
  wire [       63:0] w_lat_sum;
  wire [  AGE_W-1:0] w_lat_max;
  wire [TRACK_W-1:0] w_high_water;
  wire [       31:0] r_completed;
  wire [       63:0] r_lat_sum;
  wire [  AGE_W-1:0] r_lat_max;
  wire [TRACK_W-1:0] r_high_water;

  apron_axi_check_stats u_stats_w (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear_stats),
      .complete        (w_complete),
      .complete_latency(w_complete_latency),
      .tracked_next    (w_tracked_next),
      .completed       (w_completed),
      .lat_sum         (w_lat_sum),
      .lat_max         (w_lat_max),
      .high_water      (w_high_water)
  );

  apron_axi_check_stats u_stats_r (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear_stats),
      .complete        (r_complete),
      .complete_latency(r_complete_latency),
      .tracked_next    (r_tracked_next),
      .completed       (r_completed),
      .lat_sum         (r_lat_sum),
      .lat_max         (r_lat_max),
      .high_water      (r_high_water)
  );

  // ---------------------------------------------------------------- bus side
  wire                     reg_wr_en;
  wire [`APRON_ADDR_W-1:0] reg_wr_addr;
  wire [             31:0] reg_wr_data;
  wire [              3:0] reg_wr_strb;
  wire                     reg_wr_err;
  wire                     reg_rd_en;
  wire [`APRON_ADDR_W-1:0] reg_rd_addr;
  wire [             31:0] reg_rd_data;
  wire                     reg_rd_err;

  apron_axil_slave u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err)
  );

  apron_axi_check_regs #(
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .ID_W      (ID_W),
      .MAX_WRITES(MAX_WRITES),
      .MAX_READS (MAX_READS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err),
      .rules         (rules),
      .overflow_on_aw(w_overflow_on_aw),
      .cap_aresetn   (cap_aresetn),
      .aw_id         (cap_awid),
      .aw_addr       (cap_awaddr),
      .w_id          (w_info_id),
      .w_addr        (w_info_addr),
      .w_beat        (w_info_beat),
      .b_id          (cap_bid),
      .b_addr        (b_info_addr),
      .ar_id         (cap_arid),
      .ar_addr       (cap_araddr),
      .r_id          (cap_rid),
      .r_addr        (r_info_addr),
      .r_beat        (r_info_beat),
      .wto_id        (wto_id),
      .wto_addr      (wto_addr),
      .rto_id        (rto_id),
      .rto_addr      (rto_addr),
      .w_paused      (w_paused),
      .r_paused      (r_paused),
      .w_sync_wait   (w_sync_wait),
      .r_sync_wait   (r_sync_wait),
      .w_tracked     (w_tracked),
      .r_tracked     (r_tracked),
      .w_completed   (w_completed),
      .w_lat_sum     (w_lat_sum),
      .w_lat_max     (w_lat_max),
      .w_high_water  (w_high_water),
      .r_completed   (r_completed),
      .r_lat_sum     (r_lat_sum),
      .r_lat_max     (r_lat_max),
      .r_high_water  (r_high_water),
      .ready_timeout (ready_timeout),
      .resp_timeout  (resp_timeout),
      .clear_stats   (clear_stats),
      .error_pulse   (error_pulse),
      .trigger       (trigger),
      .irq           (irq)
  );

endmodule
