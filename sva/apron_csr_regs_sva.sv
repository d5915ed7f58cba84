// Bound checker of apron_csr_regs: SLVERR decode, no side effect of a failed write, the MODE
// lock (every MODE bit, TRIG_IN_EN included), reset values, the one-cycle clear strobes
// (CLEAR_TS_STEP included) and the 64-bit snapshots (doc/spec.rst, "Register map").
`include "apron_defs.vh"

module apron_csr_regs_sva #(
    parameter integer        XLEN       = 32,
    parameter         [31:0] PARAM_WORD = 32'd0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          reg_wr_en,
    input logic [     `APRON_ADDR_W-1:0] reg_wr_addr,
    input logic [                  31:0] reg_wr_data,
    input logic [                   3:0] reg_wr_strb,
    input logic                          reg_wr_err,
    input logic                          reg_rd_en,
    input logic [     `APRON_ADDR_W-1:0] reg_rd_addr,
    input logic [                  31:0] reg_rd_data,
    input logic                          reg_rd_err,
    input logic                          ctrl_enable,
    input logic                          ctrl_clear_capture,
    input logic                          ctrl_clear_counters,
    input logic                          ctrl_clear_ts_step,
    input logic [`APRON_NUM_CLASSES-1:0] mode_class_en,
    input logic                          mode_trace_killed,
    input logic                          mode_viol_records,
    input logic                          mode_freeze_en,
    input logic                          mode_trig_in_en,
    input logic [                   3:0] mode_packet_log2,
    input logic [                  15:0] mode_post_count,
    input logic [      `APRON_IRQ_W-1:0] irq_enable,
    input logic [      `APRON_IRQ_W-1:0] irq_clear,
    input logic [`APRON_NUM_CLASSES-1:0] sticky_clear,
    input logic                          sticky_underrun_clear,
    input logic [                  63:0] cap_cycle,
    input logic [              XLEN-1:0] cap_pc,
    input logic [                  63:0] cycle_count
);
  function automatic bit is_mapped(input logic [`APRON_ADDR_W-1:0] addr);
    logic [`APRON_ADDR_W-1:0] word_addr;
    word_addr = {addr[`APRON_ADDR_W-1:2], 2'b00};
    if (word_addr >= `APRON_REG_CLASS_COUNT0 && word_addr <= `APRON_REG_CLASS_COUNT7) return 1'b1;
    if (word_addr >= `APRON_REG_CYCLE_LO && word_addr <= `APRON_REG_RECORDS_HI) return 1'b1;
    case (word_addr)
      `APRON_REG_ID, `APRON_REG_VERSION, `APRON_REG_PARAM, `APRON_REG_CTRL, `APRON_REG_MODE,
      `APRON_REG_STATUS, `APRON_REG_IRQ_ENABLE, `APRON_REG_IRQ_STATUS, `APRON_REG_CAP_CYCLE_LO,
      `APRON_REG_CAP_CYCLE_HI, `APRON_REG_CAP_PC_LO, `APRON_REG_CAP_PC_HI, `APRON_REG_CAP_INSTR,
      `APRON_REG_CAP_CLASS, `APRON_REG_STICKY:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_writable(input logic [`APRON_ADDR_W-1:0] addr);
    logic [`APRON_ADDR_W-1:0] word_addr;
    word_addr = {addr[`APRON_ADDR_W-1:2], 2'b00};
    return word_addr == `APRON_REG_CTRL || word_addr == `APRON_REG_MODE ||
        word_addr == `APRON_REG_IRQ_ENABLE || word_addr == `APRON_REG_IRQ_STATUS ||
        word_addr == `APRON_REG_STICKY;
  endfunction

  wire [`APRON_ADDR_W-1:0] wr_word = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire [`APRON_ADDR_W-1:0] rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire [31:0] mode_word = {
    mode_post_count,
    mode_packet_log2,
    mode_trig_in_en,
    mode_freeze_en,
    mode_viol_records,
    mode_trace_killed,
    mode_class_en
  };
  wire any_strobe = ctrl_clear_capture || ctrl_clear_counters || ctrl_clear_ts_step ||
      (irq_clear != '0) ||
      (sticky_clear != '0) || sticky_underrun_clear;
  wire write_ok = reg_wr_en && !reg_wr_err;

  // Snapshots of the high halves whose live value is on the ports (the three event counters
  // are internal): stored by a low-half read, zero after reset.
  wire [63:0] cap_pc_wide = 64'(cap_pc);
  logic [31:0] snap_cap_cycle;
  logic [31:0] snap_cap_pc;
  logic [31:0] snap_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_cap_cycle <= '0;
      snap_cap_pc <= '0;
      snap_cycle <= '0;
    end else if (reg_rd_en) begin
      if (rd_word == `APRON_REG_CAP_CYCLE_LO) snap_cap_cycle <= cap_cycle[63:32];
      if (rd_word == `APRON_REG_CAP_PC_LO) snap_cap_pc <= cap_pc_wide[63:32];
      if (rd_word == `APRON_REG_CYCLE_LO) snap_cycle <= cycle_count[63:32];
    end
  end

  a_snapshot_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rd_en |-> (rd_word != `APRON_REG_CAP_CYCLE_HI || reg_rd_data == snap_cap_cycle) &&
      (rd_word != `APRON_REG_CAP_PC_HI || reg_rd_data == snap_cap_pc) &&
      (rd_word != `APRON_REG_CYCLE_HI || reg_rd_data == snap_cycle) &&
      (rd_word != `APRON_REG_CAP_CYCLE_LO || reg_rd_data == cap_cycle[31:0]) &&
      (rd_word != `APRON_REG_CAP_PC_LO || reg_rd_data == cap_pc_wide[31:0]) &&
      (rd_word != `APRON_REG_CYCLE_LO || reg_rd_data == cycle_count[31:0]));

  // ---------------------------------------------------------------- error decode
  a_read_error_decode :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_en |-> reg_rd_err == !is_mapped(
      reg_rd_addr
  ));

  a_write_error_decode :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_en |-> reg_wr_err == (!is_writable(
      reg_wr_addr
  ) || (wr_word == `APRON_REG_MODE && ctrl_enable)));

  a_constant_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rd_en |-> (rd_word != `APRON_REG_ID || reg_rd_data == `APRON_ID_VALUE) &&
      (rd_word != `APRON_REG_VERSION || reg_rd_data == `APRON_VERSION_VALUE) &&
      (rd_word != `APRON_REG_PARAM || reg_rd_data == PARAM_WORD));

  // ---------------------------------------------------------------- writes
  a_failed_write_no_side_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en && reg_wr_err |-> !any_strobe ##1 !any_strobe && $stable(
      ctrl_enable
  ) && $stable(
      mode_word
  ) && $stable(
      irq_enable
  ));

  a_registers_change_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !write_ok |=> $stable(
      ctrl_enable
  ) && $stable(
      mode_word
  ) && $stable(
      irq_enable
  ));

  a_mode_locked_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_enable |=> $stable(mode_word));

  a_strobe_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) any_strobe |-> write_ok);

  a_strobe_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) any_strobe |=> !any_strobe);

  a_reset_values :
  assert property (@(posedge clk)
      !rst_n |=> ctrl_enable && mode_word == 32'h0000_02FF && irq_enable == '0);

  // The CTRL strobes come from a performed CTRL write with byte 0 and the bit set.
  a_clear_ts_step_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_clear_ts_step |-> write_ok && wr_word == `APRON_REG_CTRL && reg_wr_strb[0] &&
      reg_wr_data[`APRON_CTRL_CLEAR_TS_STEP]);

endmodule

bind apron_csr_regs apron_csr_regs_sva #(
    .XLEN      (XLEN),
    .PARAM_WORD(PARAM_WORD)
) u_csr_regs_sva (.*);
