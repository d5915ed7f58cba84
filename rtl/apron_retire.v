// apron-trace retire unit: turns each active completion into a retire event, makes the one
// register-write test and the reported identity of the completing instruction, and judges the
// writeback of the cycle against the completing entry (orphan and lost writeback).
`include "apron_defs.vh"

module apron_retire #(
    parameter integer XLEN = 32
) (
    input  wire                     check_active,
    input  wire                     cap_exec_fire,
    input  wire                     cap_exec_kill,
    input  wire                     cap_exec_redirect,
    input  wire                     cap_wb_en,
    input  wire [              4:0] cap_wb_rd,
    input  wire [         XLEN-1:0] cap_wb_data,
    input  wire                     comp_valid,
    input  wire                     comp_tracked,
    input  wire                     comp_right,
    input  wire [         XLEN-1:0] comp_pc,
    input  wire [             31:0] comp_instr,
    input  wire [              4:0] comp_dst,
    input  wire                     comp_dst_valid,
    input  wire [`APRON_KIND_W-1:0] comp_kind,
    input  wire [         XLEN-1:0] expected_pc,
    output wire                     reg_write,
    output wire                     orphan_flag,
    output wire                     lost_wb_flag,
    output wire                     ev_valid,
    output wire                     ev_killed,
    output wire [         XLEN-1:0] ev_pc,
    output wire [             31:0] ev_instr,
    output wire                     ev_wb,
    output wire [         XLEN-1:0] ev_wb_data,
    output wire                     ev_redirect,
    output wire                     ev_untracked,
    output wire                     retire_inc
);

  wire untracked;
  wire undecoded;
  wire dst_match;
  wire write_accepted;

  // A write to x0 is not a register write and is ignored by every check; this is the one
  // place the test is made.
  assign reg_write = cap_wb_en && (cap_wb_rd != `APRON_REG_X0);
  assign untracked = comp_valid && !comp_tracked;
  // Encodings outside the base integer subset (CSR reads, M-extension results) have no
  // decoded destination, so their writes cannot be judged.
  assign undecoded = comp_valid && comp_tracked && (comp_kind == `APRON_KIND_UNKNOWN);
  assign dst_match = comp_valid && comp_tracked && comp_dst_valid && (comp_dst == cap_wb_rd);

  // A writeback belongs to the completion of its cycle: a stored entry with that very
  // destination, or a completion whose destination is unknown (untracked, or a stored
  // UNKNOWN entry), which is accepted. No fire, an underrun fire (fire without comp_valid)
  // and any other entry leave it orphan.
  assign write_accepted = cap_exec_fire && (dst_match || untracked || undecoded);
  assign orphan_flag = check_active && reg_write && !write_accepted;

  // The dual of the orphan: a right-path entry that owes a register write and makes none. A
  // write to another register is already an orphan, so the two never coincide. The
  // scoreboard decides the tracked right-path completion; only the kill is added here.
  assign lost_wb_flag = check_active && comp_right && comp_dst_valid && !cap_exec_kill
      && !reg_write;

  // The completing instruction as every unit reports it: without a stored entry (untracked,
  // or no completion at all) it is the expected PC with instr 0 (unknown). This is the
  // design's one place for that substitution.
  assign ev_pc = comp_tracked ? comp_pc : expected_pc;
  assign ev_instr = comp_tracked ? comp_instr : 32'd0;

  assign ev_valid = check_active && comp_valid;
  assign ev_killed = cap_exec_kill;
  assign ev_wb = reg_write;
  // The record carries WB DATA only with a register write.
  assign ev_wb_data = reg_write ? cap_wb_data : {XLEN{1'b0}};
  assign ev_redirect = cap_exec_redirect && !cap_exec_kill;
  assign ev_untracked = untracked;
  assign retire_inc = ev_valid && !cap_exec_kill;

endmodule
