// apron_funnel top level: merges the record streams of up to eight monitors into one stream
// under one shared time. Ports, parameter legality and wiring only (doc/funnel.rst).
`include "apron_defs.vh"
`include "apron_funnel_defs.vh"

module apron_funnel #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // AXI4-Stream slaves, one per monitor
    input  wire [            NUM_SOURCES-1:0] s_axis_tvalid,
    output wire [            NUM_SOURCES-1:0] s_axis_tready,
    input  wire [NUM_SOURCES*TDATA_WIDTH-1:0] s_axis_tdata,
    input  wire [            NUM_SOURCES-1:0] s_axis_tlast,
    // AXI4-Stream master
    output wire                               m_axis_tvalid,
    input  wire                               m_axis_tready,
    output wire [            TDATA_WIDTH-1:0] m_axis_tdata,
    output wire                               m_axis_tlast,
    output wire [    `APRON_FUNNEL_TID_W-1:0] m_axis_tid,
    // Shared time, to every monitor
    output wire [                       63:0] ts_value,
    // AXI4-Lite slave
    input  wire                               s_axil_awvalid,
    output wire                               s_axil_awready,
    input  wire [                       11:0] s_axil_awaddr,
    input  wire [                        2:0] s_axil_awprot,
    input  wire                               s_axil_wvalid,
    output wire                               s_axil_wready,
    input  wire [                       31:0] s_axil_wdata,
    input  wire [                        3:0] s_axil_wstrb,
    output wire                               s_axil_bvalid,
    input  wire                               s_axil_bready,
    output wire [                        1:0] s_axil_bresp,
    input  wire                               s_axil_arvalid,
    output wire                               s_axil_arready,
    input  wire [                       11:0] s_axil_araddr,
    input  wire [                        2:0] s_axil_arprot,
    output wire                               s_axil_rvalid,
    input  wire                               s_axil_rready,
    output wire [                       31:0] s_axil_rdata,
    output wire [                        1:0] s_axil_rresp,
    // Interrupt
    output wire                               irq
);

  // Elaboration fails on an illegal combination: the module below does not exist.
  localparam LEGAL = (NUM_SOURCES >= 1) && (NUM_SOURCES <= `APRON_FUNNEL_MAX_SOURCES)
                  && ((TDATA_WIDTH == 128) || (TDATA_WIDTH == 256))
                  && (IN_DEPTH >= 2) && (IN_DEPTH <= 32);

  generate
    if (!LEGAL) begin : g_illegal
      apron_illegal_parameter_combination u_illegal ();
    end
  endgenerate

  localparam integer TID_W = `APRON_FUNNEL_TID_W;
  localparam integer COUNT_W = `APRON_FUNNEL_COUNT_W;
  localparam integer SLICE_W = TDATA_WIDTH + TID_W;

  // The parameter word of PARAM; bits not named are zero.
  localparam [31:0] PARAM_SOURCES = NUM_SOURCES;
  localparam [31:0] PARAM_TDATA256 = (TDATA_WIDTH == 256) ? 32'd1 : 32'd0;
  localparam [31:0] PARAM_DEPTH = IN_DEPTH;
  localparam [31:0] PARAM_WORD = (PARAM_SOURCES << `APRON_FUNNEL_PARAM_SOURCES_LSB)
                               | (PARAM_TDATA256 << `APRON_FUNNEL_PARAM_TDATA256)
                               | (PARAM_DEPTH << `APRON_FUNNEL_PARAM_DEPTH_LSB);

  // ---------------------------------------------------------------- timebase
  apron_funnel_timebase u_timebase (
      .clk     (clk),
      .rst_n   (rst_n),
      .ts_value(ts_value)
  );

  // ---------------------------------------------------------------- inputs
  wire [            NUM_SOURCES-1:0] ctrl_enable;
  wire                               ctrl_clear_counters;
  wire [            NUM_SOURCES-1:0] q_valid;
  wire [NUM_SOURCES*TDATA_WIDTH-1:0] q_data;
  wire [            NUM_SOURCES-1:0] q_last;
  wire [            NUM_SOURCES-1:0] q_final;
  wire [            NUM_SOURCES-1:0] q_pop;
  wire [            NUM_SOURCES-1:0] in_session;
  wire [            NUM_SOURCES-1:0] err_type;
  wire [            NUM_SOURCES-1:0] err_first;
  wire [            NUM_SOURCES-1:0] err_end_no_last;
  wire [    NUM_SOURCES*COUNT_W-1:0] passed_counts;
  wire [    NUM_SOURCES*COUNT_W-1:0] discarded_counts;
  wire [    NUM_SOURCES*COUNT_W-1:0] stall_counts;
  wire [    NUM_SOURCES*COUNT_W-1:0] malformed_counts;

  genvar source;
  generate
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin : g_input
      apron_funnel_input #(
          .TDATA_WIDTH(TDATA_WIDTH),
          .IN_DEPTH   (IN_DEPTH)
      ) u_input (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_axis_tvalid  (s_axis_tvalid[source]),
          .s_axis_tready  (s_axis_tready[source]),
          .s_axis_tdata   (s_axis_tdata[source*TDATA_WIDTH+:TDATA_WIDTH]),
          .s_axis_tlast   (s_axis_tlast[source]),
          .enable         (ctrl_enable[source]),
          .counter_clear  (ctrl_clear_counters),
          .q_valid        (q_valid[source]),
          .q_data         (q_data[source*TDATA_WIDTH+:TDATA_WIDTH]),
          .q_last         (q_last[source]),
          .q_final        (q_final[source]),
          .q_pop          (q_pop[source]),
          .in_session     (in_session[source]),
          .err_type       (err_type[source]),
          .err_first      (err_first[source]),
          .err_end_no_last(err_end_no_last[source]),
          .passed_count   (passed_counts[source*COUNT_W+:COUNT_W]),
          .discarded_count(discarded_counts[source*COUNT_W+:COUNT_W]),
          .stall_count    (stall_counts[source*COUNT_W+:COUNT_W]),
          .malformed_count(malformed_counts[source*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- arbiter and run framer
  wire [`APRON_FUNNEL_HOLD_W-1:0] hold;
  wire [`APRON_FUNNEL_IDLE_W-1:0] run_idle;
  wire                            out_valid;
  wire                            out_ready;
  wire [         TDATA_WIDTH-1:0] out_data;
  wire                            out_last;
  wire [               TID_W-1:0] out_tid;
  wire                            run_open;
  wire [               TID_W-1:0] run_source;

  apron_funnel_arbiter #(
      .NUM_SOURCES(NUM_SOURCES),
      .TDATA_WIDTH(TDATA_WIDTH)
  ) u_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid),
      .q_final   (q_final),
      .q_last    (q_last),
      .q_data    (q_data),
      .q_pop     (q_pop),
      .enable    (ctrl_enable),
      .hold      (hold),
      .run_idle  (run_idle),
      .ts_value  (ts_value),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_last  (out_last),
      .out_tid   (out_tid),
      .run_open  (run_open),
      .run_source(run_source)
  );

  // ---------------------------------------------------------------- output slice
  wire [SLICE_W-1:0] slice_data;

  apron_axis_master #(
      .WIDTH(SLICE_W)
  ) u_axis_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (out_valid),
      .s_ready      (out_ready),
      .s_data       ({out_tid, out_data}),
      .s_last       (out_last),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (slice_data),
      .m_axis_tlast (m_axis_tlast)
  );

  assign m_axis_tdata = slice_data[TDATA_WIDTH-1:0];
  assign m_axis_tid   = slice_data[TDATA_WIDTH+:TID_W];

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

  apron_funnel_regs #(
      .NUM_SOURCES(NUM_SOURCES),
      .PARAM_WORD (PARAM_WORD)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_wr_en          (reg_wr_en),
      .reg_wr_addr        (reg_wr_addr),
      .reg_wr_data        (reg_wr_data),
      .reg_wr_strb        (reg_wr_strb),
      .reg_wr_err         (reg_wr_err),
      .reg_rd_en          (reg_rd_en),
      .reg_rd_addr        (reg_rd_addr),
      .reg_rd_data        (reg_rd_data),
      .reg_rd_err         (reg_rd_err),
      .ctrl_enable        (ctrl_enable),
      .ctrl_clear_counters(ctrl_clear_counters),
      .hold               (hold),
      .run_idle           (run_idle),
      .passed_counts      (passed_counts),
      .discarded_counts   (discarded_counts),
      .stall_counts       (stall_counts),
      .malformed_counts   (malformed_counts),
      .err_type           (err_type),
      .err_first          (err_first),
      .err_end_no_last    (err_end_no_last),
      .in_session         (in_session),
      .queued             (q_valid),
      .run_open           (run_open),
      .run_source         (run_source),
      .ts_value           (ts_value),
      .irq                (irq)
  );

endmodule
