// Bound checker of apron_csr_regs' proved SLVERR decode (formal/apron_axil_regs_fv.sv proves it
// unbounded behind the AXI4-Lite slave): SLVERR exactly on an unmapped address, a MODE write
// while CTRL.ENABLE is 1 and a write to a read-only register, and no side effect of a failed
// write (doc/spec.rst, "Register map").
`include "apron_defs.vh"

module apron_csr_regs_props_sva (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          reg_wr_en,
    input logic [     `APRON_ADDR_W-1:0] reg_wr_addr,
    input logic [                  31:0] reg_wr_data,
    input logic [                   3:0] reg_wr_strb,
    input logic                          reg_wr_err,
    input logic                          reg_rd_en,
    input logic [     `APRON_ADDR_W-1:0] reg_rd_addr,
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
    input logic                          sticky_underrun_clear
);

  // The register map of the specification: every mapped word, and the ones that take a write.
  function automatic bit map_mapped(input logic [`APRON_ADDR_W-1:0] word);
    case (word)
      12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h030, 12'h034,
      12'h038, 12'h03C, 12'h040, 12'h044, 12'h050, 12'h060, 12'h064, 12'h068, 12'h06C, 12'h070,
      12'h074, 12'h078, 12'h07C, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit map_writable(input logic [`APRON_ADDR_W-1:0] word);
    case (word)
      12'h010, 12'h014, 12'h020, 12'h024, 12'h050: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  wire [`APRON_ADDR_W-1:0] wr_word = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire [`APRON_ADDR_W-1:0] rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};

  // CTRL.ENABLE resets to 1 and follows every CTRL write with byte strobe 0.
  logic enable_model;
  always_ff @(posedge clk) begin
    if (!rst_n) enable_model <= 1'b1;
    else if (reg_wr_en && wr_word == `APRON_REG_CTRL && reg_wr_strb[0])
      enable_model <= reg_wr_data[`APRON_CTRL_ENABLE];
  end

  wire wr_error_model = !map_mapped(
      wr_word
  ) || !map_writable(
      wr_word
  ) || (wr_word == `APRON_REG_MODE && enable_model);
  wire [`APRON_NUM_CLASSES+25+`APRON_IRQ_W-1:0] writable_state = {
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
  wire any_strobe = ctrl_clear_capture || ctrl_clear_counters || ctrl_clear_ts_step ||
      (irq_clear != '0) ||
      (sticky_clear != '0) || sticky_underrun_clear;

  a_props_enable_model :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_enable == enable_model)
  else $error("csr_regs: CTRL.ENABLE %0b, model %0b", ctrl_enable, enable_model);

  a_props_write_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_en |-> reg_wr_err == wr_error_model)
  else $error("csr_regs: write to 0x%03h answered error %0b", reg_wr_addr, reg_wr_err);

  a_props_read_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_en |-> reg_rd_err == !map_mapped(
      rd_word
  ))
  else $error("csr_regs: read of 0x%03h answered error %0b", reg_rd_addr, reg_rd_err);

  // A failed write, and any cycle without a write, changes no writable field and pulses no
  // clear.
  a_props_no_change_without_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_wr_en || wr_error_model |-> !any_strobe ##1 $stable(
      writable_state
  ))
  else $error("csr_regs: a register changed without a successful write");

endmodule

bind apron_csr_regs apron_csr_regs_props_sva u_csr_regs_props_sva (.*);
