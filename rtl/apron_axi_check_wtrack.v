// apron_axi_check write tracker: writes in transaction order, AW and W matched in order with
// data allowed to lead, WLAST and WSTRB judged per beat, B matched by ID, the capacity's paused
// mode, the sync wait, ages and response time-outs (doc/axi_check.rst, "Write tracker").
`include "apron_axi_check_defs.vh"

module apron_axi_check_wtrack #(
    parameter integer ADDR_W     = 32,
    parameter integer DATA_W     = 64,
    parameter integer ID_W       = 4,
    parameter integer MAX_WRITES = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            cap_aresetn,
    input  wire                            cap_awvalid,
    input  wire                            cap_wvalid,
    input  wire                            cap_bvalid,
    input  wire                            aw_fire,
    input  wire [                ID_W-1:0] cap_awid,
    input  wire [              ADDR_W-1:0] cap_awaddr,
    input  wire [                     7:0] cap_awlen,
    input  wire [                     2:0] cap_awsize,
    input  wire [                     1:0] cap_awburst,
    input  wire                            cap_awlock,
    input  wire                            aw_lane_ok,
    input  wire                            w_fire,
    input  wire [            DATA_W/8-1:0] cap_wstrb,
    input  wire                            cap_wlast,
    input  wire                            b_fire,
    input  wire [                ID_W-1:0] cap_bid,
    input  wire [                     1:0] cap_bresp,
    input  wire [`APRON_AXC_TIMEOUT_W-1:0] resp_timeout,
    output wire                            rule_last_lead,
    output wire                            rule_no_burst,
    output wire                            rule_last,
    output wire                            rule_strb,
    output wire                            rule_b_no_write,
    output wire                            rule_b_exokay,
    output wire                            rule_overflow,
    output wire                            overflow_on_aw,
    output wire                            rule_timeout,
    output wire [                ID_W-1:0] w_info_id,
    output wire [              ADDR_W-1:0] w_info_addr,
    output wire [   `APRON_AXC_BEAT_W-1:0] w_info_beat,
    output wire [              ADDR_W-1:0] b_info_addr,
    output reg  [                ID_W-1:0] timeout_id,
    output reg  [              ADDR_W-1:0] timeout_addr,
    output wire                            complete,
    output wire [    `APRON_AXC_AGE_W-1:0] complete_latency,
    output wire                            paused,
    output wire                            sync_wait,
    output wire [  `APRON_AXC_TRACK_W-1:0] tracked_count,
    output reg  [  `APRON_AXC_TRACK_W-1:0] tracked_next
);

  localparam integer N = MAX_WRITES;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer CW = `APRON_AXC_TRACK_W;
  localparam integer BEAT_W = `APRON_AXC_BEAT_W;
  localparam integer AGE_W = `APRON_AXC_AGE_W;
  localparam integer PEND_W = `APRON_AXC_PEND_W;
  localparam integer LA_W = `APRON_AXC_LANE_ADDR_W;
  localparam [CW-1:0] COUNT_ZERO = {CW{1'b0}};
  localparam [CW-1:0] COUNT_ONE = {{(CW - 1) {1'b0}}, 1'b1};
  localparam [CW-1:0] COUNT_FULL = N[CW-1:0];
  localparam [BEAT_W-1:0] BEAT_ZERO = {BEAT_W{1'b0}};
  localparam [BEAT_W-1:0] BEAT_ONE = {{(BEAT_W - 1) {1'b0}}, 1'b1};
  localparam [BEAT_W-1:0] BEAT_MAX = `APRON_AXC_BEAT_MAX;
  localparam [AGE_W-1:0] AGE_ONE = {{(AGE_W - 1) {1'b0}}, 1'b1};
  localparam [AGE_W-1:0] AGE_MAX = `APRON_AXC_AGE_MAX;
  localparam [PEND_W-1:0] PEND_ZERO = {PEND_W{1'b0}};
  localparam [PEND_W:0] DATA_PEND_ZERO = {(PEND_W + 1) {1'b0}};
  localparam [PEND_W+1:0] SUM_ZERO = {(PEND_W + 2) {1'b0}};
  localparam [PEND_W+1:0] SUM_ONE = {{(PEND_W + 1) {1'b0}}, 1'b1};

  // One tracked write, packed: the stored AW fields, the beats its data has taken, its age
  // since the AW beat and whether it has timed out.
  localparam integer F_ID = 0;
  localparam integer F_ADDR = F_ID + ID_W;
  localparam integer F_LEN = F_ADDR + ADDR_W;
  localparam integer F_SIZE = F_LEN + 8;
  localparam integer F_BURST = F_SIZE + 3;
  localparam integer F_LOCK = F_BURST + 2;
  localparam integer F_LANE_OK = F_LOCK + 1;
  localparam integer F_BEATS = F_LANE_OK + 1;
  localparam integer F_AGE = F_BEATS + BEAT_W;
  localparam integer F_TIMED_OUT = F_AGE + AGE_W;
  localparam integer E_W = F_TIMED_OUT + 1;

  // ---------------------------------------------------------------- state
  reg  [ N*E_W-1:0] slot_reg;
  reg  [ N*E_W-1:0] slot_next;
  reg  [    CW-1:0] count_reg;
  reg  [    CW-1:0] count_next;
  reg  [    CW-1:0] addr_pos_reg;
  reg  [    CW-1:0] addr_pos_next;
  reg  [    CW-1:0] data_pos_reg;
  reg  [    CW-1:0] data_pos_next;
  reg               paused_reg;
  reg               paused_next;
  reg  [PEND_W-1:0] addr_pend_reg;
  reg  [PEND_W-1:0] addr_pend_next;
  // AW beats minus WLAST beats while paused: signed, PEND_W bits and a sign.
  reg  [  PEND_W:0] data_pend_reg;
  reg  [  PEND_W:0] data_pend_next;
  reg               w_open_reg;
  reg               w_open_next;
  // Sync wait: the writes in flight are unknown (after rst_n, or after a pending count left
  // its range), so nothing is tracked until a port reset or a quiet run of AW, W and B.
  reg               sync_wait_reg;
  reg               sync_wait_next;

  wire              tracked;

  assign tracked = cap_aresetn && !paused_reg && !sync_wait_reg;

  // ---------------------------------------------------------------- B search
  // Writes with their address and data are the slots below both positions; the lowest
  // matching slot is the oldest.
  reg     [     N-1:0] b_match;
  reg                  b_any;
  reg     [    CW-1:0] b_index;
  reg     [ADDR_W-1:0] b_sel_addr;
  reg                  b_sel_lock;
  reg     [ AGE_W-1:0] b_sel_age;
  integer              slot;

  always @* begin
    b_any      = 1'b0;
    b_index    = COUNT_ZERO;
    b_sel_addr = {ADDR_W{1'b0}};
    b_sel_lock = 1'b0;
    b_sel_age  = {AGE_W{1'b0}};
    for (slot = N - 1; slot >= 0; slot = slot - 1) begin
      b_match[slot] = (slot[CW-1:0] < addr_pos_reg) && (slot[CW-1:0] < data_pos_reg)
                   && (slot_reg[slot*E_W+F_ID+:ID_W] == cap_bid);
      if (b_match[slot]) begin
        b_any      = 1'b1;
        b_index    = slot[CW-1:0];
        b_sel_addr = slot_reg[slot*E_W+F_ADDR+:ADDR_W];
        b_sel_lock = slot_reg[slot*E_W+F_LOCK];
        b_sel_age  = slot_reg[slot*E_W+F_AGE+:AGE_W];
      end
    end
  end

  wire b_complete;

  assign b_complete       = tracked && b_fire && b_any;
  assign rule_b_no_write  = tracked && b_fire && !b_any;
  assign rule_b_exokay    = b_complete && (cap_bresp == `APRON_AXC_RESP_EXOKAY) && !b_sel_lock;
  assign b_info_addr      = (tracked && b_any) ? b_sel_addr : {ADDR_W{1'b0}};
  assign complete         = b_complete;
  assign complete_latency = b_sel_age;

  // ---------------------------------------------------------------- W and AW positions
  // The W channel is at the slot of the data position, the AW channel at the slot of the
  // address position; either may be the next free slot (a new write).
  reg [  ID_W-1:0] head_id;
  reg [ADDR_W-1:0] head_addr;
  reg [       7:0] head_len;
  reg [       2:0] head_size;
  reg [       1:0] head_burst;
  reg              head_lane_ok;
  reg [BEAT_W-1:0] head_beats;
  reg [BEAT_W-1:0] aw_slot_beats;

  always @* begin
    head_id       = {ID_W{1'b0}};
    head_addr     = {ADDR_W{1'b0}};
    head_len      = 8'd0;
    head_size     = 3'd0;
    head_burst    = 2'd0;
    head_lane_ok  = 1'b0;
    head_beats    = BEAT_ZERO;
    aw_slot_beats = BEAT_ZERO;
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (slot[CW-1:0] == data_pos_reg) begin
        head_id      = slot_reg[slot*E_W+F_ID+:ID_W];
        head_addr    = slot_reg[slot*E_W+F_ADDR+:ADDR_W];
        head_len     = slot_reg[slot*E_W+F_LEN+:8];
        head_size    = slot_reg[slot*E_W+F_SIZE+:3];
        head_burst   = slot_reg[slot*E_W+F_BURST+:2];
        head_lane_ok = slot_reg[slot*E_W+F_LANE_OK];
        head_beats   = slot_reg[slot*E_W+F_BEATS+:BEAT_W];
      end
      if (slot[CW-1:0] == addr_pos_reg) begin
        aw_slot_beats = slot_reg[slot*E_W+F_BEATS+:BEAT_W];
      end
    end
  end

  wire w_new;
  wire aw_new;
  wire head_has_addr;
  wire aw_same;
  wire full_after_b;
  wire w_no_burst;
  wire w_overflow;
  wire aw_overflow;
  wire w_take;
  wire aw_take;
  wire new_needed;

  assign w_new = (data_pos_reg == count_reg);
  assign aw_new = (addr_pos_reg == count_reg);
  assign head_has_addr = (data_pos_reg < addr_pos_reg);
  // The cycle's AW beat belongs to the write the W channel is at.
  assign aw_same = aw_fire && (addr_pos_reg == data_pos_reg);
  // A completion in this cycle frees its slot for a new write.
  assign full_after_b = (count_reg == COUNT_FULL) && !b_complete;
  assign w_no_burst    = tracked && w_fire && w_new && (count_reg == COUNT_FULL)
                      && (addr_pos_reg == COUNT_ZERO);
  assign w_overflow = tracked && w_fire && w_new && full_after_b && !w_no_burst;
  assign aw_overflow = tracked && aw_fire && aw_new && full_after_b;
  assign w_take = tracked && w_fire && !(w_new && full_after_b);
  assign aw_take = tracked && aw_fire && !aw_overflow;
  assign new_needed = (w_take && w_new) || (aw_take && aw_new);

  assign rule_no_burst = w_no_burst;
  assign rule_overflow = w_overflow || aw_overflow;
  assign overflow_on_aw = aw_overflow;

  // ---------------------------------------------------------------- W beat
  wire              w_addr_known;
  wire [  ID_W-1:0] w_sel_id;
  wire [ADDR_W-1:0] w_sel_addr;
  wire [       7:0] w_sel_len;
  wire [       2:0] w_sel_size;
  wire [       1:0] w_sel_burst;
  wire              w_sel_lane_ok;
  wire [BEAT_W-1:0] w_beat;
  wire [BEAT_W-1:0] w_sel_len_wide;
  wire [STRB_W-1:0] w_lanes;
  wire              w_judged;

  assign w_addr_known   = head_has_addr || aw_same;
  assign w_sel_id       = head_has_addr ? head_id : cap_awid;
  assign w_sel_addr     = head_has_addr ? head_addr : cap_awaddr;
  assign w_sel_len      = head_has_addr ? head_len : cap_awlen;
  assign w_sel_size     = head_has_addr ? head_size : cap_awsize;
  assign w_sel_burst    = head_has_addr ? head_burst : cap_awburst;
  assign w_sel_lane_ok  = head_has_addr ? head_lane_ok : aw_lane_ok;
  assign w_beat         = w_new ? BEAT_ZERO : head_beats;
  assign w_sel_len_wide = {1'b0, w_sel_len};

  apron_axi_check_lanes #(
      .DATA_W(DATA_W)
  ) u_lanes (
      .addr_lo(w_sel_addr[LA_W-1:0]),
      .size   (w_sel_size),
      .burst  (w_sel_burst),
      .len    (w_sel_len),
      .beat   (w_beat),
      .lanes  (w_lanes)
  );

  assign w_judged = w_take && w_addr_known;
  assign rule_last = w_judged && (cap_wlast ? (w_beat < w_sel_len_wide)
                                            : (w_beat == w_sel_len_wide));
  assign rule_strb = w_judged && w_sel_lane_ok && ((cap_wstrb & ~w_lanes) != {STRB_W{1'b0}});

  assign w_info_id = (tracked && w_addr_known) ? w_sel_id : {ID_W{1'b0}};
  assign w_info_addr = (tracked && w_addr_known) ? w_sel_addr : {ADDR_W{1'b0}};
  assign w_info_beat = tracked ? w_beat : BEAT_ZERO;

  // ---------------------------------------------------------------- AW beat
  wire              aw_existing;
  wire              aw_slot_has_data;
  wire [BEAT_W-1:0] aw_len_beats;

  assign aw_existing = aw_take && !aw_new;
  assign aw_slot_has_data = (addr_pos_reg < data_pos_reg);
  assign aw_len_beats = {1'b0, cap_awlen} + BEAT_ONE;
  assign rule_last_lead   = aw_existing && (aw_slot_has_data ? (aw_slot_beats != aw_len_beats)
                                                             : (aw_slot_beats >= aw_len_beats));

  // ---------------------------------------------------------------- time-outs
  // Every write with its address ages; the oldest one reaching the threshold is reported.
  reg [N-1:0] timeout_now;
  reg         timeout_any;

  always @* begin
    timeout_any  = 1'b0;
    timeout_id   = {ID_W{1'b0}};
    timeout_addr = {ADDR_W{1'b0}};
    for (slot = N - 1; slot >= 0; slot = slot - 1) begin
      timeout_now[slot] = tracked && (slot[CW-1:0] < addr_pos_reg)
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
  // Updates land on the slots of this cycle's positions, then a completion closes its gap,
  // then a new write goes behind the remaining ones.
  wire [  F_BEATS-1:0] aw_fields;
  wire [      E_W-1:0] new_entry;
  wire                 aw_new_take;
  wire [   BEAT_W-1:0] head_beats_inc;
  wire [       CW-1:0] tail_index;
  reg  [(N+1)*E_W-1:0] slot_mod;
  reg  [    AGE_W-1:0] age_now;

  assign head_beats_inc = (head_beats == BEAT_MAX) ? BEAT_MAX : head_beats + BEAT_ONE;
  assign aw_fields = {
    aw_lane_ok, cap_awlock, cap_awburst, cap_awsize, cap_awlen, cap_awaddr, cap_awid
  };
  assign aw_new_take = aw_take && aw_new;
  assign new_entry = {
    1'b0,
    aw_new_take ? AGE_ONE : {AGE_W{1'b0}},
    (w_take && w_new) ? BEAT_ONE : BEAT_ZERO,
    aw_new_take ? aw_fields : {F_BEATS{1'b0}}
  };
  assign tail_index = b_complete ? count_reg - COUNT_ONE : count_reg;

  always @* begin
    slot_mod = {{E_W{1'b0}}, slot_reg};
    for (slot = 0; slot < N; slot = slot + 1) begin
      age_now = slot_reg[slot*E_W+F_AGE+:AGE_W];
      if (slot[CW-1:0] < addr_pos_reg) begin
        slot_mod[slot*E_W+F_AGE+:AGE_W] = (age_now == AGE_MAX) ? AGE_MAX : age_now + AGE_ONE;
        slot_mod[slot*E_W+F_TIMED_OUT]  = slot_reg[slot*E_W+F_TIMED_OUT] || timeout_now[slot];
      end
      if (w_take && !w_new && (slot[CW-1:0] == data_pos_reg)) begin
        slot_mod[slot*E_W+F_BEATS+:BEAT_W] = head_beats_inc;
      end
      if (aw_existing && (slot[CW-1:0] == addr_pos_reg)) begin
        slot_mod[slot*E_W+F_ID+:F_BEATS] = aw_fields;
        slot_mod[slot*E_W+F_AGE+:AGE_W]  = AGE_ONE;
        slot_mod[slot*E_W+F_TIMED_OUT]   = 1'b0;
      end
    end
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (b_complete && (slot[CW-1:0] >= b_index)) begin
        slot_next[slot*E_W+:E_W] = slot_mod[(slot+1)*E_W+:E_W];
      end else begin
        slot_next[slot*E_W+:E_W] = slot_mod[slot*E_W+:E_W];
      end
      if (new_needed && (slot[CW-1:0] == tail_index)) begin
        slot_next[slot*E_W+:E_W] = new_entry;
      end
    end
  end

  // ---------------------------------------------------------------- counts and paused mode
  wire [    CW-1:0] b_dec;
  wire [    CW-1:0] addrs_after;
  wire [    CW-1:0] datas_after;
  wire              partial_start;
  wire              w_last_beat;
  wire [PEND_W+1:0] addr_pend_sum;
  wire [PEND_W+1:0] data_pend_sum;

  assign b_dec = b_complete ? COUNT_ONE : COUNT_ZERO;
  assign w_last_beat = w_fire && cap_wlast;
  // With the overflowing write: writes with their address, and with their data.
  assign addrs_after = addr_pos_reg - b_dec + (aw_fire ? COUNT_ONE : COUNT_ZERO);
  assign datas_after = data_pos_reg - b_dec + (w_last_beat ? COUNT_ONE : COUNT_ZERO);
  assign partial_start = !w_new && (head_beats != BEAT_ZERO);
  // Two's complement sums one bit wider than the counts, then held inside their ranges.
  assign addr_pend_sum = {2'b00, addr_pend_reg} + (aw_fire ? SUM_ONE : SUM_ZERO)
                       - (b_fire ? SUM_ONE : SUM_ZERO);
  assign data_pend_sum = {data_pend_reg[PEND_W], data_pend_reg} + (aw_fire ? SUM_ONE : SUM_ZERO)
                       - (w_last_beat ? SUM_ONE : SUM_ZERO);

  // A pending count that would leave its range no longer proves a drain. ADDR_PENDING leaves
  // 0 .. PEND_MAX by one step; DATA_PENDING leaves -PEND_MAX .. PEND_MAX by one step, to
  // -(PEND_MAX + 1) or PEND_MAX + 1, with PEND_MAX = 2^PEND_W - 1.
  wire addr_pend_out;
  wire data_pend_out;
  wire pend_out;

  assign addr_pend_out = addr_pend_sum[PEND_W+1] || addr_pend_sum[PEND_W];
  assign data_pend_out = ((data_pend_sum[PEND_W+1:PEND_W] == 2'b11)
                          && (data_pend_sum[PEND_W-1:0] == PEND_ZERO))
                      || (!data_pend_sum[PEND_W+1] && data_pend_sum[PEND_W]);
  assign pend_out = addr_pend_out || data_pend_out;

  // ---------------------------------------------------------------- quiet run
  // The sync wait ends at a quiet run of AW, W and B.
  wire w_dir_valid;
  wire quiet_done;

  assign w_dir_valid = cap_awvalid || cap_wvalid || cap_bvalid;

  apron_axi_check_quiet u_quiet (
      .clk         (clk),
      .rst_n       (rst_n),
      .cap_aresetn (cap_aresetn),
      .dir_valid   (w_dir_valid),
      .sync_wait   (sync_wait_reg),
      .resp_timeout(resp_timeout),
      .quiet_done  (quiet_done)
  );

  always @* begin
    count_next     = count_reg;
    addr_pos_next  = addr_pos_reg;
    data_pos_next  = data_pos_reg;
    paused_next    = paused_reg;
    addr_pend_next = addr_pend_reg;
    data_pend_next = data_pend_reg;
    w_open_next    = w_open_reg;
    sync_wait_next = sync_wait_reg;
    if (!cap_aresetn) begin
      count_next     = COUNT_ZERO;
      addr_pos_next  = COUNT_ZERO;
      data_pos_next  = COUNT_ZERO;
      paused_next    = 1'b0;
      addr_pend_next = PEND_ZERO;
      data_pend_next = DATA_PEND_ZERO;
      w_open_next    = 1'b0;
      sync_wait_next = 1'b0;
    end else if (sync_wait_reg) begin
      // The list and the pending counts stay empty; only the quiet run counts.
      if (quiet_done) begin
        sync_wait_next = 1'b0;
      end
    end else if (paused_reg) begin
      addr_pend_next = addr_pend_sum[PEND_W-1:0];
      data_pend_next = data_pend_sum[PEND_W:0];
      if (w_fire) begin
        w_open_next = !cap_wlast;
      end
      if (pend_out) begin
        paused_next    = 1'b0;
        sync_wait_next = 1'b1;
        addr_pend_next = PEND_ZERO;
        data_pend_next = DATA_PEND_ZERO;
        w_open_next    = 1'b0;
      end else if ((addr_pend_next == PEND_ZERO) && (data_pend_next == DATA_PEND_ZERO)
                   && !w_open_next) begin
        // Drained: every write in flight has its address, its last data beat and its B.
        paused_next = 1'b0;
      end
    end else if (rule_overflow) begin
      count_next = COUNT_ZERO;
      addr_pos_next = COUNT_ZERO;
      data_pos_next = COUNT_ZERO;
      paused_next = 1'b1;
      addr_pend_next = {{(PEND_W - CW) {1'b0}}, addrs_after};
      data_pend_next = {{(PEND_W + 1 - CW) {1'b0}}, addrs_after}
                     - {{(PEND_W + 1 - CW) {1'b0}}, datas_after};
      w_open_next = w_fire ? !cap_wlast : partial_start;
    end else begin
      count_next    = count_reg - b_dec + (new_needed ? COUNT_ONE : COUNT_ZERO);
      addr_pos_next = addr_pos_reg - b_dec + (aw_take ? COUNT_ONE : COUNT_ZERO);
      data_pos_next = data_pos_reg - b_dec + ((w_take && cap_wlast) ? COUNT_ONE : COUNT_ZERO);
    end
    tracked_next = count_next;
  end

  assign paused        = paused_reg;
  assign sync_wait     = sync_wait_reg;
  assign tracked_count = count_reg;

  // ---------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= COUNT_ZERO;
      addr_pos_reg  <= COUNT_ZERO;
      data_pos_reg  <= COUNT_ZERO;
      paused_reg    <= 1'b0;
      addr_pend_reg <= PEND_ZERO;
      data_pend_reg <= DATA_PEND_ZERO;
      w_open_reg    <= 1'b0;
      sync_wait_reg <= 1'b1;
    end else begin
      count_reg     <= count_next;
      addr_pos_reg  <= addr_pos_next;
      data_pos_reg  <= data_pos_next;
      paused_reg    <= paused_next;
      addr_pend_reg <= addr_pend_next;
      data_pend_reg <= data_pend_next;
      w_open_reg    <= w_open_next;
      sync_wait_reg <= sync_wait_next;
    end
  end

  // Slot contents are read only below the tracked count, so they carry no reset.
  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

endmodule
