// apron_jtag TAP controller: the sixteen IEEE 1149.1 states, the 5-bit instruction register
// and TDO with its output enable from falling-edge flops. trst_n is sampled on rising tck.
`include "apron_jtag_defs.vh"

module apron_jtag_tap (
    input  wire                        tck,
    input  wire                        trst_n,
    input  wire                        tms,
    input  wire                        tdi,
    input  wire                        dr_tdo,
    output wire                        tck_rst,
    output wire [`APRON_JTAG_IR_W-1:0] ir,
    output wire                        capture_dr,
    output wire                        shift_dr,
    output wire                        update_dr,
    output wire                        tdo,
    output wire                        tdo_en
);

  reg  [`APRON_JTAG_STATE_W-1:0] state_reg;
  reg  [`APRON_JTAG_STATE_W-1:0] state_next;
  reg  [   `APRON_JTAG_IR_W-1:0] ir_reg;
  reg  [   `APRON_JTAG_IR_W-1:0] ir_next;
  reg  [   `APRON_JTAG_IR_W-1:0] ir_shift_reg;
  reg  [   `APRON_JTAG_IR_W-1:0] ir_shift_next;
  reg                            tdo_reg;
  reg                            tdo_next;
  reg                            tdo_en_reg;
  reg                            tdo_en_next;
  wire                           shift_ir;

  // ---------------------------------------------------------------- state table
  always @* begin
    case (state_reg)
      `APRON_JTAG_TLR:        state_next = tms ? `APRON_JTAG_TLR : `APRON_JTAG_RTI;
      `APRON_JTAG_RTI:        state_next = tms ? `APRON_JTAG_SELECT_DR : `APRON_JTAG_RTI;
      `APRON_JTAG_SELECT_DR:  state_next = tms ? `APRON_JTAG_SELECT_IR : `APRON_JTAG_CAPTURE_DR;
      `APRON_JTAG_CAPTURE_DR: state_next = tms ? `APRON_JTAG_EXIT1_DR : `APRON_JTAG_SHIFT_DR;
      `APRON_JTAG_SHIFT_DR:   state_next = tms ? `APRON_JTAG_EXIT1_DR : `APRON_JTAG_SHIFT_DR;
      `APRON_JTAG_EXIT1_DR:   state_next = tms ? `APRON_JTAG_UPDATE_DR : `APRON_JTAG_PAUSE_DR;
      `APRON_JTAG_PAUSE_DR:   state_next = tms ? `APRON_JTAG_EXIT2_DR : `APRON_JTAG_PAUSE_DR;
      `APRON_JTAG_EXIT2_DR:   state_next = tms ? `APRON_JTAG_UPDATE_DR : `APRON_JTAG_SHIFT_DR;
      `APRON_JTAG_UPDATE_DR:  state_next = tms ? `APRON_JTAG_SELECT_DR : `APRON_JTAG_RTI;
      `APRON_JTAG_SELECT_IR:  state_next = tms ? `APRON_JTAG_TLR : `APRON_JTAG_CAPTURE_IR;
      `APRON_JTAG_CAPTURE_IR: state_next = tms ? `APRON_JTAG_EXIT1_IR : `APRON_JTAG_SHIFT_IR;
      `APRON_JTAG_SHIFT_IR:   state_next = tms ? `APRON_JTAG_EXIT1_IR : `APRON_JTAG_SHIFT_IR;
      `APRON_JTAG_EXIT1_IR:   state_next = tms ? `APRON_JTAG_UPDATE_IR : `APRON_JTAG_PAUSE_IR;
      `APRON_JTAG_PAUSE_IR:   state_next = tms ? `APRON_JTAG_EXIT2_IR : `APRON_JTAG_PAUSE_IR;
      `APRON_JTAG_EXIT2_IR:   state_next = tms ? `APRON_JTAG_UPDATE_IR : `APRON_JTAG_SHIFT_IR;
      default:                state_next = tms ? `APRON_JTAG_SELECT_DR : `APRON_JTAG_RTI;
    endcase
  end

  assign tck_rst    = !trst_n || (state_reg == `APRON_JTAG_TLR);
  assign capture_dr = state_reg == `APRON_JTAG_CAPTURE_DR;
  assign shift_dr   = state_reg == `APRON_JTAG_SHIFT_DR;
  assign update_dr  = state_reg == `APRON_JTAG_UPDATE_DR;
  assign shift_ir   = state_reg == `APRON_JTAG_SHIFT_IR;

  // ---------------------------------------------------------------- instruction register
  always @* begin
    ir_next       = ir_reg;
    ir_shift_next = ir_shift_reg;
    if (state_reg == `APRON_JTAG_CAPTURE_IR) begin
      ir_shift_next = `APRON_JTAG_IR_CAPTURE;
    end
    if (shift_ir) begin
      ir_shift_next = {tdi, ir_shift_reg[`APRON_JTAG_IR_W-1:1]};
    end
    if (state_reg == `APRON_JTAG_UPDATE_IR) begin
      ir_next = ir_shift_reg;
    end
  end

  always @(posedge tck) begin
    if (!trst_n) begin
      state_reg <= `APRON_JTAG_TLR;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge tck) begin
    if (tck_rst) begin
      ir_reg       <= `APRON_JTAG_IR_IDCODE;
      ir_shift_reg <= {`APRON_JTAG_IR_W{1'b0}};
    end else begin
      ir_reg       <= ir_next;
      ir_shift_reg <= ir_shift_next;
    end
  end

  assign ir = ir_reg;

  // ---------------------------------------------------------------- TDO on the falling edge
  // The debugger samples TDO on the rising edge, so it changes half a period before. These
  // flops reset from the state register alone: the debugger drives trst_n on the falling
  // edge, so sampling it here would race.
  wire tap_reset_state = state_reg == `APRON_JTAG_TLR;

  always @* begin
    tdo_en_next = shift_ir || shift_dr;
    if (shift_ir) begin
      tdo_next = ir_shift_reg[0];
    end else if (shift_dr) begin
      tdo_next = dr_tdo;
    end else begin
      tdo_next = 1'b0;
    end
  end

  always @(negedge tck) begin
    if (tap_reset_state) begin
      tdo_reg    <= 1'b0;
      tdo_en_reg <= 1'b0;
    end else begin
      tdo_reg    <= tdo_next;
      tdo_en_reg <= tdo_en_next;
    end
  end

  assign tdo    = tdo_reg;
  assign tdo_en = tdo_en_reg;

endmodule
