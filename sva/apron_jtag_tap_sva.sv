// Bound checker of apron_jtag_tap: the IEEE 1149.1 state table (an independent copy), five
// TMS-high edges to Test-Logic-Reset, the IR after a reset, and TDO driven only in the
// shift states.
`include "apron_jtag_defs.vh"

module apron_jtag_tap_sva (
    input wire                           tck,
    input wire                           trst_n,
    input wire                           tms,
    input wire                           tck_rst,
    input wire [`APRON_JTAG_STATE_W-1:0] state_reg,
    input wire [   `APRON_JTAG_IR_W-1:0] ir_reg,
    input wire                           tdo_reg,
    input wire                           tdo_en_reg
);

  function automatic [`APRON_JTAG_STATE_W-1:0] successor(input [`APRON_JTAG_STATE_W-1:0] state,
                                                         input tms_high);
    case (state)
      `APRON_JTAG_TLR:        successor = tms_high ? `APRON_JTAG_TLR : `APRON_JTAG_RTI;
      `APRON_JTAG_RTI:        successor = tms_high ? `APRON_JTAG_SELECT_DR : `APRON_JTAG_RTI;
      `APRON_JTAG_SELECT_DR:  successor = tms_high ? `APRON_JTAG_SELECT_IR : `APRON_JTAG_CAPTURE_DR;
      `APRON_JTAG_CAPTURE_DR: successor = tms_high ? `APRON_JTAG_EXIT1_DR : `APRON_JTAG_SHIFT_DR;
      `APRON_JTAG_SHIFT_DR:   successor = tms_high ? `APRON_JTAG_EXIT1_DR : `APRON_JTAG_SHIFT_DR;
      `APRON_JTAG_EXIT1_DR:   successor = tms_high ? `APRON_JTAG_UPDATE_DR : `APRON_JTAG_PAUSE_DR;
      `APRON_JTAG_PAUSE_DR:   successor = tms_high ? `APRON_JTAG_EXIT2_DR : `APRON_JTAG_PAUSE_DR;
      `APRON_JTAG_EXIT2_DR:   successor = tms_high ? `APRON_JTAG_UPDATE_DR : `APRON_JTAG_SHIFT_DR;
      `APRON_JTAG_UPDATE_DR:  successor = tms_high ? `APRON_JTAG_SELECT_DR : `APRON_JTAG_RTI;
      `APRON_JTAG_SELECT_IR:  successor = tms_high ? `APRON_JTAG_TLR : `APRON_JTAG_CAPTURE_IR;
      `APRON_JTAG_CAPTURE_IR: successor = tms_high ? `APRON_JTAG_EXIT1_IR : `APRON_JTAG_SHIFT_IR;
      `APRON_JTAG_SHIFT_IR:   successor = tms_high ? `APRON_JTAG_EXIT1_IR : `APRON_JTAG_SHIFT_IR;
      `APRON_JTAG_EXIT1_IR:   successor = tms_high ? `APRON_JTAG_UPDATE_IR : `APRON_JTAG_PAUSE_IR;
      `APRON_JTAG_PAUSE_IR:   successor = tms_high ? `APRON_JTAG_EXIT2_IR : `APRON_JTAG_PAUSE_IR;
      `APRON_JTAG_EXIT2_IR:   successor = tms_high ? `APRON_JTAG_UPDATE_IR : `APRON_JTAG_SHIFT_IR;
      `APRON_JTAG_UPDATE_IR:  successor = tms_high ? `APRON_JTAG_SELECT_DR : `APRON_JTAG_RTI;
      default:                successor = `APRON_JTAG_TLR;
    endcase
  endfunction

  wire shifting = (state_reg == `APRON_JTAG_SHIFT_DR) || (state_reg == `APRON_JTAG_SHIFT_IR);

  a_trst_resets :
  assert property (@(posedge tck) !trst_n |=> state_reg == `APRON_JTAG_TLR)
  else $error("jtag_tap: trst_n low did not reach Test-Logic-Reset");

  a_state_table :
  assert property (@(posedge tck) trst_n |=> state_reg == successor($past(state_reg), $past(tms)))
  else $error("jtag_tap: state %h after %h with tms %b", state_reg, $past(state_reg), $past(tms));

  a_five_tms_high :
  assert property (@(posedge tck) tms [* 5] |=> state_reg == `APRON_JTAG_TLR)
  else $error("jtag_tap: five tms-high edges did not reach Test-Logic-Reset");

  a_reset_selects_idcode :
  assert property (@(posedge tck) tck_rst |=> ir_reg == `APRON_JTAG_IR_IDCODE)
  else $error("jtag_tap: IR %h after a reset", ir_reg);

  // The falling-edge flops are defined from the first falling edge after a reset.
  bit tap_was_reset = 1'b0;
  always @(posedge tck) if (tck_rst) tap_was_reset <= 1'b1;

  // At a rising edge the falling-edge flops hold what they took in the middle of the cycle.
  a_tdo_en_in_shift_states :
  assert property (@(posedge tck) disable iff (!tap_was_reset) tdo_en_reg == shifting)
  else $error("jtag_tap: tdo_en %b in state %h", tdo_en_reg, state_reg);

  a_tdo_zero_when_disabled :
  assert property (@(posedge tck) disable iff (!tap_was_reset) !tdo_en_reg |-> !tdo_reg)
  else $error("jtag_tap: tdo high while not enabled");

endmodule

bind apron_jtag_tap apron_jtag_tap_sva u_jtag_tap_sva (.*);
