// apron_axi_check read tracker: reads in AR order, each R beat matched to the oldest read of its
// ID (other IDs interleave and complete out of order), RLAST and EXOKAY judged, the capacity's
// paused mode, the sync wait, ages and response time-outs (doc/axi_check.rst, "Read tracker").
`include "apron_axi_check_defs.vh"

module apron_axi_check_rtrack #(
    parameter integer ADDR_W    = 32,
    parameter integer ID_W      = 4,
    parameter integer MAX_READS = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            cap_aresetn,
    input  wire                            cap_arvalid,
    input  wire                            cap_rvalid,
    input  wire                            ar_fire,
    input  wire [                ID_W-1:0] cap_arid,
    input  wire [              ADDR_W-1:0] cap_araddr,
    input  wire [                     7:0] cap_arlen,
    input  wire                            cap_arlock,
    input  wire                            r_fire,
    input  wire [                ID_W-1:0] cap_rid,
    input  wire [                     1:0] cap_rresp,
    input  wire                            cap_rlast,
    input  wire [`APRON_AXC_TIMEOUT_W-1:0] resp_timeout,
    output wire                            rule_no_read,
    output wire                            rule_last,
    output wire                            rule_exokay,
    output wire                            rule_overflow,
    output wire                            rule_timeout,
    output wire [              ADDR_W-1:0] r_info_addr,
    output wire [   `APRON_AXC_BEAT_W-1:0] r_info_beat,
    output reg  [                ID_W-1:0] timeout_id,
    output reg  [              ADDR_W-1:0] timeout_addr,
    output wire                            complete,
    output wire [    `APRON_AXC_AGE_W-1:0] complete_latency,
    output wire                            paused,
    output wire                            sync_wait,
    output wire [  `APRON_AXC_TRACK_W-1:0] tracked_count,
    output reg  [  `APRON_AXC_TRACK_W-1:0] tracked_next
);

  localparam integer N = MAX_READS;
  localparam integer CW = `APRON_AXC_TRACK_W;
  localparam integer BEAT_W = `APRON_AXC_BEAT_W;
  localparam integer AGE_W = `APRON_AXC_AGE_W;
  localparam integer PEND_W = `APRON_AXC_PEND_W;
  localparam [CW-1:0] COUNT_ZERO = {CW{1'b0}};
  localparam [CW-1:0] COUNT_ONE = {{(CW - 1) {1'b0}}, 1'b1};
  localparam [CW-1:0] COUNT_FULL = N[CW-1:0];
  localparam [BEAT_W-1:0] BEAT_ZERO = {BEAT_W{1'b0}};
  localparam [BEAT_W-1:0] BEAT_ONE = {{(BEAT_W - 1) {1'b0}}, 1'b1};
  localparam [BEAT_W-1:0] BEAT_MAX = `APRON_AXC_BEAT_MAX;
  localparam [AGE_W-1:0] AGE_ONE = {{(AGE_W - 1) {1'b0}}, 1'b1};
  localparam [AGE_W-1:0] AGE_MAX = `APRON_AXC_AGE_MAX;
  localparam [PEND_W-1:0] PEND_ZERO = {PEND_W{1'b0}};
  localparam [PEND_W-1:0] PEND_MAX = {PEND_W{1'b1}};
  localparam integer PEND_INIT = N + 1;
  localparam [PEND_W-1:0] PEND_AT_OVERFLOW = PEND_INIT[PEND_W-1:0];
  localparam [PEND_W-1:0] PEND_ONE = {{(PEND_W - 1) {1'b0}}, 1'b1};

  // One tracked read, packed: the stored AR fields, the beats taken, its age since the AR
  // beat and whether it has timed out.
  localparam integer F_ID = 0;
  localparam integer F_ADDR = F_ID + ID_W;
  localparam integer F_LEN = F_ADDR + ADDR_W;
  localparam integer F_LOCK = F_LEN + 8;
  localparam integer F_BEATS = F_LOCK + 1;
  localparam integer F_AGE = F_BEATS + BEAT_W;
  localparam integer F_TIMED_OUT = F_AGE + AGE_W;
  localparam integer E_W = F_TIMED_OUT + 1;

  // ---------------------------------------------------------------- state
  reg  [ N*E_W-1:0] slot_reg;
  reg  [ N*E_W-1:0] slot_next;
  reg  [    CW-1:0] count_reg;
  reg  [    CW-1:0] count_next;
  reg               paused_reg;
  reg               paused_next;
  reg  [PEND_W-1:0] pend_reg;
  reg  [PEND_W-1:0] pend_next;
  // Sync wait: the reads in flight are unknown (after rst_n, or after READ_PENDING left its
  // range), so nothing is tracked until a port reset or a quiet run of AR and R.
  reg               sync_wait_reg;
  reg               sync_wait_next;

  wire              tracked;

  assign tracked = cap_aresetn && !paused_reg && !sync_wait_reg;

  // ---------------------------------------------------------------- R search
  // Every slot below the count holds a read; the lowest matching slot is the oldest read of
  // the ID.
  reg     [     N-1:0] r_match;
  reg                  r_any;
  reg     [    CW-1:0] r_index;
  reg     [ADDR_W-1:0] r_sel_addr;
  reg     [       7:0] r_sel_len;
  reg                  r_sel_lock;
  reg     [BEAT_W-1:0] r_sel_beats;
  reg     [ AGE_W-1:0] r_sel_age;
  integer              slot;

  always @* begin
    r_any       = 1'b0;
    r_index     = COUNT_ZERO;
    r_sel_addr  = {ADDR_W{1'b0}};
    r_sel_len   = 8'd0;
    r_sel_lock  = 1'b0;
    r_sel_beats = BEAT_ZERO;
    r_sel_age   = {AGE_W{1'b0}};
    for (slot = N - 1; slot >= 0; slot = slot - 1) begin
      r_match[slot] = (slot[CW-1:0] < count_reg) && (slot_reg[slot*E_W+F_ID+:ID_W] == cap_rid);
      if (r_match[slot]) begin
        r_any       = 1'b1;
        r_index     = slot[CW-1:0];
        r_sel_addr  = slot_reg[slot*E_W+F_ADDR+:ADDR_W];
        r_sel_len   = slot_reg[slot*E_W+F_LEN+:8];
        r_sel_lock  = slot_reg[slot*E_W+F_LOCK];
        r_sel_beats = slot_reg[slot*E_W+F_BEATS+:BEAT_W];
        r_sel_age   = slot_reg[slot*E_W+F_AGE+:AGE_W];
      end
    end
  end

  wire              r_take;
  wire              r_complete;
  wire [BEAT_W-1:0] r_sel_len_wide;
  wire [BEAT_W-1:0] r_beats_inc;

  assign r_take = tracked && r_fire && r_any;
  assign r_complete = r_take && cap_rlast;
  assign r_sel_len_wide = {1'b0, r_sel_len};
  assign r_beats_inc = (r_sel_beats == BEAT_MAX) ? BEAT_MAX : r_sel_beats + BEAT_ONE;
  assign rule_no_read = tracked && r_fire && !r_any;
  assign rule_last = r_take && (cap_rlast ? (r_sel_beats < r_sel_len_wide)
                                          : (r_sel_beats == r_sel_len_wide));
  assign rule_exokay = r_take && (cap_rresp == `APRON_AXC_RESP_EXOKAY) && !r_sel_lock;
  assign r_info_addr = (tracked && r_any) ? r_sel_addr : {ADDR_W{1'b0}};
  assign r_info_beat = (tracked && r_any) ? r_sel_beats : BEAT_ZERO;
  assign complete = r_complete;
  assign complete_latency = r_sel_age;

  // ---------------------------------------------------------------- AR beat
  wire ar_overflow;
  wire ar_take;

  // A completion in this cycle frees its slot for the new read.
  assign ar_overflow   = tracked && ar_fire && (count_reg == COUNT_FULL) && !r_complete;
  assign ar_take       = tracked && ar_fire && !ar_overflow;
  assign rule_overflow = ar_overflow;

  // ---------------------------------------------------------------- time-outs
  reg [N-1:0] timeout_now;
  reg         timeout_any;

  always @* begin
    timeout_any  = 1'b0;
    timeout_id   = {ID_W{1'b0}};
    timeout_addr = {ADDR_W{1'b0}};
    for (slot = N - 1; slot >= 0; slot = slot - 1) begin
      timeout_now[slot] = tracked && (slot[CW-1:0] < count_reg)
                       && (resp_timeout != {`APRON_AXC_TIMEOUT_W{1'b0}})
                       && (slot_reg[slot*E_W+F_AGE+:AGE_W] == resp_timeout)
                       && !slot_reg[slot*E_W+F_TIMED_OUT];
      if (timeout_now[slot]) begin
        timeout_any  = 1'b1;
        timeout_id   = slot_reg[slot*E_W+F_ID+:ID_W];
        timeout_addr = slot_reg[slot*E_W+F_ADDR+:ADDR_W];
      end
    end
  end

  assign rule_timeout = timeout_any;

  // ---------------------------------------------------------------- next slots
  // The beat lands on its read, then a completion closes its gap, then the new read goes
  // behind the remaining ones.
  wire [      E_W-1:0] new_entry;
  wire [       CW-1:0] tail_index;
  reg  [(N+1)*E_W-1:0] slot_mod;
  reg  [    AGE_W-1:0] age_now;

  assign new_entry  = {1'b0, AGE_ONE, BEAT_ZERO, cap_arlock, cap_arlen, cap_araddr, cap_arid};
  assign tail_index = r_complete ? count_reg - COUNT_ONE : count_reg;

  always @* begin
    slot_mod = {{E_W{1'b0}}, slot_reg};
    for (slot = 0; slot < N; slot = slot + 1) begin
      age_now = slot_reg[slot*E_W+F_AGE+:AGE_W];
      slot_mod[slot*E_W+F_AGE+:AGE_W] = (age_now == AGE_MAX) ? AGE_MAX : age_now + AGE_ONE;
      slot_mod[slot*E_W+F_TIMED_OUT] = slot_reg[slot*E_W+F_TIMED_OUT] || timeout_now[slot];
      if (r_take && (slot[CW-1:0] == r_index)) begin
        slot_mod[slot*E_W+F_BEATS+:BEAT_W] = r_beats_inc;
      end
    end
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (r_complete && (slot[CW-1:0] >= r_index)) begin
        slot_next[slot*E_W+:E_W] = slot_mod[(slot+1)*E_W+:E_W];
      end else begin
        slot_next[slot*E_W+:E_W] = slot_mod[slot*E_W+:E_W];
      end
      if (ar_take && (slot[CW-1:0] == tail_index)) begin
        slot_next[slot*E_W+:E_W] = new_entry;
      end
    end
  end

  // ---------------------------------------------------------------- counts and paused mode
  wire r_last_beat;
  wire pend_out;
  wire r_dir_valid;
  wire quiet_done;

  assign r_last_beat = r_fire && cap_rlast;
  // READ_PENDING is at least 1 while paused (the direction drains at 0), so it can leave its
  // range at the top end only; it then no longer proves a drain.
  assign pend_out = ar_fire && !r_last_beat && (pend_reg == PEND_MAX);

  // The sync wait ends at a quiet run of AR and R.
  assign r_dir_valid = cap_arvalid || cap_rvalid;

  apron_axi_check_quiet u_quiet (
      .clk         (clk),
      .rst_n       (rst_n),
      .cap_aresetn (cap_aresetn),
      .dir_valid   (r_dir_valid),
      .sync_wait   (sync_wait_reg),
      .resp_timeout(resp_timeout),
      .quiet_done  (quiet_done)
  );

  always @* begin
    count_next = count_reg;
    paused_next = paused_reg;
    pend_next = pend_reg;
    sync_wait_next = sync_wait_reg;
    if (!cap_aresetn) begin
      count_next = COUNT_ZERO;
      paused_next = 1'b0;
      pend_next = PEND_ZERO;
      sync_wait_next = 1'b0;
    end else if (sync_wait_reg) begin
      // The list and READ_PENDING stay empty; only the quiet run counts.
      if (quiet_done) begin
        sync_wait_next = 1'b0;
      end
    end else if (paused_reg) begin
      if (pend_out) begin
        paused_next = 1'b0;
        sync_wait_next = 1'b1;
        pend_next = PEND_ZERO;
      end else if (ar_fire && !r_last_beat) begin
        pend_next = pend_reg + PEND_ONE;
      end else if (!ar_fire && r_last_beat) begin
        pend_next = pend_reg - PEND_ONE;
      end
      // Drained: every read in flight has had its last beat.
      if (!pend_out && (pend_next == PEND_ZERO)) begin
        paused_next = 1'b0;
      end
    end else if (ar_overflow) begin
      count_next  = COUNT_ZERO;
      paused_next = 1'b1;
      pend_next   = PEND_AT_OVERFLOW;
    end else begin
      count_next = count_reg - (r_complete ? COUNT_ONE : COUNT_ZERO)
                 + (ar_take ? COUNT_ONE : COUNT_ZERO);
    end
    tracked_next = count_next;
  end

  assign paused        = paused_reg;
  assign sync_wait     = sync_wait_reg;
  assign tracked_count = count_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= COUNT_ZERO;
      paused_reg <= 1'b0;
      pend_reg <= PEND_ZERO;
      sync_wait_reg <= 1'b1;
    end else begin
      count_reg <= count_next;
      paused_reg <= paused_next;
      pend_reg <= pend_next;
      sync_wait_reg <= sync_wait_next;
    end
  end

  // Slot contents are read only below the tracked count, so they carry no reset.
  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

endmodule
