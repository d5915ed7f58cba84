// Group compare of the lockstep reference, from the specification's "Groups", "Self-test" and
// "Captured bundle words": bundles in the captured-bundle word layout, 448 bits a side.
`ifndef LOCKSTEP_REF_SVH
`define LOCKSTEP_REF_SVH

localparam int LsBundleW = 448;
localparam int LsGroups = 7;
localparam int LsGroupFetch = 0;
localparam int LsGroupIssue = 1;
localparam int LsGroupExec = 2;
localparam int LsGroupWb = 3;
localparam int LsGroupDmem = 4;
localparam int LsGroupEmpty = 5;
localparam int LsGroupAux = 6;

// word 0 bit of each one-bit field
localparam int LsBitFetchValid = 0;
localparam int LsBitDecodeFire = 1;
localparam int LsBitExecFire = 2;
localparam int LsBitExecKill = 3;
localparam int LsBitExecRedirect = 4;
localparam int LsBitWbEn = 5;
localparam int LsBitDmemValid = 6;
localparam int LsBitDmemWrite = 7;
localparam int LsBitPipeEmpty = 8;
localparam int LsBitAuxValid = 9;

function automatic logic [31:0] ls_word(input logic [LsBundleW-1:0] bundle, input int word);
  return bundle[32*word+:32];
endfunction

function automatic logic [63:0] ls_dword(input logic [LsBundleW-1:0] bundle, input int word);
  return {bundle[32*(word+1)+:32], bundle[32*word+:32]};
endfunction

// The bit a self-test inverts on the shadow side: the group's valid (pipe_empty for EMPTY).
function automatic int ls_valid_bit(input int group);
  case (group)
    LsGroupFetch: return LsBitFetchValid;
    LsGroupIssue: return LsBitDecodeFire;
    LsGroupExec: return LsBitExecFire;
    LsGroupWb: return LsBitWbEn;
    LsGroupDmem: return LsBitDmemValid;
    LsGroupEmpty: return LsBitPipeEmpty;
    default: return LsBitAuxValid;
  endcase
endfunction

// Mismatch of every group, before the enables.
function automatic logic [LsGroups-1:0] ls_group_mismatch(input logic [LsBundleW-1:0] pri,
                                                          input logic [LsBundleW-1:0] shd);
  logic [31:0] p0, s0;
  logic [LsGroups-1:0] mm;
  p0 = ls_word(pri, 0);
  s0 = ls_word(shd, 0);
  mm = '0;
  // FETCH: fetch_pc (words 1, 2), fetch_epoch
  mm[LsGroupFetch] = (p0[LsBitFetchValid] != s0[LsBitFetchValid]) ||
      (p0[LsBitFetchValid] && (ls_dword(pri, 1) != ls_dword(shd, 1) || p0[19:16] != s0[19:16]));
  // ISSUE: decode_pc (3, 4), decode_instr (5), decode_epoch
  mm[LsGroupIssue] = (p0[LsBitDecodeFire] != s0[LsBitDecodeFire]) ||
      (p0[LsBitDecodeFire] && (ls_dword(pri, 3) != ls_dword(shd, 3) ||
      ls_word(pri, 5) != ls_word(shd, 5) || p0[23:20] != s0[23:20]));
  // EXEC: kill, redirect; the target (6, 7) only with redirect high on both sides
  mm[LsGroupExec] = (p0[LsBitExecFire] != s0[LsBitExecFire]) ||
      (p0[LsBitExecFire] && (p0[LsBitExecKill] != s0[LsBitExecKill] ||
                             p0[LsBitExecRedirect] != s0[LsBitExecRedirect] ||
                             (p0[LsBitExecRedirect] && s0[LsBitExecRedirect] &&
                              ls_dword(pri, 6) != ls_dword(shd, 6))));
  // WB: wb_rd, wb_data (8, 9)
  mm[LsGroupWb] = (p0[LsBitWbEn] != s0[LsBitWbEn]) ||
      (p0[LsBitWbEn] && (p0[28:24] != s0[28:24] || ls_dword(pri, 8) != ls_dword(shd, 8)));
  // DMEM: dmem_write
  mm[LsGroupDmem] = (p0[LsBitDmemValid] != s0[LsBitDmemValid]) ||
      (p0[LsBitDmemValid] && p0[LsBitDmemWrite] != s0[LsBitDmemWrite]);
  // EMPTY: the bit is its own payload
  mm[LsGroupEmpty] = p0[LsBitPipeEmpty] != s0[LsBitPipeEmpty];
  // AUX: words 10 to 13
  mm[LsGroupAux] = (p0[LsBitAuxValid] != s0[LsBitAuxValid]) ||
      (p0[LsBitAuxValid] && pri[447:320] != shd[447:320]);
  return mm;
endfunction

// The compare's output: enabled groups in an active cycle, the self-test inversion applied to
// the shadow's valid of the group under test.
function automatic logic [LsGroups-1:0] ls_compare(
    input logic [LsBundleW-1:0] pri, input logic [LsBundleW-1:0] shd,
    input logic [LsGroups-1:0] group_en, input logic active, input logic inject_valid,
    input logic [2:0] inject_group);
  logic [LsBundleW-1:0] shd_inj;
  shd_inj = shd;
  if (inject_valid && inject_group < 3'(LsGroups))
    shd_inj[ls_valid_bit(int'(inject_group))] = ~shd[ls_valid_bit(int'(inject_group))];
  if (!active) return '0;
  return ls_group_mismatch(pri, shd_inj) & group_en;
endfunction

`endif
