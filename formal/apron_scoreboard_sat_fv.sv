// Formal harness of apron_scoreboard's in-flight count at saturation (the specification, "The
// shadow scoreboard"): from any state, the 8-bit count adds an issue and removes a completion,
// an issue and a completion in one cycle leave it unchanged, an underrun removes nothing, it
// holds at 255 and never wraps, and it is zero after every inactive cycle.
`include "apron_defs.vh"

module apron_scoreboard_sat_fv #(
    parameter integer SB_SIZE  = 2,
    parameter integer SB_SPARE = 2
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
    input wire [             20:0] dec_offset,
    input wire                     cap_exec_fire,
    input wire                     cap_exec_kill,
    input wire                     cap_exec_redirect,
    input wire [              0:0] mon_epoch,
    input wire                     path_resync
);

  // The count counts stored and untracked instructions alike, so data widths play no part.
  localparam integer XLEN = 32;
  localparam integer CNT_W = `APRON_INFLIGHT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  wire                     comp_valid;
  wire                     comp_tracked;
  wire [         XLEN-1:0] comp_pc;
  wire [             31:0] comp_instr;
  wire [`APRON_KIND_W-1:0] comp_kind;
  wire [              4:0] comp_dst;
  wire                     comp_dst_valid;
  wire                     comp_wrong;
  wire                     comp_unmarked;
  wire                     comp_right;
  wire [         XLEN-1:0] comp_static_target;
  wire                     comp_offset_is_4;
  wire                     old_valid;
  wire [         XLEN-1:0] old_pc;
  wire [             31:0] old_instr;
  wire                     old_wrong;
  wire                     rp_redirect;
  wire                     raw_flag;
  wire                     overrun_flag;
  wire                     underrun_flag;
  wire                     raw_paused;
  wire                     untracked_mode;
  wire [        CNT_W-1:0] inflight_count;

  apron_scoreboard #(
      .XLEN    (XLEN),
      .SB_SIZE (SB_SIZE),
      .SB_SPARE(SB_SPARE),
      .BYPASS  (0),
      .EPOCH_W (1)
  ) u_scoreboard (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_active      (check_active),
      .cap_decode_fire   (cap_decode_fire),
      .cap_decode_pc     (cap_decode_pc),
      .cap_decode_instr  (cap_decode_instr),
      .cap_decode_epoch  (cap_decode_epoch),
      .dec_known         (dec_known),
      .dec_kind          (dec_kind),
      .dec_rs1           (dec_rs1),
      .dec_rs1_used      (dec_rs1_used),
      .dec_rs2           (dec_rs2),
      .dec_rs2_used      (dec_rs2_used),
      .dec_rd            (dec_rd),
      .dec_rd_used       (dec_rd_used),
      .dec_offset        (dec_offset),
      .cap_exec_fire     (cap_exec_fire),
      .cap_exec_kill     (cap_exec_kill),
      .cap_exec_redirect (cap_exec_redirect),
      .mon_epoch         (mon_epoch),
      .path_resync       (path_resync),
      .comp_valid        (comp_valid),
      .comp_tracked      (comp_tracked),
      .comp_pc           (comp_pc),
      .comp_instr        (comp_instr),
      .comp_kind         (comp_kind),
      .comp_dst          (comp_dst),
      .comp_dst_valid    (comp_dst_valid),
      .comp_wrong        (comp_wrong),
      .comp_unmarked     (comp_unmarked),
      .comp_right        (comp_right),
      .comp_static_target(comp_static_target),
      .comp_offset_is_4  (comp_offset_is_4),
      .old_valid         (old_valid),
      .old_pc            (old_pc),
      .old_instr         (old_instr),
      .old_wrong         (old_wrong),
      .rp_redirect       (rp_redirect),
      .raw_flag          (raw_flag),
      .overrun_flag      (overrun_flag),
      .underrun_flag     (underrun_flag),
      .raw_paused        (raw_paused),
      .untracked_mode    (untracked_mode),
      .inflight_count    (inflight_count)
  );

  // ------------------------------------------------------------------ environment
  // Every input is free, reset included, and nothing is assumed about the first cycle: the
  // count and the slots start in any state, 255 included.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  // This cycle's issue and completion as the specification defines them: a fire with nothing
  // in flight and no issue in the same cycle is an underrun and completes nothing.
  wire             f_issue = check_active && cap_decode_fire;
  wire             f_fire = check_active && cap_exec_fire;
  wire             f_underrun = f_fire && inflight_count == CNT_ZERO && !f_issue;
  wire             f_complete = f_fire && !f_underrun;

  reg              f_prev_run;
  reg              f_prev_active;
  reg              f_prev_issue;
  reg              f_prev_complete;
  reg  [CNT_W-1:0] f_prev_count;
  always @(posedge clk) begin
    f_prev_run      <= rst_n;
    f_prev_active   <= check_active;
    f_prev_issue    <= f_issue;
    f_prev_complete <= f_complete;
    f_prev_count    <= inflight_count;
  end
  wire [CNT_W-1:0] f_expect = (!f_prev_run || !f_prev_active) ? CNT_ZERO :
      (f_prev_issue && !f_prev_complete) ?
      ((f_prev_count == CNT_MAX) ? CNT_MAX : f_prev_count + CNT_ONE) :
      (!f_prev_issue && f_prev_complete) ? f_prev_count - CNT_ONE : f_prev_count;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid) begin
      a_inflight_exact : assert (inflight_count == f_expect);
      // Stated on their own: 255 is held by an issue and left only downwards, by one, and
      // zero is left only upwards.
      a_inflight_held_at_max :
      assert (!(f_prev_run && f_prev_active && f_prev_count == CNT_MAX && f_prev_issue) ||
              inflight_count == CNT_MAX);
      a_inflight_never_wraps :
      assert (!(f_prev_run && f_prev_active && f_prev_count == CNT_MAX) ||
              inflight_count >= CNT_MAX - CNT_ONE);
      a_inflight_never_below_zero :
      assert (!(f_prev_run && f_prev_active && f_prev_count == CNT_ZERO) ||
              inflight_count <= CNT_ONE);
      // The unit's own completion flags agree: an underrun removes nothing.
      a_underrun_flag : assert (underrun_flag == f_underrun);
      a_comp_valid : assert (comp_valid == f_complete);
    end
  end

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid) begin
      c_issue_at_max :
      cover (f_prev_run && f_prev_active && f_prev_count == CNT_MAX &&
                              f_prev_issue && !f_prev_complete);
      c_complete_after_max :
      cover (f_prev_run && f_prev_active && f_prev_count == CNT_MAX &&
                                    !f_prev_issue && f_prev_complete);
    end
  end

endmodule
