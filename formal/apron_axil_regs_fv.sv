// Formal harness of apron_axil_slave over apron_csr_regs (doc/spec.rst, "Register map"): a free
// AXI4-Lite master, status inputs and reset, a port-level model of the protocol and of
// CTRL.ENABLE, and immediate assertions for sby: one response per accepted request, held until
// taken, and SLVERR exactly on an unmapped address, a MODE write while enabled and a write to
// a read-only register, with no side effect of a failed write.
`include "apron_defs.vh"

module apron_axil_regs_fv #(
    parameter integer XLEN = 32
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axil_awvalid,
    input wire [        `APRON_ADDR_W-1:0] s_axil_awaddr,
    input wire [                      2:0] s_axil_awprot,
    input wire                             s_axil_wvalid,
    input wire [                     31:0] s_axil_wdata,
    input wire [                      3:0] s_axil_wstrb,
    input wire                             s_axil_bready,
    input wire                             s_axil_arvalid,
    input wire [        `APRON_ADDR_W-1:0] s_axil_araddr,
    input wire [                      2:0] s_axil_arprot,
    input wire                             s_axil_rready,
    input wire [       `APRON_STATE_W-1:0] arm_state,
    input wire                             raw_paused,
    input wire                             untracked_mode,
    input wire                             drops_pending,
    input wire [                      5:0] fifo_level,
    input wire [    `APRON_INFLIGHT_W-1:0] inflight_count,
    input wire                             ts_step_err,
    input wire                             cap_valid,
    input wire [                     63:0] cap_cycle,
    input wire [                 XLEN-1:0] cap_pc,
    input wire [                     31:0] cap_instr,
    input wire [   `APRON_NUM_CLASSES-1:0] cap_class,
    input wire                             cap_underrun,
    input wire [   `APRON_NUM_CLASSES-1:0] sticky_classes,
    input wire                             sticky_underrun,
    input wire [`APRON_NUM_CLASSES*32-1:0] class_counts,
    input wire [         `APRON_IRQ_W-1:0] irq_status,
    input wire [                     63:0] cycle_count,
    input wire                             retire_inc,
    input wire                             drop_inc,
    input wire                             record_inc
);

  // Any parameter word will do: it is a constant read-only register.
  localparam [31:0] PARAM_WORD = 32'h0004_0848;

  wire                          s_axil_awready;
  wire                          s_axil_wready;
  wire                          s_axil_bvalid;
  wire [                   1:0] s_axil_bresp;
  wire                          s_axil_arready;
  wire                          s_axil_rvalid;
  wire [                  31:0] s_axil_rdata;
  wire [                   1:0] s_axil_rresp;
  wire                          reg_wr_en;
  wire [     `APRON_ADDR_W-1:0] reg_wr_addr;
  wire [                  31:0] reg_wr_data;
  wire [                   3:0] reg_wr_strb;
  wire                          reg_wr_err;
  wire                          reg_rd_en;
  wire [     `APRON_ADDR_W-1:0] reg_rd_addr;
  wire [                  31:0] reg_rd_data;
  wire                          reg_rd_err;
  wire                          ctrl_enable;
  wire                          ctrl_clear_capture;
  wire                          ctrl_clear_counters;
  wire                          ctrl_clear_ts_step;
  wire [`APRON_NUM_CLASSES-1:0] mode_class_en;
  wire                          mode_trace_killed;
  wire                          mode_viol_records;
  wire                          mode_freeze_en;
  wire                          mode_trig_in_en;
  wire [                   3:0] mode_packet_log2;
  wire [                  15:0] mode_post_count;
  wire [      `APRON_IRQ_W-1:0] irq_enable;
  wire [      `APRON_IRQ_W-1:0] irq_clear;
  wire [`APRON_NUM_CLASSES-1:0] sticky_clear;
  wire                          sticky_underrun_clear;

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

  apron_csr_regs #(
      .XLEN      (XLEN),
      .PARAM_WORD(PARAM_WORD)
  ) u_csr_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_wr_en            (reg_wr_en),
      .reg_wr_addr          (reg_wr_addr),
      .reg_wr_data          (reg_wr_data),
      .reg_wr_strb          (reg_wr_strb),
      .reg_wr_err           (reg_wr_err),
      .reg_rd_en            (reg_rd_en),
      .reg_rd_addr          (reg_rd_addr),
      .reg_rd_data          (reg_rd_data),
      .reg_rd_err           (reg_rd_err),
      .ctrl_enable          (ctrl_enable),
      .ctrl_clear_capture   (ctrl_clear_capture),
      .ctrl_clear_counters  (ctrl_clear_counters),
      .ctrl_clear_ts_step   (ctrl_clear_ts_step),
      .mode_class_en        (mode_class_en),
      .mode_trace_killed    (mode_trace_killed),
      .mode_viol_records    (mode_viol_records),
      .mode_freeze_en       (mode_freeze_en),
      .mode_trig_in_en      (mode_trig_in_en),
      .mode_packet_log2     (mode_packet_log2),
      .mode_post_count      (mode_post_count),
      .irq_enable           (irq_enable),
      .irq_clear            (irq_clear),
      .sticky_clear         (sticky_clear),
      .sticky_underrun_clear(sticky_underrun_clear),
      .arm_state            (arm_state),
      .raw_paused           (raw_paused),
      .untracked_mode       (untracked_mode),
      .drops_pending        (drops_pending),
      .fifo_level           (fifo_level),
      .inflight_count       (inflight_count),
      .ts_step_err          (ts_step_err),
      .cap_valid            (cap_valid),
      .cap_cycle            (cap_cycle),
      .cap_pc               (cap_pc),
      .cap_instr            (cap_instr),
      .cap_class            (cap_class),
      .cap_underrun         (cap_underrun),
      .sticky_classes       (sticky_classes),
      .sticky_underrun      (sticky_underrun),
      .class_counts         (class_counts),
      .irq_status           (irq_status),
      .cycle_count          (cycle_count),
      .retire_inc           (retire_inc),
      .drop_inc             (drop_inc),
      .record_inc           (record_inc)
  );

  // ------------------------------------------------------------------ environment
  // The master is free (any valid, ready, address and strobe in any cycle, reset in
  // operation); the run starts in reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ address decode
  // The register map of the specification: every mapped word, and the ones that take a write.
  wire [`APRON_ADDR_W-1:0] f_aw_word = {s_axil_awaddr[`APRON_ADDR_W-1:2], 2'b00};
  wire [`APRON_ADDR_W-1:0] f_ar_word = {s_axil_araddr[`APRON_ADDR_W-1:2], 2'b00};

  function automatic f_mapped(input [`APRON_ADDR_W-1:0] word);
    begin
      case (word)
        12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h030, 12'h034,
        12'h038, 12'h03C, 12'h040, 12'h044, 12'h050, 12'h060, 12'h064, 12'h068, 12'h06C, 12'h070,
        12'h074, 12'h078, 12'h07C, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C:
        f_mapped = 1'b1;
        default: f_mapped = 1'b0;
      endcase
    end
  endfunction

  // RW and W1C registers (MODE only while disabled); W1P fields live in CTRL.
  function automatic f_writable(input [`APRON_ADDR_W-1:0] word);
    begin
      case (word)
        12'h010, 12'h014, 12'h020, 12'h024, 12'h050: f_writable = 1'b1;
        default: f_writable = 1'b0;
      endcase
    end
  endfunction

  // ------------------------------------------------------------------ protocol model
  // An address and a data word each wait in a holding register; the write is performed in the
  // first cycle with both held and no response waiting. A read is performed in its AR
  // handshake cycle. CTRL.ENABLE resets to 1 and follows every CTRL write with strobe 0.
  reg f_aw_held;
  reg [`APRON_ADDR_W-1:0] f_aw_addr;
  reg f_w_held;
  reg [31:0] f_w_data;
  reg [3:0] f_w_strb;
  reg f_b_wait;
  reg [1:0] f_b_resp;
  reg f_r_wait;
  reg [1:0] f_r_resp;
  reg f_enable;
  // Requests accepted minus responses taken, per channel: one response per request.
  reg [2:0] f_aw_open;
  reg [2:0] f_w_open;
  reg [2:0] f_ar_open;

  wire f_aw_take = s_axil_awvalid && s_axil_awready;
  wire f_w_take = s_axil_wvalid && s_axil_wready;
  wire f_b_take = s_axil_bvalid && s_axil_bready;
  wire f_ar_take = s_axil_arvalid && s_axil_arready;
  wire f_r_take = s_axil_rvalid && s_axil_rready;
  wire f_perform = f_aw_held && f_w_held && !f_b_wait;
  wire [`APRON_ADDR_W-1:0] f_perform_word = {f_aw_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire f_wr_error = !f_mapped(
      f_perform_word
  ) || !f_writable(
      f_perform_word
  ) || (f_perform_word == `APRON_REG_MODE && f_enable);
  wire f_rd_error = !f_mapped(f_ar_word);

  always @(posedge clk) begin
    if (!rst_n) begin
      f_aw_held <= 1'b0;
      f_w_held  <= 1'b0;
      f_b_wait  <= 1'b0;
      f_r_wait  <= 1'b0;
      f_enable  <= 1'b1;
      f_aw_open <= 3'd0;
      f_w_open  <= 3'd0;
      f_ar_open <= 3'd0;
    end else begin
      if (f_aw_take) f_aw_held <= 1'b1;
      else if (f_perform) f_aw_held <= 1'b0;
      if (f_w_take) f_w_held <= 1'b1;
      else if (f_perform) f_w_held <= 1'b0;
      if (f_perform) f_b_wait <= 1'b1;
      else if (f_b_take) f_b_wait <= 1'b0;
      if (f_ar_take) f_r_wait <= 1'b1;
      else if (f_r_take) f_r_wait <= 1'b0;
      if (f_perform && f_perform_word == `APRON_REG_CTRL && f_w_strb[0]) begin
        f_enable <= f_w_data[`APRON_CTRL_ENABLE];
      end
      f_aw_open <= f_aw_open + {2'd0, f_aw_take} - {2'd0, f_b_take};
      f_w_open  <= f_w_open + {2'd0, f_w_take} - {2'd0, f_b_take};
      f_ar_open <= f_ar_open + {2'd0, f_ar_take} - {2'd0, f_r_take};
    end
    if (f_aw_take) f_aw_addr <= s_axil_awaddr;
    if (f_w_take) begin
      f_w_data <= s_axil_wdata;
      f_w_strb <= s_axil_wstrb;
    end
    if (f_perform) f_b_resp <= f_wr_error ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
    if (f_ar_take) f_r_resp <= f_rd_error ? `APRON_RESP_SLVERR : `APRON_RESP_OKAY;
  end

  // Everything a write can change, and any clear strobe.
  wire [`APRON_NUM_CLASSES+25+`APRON_IRQ_W-1:0] f_writable_state = {
    ctrl_enable,
    mode_class_en,
    mode_trace_killed,
    mode_viol_records,
    mode_freeze_en,
    mode_trig_in_en,
    mode_packet_log2,
    mode_post_count,
    irq_enable
  };
  wire f_any_strobe = ctrl_clear_capture || ctrl_clear_counters || ctrl_clear_ts_step ||
      (irq_clear != 0) ||
      (sticky_clear != 0) || sticky_underrun_clear;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid && rst_n) begin
      // One request of each kind at a time, taken only while nothing of its kind is held.
      a_awready_rule : assert (s_axil_awready == !f_aw_held);
      a_wready_rule : assert (s_axil_wready == !f_w_held);
      a_arready_rule : assert (s_axil_arready == !f_r_wait);
      // One response per accepted request, and none without one.
      a_bvalid_exact : assert (s_axil_bvalid == f_b_wait);
      a_rvalid_exact : assert (s_axil_rvalid == f_r_wait);
      a_write_responses : assert (f_aw_open == {2'd0, f_aw_held} + {2'd0, f_b_wait});
      a_write_data_responses : assert (f_w_open == {2'd0, f_w_held} + {2'd0, f_b_wait});
      a_read_responses : assert (f_ar_open == {2'd0, f_r_wait});
      // SLVERR exactly in the specification's cases, decided when the access is performed.
      a_bresp_exact : assert (!s_axil_bvalid || s_axil_bresp == f_b_resp);
      a_rresp_exact : assert (!s_axil_rvalid || s_axil_rresp == f_r_resp);
      a_rdata_zero_on_error :
      assert (!s_axil_rvalid || s_axil_rresp != `APRON_RESP_SLVERR || s_axil_rdata == 32'd0);
      a_enable_shadow : assert (ctrl_enable == f_enable);
      // A failed write has no side effect in its cycle: no clear strobe.
      a_failed_write_no_strobe : assert (!(f_perform && f_wr_error) || !f_any_strobe);
      a_strobe_needs_write : assert (!f_any_strobe || f_perform);
    end
  end

  always @(posedge clk) begin
    if (f_past_valid && $past(rst_n) && rst_n) begin
      // Responses hold, with their payload, until taken.
      if ($past(s_axil_bvalid && !s_axil_bready)) begin
        a_b_held : assert (s_axil_bvalid && s_axil_bresp == $past(s_axil_bresp));
      end
      if ($past(s_axil_rvalid && !s_axil_rready)) begin
        a_r_held :
        assert (s_axil_rvalid && s_axil_rresp == $past(
            s_axil_rresp
        ) && s_axil_rdata == $past(
            s_axil_rdata
        ));
      end
      // A failed write, and any cycle without a write, changes no writable field.
      if ($past(!f_perform || f_wr_error)) begin
        a_no_change_without_write : assert (f_writable_state == $past(f_writable_state));
      end
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_mode_write_locked :
      cover (s_axil_bvalid && s_axil_bresp == `APRON_RESP_SLVERR && $past(
          f_perform && f_perform_word == `APRON_REG_MODE
      ));
      c_mode_write_ok :
      cover (s_axil_bvalid && s_axil_bresp == `APRON_RESP_OKAY && $past(
          f_perform && f_perform_word == `APRON_REG_MODE
      ));
      c_read_only_write :
      cover ($past(f_perform && f_mapped(f_perform_word) && !f_writable(f_perform_word)));
      c_unmapped_read : cover (s_axil_rvalid && s_axil_rresp == `APRON_RESP_SLVERR);
      c_write_while_response_waits : cover (f_aw_held && f_w_held && s_axil_bvalid);
    end
  end

endmodule
