// apron_lockstep side bundle: one core's tap pins and auxiliary bundle packed into the
// fourteen-word layout of the captured-bundle registers, narrow fields zero-extended.
`include "apron_lockstep_defs.vh"

module apron_lockstep_pack #(
    parameter integer XLEN    = 32,
    parameter integer EPOCH_W = 1,
    parameter integer AUX_W   = 32
) (
    input  wire                          tap_fetch_valid,
    input  wire [              XLEN-1:0] tap_fetch_pc,
    input  wire [           EPOCH_W-1:0] tap_fetch_epoch,
    input  wire                          tap_decode_fire,
    input  wire [              XLEN-1:0] tap_decode_pc,
    input  wire [                  31:0] tap_decode_instr,
    input  wire [           EPOCH_W-1:0] tap_decode_epoch,
    input  wire                          tap_exec_fire,
    input  wire                          tap_exec_kill,
    input  wire                          tap_exec_redirect,
    input  wire [              XLEN-1:0] tap_exec_target,
    input  wire                          tap_wb_en,
    input  wire [                   4:0] tap_wb_rd,
    input  wire [              XLEN-1:0] tap_wb_data,
    input  wire                          tap_dmem_valid,
    input  wire                          tap_dmem_write,
    input  wire                          tap_pipe_empty,
    input  wire                          aux_valid,
    input  wire [             AUX_W-1:0] aux,
    output reg  [`APRON_LS_BUNDLE_W-1:0] bundle
);

  always @* begin
    bundle = {`APRON_LS_BUNDLE_W{1'b0}};
    bundle[`APRON_LS_FETCH_VALID] = tap_fetch_valid;
    bundle[`APRON_LS_DECODE_FIRE] = tap_decode_fire;
    bundle[`APRON_LS_EXEC_FIRE] = tap_exec_fire;
    bundle[`APRON_LS_EXEC_KILL] = tap_exec_kill;
    bundle[`APRON_LS_EXEC_REDIRECT] = tap_exec_redirect;
    bundle[`APRON_LS_WB_EN] = tap_wb_en;
    bundle[`APRON_LS_DMEM_VALID] = tap_dmem_valid;
    bundle[`APRON_LS_DMEM_WRITE] = tap_dmem_write;
    bundle[`APRON_LS_PIPE_EMPTY] = tap_pipe_empty;
    bundle[`APRON_LS_AUX_VALID] = aux_valid;
    bundle[`APRON_LS_FETCH_EPOCH_LSB+:EPOCH_W] = tap_fetch_epoch;
    bundle[`APRON_LS_DECODE_EPOCH_LSB+:EPOCH_W] = tap_decode_epoch;
    bundle[`APRON_LS_WB_RD_LSB+:`APRON_LS_WB_RD_W] = tap_wb_rd;
    bundle[`APRON_LS_FETCH_PC_LSB+:XLEN] = tap_fetch_pc;
    bundle[`APRON_LS_DECODE_PC_LSB+:XLEN] = tap_decode_pc;
    bundle[`APRON_LS_DECODE_INSTR_LSB+:32] = tap_decode_instr;
    bundle[`APRON_LS_EXEC_TARGET_LSB+:XLEN] = tap_exec_target;
    bundle[`APRON_LS_WB_DATA_LSB+:XLEN] = tap_wb_data;
    bundle[`APRON_LS_AUX_LSB+:AUX_W] = aux;
  end

endmodule
