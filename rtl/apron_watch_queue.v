// apron_watch retire-PC queue: the issue PCs of the instructions in flight, in issue order, so
// that each completion without kill gets its PC. Past INFLIGHT_MAX it pauses until the drain;
// every pipe_empty cycle resynchronises it to the empty pipe.
`include "apron_defs.vh"
`include "apron_watch_defs.vh"

module apron_watch_queue #(
    parameter integer XLEN         = 32,
    parameter integer INFLIGHT_MAX = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         cap_decode_fire,
    input  wire [             XLEN-1:0] cap_decode_pc,
    input  wire                         cap_exec_fire,
    input  wire                         cap_exec_kill,
    input  wire                         cap_pipe_empty,
    output wire                         head_valid,
    output wire [             XLEN-1:0] head_pc,
    output wire                         retire_valid,
    output wire                         synced,
    output wire                         paused,
    output wire [`APRON_INFLIGHT_W-1:0] inflight_count,
    output wire                         overflow_event,
    output wire                         underrun_event
);

  localparam integer STORED_W = `APRON_WATCH_STORED_W;
  localparam integer INFLIGHT_W = `APRON_INFLIGHT_W;
  localparam [STORED_W-1:0] STORED_ZERO = {STORED_W{1'b0}};
  localparam [STORED_W-1:0] STORED_ONE = {{(STORED_W - 1) {1'b0}}, 1'b1};
  localparam [INFLIGHT_W-1:0] INFLIGHT_ZERO = {INFLIGHT_W{1'b0}};
  localparam [INFLIGHT_W-1:0] INFLIGHT_ONE = {{(INFLIGHT_W - 1) {1'b0}}, 1'b1};
  localparam [INFLIGHT_W-1:0] INFLIGHT_SAT = {INFLIGHT_W{1'b1}};
  localparam [INFLIGHT_W-1:0] INFLIGHT_LIMIT = INFLIGHT_MAX[INFLIGHT_W-1:0];

  // ---------------------------------------------------------------- state
  reg                          synced_reg;
  reg                          synced_next;
  reg                          paused_reg;
  reg                          paused_next;
  reg  [       INFLIGHT_W-1:0] inflight_reg;
  reg  [       INFLIGHT_W-1:0] inflight_next;
  reg  [         STORED_W-1:0] stored_reg;
  reg  [         STORED_W-1:0] stored_next;
  // Entry 0 is the oldest stored instruction; entries at and above stored_reg are stale.
  reg  [INFLIGHT_MAX*XLEN-1:0] entry_pc_reg;
  reg  [INFLIGHT_MAX*XLEN-1:0] entry_pc_next;

  // ---------------------------------------------------------------- start of the cycle
  // By the tap contract nothing is in flight at the start of a pipe_empty cycle, so that
  // cycle starts from the empty state whatever the queue held: a completion the tap hid, an
  // underrun or the paused mode ends there.
  wire                         resync;
  wire [       INFLIGHT_W-1:0] start_inflight;
  wire [         STORED_W-1:0] start_stored;
  wire                         start_paused;

  assign resync         = cap_pipe_empty;
  assign start_inflight = resync ? INFLIGHT_ZERO : inflight_reg;
  assign start_stored   = resync ? STORED_ZERO : stored_reg;
  assign start_paused   = !resync && paused_reg;

  // ---------------------------------------------------------------- this cycle's events
  // Until the first pipe_empty the queue cannot know what is in flight, so it follows
  // nothing; the syncing cycle itself starts from an empty pipe and is followed.
  wire active;
  wire issue;
  wire complete;
  wire empty_at_start;
  wire any_stored;
  wire overflow_now;
  wire store_issue;
  wire issue_is_head;
  wire underrun_now;

  assign active         = synced_reg || resync;
  assign issue          = active && cap_decode_fire;
  assign complete       = active && cap_exec_fire;
  assign empty_at_start = (start_inflight == INFLIGHT_ZERO);
  assign any_stored     = (start_stored != STORED_ZERO);
  // Outside the paused mode every instruction in flight is stored, so a full in-flight
  // count means a full queue.
  assign overflow_now   = issue && !complete && !start_paused && (start_inflight == INFLIGHT_LIMIT);
  assign store_issue    = issue && !start_paused && !overflow_now;
  // An issue into an empty pipe is the oldest instruction in flight in its own cycle.
  assign issue_is_head  = store_issue && empty_at_start && !any_stored;
  assign underrun_now   = complete && empty_at_start && !issue;

  assign head_valid     = any_stored || issue_is_head;
  assign head_pc        = any_stored ? entry_pc_reg[XLEN-1:0] : cap_decode_pc;
  assign retire_valid   = complete && !cap_exec_kill && head_valid;

  // ---------------------------------------------------------------- counts
  always @* begin
    synced_next   = synced_reg || resync;
    // An issue and a completion in one cycle leave the count unchanged, also at saturation;
    // a completion alone removes nothing only in an underrun.
    inflight_next = start_inflight;
    if (issue && !complete) begin
      if (start_inflight != INFLIGHT_SAT) begin
        inflight_next = start_inflight + INFLIGHT_ONE;
      end
    end else if (complete && !issue && !empty_at_start) begin
      inflight_next = start_inflight - INFLIGHT_ONE;
    end
    paused_next = start_paused || overflow_now;
    if (inflight_next == INFLIGHT_ZERO) begin
      paused_next = 1'b0;
    end
  end

  // ---------------------------------------------------------------- entries
  // A completion removes the oldest stored entry first; the issue is then written behind
  // the remaining entries, unless it completed in its own issue cycle.
  wire                            remove_stored;
  wire                            insert;
  wire    [INFLIGHT_MAX*XLEN-1:0] entry_pc_shifted;
  reg     [         STORED_W-1:0] stored_after_remove;
  integer                         slot;

  assign remove_stored = complete && any_stored;
  assign insert        = store_issue && !(complete && !any_stored);

  generate
    if (INFLIGHT_MAX > 1) begin : g_shift
      assign entry_pc_shifted = {{XLEN{1'b0}}, entry_pc_reg[INFLIGHT_MAX*XLEN-1:XLEN]};
    end else begin : g_single
      assign entry_pc_shifted = {XLEN{1'b0}};
    end
  endgenerate

  always @* begin
    stored_after_remove = start_stored;
    entry_pc_next       = entry_pc_reg;
    if (remove_stored) begin
      stored_after_remove = start_stored - STORED_ONE;
      entry_pc_next       = entry_pc_shifted;
    end
    stored_next = insert ? stored_after_remove + STORED_ONE : stored_after_remove;
    for (slot = 0; slot < INFLIGHT_MAX; slot = slot + 1) begin
      if (insert && (stored_after_remove == slot[STORED_W-1:0])) begin
        entry_pc_next[slot*XLEN+:XLEN] = cap_decode_pc;
      end
    end
  end

  assign synced         = synced_reg;
  assign paused         = paused_reg;
  assign inflight_count = inflight_reg;
  assign overflow_event = overflow_now;
  assign underrun_event = underrun_now;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      synced_reg   <= 1'b0;
      paused_reg   <= 1'b0;
      inflight_reg <= INFLIGHT_ZERO;
      stored_reg   <= STORED_ZERO;
    end else begin
      synced_reg   <= synced_next;
      paused_reg   <= paused_next;
      inflight_reg <= inflight_next;
      stored_reg   <= stored_next;
    end
  end

  // Entry payloads are read only below stored_reg, so they carry no reset.
  always @(posedge clk) begin
    entry_pc_reg <= entry_pc_next;
  end

endmodule
