// Bound checker of apron_retire: the one register-write test, LOST_WB raised exactly by its
// rule and never with ORPHAN, no ORPHAN in a stored UNKNOWN completion, and the reported
// identity of the completing instruction (block specification, "Violation classes" and "Unit
// interfaces").
`include "apron_defs.vh"

module apron_retire_sva #(
    parameter integer XLEN = 32
) (
    // The checker takes the unit's whole port list, for bind by name; not every port is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     check_active,
    input logic                     cap_exec_fire,
    input logic                     cap_exec_kill,
    input logic                     cap_exec_redirect,
    input logic                     cap_wb_en,
    input logic [              4:0] cap_wb_rd,
    input logic [         XLEN-1:0] cap_wb_data,
    input logic                     comp_valid,
    input logic                     comp_tracked,
    input logic                     comp_right,
    input logic [         XLEN-1:0] comp_pc,
    input logic [             31:0] comp_instr,
    input logic [              4:0] comp_dst,
    input logic                     comp_dst_valid,
    input logic [`APRON_KIND_W-1:0] comp_kind,
    input logic [         XLEN-1:0] expected_pc,
    input logic                     reg_write,
    input logic                     orphan_flag,
    input logic                     lost_wb_flag,
    input logic                     ev_valid,
    input logic [         XLEN-1:0] ev_pc,
    input logic [             31:0] ev_instr,
    input logic                     ev_wb,
    input logic [         XLEN-1:0] ev_wb_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The unit is combinational and has no clock: its rules are immediate assertions on every
  // change of its inputs.
  always_comb begin
    a_reg_write :
    assert (reg_write == (cap_wb_en && (cap_wb_rd != `APRON_REG_X0)))
    else $error("retire: reg_write is not wb_en with rd other than x0");

    // A tracked right-path completion (the scoreboard's comp_right) with a destination,
    // without kill and without a register write; nothing else is checked.
    a_lost_wb_exact :
    assert (lost_wb_flag == (check_active && comp_right && comp_dst_valid && !cap_exec_kill &&
                             !reg_write))
    else $error("retire: lost_wb_flag does not follow its rule");

    // A stored UNKNOWN entry has no decoded destination: a register write in its completion
    // cycle is accepted, as for an untracked completion.
    a_unknown_write_accepted :
    assert (!(orphan_flag && cap_exec_fire && comp_valid && comp_tracked &&
              comp_kind == `APRON_KIND_UNKNOWN))
    else $error("retire: ORPHAN on a register write of a stored UNKNOWN completion");

    a_lost_wb_not_orphan :
    assert (!(lost_wb_flag && orphan_flag))
    else $error("retire: ORPHAN and LOST_WB raised together");

    a_event_wb :
    assert (ev_wb == reg_write && ev_wb_data == (reg_write ? cap_wb_data : '0))
    else $error("retire: ev_wb or ev_wb_data does not follow reg_write");

    // The reported identity: the entry when tracked, else the expected PC and instr 0 (the
    // scoreboard gives comp_tracked only with comp_valid).
    if (comp_valid || !comp_tracked) begin
      a_reported_identity :
      assert ((ev_pc == ((comp_valid && comp_tracked) ? comp_pc : expected_pc)) &&
              (ev_instr == ((comp_valid && comp_tracked) ? comp_instr : 32'd0)))
      else $error("retire: ev_pc/ev_instr is not the entry, or the expected PC and 0");
    end
  end

endmodule

bind apron_retire apron_retire_sva #(.XLEN(XLEN)) u_retire_sva (.*);
