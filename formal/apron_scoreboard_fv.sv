// Formal harness of apron_scoreboard's slot accounting: free inputs, a shadow model of the
// in-flight count, the untracked mode and the stored entries written from doc/spec.rst ("The
// shadow scoreboard", "Unit interfaces"), and the properties as immediate assertions for sby.
// The scoreboard is a black box: only its ports are observed.
`include "apron_defs.vh"

module apron_scoreboard_fv #(
    parameter integer SB_SIZE = 2,
    parameter integer BYPASS  = 0
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     check_active,
    input wire                     cap_decode_fire,
    input wire [             31:0] cap_decode_pc,
    input wire [             31:0] cap_decode_instr,
    input wire [              0:0] cap_decode_epoch,
    input wire                     dec_known,
    input wire [`APRON_KIND_W-1:0] dec_kind,
    input wire [              4:0] dec_rs1,
    input wire                     dec_rs1_used,
    input wire [              4:0] dec_rs2,
    input wire                     dec_rs2_used,
    input wire [              4:0] dec_rd,
    input wire                     dec_rd_used,
    input wire                     cap_exec_fire,
    input wire                     cap_exec_kill,
    input wire                     cap_exec_redirect,
    input wire [              0:0] mon_epoch,
    input wire                     mon_epoch_valid
);

  // Data widths play no part in slot accounting: the smallest legal ones keep the model small.
  localparam integer XLEN = 32;
  localparam integer EPOCH_W = 1;
  localparam integer CNT_W = `APRON_INFLIGHT_W;
  localparam [CNT_W-1:0] CntZero = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CntOne = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CntMax = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CntFull = SB_SIZE[CNT_W-1:0];
  localparam [3:0] StoredMax = SB_SIZE[3:0];

  wire                     comp_valid;
  wire                     comp_tracked;
  wire [         XLEN-1:0] comp_pc;
  wire [             31:0] comp_instr;
  wire [`APRON_KIND_W-1:0] comp_kind;
  wire [              4:0] comp_dst;
  wire                     comp_dst_valid;
  wire                     comp_wrong;
  wire                     old_valid;
  wire [         XLEN-1:0] old_pc;
  wire [             31:0] old_instr;
  wire                     old_wrong;
  wire                     rp_redirect;
  wire                     raw_flag;
  wire                     overrun_flag;
  wire                     underrun_flag;
  wire                     untracked_mode;
  wire [        CNT_W-1:0] inflight_count;

  apron_scoreboard #(
      .XLEN   (XLEN),
      .SB_SIZE(SB_SIZE),
      .BYPASS (BYPASS),
      .EPOCH_W(EPOCH_W)
  ) u_scoreboard (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_active     (check_active),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_pc    (cap_decode_pc),
      .cap_decode_instr (cap_decode_instr),
      .cap_decode_epoch (cap_decode_epoch),
      .dec_known        (dec_known),
      .dec_kind         (dec_kind),
      .dec_rs1          (dec_rs1),
      .dec_rs1_used     (dec_rs1_used),
      .dec_rs2          (dec_rs2),
      .dec_rs2_used     (dec_rs2_used),
      .dec_rd           (dec_rd),
      .dec_rd_used      (dec_rd_used),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .mon_epoch        (mon_epoch),
      .mon_epoch_valid  (mon_epoch_valid),
      .comp_valid       (comp_valid),
      .comp_tracked     (comp_tracked),
      .comp_pc          (comp_pc),
      .comp_instr       (comp_instr),
      .comp_kind        (comp_kind),
      .comp_dst         (comp_dst),
      .comp_dst_valid   (comp_dst_valid),
      .comp_wrong       (comp_wrong),
      .old_valid        (old_valid),
      .old_pc           (old_pc),
      .old_instr        (old_instr),
      .old_wrong        (old_wrong),
      .rp_redirect      (rp_redirect),
      .raw_flag         (raw_flag),
      .overrun_flag     (overrun_flag),
      .underrun_flag    (underrun_flag),
      .untracked_mode   (untracked_mode),
      .inflight_count   (inflight_count)
  );

  // ------------------------------------------------------------------ environment
  // The spec leaves every scoreboard input free (an underrun fire, a kill without fire and
  // any decode are legal); the only constraint is that the run starts with a reset.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // In-flight count (issued minus completed, saturating), untracked mode and stored entries,
  // each as the spec defines it at the start of the capture cycle.
  reg  [CNT_W-1:0] f_inflight;
  reg              f_untracked;
  reg  [      3:0] f_stored;

  wire             f_issue = check_active && cap_decode_fire;
  wire             f_fire = check_active && cap_exec_fire;
  // A completion applies to the oldest in-flight instruction, counting a same-cycle insert.
  wire             f_comp = f_fire && (f_inflight != CntZero || f_issue);
  // More than SB_SIZE in flight at the end of the cycle, outside the untracked mode.
  wire             f_overrun = f_issue && !f_untracked && f_inflight == CntFull && !f_comp;
  wire             f_store = f_issue && !f_untracked && !f_overrun;
  // Stored entries are older than untracked ones, so they complete first.
  wire             f_tracked = f_comp && (f_stored != 4'd0 || f_store);
  wire             f_old_valid = f_stored != 4'd0 || (f_inflight == CntZero && f_store);

  reg  [CNT_W-1:0] f_inflight_next;
  always @(*) begin
    f_inflight_next = f_inflight;
    if (f_issue && !f_comp && f_inflight != CntMax) f_inflight_next = f_inflight + CntOne;
    else if (!f_issue && f_comp) f_inflight_next = f_inflight - CntOne;
  end

  // The scoreboard is held empty in inactive cycles and cleared by reset.
  always @(posedge clk) begin
    if (!rst_n || !check_active) begin
      f_inflight  <= CntZero;
      f_untracked <= 1'b0;
      f_stored    <= 4'd0;
    end else begin
      f_inflight  <= f_inflight_next;
      f_untracked <= (f_untracked || f_overrun) && f_inflight_next != CntZero;
      // The scoreboard's own comp_tracked removes an entry: a wrong one shows as a bound breach.
      f_stored    <= f_stored + {3'd0, f_store} - {3'd0, comp_tracked};
    end
  end

  // ------------------------------------------------------------------ properties
  // Registered outputs hold from the first cycle after the initial reset on.
  always @(posedge clk) begin
    if (f_past_valid) begin
      a_inflight_shadow : assert (inflight_count == f_inflight);
      a_untracked_shadow : assert (untracked_mode == f_untracked);
      a_untracked_has_inflight : assert (!untracked_mode || inflight_count != CntZero);
      a_stored_bound : assert (f_stored <= StoredMax);
      a_stored_is_inflight : assert (untracked_mode || {4'd0, f_stored} == inflight_count);
      if (!$past(rst_n) || !$past(check_active)) begin
        a_empty_after_inactive : assert (inflight_count == CntZero && !untracked_mode);
      end
      if ($past(rst_n) && $past(check_active)) begin
        // The untracked mode starts only with an overrun and always follows one.
        a_untracked_set_by_overrun : assert (untracked_mode || !$past(overrun_flag));
        a_untracked_only_by_overrun :
        assert (!untracked_mode || $past(untracked_mode) || $past(overrun_flag));
      end
      if ($past(untracked_mode)) begin
        a_untracked_clears_at_zero : assert (untracked_mode == (inflight_count != CntZero));
      end
    end
  end

  // Combinational flags are checked outside reset cycles, which the spec leaves open.
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      a_comp_valid_exact : assert (comp_valid == f_comp);
      a_comp_valid_needs_inflight : assert (!comp_valid || inflight_count != CntZero || f_issue);
      a_underrun_exact :
      assert (underrun_flag == (f_fire && inflight_count == CntZero && !f_issue));
      a_overrun_exact :
      assert (overrun_flag == (f_issue && !untracked_mode && inflight_count == CntFull &&
                               !cap_exec_fire));
      a_tracked_needs_valid : assert (!comp_tracked || comp_valid);
      a_tracked_exact : assert (comp_tracked == f_tracked);
      a_tracked_when_stored : assert (!comp_valid || f_stored == 4'd0 || comp_tracked);
      a_untracked_comp_not_wrong : assert (comp_tracked || !comp_valid || !comp_wrong);
      a_rp_redirect_exact :
      assert (rp_redirect == (comp_valid && cap_exec_redirect && !cap_exec_kill && !comp_wrong));
      a_raw_needs_issue : assert (!raw_flag || f_issue);
      a_raw_paused : assert (!raw_flag || !untracked_mode);
      if (check_active) begin
        a_old_valid_exact : assert (old_valid == f_old_valid);
      end else begin
        a_no_flag_inactive :
        assert (!comp_valid && !comp_tracked && !rp_redirect && !raw_flag && !overrun_flag &&
                !underrun_flag);
      end
    end
  end

  // ------------------------------------------------------------------ reachability
  // Covers (run by the cover task) show that the proofs are not vacuous.
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_overrun : cover (overrun_flag);
      c_underrun : cover (underrun_flag);
      c_same_cycle_insert : cover (comp_tracked && inflight_count == CntZero);
      c_untracked_completion : cover (comp_valid && !comp_tracked);
      c_untracked_issue_completion : cover (comp_valid && !comp_tracked && f_issue);
      c_raw : cover (raw_flag);
      c_rp_redirect_untracked : cover (rp_redirect && !comp_tracked);
    end
    if (f_past_valid && $past(untracked_mode)) begin
      c_untracked_ends : cover (!untracked_mode && $past(rst_n) && $past(check_active));
    end
  end

endmodule
