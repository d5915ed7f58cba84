// Bound checker of apron_tap_capture: every capture pin is its tap pin one cycle later, and a
// reset clears the valid, fire, enable and pipe_empty bits and cap_trig_in.
module apron_tap_capture_sva #(
    parameter integer XLEN    = 32,
    parameter integer EPOCH_W = 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire               tap_fetch_valid,
    input wire [   XLEN-1:0] tap_fetch_pc,
    input wire [EPOCH_W-1:0] tap_fetch_epoch,
    input wire               tap_decode_fire,
    input wire [   XLEN-1:0] tap_decode_pc,
    input wire [       31:0] tap_decode_instr,
    input wire [EPOCH_W-1:0] tap_decode_epoch,
    input wire               tap_exec_fire,
    input wire               tap_exec_kill,
    input wire               tap_exec_redirect,
    input wire [   XLEN-1:0] tap_exec_target,
    input wire               tap_wb_en,
    input wire [        4:0] tap_wb_rd,
    input wire [   XLEN-1:0] tap_wb_data,
    input wire               tap_dmem_valid,
    input wire               tap_dmem_write,
    input wire               tap_pipe_empty,
    input wire               trig_in,
    input wire               cap_fetch_valid,
    input wire [   XLEN-1:0] cap_fetch_pc,
    input wire [EPOCH_W-1:0] cap_fetch_epoch,
    input wire               cap_decode_fire,
    input wire [   XLEN-1:0] cap_decode_pc,
    input wire [       31:0] cap_decode_instr,
    input wire [EPOCH_W-1:0] cap_decode_epoch,
    input wire               cap_exec_fire,
    input wire               cap_exec_kill,
    input wire               cap_exec_redirect,
    input wire [   XLEN-1:0] cap_exec_target,
    input wire               cap_wb_en,
    input wire [        4:0] cap_wb_rd,
    input wire [   XLEN-1:0] cap_wb_data,
    input wire               cap_dmem_valid,
    input wire               cap_dmem_write,
    input wire               cap_pipe_empty,
    input wire               cap_trig_in
);

  // The whole tap as one vector, so one property covers every pin.
  wire [3*XLEN+32+2*EPOCH_W+XLEN+5+10-1:0] tap_all = {
    tap_fetch_valid,
    tap_fetch_pc,
    tap_fetch_epoch,
    tap_decode_fire,
    tap_decode_pc,
    tap_decode_instr,
    tap_decode_epoch,
    tap_exec_fire,
    tap_exec_kill,
    tap_exec_redirect,
    tap_exec_target,
    tap_wb_en,
    tap_wb_rd,
    tap_wb_data,
    tap_dmem_valid,
    tap_dmem_write,
    tap_pipe_empty,
    trig_in
  };
  wire [3*XLEN+32+2*EPOCH_W+XLEN+5+10-1:0] cap_all = {
    cap_fetch_valid,
    cap_fetch_pc,
    cap_fetch_epoch,
    cap_decode_fire,
    cap_decode_pc,
    cap_decode_instr,
    cap_decode_epoch,
    cap_exec_fire,
    cap_exec_kill,
    cap_exec_redirect,
    cap_exec_target,
    cap_wb_en,
    cap_wb_rd,
    cap_wb_data,
    cap_dmem_valid,
    cap_dmem_write,
    cap_pipe_empty,
    cap_trig_in
  };
  wire [6:0] tap_control = {
    tap_fetch_valid,
    tap_decode_fire,
    tap_exec_fire,
    tap_wb_en,
    tap_dmem_valid,
    tap_pipe_empty,
    trig_in
  };
  wire [6:0] cap_control = {
    cap_fetch_valid,
    cap_decode_fire,
    cap_exec_fire,
    cap_wb_en,
    cap_dmem_valid,
    cap_pipe_empty,
    cap_trig_in
  };

  // One-cycle delay of every pin outside reset.
  property p_one_cycle_delay;
    @(posedge clk) rst_n |=> (cap_all == $past(
        tap_all
    ));
  endproperty
  a_one_cycle_delay :
  assert property (p_one_cycle_delay)
  else $error("tap_capture: a capture pin is not its tap pin of the previous cycle");

  // A reset edge leaves the control bits 0; deliberately not disabled by reset.
  property p_control_reset;
    @(posedge clk) !rst_n |=> (cap_control == 7'd0);
  endproperty
  a_control_reset :
  assert property (p_control_reset)
  else $error("tap_capture: a valid, fire, enable, pipe_empty or trig_in bit is not 0 after reset");

  // The control bits never show a value the tap did not have, even across reset.
  property p_control_known;
    @(posedge clk) rst_n |=> !$isunknown(
        cap_control
    );
  endproperty
  a_control_known :
  assert property (p_control_known)
  else $error("tap_capture: a control bit is unknown");

  c_valid_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n ##1 cap_decode_fire);

endmodule

bind apron_tap_capture apron_tap_capture_sva #(
    .XLEN   (XLEN),
    .EPOCH_W(EPOCH_W)
) u_apron_tap_capture_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_fetch_valid  (tap_fetch_valid),
    .tap_fetch_pc     (tap_fetch_pc),
    .tap_fetch_epoch  (tap_fetch_epoch),
    .tap_decode_fire  (tap_decode_fire),
    .tap_decode_pc    (tap_decode_pc),
    .tap_decode_instr (tap_decode_instr),
    .tap_decode_epoch (tap_decode_epoch),
    .tap_exec_fire    (tap_exec_fire),
    .tap_exec_kill    (tap_exec_kill),
    .tap_exec_redirect(tap_exec_redirect),
    .tap_exec_target  (tap_exec_target),
    .tap_wb_en        (tap_wb_en),
    .tap_wb_rd        (tap_wb_rd),
    .tap_wb_data      (tap_wb_data),
    .tap_dmem_valid   (tap_dmem_valid),
    .tap_dmem_write   (tap_dmem_write),
    .tap_pipe_empty   (tap_pipe_empty),
    .trig_in          (trig_in),
    .cap_fetch_valid  (cap_fetch_valid),
    .cap_fetch_pc     (cap_fetch_pc),
    .cap_fetch_epoch  (cap_fetch_epoch),
    .cap_decode_fire  (cap_decode_fire),
    .cap_decode_pc    (cap_decode_pc),
    .cap_decode_instr (cap_decode_instr),
    .cap_decode_epoch (cap_decode_epoch),
    .cap_exec_fire    (cap_exec_fire),
    .cap_exec_kill    (cap_exec_kill),
    .cap_exec_redirect(cap_exec_redirect),
    .cap_exec_target  (cap_exec_target),
    .cap_wb_en        (cap_wb_en),
    .cap_wb_rd        (cap_wb_rd),
    .cap_wb_data      (cap_wb_data),
    .cap_dmem_valid   (cap_dmem_valid),
    .cap_dmem_write   (cap_dmem_write),
    .cap_pipe_empty   (cap_pipe_empty),
    .cap_trig_in      (cap_trig_in)
);
