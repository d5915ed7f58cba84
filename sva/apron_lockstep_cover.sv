// Test-plan cover points of apron_lockstep on its register unit's ports: every group's core
// mismatch, self-test pass and fail, arming, each SLVERR kind, the error pair and the trigger.
`include "apron_defs.vh"
`include "apron_lockstep_defs.vh"
module apron_lockstep_cover (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         reg_wr_en,
    input wire [    `APRON_ADDR_W-1:0] reg_wr_addr,
    input wire                         reg_wr_err,
    input wire                         reg_rd_en,
    input wire                         reg_rd_err,
    input wire [ `APRON_LS_GROUPS-1:0] mismatch,
    input wire                         active,
    input wire                         inject_valid,
    input wire [`APRON_LS_GROUP_W-1:0] inject_group,
    input wire [                  1:0] lockstep_err,
    input wire                         irq,
    input wire                         trigger
);
  localparam logic [`APRON_ADDR_W-1:0] AddrMode = 'h00C;
  localparam logic [`APRON_ADDR_W-1:0] AddrGroupEn = 'h014;
  localparam logic [`APRON_ADDR_W-1:0] AddrSelftest = 'h018;

  // the register map's read-write registers (doc/lockstep.rst, "Register map")
  function automatic logic rw_reg(input logic [`APRON_ADDR_W-1:0] addr);
    case ({
      addr[`APRON_ADDR_W-1:2], 2'b00
    })
      'h00C, 'h010, 'h014, 'h018, 'h020, 'h024, 'h028: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic ro_reg(input logic [`APRON_ADDR_W-1:0] addr);
    logic [`APRON_ADDR_W-1:0] word;
    word = {addr[`APRON_ADDR_W-1:2], 2'b00};
    case (word)
      'h000, 'h004, 'h008, 'h01C, 'h030, 'h034, 'h038, 'h040, 'h044: return 1'b1;
      default:
      return (word >= 'h060 && word < 'h07C) || (word >= 'h100 && word < 'h138) ||
          (word >= 'h180 && word < 'h1B8);
    endcase
  endfunction

  // a core error of each group: a mismatch that is not the self-test's own
  wire [`APRON_LS_GROUPS-1:0] core_mismatch;
  genvar g;
  generate
    for (g = 0; g < `APRON_LS_GROUPS; g = g + 1) begin : g_core
      assign core_mismatch[g] = mismatch[g] && !(inject_valid && inject_group == g);
    end
  endgenerate

  c_mismatch_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[0]);
  c_mismatch_issue :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[1]);
  c_mismatch_exec :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[2]);
  c_mismatch_wb :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[3]);
  c_mismatch_dmem :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[4]);
  c_mismatch_empty :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[5]);
  c_mismatch_aux :
  cover property (@(posedge clk) disable iff (!rst_n) core_mismatch[6]);
  c_mismatch_two_groups :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(core_mismatch) > 1);
  // the injection cycle decides the verdict: the group under test mismatches or not
  c_selftest_pass :
  cover property (@(posedge clk) disable iff (!rst_n) inject_valid && mismatch[inject_group]);
  c_selftest_fail :
  cover property (@(posedge clk) disable iff (!rst_n) inject_valid && !mismatch[inject_group]);
  c_selftest_with_core_error :
  cover property (@(posedge clk) disable iff (!rst_n) inject_valid && core_mismatch != 0);
  c_arming :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(active));
  c_slverr_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n) reg_rd_en && reg_rd_err);
  c_slverr_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) reg_wr_en && reg_wr_err && !rw_reg(
      reg_wr_addr
  ) && !ro_reg(
      reg_wr_addr
  ));
  c_slverr_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) reg_wr_en && reg_wr_err && ro_reg(
      reg_wr_addr
  ));
  c_slverr_mode_enabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en && reg_wr_err && {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00} == AddrMode);
  c_slverr_group_en_enabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en && reg_wr_err && {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00} == AddrGroupEn);
  c_slverr_selftest_group7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_wr_en && reg_wr_err && {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00} == AddrSelftest);
  c_error_pair_set :
  cover property (@(posedge clk) disable iff (!rst_n) lockstep_err == 2'b10);
  c_error_pair_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep_err
  ) == 2'b10 && lockstep_err == 2'b01);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_capture_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) trigger);

endmodule

bind apron_lockstep_regs apron_lockstep_cover u_lockstep_cover (.*);
