// Test-plan cover points of the whole monitor (the test plan), bound to apron_trace: classes by
// pipeline and BYPASS (apron_trace_class_cover), the requirements' corner cases, the spare slots
// and checking in FROZEN, records by tready, SLVERR cases, arming transitions, the first issue's
// epoch and the undecided path, unknown-instruction writebacks and the freeze at the POST_COUNT
// ends. `make coverage` requires each by name.
`include "apron_defs.vh"

module apron_trace_cover #(
    parameter integer XLEN        = 32,
    parameter integer SB_SIZE     = 2,
    parameter integer SB_SPARE    = 2,
    parameter integer BYPASS      = 0,
    parameter integer TDATA_WIDTH = 128,
    parameter integer EPOCH_W     = 1,
    // the scoreboard's slots
    parameter integer SLOTS       = SB_SIZE + SB_SPARE
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [     `APRON_STATE_W-1:0] arm_state,
    input wire                           check_active,
    input wire [ `APRON_NUM_CLASSES-1:0] cycle_class,
    input wire                           cap_decode_fire,
    input wire [                    4:0] dec_rs1,
    input wire                           dec_rs1_used,
    input wire [                    4:0] dec_rs2,
    input wire                           dec_rs2_used,
    input wire [  `APRON_INFLIGHT_W-1:0] inflight_count,
    input wire                           comp_valid,
    input wire                           comp_tracked,
    input wire                           old_valid,
    input wire                           overrun_flag,
    input wire                           untracked_mode,
    // epochs and the completing entry
    input wire [            EPOCH_W-1:0] cap_decode_epoch,
    input wire                           cap_fetch_valid,
    input wire [            EPOCH_W-1:0] cap_fetch_epoch,
    input wire [            EPOCH_W-1:0] mon_epoch,
    input wire                           mon_epoch_valid,
    input wire                           fetch_seen,
    input wire [            EPOCH_W-1:0] fetch_epoch,
    input wire                           cap_exec_fire,
    input wire                           cap_exec_kill,
    input wire                           cap_exec_redirect,
    input wire                           rp_redirect,
    input wire                           comp_wrong,
    input wire                           comp_unmarked,
    input wire                           path_resync,
    input wire                           undecided,
    input wire                           resynced,
    input wire [      `APRON_KIND_W-1:0] comp_kind,
    input wire                           reg_write,
    // the scoreboard's state named for bound checkers: the fallback and the slots
    input wire                           fallback,
    input wire [              SLOTS-1:0] slot_valid,
    input wire [SLOTS*`APRON_KIND_W-1:0] slot_kind,
    input wire [            SLOTS*5-1:0] slot_dst,
    input wire [              SLOTS-1:0] slot_dst_valid,
    input wire [              SLOTS-1:0] slot_wrong,
    input wire [           SLOTS*32-1:0] slot_instr,
    // trace path
    input wire                           m_axis_tready,
    input wire                           fifo_wr_en,
    input wire [        TDATA_WIDTH-1:0] fifo_wr_data,
    input wire                           delta_sat,
    input wire                           drop_event,
    // register bus and mode
    input wire                           ctrl_enable,
    input wire [                   15:0] mode_post_count,
    input wire                           reg_wr_en,
    input wire [      `APRON_ADDR_W-1:0] reg_wr_addr,
    input wire                           reg_wr_err,
    input wire                           reg_rd_en,
    input wire [      `APRON_ADDR_W-1:0] reg_rd_addr,
    input wire                           reg_rd_err
);

  localparam integer KIND_W = `APRON_KIND_W;

  // The core model's pipeline is the run's +stages plusarg; runs without one (hand-written tap
  // sequences) count for neither pipeline.
  int core_stages;
  initial begin
    if (!$value$plusargs("stages=%d", core_stages)) core_stages = 0;
  end
  wire  on_s2 = (core_stages == 2);
  wire  on_s3 = (core_stages == 3);

  // Random initial state: registers of this module are trusted only after a first reset cycle.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Arming states; a transition counts at the end of a cycle with rst_n high (a reset is not a
  // disable).
  wire in_off = reset_seen && rst_n && (arm_state == `APRON_ST_OFF);
  wire in_wait_empty = reset_seen && rst_n && (arm_state == `APRON_ST_WAIT_EMPTY);
  wire in_armed = reset_seen && rst_n && (arm_state == `APRON_ST_ARMED);
  wire in_frozen = reset_seen && rst_n && (arm_state == `APRON_ST_FROZEN);
  wire to_off = (arm_state == `APRON_ST_OFF);
  wire to_wait_empty = (arm_state == `APRON_ST_WAIT_EMPTY);
  wire to_armed = (arm_state == `APRON_ST_ARMED);
  wire to_frozen = (arm_state == `APRON_ST_FROZEN);

  // ---------------------------------------------------------------- classes by pipeline, BYPASS
  // The class points are written once, in apron_trace_class_cover; the generate block around its
  // one instance names the build's BYPASS mode in each point's hierarchical name.
  generate
    if (BYPASS == 0) begin : g_bypass0
      apron_trace_class_cover u_class_cover (
          .clk        (clk),
          .on_s2      (on_s2),
          .on_s3      (on_s3),
          .cycle_class(cycle_class)
      );
    end
    if (BYPASS == 1) begin : g_bypass1
      apron_trace_class_cover u_class_cover (
          .clk        (clk),
          .on_s2      (on_s2),
          .on_s3      (on_s3),
          .cycle_class(cycle_class)
      );
    end
    if (BYPASS == 2) begin : g_bypass2
      apron_trace_class_cover u_class_cover (
          .clk        (clk),
          .on_s2      (on_s2),
          .on_s3      (on_s3),
          .cycle_class(cycle_class)
      );
    end
  endgenerate

  // ---------------------------------------------------------------- the requirements' corner cases
  // Scoreboard views: a stored right-path load whose destination the issuing instruction reads,
  // a stored wrong-path entry, a full scoreboard (SB_SIZE stored, the spare slots empty) of
  // stores and branches, and a stored instruction that writes x0.
  logic load_use_hit;
  logic wrong_held;
  logic slots_store_branch;
  logic store_held;
  logic branch_held;
  logic x0_write_held;
  always_comb begin
    load_use_hit       = 1'b0;
    wrong_held         = 1'b0;
    slots_store_branch = ($countones(slot_valid) == SB_SIZE);
    store_held         = 1'b0;
    branch_held        = 1'b0;
    x0_write_held      = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [KIND_W-1:0] kind;
      logic [31:0] instr;
      kind  = slot_kind[slot*KIND_W+:KIND_W];
      instr = slot_instr[slot*32+:32];
      if (slot_valid[slot] && slot_dst_valid[slot] && !slot_wrong[slot] &&
          (kind == `APRON_KIND_LOAD) &&
          ((dec_rs1_used && (dec_rs1 != 5'd0) && (dec_rs1 == slot_dst[slot*5+:5])) ||
           (dec_rs2_used && (dec_rs2 != 5'd0) && (dec_rs2 == slot_dst[slot*5+:5]))))
        load_use_hit = 1'b1;
      if (slot_valid[slot] && slot_wrong[slot]) wrong_held = 1'b1;
      if (slot_valid[slot] && (kind != `APRON_KIND_STORE) && (kind != `APRON_KIND_BRANCH))
        slots_store_branch = 1'b0;
      if (slot_valid[slot] && (kind == `APRON_KIND_STORE)) store_held = 1'b1;
      if (slot_valid[slot] && (kind == `APRON_KIND_BRANCH)) branch_held = 1'b1;
      // rd field 0 on an opcode that writes rd: an x0 write
      if (slot_valid[slot] && (instr[11:7] == 5'd0) &&
          ((instr[6:0] == `APRON_OPC_LUI) || (instr[6:0] == `APRON_OPC_AUIPC) ||
           (instr[6:0] == `APRON_OPC_JAL) || (instr[6:0] == `APRON_OPC_JALR) ||
           (instr[6:0] == `APRON_OPC_LOAD) || (instr[6:0] == `APRON_OPC_OP_IMM) ||
           (instr[6:0] == `APRON_OPC_OP) || (instr[6:0] == `APRON_OPC_OP_IMM_32) ||
           (instr[6:0] == `APRON_OPC_OP_32)))
        x0_write_held = 1'b1;
    end
  end
  wire issue_reads_x0 = cap_decode_fire && ((dec_rs1_used && (dec_rs1 == 5'd0)) ||
                                            (dec_rs2_used && (dec_rs2 == 5'd0)));

  c_corner_loaduse_mispredict :
  cover property (@(posedge clk) check_active && cap_decode_fire && load_use_hit && wrong_held);
  c_corner_store_branch_fill :
  cover property (@(posedge clk) check_active && slots_store_branch && store_held &&
      (branch_held || (SB_SIZE == 1)));
  c_corner_x0_outstanding :
  cover property (@(posedge clk) check_active && issue_reads_x0 && x0_write_held);
  // the packer's cycle in which the elapsed count reaches DELTA_MAX and a record is dropped
  c_corner_sat_overflow_tready_low :
  cover property (@(posedge clk) rst_n && !m_axis_tready && delta_sat && drop_event);
  // a monitor reset while armed with an instruction issuing or in flight
  c_corner_reset_mid_program :
  cover property (@(posedge clk) in_armed && (cap_decode_fire || (inflight_count != 0)) ##1 !rst_n);

  // ---------------------------------------------------------------- spare slots, FROZEN checking
  // An issue is stored when, after the cycle's completion, a slot is free and the fallback is
  // off; a tracked completion with nothing stored is the same-cycle insert.
  wire issue = check_active && cap_decode_fire;
  wire [4:0] stored_count = 5'($countones(slot_valid));
  wire comp_of_stored = comp_tracked && (stored_count != 5'd0);
  wire issue_stored = issue && !fallback && ((stored_count - 5'(comp_of_stored)) < 5'(SLOTS));

  // Which stored entries sit in a spare slot (placed at slot SB_SIZE or above, which only an
  // overrun can do), in issue order, oldest in bit 0, beside the scoreboard's own slots.
  logic [SLOTS-1:0] spare_bits;
  wire [4:0] place_index = stored_count - 5'(comp_of_stored);
  wire spare_push = issue_stored && !(comp_tracked && (stored_count == 5'd0));
  wire spare_place = spare_push && (place_index >= 5'(SB_SIZE));
  wire head_spare = (stored_count != 5'd0) && spare_bits[0];
  always_ff @(posedge clk) begin
    if (!rst_n || !check_active) begin
      spare_bits <= '0;
    end else begin
      logic [SLOTS-1:0] bits_next;
      bits_next = comp_of_stored ? SLOTS'({1'b0, spare_bits} >> 1) : spare_bits;
      if (spare_push) bits_next = bits_next | (SLOTS'(spare_place) << place_index);
      spare_bits <= bits_next;
    end
  end
  // Checks that run on the completing or oldest entry (every class but RAW, REDIRECT, OVERRUN).
  wire entry_class = cycle_class[`APRON_CLASS_STALE_REG] || cycle_class[`APRON_CLASS_PCSEQ] ||
      cycle_class[`APRON_CLASS_ORPHAN] || cycle_class[`APRON_CLASS_LOST_WB];
  wire spare_entry_checked = reset_seen && check_active && head_spare &&
      ((comp_tracked && entry_class) || (old_valid && cycle_class[`APRON_CLASS_STALE_MEM]));

  // an overrun issue stored in a spare slot
  c_spare_overrun_stored :
  cover property (@(posedge clk) reset_seen && rst_n && overrun_flag && spare_place);
  // a check raised on an entry stored in a spare slot
  c_spare_entry_checked :
  cover property (@(posedge clk) rst_n && spare_entry_checked);
  // the untracked mode (a gap or the fallback) entered by exhausting the spare slots
  c_untracked_by_exhaustion :
  cover property (@(posedge clk) reset_seen && rst_n && (SB_SPARE > 0) && check_active &&
      !untracked_mode ##1 untracked_mode);
  // a violation raised while FROZEN
  c_violation_frozen :
  cover property (@(posedge clk) in_frozen && check_active && (cycle_class != 0));

  // ---------------------------------------------------------------- records by tready
  wire [3:0] wr_type = fifo_wr_data[3:0];
  wire rec_low = rst_n && fifo_wr_en && !m_axis_tready;
  wire rec_high = rst_n && fifo_wr_en && m_axis_tready;

  c_rec_start_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_START));
  c_rec_start_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_START));
  c_rec_retire_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_RETIRE));
  c_rec_retire_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_RETIRE));
  c_rec_killed_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_KILLED));
  c_rec_killed_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_KILLED));
  c_rec_violation_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_VIOLATION));
  c_rec_violation_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_VIOLATION));
  c_rec_extension_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_EXTENSION));
  c_rec_extension_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_EXTENSION));
  c_rec_marker_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_MARKER));
  c_rec_marker_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_MARKER));
  c_rec_end_tready_low :
  cover property (@(posedge clk) rec_low && (wr_type == `APRON_REC_END));
  c_rec_end_tready_high :
  cover property (@(posedge clk) rec_high && (wr_type == `APRON_REC_END));

  // ---------------------------------------------------------------- SLVERR cases
  // The register map's read-only and writable words (doc/spec.rst, Register map).
  wire [`APRON_ADDR_W-1:0] wr_word = {reg_wr_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire [`APRON_ADDR_W-1:0] rd_word = {reg_rd_addr[`APRON_ADDR_W-1:2], 2'b00};
  wire wr_read_only = (wr_word == `APRON_REG_ID) || (wr_word == `APRON_REG_VERSION) ||
      (wr_word == `APRON_REG_PARAM) || (wr_word == `APRON_REG_STATUS) ||
      ((wr_word >= `APRON_REG_CAP_CYCLE_LO) && (wr_word <= `APRON_REG_CAP_CLASS)) ||
      ((wr_word >= `APRON_REG_CLASS_COUNT0) && (wr_word <= `APRON_REG_RECORDS_HI));
  wire wr_writable = (wr_word == `APRON_REG_CTRL) || (wr_word == `APRON_REG_MODE) ||
      (wr_word == `APRON_REG_IRQ_ENABLE) || (wr_word == `APRON_REG_IRQ_STATUS) ||
      (wr_word == `APRON_REG_STICKY);
  wire rd_mapped = (rd_word == `APRON_REG_ID) || (rd_word == `APRON_REG_VERSION) ||
      (rd_word == `APRON_REG_PARAM) || (rd_word == `APRON_REG_STATUS) ||
      ((rd_word >= `APRON_REG_CAP_CYCLE_LO) && (rd_word <= `APRON_REG_CAP_CLASS)) ||
      ((rd_word >= `APRON_REG_CLASS_COUNT0) && (rd_word <= `APRON_REG_RECORDS_HI)) ||
      (rd_word == `APRON_REG_CTRL) || (rd_word == `APRON_REG_MODE) ||
      (rd_word == `APRON_REG_IRQ_ENABLE) || (rd_word == `APRON_REG_IRQ_STATUS) ||
      (rd_word == `APRON_REG_STICKY);
  wire wr_slverr = rst_n && reg_wr_en && reg_wr_err;

  c_slverr_unmapped_read :
  cover property (@(posedge clk) rst_n && reg_rd_en && reg_rd_err && !rd_mapped);
  c_slverr_unmapped_write :
  cover property (@(posedge clk) wr_slverr && !wr_read_only && !wr_writable);
  c_slverr_mode_enabled :
  cover property (@(posedge clk) wr_slverr && ctrl_enable && (wr_word == `APRON_REG_MODE));
  c_slverr_read_only :
  cover property (@(posedge clk) wr_slverr && wr_read_only);

  // ---------------------------------------------------------------- arming transitions
  c_arm_off_wait_empty :
  cover property (@(posedge clk) in_off ##1 to_wait_empty);
  c_arm_wait_empty_armed :
  cover property (@(posedge clk) in_wait_empty ##1 to_armed);
  c_arm_armed_frozen :
  cover property (@(posedge clk) in_armed ##1 to_frozen);
  c_arm_wait_empty_off :
  cover property (@(posedge clk) in_wait_empty ##1 to_off);
  c_arm_armed_off :
  cover property (@(posedge clk) in_armed ##1 to_off);
  c_arm_frozen_off :
  cover property (@(posedge clk) in_frozen ##1 to_off);

  // ---------------------------------------------------------------- the first issue's epoch
  wire first_issue = check_active && cap_decode_fire && !mon_epoch_valid;

  // an instruction fetched before the last redirect issues first and is judged wrong-path
  c_arm_first_issue_wrong_path :
  cover property (@(posedge clk) rst_n && first_issue && (cap_decode_epoch != mon_epoch));
  // the first issue's own cycle fetches in another epoch than the latest earlier fetch
  c_arm_first_issue_own_fetch :
  cover property (@(posedge clk) rst_n && first_issue && fetch_seen && cap_fetch_valid &&
      (cap_fetch_epoch != fetch_epoch));
  // no fetch captured since reset: the first issue's cycle starts an undecided path, its own
  // decode epoch the working epoch
  c_arm_first_issue_no_fetch :
  cover property (@(posedge clk) rst_n && first_issue && !fetch_seen);

  // ---------------------------------------------------------------- the undecided path
  // Undecided cycles (the specification's "Arming"): the first issue's with no fetch since
  // reset, and every later checking-active one until a fetch or a right-path redirect decides.
  // The table of evidence applies only without an execute fire with a redirect and no kill.
  wire undecided_first = first_issue && !fetch_seen;
  wire undecided_cycle = reset_seen && rst_n && (undecided_first || (check_active && undecided));
  wire table_applies = undecided_cycle && !(cap_exec_fire && cap_exec_redirect && !cap_exec_kill);
  // the row of an issue whose decode epoch differs from the working epoch: that epoch in force
  wire issue_row = cap_decode_fire && (cap_decode_epoch == mon_epoch) && path_resync;

  // a fetch in the first issue's own cycle decides the path
  c_arm_undecided_own_fetch :
  cover property (@(posedge clk) table_applies && undecided_first && cap_fetch_valid);
  // a fetch in a later undecided cycle decides the path
  c_arm_undecided_later_fetch :
  cover property (@(posedge clk) table_applies && !undecided_first && cap_fetch_valid);
  // a younger issue of another epoch than the working one resyncs, with no fetch
  c_arm_undecided_issue_resync :
  cover property (@(posedge clk) table_applies && !undecided_first && !cap_fetch_valid &&
      issue_row);
  // a killed completion of an unmarked entry resyncs to the working epoch + 1, with no fetch
  // and no issue of another epoch
  c_arm_undecided_kill_resync :
  cover property (@(posedge clk) table_applies && !cap_fetch_valid && !issue_row &&
      cap_exec_fire && cap_exec_kill && comp_unmarked && path_resync);
  // a right-path redirect decides the path
  c_arm_undecided_redirect :
  cover property (@(posedge clk) undecided_cycle && rp_redirect);
  // a resync in a cycle in which a stored entry completes (marked wrong-path with the rest)
  c_arm_undecided_resync_comp :
  cover property (@(posedge clk) undecided_cycle && path_resync && comp_of_stored);
  // Once resynchronised only the fetch row moves the epoch: an issue of another epoch than the
  // one in force (an old-epoch instruction still waiting) is judged wrong-path, no second resync
  wire resynced_cycle = table_applies && resynced;
  c_arm_undecided_old_wrong :
  cover property (@(posedge clk) resynced_cycle && !cap_fetch_valid && !path_resync &&
      cap_decode_fire && (cap_decode_epoch != mon_epoch));
  // a fetch of another epoch than the working one after a kill- or issue-row resync (a faulty
  // core's right-path kill) moves the epoch back and decides
  c_arm_undecided_fetch_back :
  cover property (@(posedge clk) resynced_cycle && cap_fetch_valid && path_resync);

  // ---------------------------------------------------------------- unknown instructions
  wire unknown_completes = check_active && cap_exec_fire && comp_tracked &&
      (comp_kind == `APRON_KIND_UNKNOWN);

  // a register write in the completion of a right-path unknown instruction (accepted)
  c_unknown_wb_accepted :
  cover property (@(posedge clk) rst_n && unknown_completes && !comp_wrong && reg_write);
  // the same write by a wrong-path unknown instruction (STALE_REG, not ORPHAN)
  c_unknown_wb_wrong_path :
  cover property (@(posedge clk) rst_n && unknown_completes && comp_wrong && reg_write);
  // a right-path unknown instruction retiring with no write (no LOST_WB)
  c_unknown_no_wb :
  cover property (@(posedge clk) rst_n && unknown_completes && !comp_wrong && !cap_exec_kill &&
      !reg_write);

  // ---------------------------------------------------------------- freeze at the POST_COUNT ends
  // MODE is locked while enabled, so the POST_COUNT of the ARMED cycle is the one in force.
  c_freeze_post_count_0 :
  cover property (@(posedge clk) in_armed && (mode_post_count == 16'd0) ##1 to_frozen);
  c_freeze_post_count_1 :
  cover property (@(posedge clk) in_armed && (mode_post_count == 16'd1) ##1 to_frozen);
  c_freeze_post_count_65535 :
  cover property (@(posedge clk) in_armed && (mode_post_count == 16'hFFFF) ##1 to_frozen);

endmodule

bind apron_trace apron_trace_cover #(
    .XLEN       (XLEN),
    .SB_SIZE    (SB_SIZE),
    .SB_SPARE   (SB_SPARE),
    .BYPASS     (BYPASS),
    .TDATA_WIDTH(TDATA_WIDTH),
    .EPOCH_W    (EPOCH_W)
) u_trace_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .arm_state        (arm_state),
    .check_active     (check_active),
    .cycle_class      (cycle_class),
    .cap_decode_fire  (cap_decode_fire),
    .dec_rs1          (dec_rs1),
    .dec_rs1_used     (dec_rs1_used),
    .dec_rs2          (dec_rs2),
    .dec_rs2_used     (dec_rs2_used),
    .inflight_count   (inflight_count),
    .comp_valid       (comp_valid),
    .comp_tracked     (comp_tracked),
    .old_valid        (old_valid),
    .overrun_flag     (overrun_flag),
    .untracked_mode   (untracked_mode),
    .cap_decode_epoch (cap_decode_epoch),
    .cap_fetch_valid  (cap_fetch_valid),
    .cap_fetch_epoch  (cap_fetch_epoch),
    .mon_epoch        (mon_epoch),
    .mon_epoch_valid  (mon_epoch_valid),
    .fetch_seen       (u_epoch_check.fetch_seen_reg),
    .fetch_epoch      (u_epoch_check.fetch_epoch_reg),
    .cap_exec_fire    (cap_exec_fire),
    .cap_exec_kill    (cap_exec_kill),
    .cap_exec_redirect(cap_exec_redirect),
    .rp_redirect      (rp_redirect),
    .comp_wrong       (comp_wrong),
    .comp_unmarked    (comp_unmarked),
    .path_resync      (path_resync),
    .undecided        (u_epoch_check.undecided_reg),
    .resynced         (u_epoch_check.resynced_reg),
    .comp_kind        (comp_kind),
    .reg_write        (reg_write),
    .fallback         (u_scoreboard.fallback_reg),
    .slot_valid       (u_scoreboard.slot_valid_reg),
    .slot_kind        (u_scoreboard.slot_kind_reg),
    .slot_dst         (u_scoreboard.slot_dst_reg),
    .slot_dst_valid   (u_scoreboard.slot_dst_valid_reg),
    .slot_wrong       (u_scoreboard.slot_wrong_reg),
    .slot_instr       (u_scoreboard.slot_instr_reg),
    .m_axis_tready    (m_axis_tready),
    .fifo_wr_en       (fifo_wr_en),
    .fifo_wr_data     (fifo_wr_data),
    .delta_sat        (delta_sat),
    .drop_event       (drop_event),
    .ctrl_enable      (ctrl_enable),
    .mode_post_count  (mode_post_count),
    .reg_wr_en        (reg_wr_en),
    .reg_wr_addr      (reg_wr_addr),
    .reg_wr_err       (reg_wr_err),
    .reg_rd_en        (reg_rd_en),
    .reg_rd_addr      (reg_rd_addr),
    .reg_rd_err       (reg_rd_err)
);
