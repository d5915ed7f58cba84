// apron-trace shadow scoreboard: SB_SIZE + SB_SPARE in-order slots with insert, in-order
// remove and the RAW search, wrong-path bits, overrun, underrun, the RAW pause, the gap of
// untracked instructions and the fallback, each entry's static target and the tracked
// right-path completion (block specification, "The shadow scoreboard"). Slot 0 holds the
// oldest stored entry.
`include "apron_defs.vh"

module apron_scoreboard #(
    parameter integer XLEN     = 32,
    parameter integer SB_SIZE  = 2,
    parameter integer SB_SPARE = 2,
    parameter integer BYPASS   = 0,
    parameter integer EPOCH_W  = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         check_active,
    input  wire                         cap_decode_fire,
    input  wire [             XLEN-1:0] cap_decode_pc,
    input  wire [                 31:0] cap_decode_instr,
    input  wire [          EPOCH_W-1:0] cap_decode_epoch,
    input  wire                         dec_known,
    input  wire [    `APRON_KIND_W-1:0] dec_kind,
    input  wire [                  4:0] dec_rs1,
    input  wire                         dec_rs1_used,
    input  wire [                  4:0] dec_rs2,
    input  wire                         dec_rs2_used,
    input  wire [                  4:0] dec_rd,
    input  wire                         dec_rd_used,
    input  wire [                 20:0] dec_offset,
    input  wire                         cap_exec_fire,
    input  wire                         cap_exec_kill,
    input  wire                         cap_exec_redirect,
    input  wire [          EPOCH_W-1:0] mon_epoch,
    input  wire                         path_resync,
    output reg                          comp_valid,
    output reg                          comp_tracked,
    output reg  [             XLEN-1:0] comp_pc,
    output reg  [                 31:0] comp_instr,
    output reg  [    `APRON_KIND_W-1:0] comp_kind,
    output reg  [                  4:0] comp_dst,
    output reg                          comp_dst_valid,
    output reg                          comp_wrong,
    output wire                         comp_unmarked,
    output reg                          comp_right,
    output reg  [             XLEN-1:0] comp_static_target,
    output reg                          comp_offset_is_4,
    output reg                          old_valid,
    output reg  [             XLEN-1:0] old_pc,
    output reg  [                 31:0] old_instr,
    output reg                          old_wrong,
    output reg                          rp_redirect,
    output reg                          raw_flag,
    output reg                          overrun_flag,
    output reg                          underrun_flag,
    output wire                         raw_paused,
    output wire                         untracked_mode,
    output wire [`APRON_INFLIGHT_W-1:0] inflight_count
);

  localparam integer KIND_W = `APRON_KIND_W;
  localparam integer CNT_W = `APRON_INFLIGHT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  // SB_SIZE in flight is the depth the core is allowed; the spare slots store what lies beyond.
  localparam integer SB_SLOTS = SB_SIZE + SB_SPARE;
  localparam [CNT_W-1:0] CNT_FULL = SB_SIZE[CNT_W-1:0];
  localparam [SB_SLOTS-1:0] SLOT_FIRST = 1;
  localparam [20:0] OFFSET_SEQ = 21'd4;
  // Bypass modes: which producer completing in the issue cycle still blocks.
  localparam integer BYPASS_NONE = 0;
  localparam integer BYPASS_EXEC = 1;

  // Slot j occupies bits [j*W +: W] of each field vector; slots are valid from 0 upwards.
  reg  [       SB_SLOTS-1:0] slot_valid_reg;
  reg  [       SB_SLOTS-1:0] slot_valid_next;
  reg  [  SB_SLOTS*XLEN-1:0] slot_pc_reg;
  reg  [  SB_SLOTS*XLEN-1:0] slot_pc_next;
  reg  [    SB_SLOTS*32-1:0] slot_instr_reg;
  reg  [    SB_SLOTS*32-1:0] slot_instr_next;
  reg  [SB_SLOTS*KIND_W-1:0] slot_kind_reg;
  reg  [SB_SLOTS*KIND_W-1:0] slot_kind_next;
  reg  [     SB_SLOTS*5-1:0] slot_dst_reg;
  reg  [     SB_SLOTS*5-1:0] slot_dst_next;
  reg  [       SB_SLOTS-1:0] slot_dst_valid_reg;
  reg  [       SB_SLOTS-1:0] slot_dst_valid_next;
  reg  [       SB_SLOTS-1:0] slot_wrong_reg;
  reg  [       SB_SLOTS-1:0] slot_wrong_next;
  reg  [  SB_SLOTS*XLEN-1:0] slot_target_reg;
  reg  [  SB_SLOTS*XLEN-1:0] slot_target_next;
  reg  [       SB_SLOTS-1:0] slot_off4_reg;
  reg  [       SB_SLOTS-1:0] slot_off4_next;
  reg  [          CNT_W-1:0] inflight_reg;
  reg  [          CNT_W-1:0] inflight_next;
  reg                        raw_paused_reg;
  reg                        raw_paused_next;
  // The gap: untracked instructions in flight, contiguous in the stream, with one bit a slot
  // for the stored entries older than it (a prefix of the slots).
  reg  [       SB_SLOTS-1:0] slot_ahead_reg;
  reg  [       SB_SLOTS-1:0] slot_ahead_next;
  reg  [          CNT_W-1:0] gap_count_reg;
  reg  [          CNT_W-1:0] gap_count_next;
  reg                        fallback_reg;
  reg                        fallback_next;

  // ---------------------------------------------------------------- the issuing instruction
  wire                       issue;
  wire                       fire;
  wire                       head_stored;
  wire                       nothing_in_flight;
  wire                       overrun;
  wire                       gap_open;
  wire                       head_oldest;
  wire                       comp_gap;
  wire                       slots_full;
  wire                       gap_after;
  wire                       younger_stored;
  wire                       gap_start;
  wire                       gap_join;
  wire                       fallback_start;
  wire                       insert;
  wire                       comp_is_insert;
  wire                       remove_stored;
  wire                       store_new;
  wire                       new_dst_valid;
  wire                       new_epoch_wrong;
  wire                       src1_live;
  wire                       src2_live;
  wire [           XLEN-1:0] new_target;
  wire                       new_off4;

  assign issue = check_active && cap_decode_fire;
  assign fire = check_active && cap_exec_fire;
  assign head_stored = slot_valid_reg[0];
  assign nothing_in_flight = (inflight_reg == CNT_ZERO);
  // Every issue that leaves more than SB_SIZE in flight overruns, in the untracked mode too.
  // With an issue, a fire is always a completion, which keeps the count where it was.
  assign overrun = issue && ((inflight_reg > CNT_FULL) || ((inflight_reg == CNT_FULL) && !fire));
  // A completion follows the stream: the stored head unless the gap is ahead of it.
  assign gap_open = (gap_count_reg != CNT_ZERO);
  assign head_oldest = head_stored && (!gap_open || slot_ahead_reg[0]);
  assign remove_stored = fire && head_oldest;
  assign comp_gap = fire && gap_open && !slot_ahead_reg[0];
  // The issue is judged as the completion leaves the scoreboard. Slots fill from 0 upwards,
  // so the last one valid means every slot holds an entry.
  assign slots_full = slot_valid_reg[SB_SLOTS-1] && !remove_stored;
  assign gap_after = gap_open && !(comp_gap && (gap_count_reg == CNT_ONE));
  assign younger_stored = |(slot_valid_reg & ~slot_ahead_reg);
  // An issue into full slots extends the stream's one gap; a second gap would break the order
  // of the stored entries, so it falls back to storing nothing until the drain.
  assign gap_start = issue && !fallback_reg && slots_full && !gap_after;
  assign gap_join = issue && !fallback_reg && slots_full && gap_after && !younger_stored;
  assign fallback_start = issue && !fallback_reg && slots_full && gap_after && younger_stored;
  assign insert = issue && !fallback_reg && !slots_full;
  // Insert comes before remove, so a fire with nothing in flight takes the same-cycle insert.
  assign comp_is_insert = fire && insert && nothing_in_flight;
  assign store_new = insert && !comp_is_insert;
  // Kill evidence for the undecided path, from registers and pins only: mon_epoch depends on it.
  assign comp_unmarked = (remove_stored && !slot_wrong_reg[0]) || comp_is_insert;
  assign new_dst_valid = dec_known && dec_rd_used;
  // The epoch in force is defined in every issue cycle, the first issue of a session
  // included (judged against the fetch side's epoch, or the undecided path's evidence).
  assign new_epoch_wrong = (cap_decode_epoch != mon_epoch);
  // x0 is read but never produced, so it never matches.
  assign src1_live = dec_known && dec_rs1_used && (dec_rs1 != `APRON_REG_X0);
  assign src2_live = dec_known && dec_rs2_used && (dec_rs2 != `APRON_REG_X0);
  // The static target is summed on the issue path and stored, so a completion only compares.
  assign new_target = cap_decode_pc + {{(XLEN - 21) {dec_offset[20]}}, dec_offset};
  assign new_off4 = (dec_offset == OFFSET_SEQ);

  // ---------------------------------------------------------------- completion and oldest
  always @* begin
    underrun_flag      = fire && nothing_in_flight && !issue;
    comp_valid         = fire && !underrun_flag;
    comp_tracked       = remove_stored || comp_is_insert;
    comp_pc            = {XLEN{1'b0}};
    comp_instr         = 32'd0;
    comp_kind          = `APRON_KIND_UNKNOWN;
    comp_dst           = `APRON_REG_X0;
    comp_dst_valid     = 1'b0;
    comp_wrong         = 1'b0;
    comp_static_target = {XLEN{1'b0}};
    comp_offset_is_4   = 1'b0;
    comp_right         = 1'b0;
    if (remove_stored) begin
      comp_pc            = slot_pc_reg[0+:XLEN];
      comp_instr         = slot_instr_reg[0+:32];
      comp_kind          = slot_kind_reg[0+:KIND_W];
      comp_dst           = slot_dst_reg[0+:5];
      comp_dst_valid     = slot_dst_valid_reg[0];
      comp_wrong         = slot_wrong_reg[0] || path_resync;
      comp_static_target = slot_target_reg[0+:XLEN];
      comp_offset_is_4   = slot_off4_reg[0];
    end else if (comp_is_insert) begin
      comp_pc            = cap_decode_pc;
      comp_instr         = cap_decode_instr;
      comp_kind          = dec_kind;
      comp_dst           = dec_rd;
      comp_dst_valid     = new_dst_valid;
      comp_wrong         = new_epoch_wrong;
      comp_static_target = new_target;
      comp_offset_is_4   = new_off4;
    end
    // The one tracked right-path completion decision of the design, killed or not.
    comp_right = comp_tracked && !comp_wrong;
    // A redirect is followed from a right-path entry or an untracked instruction, which is
    // taken as right-path; every stored entry is younger than an untracked completion.
    rp_redirect = (comp_right || (comp_valid && !comp_tracked)) && cap_exec_redirect
        && !cap_exec_kill;
  end

  // The stored head is the oldest unless the gap is ahead of it; a same-cycle insert is oldest
  // only when nothing else is in flight.
  always @* begin
    old_valid = 1'b0;
    old_pc    = {XLEN{1'b0}};
    old_instr = 32'd0;
    old_wrong = 1'b0;
    if (check_active && head_oldest) begin
      old_valid = 1'b1;
      old_pc    = slot_pc_reg[0+:XLEN];
      old_instr = slot_instr_reg[0+:32];
      old_wrong = slot_wrong_reg[0] || path_resync;
    end else if (insert && nothing_in_flight) begin
      old_valid = 1'b1;
      old_pc    = cap_decode_pc;
      old_instr = cap_decode_instr;
      old_wrong = new_epoch_wrong;
    end
  end

  // ---------------------------------------------------------------- RAW search
  // The search sees the entries in flight at the start of the cycle, so never the issue itself.
  reg     slot_blocks;
  reg     producer_completes;
  integer search_index;

  always @* begin
    raw_flag = 1'b0;
    for (search_index = 0; search_index < SB_SLOTS; search_index = search_index + 1) begin
      producer_completes = remove_stored && (search_index == 0);
      if (!producer_completes || (BYPASS == BYPASS_NONE)) begin
        slot_blocks = 1'b1;
      end else if (BYPASS == BYPASS_EXEC) begin
        // The load result arrives in the completion cycle itself, too late to bypass.
        slot_blocks = (slot_kind_reg[search_index*KIND_W+:KIND_W] == `APRON_KIND_LOAD);
      end else begin
        slot_blocks = 1'b0;
      end
      if (slot_valid_reg[search_index] && slot_dst_valid_reg[search_index] && slot_blocks
          && ((src1_live && (slot_dst_reg[search_index*5+:5] == dec_rs1))
           || (src2_live && (slot_dst_reg[search_index*5+:5] == dec_rs2)))) begin
        raw_flag = 1'b1;
      end
    end
    // RAW is paused from the cycle after the first overrun until nothing is in flight.
    raw_flag     = raw_flag && issue && !raw_paused_reg;
    overrun_flag = overrun;
  end

  // ---------------------------------------------------------------- next state
  reg     [       SB_SLOTS-1:0] shift_valid;
  reg     [  SB_SLOTS*XLEN-1:0] shift_pc;
  reg     [    SB_SLOTS*32-1:0] shift_instr;
  reg     [SB_SLOTS*KIND_W-1:0] shift_kind;
  reg     [     SB_SLOTS*5-1:0] shift_dst;
  reg     [       SB_SLOTS-1:0] shift_dst_valid;
  reg     [       SB_SLOTS-1:0] shift_wrong;
  reg     [  SB_SLOTS*XLEN-1:0] shift_target;
  reg     [       SB_SLOTS-1:0] shift_off4;
  reg     [       SB_SLOTS-1:0] below_valid;
  reg     [       SB_SLOTS-1:0] insert_at;
  integer                       slot_index;

  always @* begin
    // The storage shifts the completing entry out before placing the new one; for a stored
    // head this equals the insert-then-remove order, and a completing same-cycle insert is
    // never stored.
    if (remove_stored) begin
      shift_valid     = slot_valid_reg >> 1;
      shift_pc        = slot_pc_reg >> XLEN;
      shift_instr     = slot_instr_reg >> 32;
      shift_kind      = slot_kind_reg >> KIND_W;
      shift_dst       = slot_dst_reg >> 5;
      shift_dst_valid = slot_dst_valid_reg >> 1;
      shift_wrong     = slot_wrong_reg >> 1;
      shift_target    = slot_target_reg >> XLEN;
      shift_off4      = slot_off4_reg >> 1;
    end else begin
      shift_valid     = slot_valid_reg;
      shift_pc        = slot_pc_reg;
      shift_instr     = slot_instr_reg;
      shift_kind      = slot_kind_reg;
      shift_dst       = slot_dst_reg;
      shift_dst_valid = slot_dst_valid_reg;
      shift_wrong     = slot_wrong_reg;
      shift_target    = slot_target_reg;
      shift_off4      = slot_off4_reg;
    end
    // The new entry goes to the first free slot after the removal.
    below_valid         = (shift_valid << 1) | SLOT_FIRST;
    insert_at           = store_new ? (~shift_valid & below_valid) : {SB_SLOTS{1'b0}};

    slot_valid_next     = shift_valid | insert_at;
    slot_pc_next        = shift_pc;
    slot_instr_next     = shift_instr;
    slot_kind_next      = shift_kind;
    slot_dst_next       = shift_dst;
    slot_dst_valid_next = shift_dst_valid;
    slot_target_next    = shift_target;
    slot_off4_next      = shift_off4;
    // A right-path redirect turns every remaining entry and a younger same-cycle issue wrong-path
    // (exact when the epoch aliases); a resync of the undecided path every remaining entry.
    slot_wrong_next     = (rp_redirect || path_resync) ? (shift_wrong | shift_valid) : shift_wrong;
    for (slot_index = 0; slot_index < SB_SLOTS; slot_index = slot_index + 1) begin
      if (insert_at[slot_index]) begin
        slot_pc_next[slot_index*XLEN+:XLEN]       = cap_decode_pc;
        slot_instr_next[slot_index*32+:32]        = cap_decode_instr;
        slot_kind_next[slot_index*KIND_W+:KIND_W] = dec_kind;
        slot_dst_next[slot_index*5+:5]            = dec_rd;
        slot_dst_valid_next[slot_index]           = new_dst_valid;
        slot_wrong_next[slot_index]               = new_epoch_wrong || rp_redirect;
        slot_target_next[slot_index*XLEN+:XLEN]   = new_target;
        slot_off4_next[slot_index]                = new_off4;
      end
    end

    // Stored and untracked instructions alike; an underrun removes nothing.
    inflight_next = inflight_reg;
    if (issue && !comp_valid) begin
      if (inflight_reg != CNT_MAX) begin
        inflight_next = inflight_reg + CNT_ONE;
      end
    end else if (!issue && comp_valid) begin
      inflight_next = inflight_reg - CNT_ONE;
    end
    raw_paused_next = (raw_paused_reg || overrun) && (inflight_next != CNT_ZERO);
    fallback_next   = (fallback_reg || fallback_start) && (inflight_next != CNT_ZERO);

    // A new gap starts behind every stored entry (nothing is removed in its cycle); a joining
    // issue never meets a gap completion, and one at the saturated count is not counted.
    gap_count_next  = comp_gap ? (gap_count_reg - CNT_ONE) : gap_count_reg;
    if (gap_start) begin
      gap_count_next = CNT_ONE;
    end else if (gap_join && (inflight_reg != CNT_MAX)) begin
      gap_count_next = gap_count_reg + CNT_ONE;
    end
    if (gap_start) begin
      slot_ahead_next = shift_valid;
    end else if (gap_count_next == CNT_ZERO) begin
      slot_ahead_next = {SB_SLOTS{1'b0}};
    end else begin
      slot_ahead_next = remove_stored ? (slot_ahead_reg >> 1) : slot_ahead_reg;
    end

    // The scoreboard is held empty in every inactive cycle.
    if (!check_active) begin
      slot_valid_next     = {SB_SLOTS{1'b0}};
      slot_dst_valid_next = {SB_SLOTS{1'b0}};
      slot_wrong_next     = {SB_SLOTS{1'b0}};
      inflight_next       = CNT_ZERO;
      raw_paused_next     = 1'b0;
      fallback_next       = 1'b0;
      gap_count_next      = CNT_ZERO;
      slot_ahead_next     = {SB_SLOTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg     <= {SB_SLOTS{1'b0}};
      slot_kind_reg      <= {(SB_SLOTS * KIND_W) {1'b0}};
      slot_dst_reg       <= {(SB_SLOTS * 5) {1'b0}};
      slot_dst_valid_reg <= {SB_SLOTS{1'b0}};
      slot_wrong_reg     <= {SB_SLOTS{1'b0}};
      inflight_reg       <= CNT_ZERO;
      raw_paused_reg     <= 1'b0;
      fallback_reg       <= 1'b0;
      gap_count_reg      <= CNT_ZERO;
      slot_ahead_reg     <= {SB_SLOTS{1'b0}};
    end else begin
      slot_valid_reg     <= slot_valid_next;
      slot_kind_reg      <= slot_kind_next;
      slot_dst_reg       <= slot_dst_next;
      slot_dst_valid_reg <= slot_dst_valid_next;
      slot_wrong_reg     <= slot_wrong_next;
      inflight_reg       <= inflight_next;
      raw_paused_reg     <= raw_paused_next;
      fallback_reg       <= fallback_next;
      gap_count_reg      <= gap_count_next;
      slot_ahead_reg     <= slot_ahead_next;
    end
  end

  // Entry pc, instr and static target are only read behind a valid bit, so they carry no reset.
  always @(posedge clk) begin
    slot_pc_reg     <= slot_pc_next;
    slot_instr_reg  <= slot_instr_next;
    slot_target_reg <= slot_target_next;
    slot_off4_reg   <= slot_off4_next;
  end

  assign raw_paused     = raw_paused_reg;
  assign untracked_mode = gap_open || fallback_reg;
  assign inflight_count = inflight_reg;

endmodule
