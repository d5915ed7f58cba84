// apron_lockstep group compare: per group, the valids differ or both are high and the
// payloads differ; enabled groups in active cycles only, with the self-test inversion of the
// shadow's valid of the group under test.
`include "apron_lockstep_defs.vh"

module apron_lockstep_cmp (
    // The padding bits of word 0 carry no field and are not compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`APRON_LS_BUNDLE_W-1:0] pri_bundle,
    input  wire [`APRON_LS_BUNDLE_W-1:0] shd_bundle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `APRON_LS_GROUPS-1:0] group_en,
    input  wire                          active,
    input  wire                          inject_valid,
    input  wire [ `APRON_LS_GROUP_W-1:0] inject_group,
    output wire [  `APRON_LS_GROUPS-1:0] mismatch
);

  localparam integer GROUPS = `APRON_LS_GROUPS;
  localparam integer EPOCH_W = `APRON_LS_MAX_EPOCH_W;
  localparam integer XLEN = `APRON_LS_MAX_XLEN;
  localparam integer AUX_W = `APRON_LS_MAX_AUX_W;

  // ---------------------------------------------------------------- valids
  // The valid of each group, in group order; EMPTY's valid is pipe_empty itself.
  wire [GROUPS-1:0] pri_valid;
  wire [GROUPS-1:0] shd_pin_valid;
  wire [GROUPS-1:0] inject_mask;
  wire [GROUPS-1:0] shd_valid;

  assign pri_valid = {
    pri_bundle[`APRON_LS_AUX_VALID],
    pri_bundle[`APRON_LS_PIPE_EMPTY],
    pri_bundle[`APRON_LS_DMEM_VALID],
    pri_bundle[`APRON_LS_WB_EN],
    pri_bundle[`APRON_LS_EXEC_FIRE],
    pri_bundle[`APRON_LS_DECODE_FIRE],
    pri_bundle[`APRON_LS_FETCH_VALID]
  };
  assign shd_pin_valid = {
    shd_bundle[`APRON_LS_AUX_VALID],
    shd_bundle[`APRON_LS_PIPE_EMPTY],
    shd_bundle[`APRON_LS_DMEM_VALID],
    shd_bundle[`APRON_LS_WB_EN],
    shd_bundle[`APRON_LS_EXEC_FIRE],
    shd_bundle[`APRON_LS_DECODE_FIRE],
    shd_bundle[`APRON_LS_FETCH_VALID]
  };

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_inject
      assign inject_mask[group] = inject_valid && (inject_group == group);
    end
  endgenerate

  // The self-test flips the shadow's valid at the compare's input only: the capture keeps
  // the pins.
  assign shd_valid = shd_pin_valid ^ inject_mask;

  // ---------------------------------------------------------------- payloads
  // Fields narrower than their words are zero on both sides, so whole words are compared.
  wire [GROUPS-1:0] payload_differs;
  wire              both_redirect;

  assign both_redirect = pri_bundle[`APRON_LS_EXEC_REDIRECT] && shd_bundle[`APRON_LS_EXEC_REDIRECT];

  assign payload_differs[`APRON_LS_GROUP_FETCH] =
      (pri_bundle[`APRON_LS_FETCH_PC_LSB+:XLEN] != shd_bundle[`APRON_LS_FETCH_PC_LSB+:XLEN])
      || (pri_bundle[`APRON_LS_FETCH_EPOCH_LSB+:EPOCH_W]
          != shd_bundle[`APRON_LS_FETCH_EPOCH_LSB+:EPOCH_W]);
  assign payload_differs[`APRON_LS_GROUP_ISSUE] =
      (pri_bundle[`APRON_LS_DECODE_PC_LSB+:XLEN] != shd_bundle[`APRON_LS_DECODE_PC_LSB+:XLEN])
      || (pri_bundle[`APRON_LS_DECODE_INSTR_LSB+:32]
          != shd_bundle[`APRON_LS_DECODE_INSTR_LSB+:32])
      || (pri_bundle[`APRON_LS_DECODE_EPOCH_LSB+:EPOCH_W]
          != shd_bundle[`APRON_LS_DECODE_EPOCH_LSB+:EPOCH_W]);
  // The target is a don't-care payload unless both sides redirect.
  assign payload_differs[`APRON_LS_GROUP_EXEC] =
      (pri_bundle[`APRON_LS_EXEC_KILL] != shd_bundle[`APRON_LS_EXEC_KILL])
      || (pri_bundle[`APRON_LS_EXEC_REDIRECT] != shd_bundle[`APRON_LS_EXEC_REDIRECT])
      || (both_redirect && (pri_bundle[`APRON_LS_EXEC_TARGET_LSB+:XLEN]
                            != shd_bundle[`APRON_LS_EXEC_TARGET_LSB+:XLEN]));
  assign payload_differs[`APRON_LS_GROUP_WB] =
      (pri_bundle[`APRON_LS_WB_RD_LSB+:`APRON_LS_WB_RD_W]
       != shd_bundle[`APRON_LS_WB_RD_LSB+:`APRON_LS_WB_RD_W])
      || (pri_bundle[`APRON_LS_WB_DATA_LSB+:XLEN] != shd_bundle[`APRON_LS_WB_DATA_LSB+:XLEN]);
  assign payload_differs[`APRON_LS_GROUP_DMEM] =
      (pri_bundle[`APRON_LS_DMEM_WRITE] != shd_bundle[`APRON_LS_DMEM_WRITE]);
  // pipe_empty is its own payload: its valids differing is the whole comparison.
  assign payload_differs[`APRON_LS_GROUP_EMPTY] = 1'b0;
  assign payload_differs[`APRON_LS_GROUP_AUX] =
      (pri_bundle[`APRON_LS_AUX_LSB+:AUX_W] != shd_bundle[`APRON_LS_AUX_LSB+:AUX_W]);

  // ---------------------------------------------------------------- mismatch vector
  wire [GROUPS-1:0] differs;

  assign differs  = (pri_valid ^ shd_valid) | (pri_valid & shd_valid & payload_differs);
  assign mismatch = {GROUPS{active}} & group_en & differs;

endmodule
