// Cycle-accurate reference of the shadow scoreboard, written from the block specification:
// SB_SIZE + SB_SPARE slots, insert, in-order remove, search with the bypass table, wrong-path
// bits, overrun, the RAW pause, the gap of untracked instructions and the fallback, the tracked
// right-path completion, the static target (pc + dec_offset and "offset is 4") at issue, and
// path_resync (every stored entry wrong-path) with comp_unmarked for the undecided path.
`include "apron_defs.vh"
package scoreboard_ref_pkg;

  localparam int InflightMax = (1 << `APRON_INFLIGHT_W) - 1;

  // The pins of one capture cycle as the scoreboard sees them.
  typedef struct {
    logic        active;
    logic        issue;
    logic [63:0] pc;
    logic [31:0] instr;
    logic [3:0]  decode_epoch;
    logic        known;
    logic [2:0]  kind;
    logic [4:0]  rs1;
    logic        rs1_used;
    logic [4:0]  rs2;
    logic        rs2_used;
    logic [4:0]  rd;
    logic        rd_used;
    logic [20:0] offset;
    logic        fire;
    logic        kill;
    logic        redirect;
    logic [3:0]  mon_epoch;
    // The undecided path's resync: every stored entry becomes wrong-path in this cycle.
    logic        path_resync;
    // With the monitor epoch set: the epoch in force minus the epoch register (a resync moves
    // it); relative decode epochs are taken from the epoch in force.
    logic [3:0]  force_shift;
    // While the monitor epoch is not yet set: the adopted epoch (the latest earlier fetch's)
    // minus the decode epoch; not 0 for a first issue fetched before the last redirect.
    logic [3:0]  adopted_lead;
    // Pre-built steps name their decode epoch relative to the monitor epoch at apply time.
    logic        epoch_relative;
    logic [3:0]  epoch_offset;
    logic        reset;
  } stim_t;

  typedef struct {
    logic [63:0] pc;
    logic [31:0] instr;
    logic [2:0]  kind;
    logic [4:0]  dst;
    logic        dst_valid;
    logic        wrong;
    logic [63:0] static_target;  // compared modulo 2^XLEN
    logic        offset_is_4;
    // For the counts only: stored by an overrun issue (beyond SB_SIZE), stored behind a gap.
    logic        spare;
    logic        behind;
  } entry_t;

  // Every output of the scoreboard for one cycle.
  typedef struct {
    logic   comp_valid;
    logic   comp_tracked;
    logic   comp_right;
    logic   comp_unmarked;
    entry_t comp;
    logic   old_valid;
    entry_t old;
    logic   rp_redirect;
    logic   raw_flag;
    logic   overrun_flag;
    logic   underrun_flag;
    logic   raw_paused;
    logic   untracked_mode;
    int     inflight_count;
    // Events for the coverage summary, not outputs.
    logic   comp_is_insert;
    logic   marked_positional;
    logic   spare_insert;
    logic   gap_start;
    logic   gap_join;
    logic   fallback_start;
    logic   behind_gap;          // an issue stored while a gap is open
    logic   gap_comp;            // an untracked completion out of the gap
    logic   younger_comp;        // a tracked completion of an entry stored behind a gap
    logic   overrun_untracked;
    logic   overrun_with_comp;
    logic   pause_ends;
    logic   resync_marks;        // a resync turned a stored right-path entry wrong-path
    logic   resync_spare;        // ... one stored by an overrun (a spare slot)
    logic   resync_comp;         // ... the one completing in the cycle
    logic   resync_old;          // ... the oldest, seen on old_wrong
    logic   resync_insert;       // a resync beside a stored insert judged against mon_epoch
    logic   resync_insert_comp;  // a resync beside a same-cycle insert that completes
  } result_t;

  class scoreboard_model;
    int     sb_size;
    int     sb_spare;
    int     bypass;
    int     epoch_w;
    entry_t stored     [$];  // oldest first
    int     inflight;
    logic   raw_paused;
    // The gap: untracked instructions in flight between the stored entries older than it
    // (ahead) and those younger; ahead is zero without a gap.
    int     gap;
    int     ahead;
    logic   fallback;

    function new(int sb_size_value, int sb_spare_value, int bypass_value, int epoch_w_value);
      sb_size  = sb_size_value;
      sb_spare = sb_spare_value;
      bypass   = bypass_value;
      epoch_w  = epoch_w_value;
      clear();
    endfunction

    function void clear();
      stored.delete();
      inflight   = 0;
      raw_paused = 1'b0;
      gap        = 0;
      ahead      = 0;
      fallback   = 1'b0;
    endfunction

    function logic [3:0] epoch_mask(logic [3:0] value);
      return value & 4'((1 << epoch_w) - 1);
    endfunction

    // The in-flight count at the end of a cycle: an issue and a completion together leave it
    // unchanged; it saturates at 255.
    function int inflight_after(logic issue, logic comp);
      int count = inflight + int'(issue) - int'(comp);
      return (count > InflightMax) ? InflightMax : count;
    endfunction

    // Overrun: an issue that leaves more than SB_SIZE in flight at the end of the cycle.
    function logic overrun_of(logic issue, logic comp);
      return issue && (inflight_after(issue, comp) > sb_size);
    endfunction

    // Stored entries older than the gap, or all of them without a gap: completions take these
    // first.
    function int stored_ahead();
      return (gap != 0) ? ahead : stored.size();
    endfunction

    function logic untracked_now();
      return (gap != 0) || fallback;
    endfunction

    // Outputs for the cycle and the state at its end.
    function result_t step(stim_t pins);
      result_t result;
      entry_t  new_entry;
      logic overrun, insert, underrun, comp, comp_stored, comp_gap, comp_is_insert;
      logic full_after, saturated_issue, start_gap, join_gap, start_fallback;
      int stored_count, gap_after, ahead_after, stored_after;
      result = '{default: '0};
      result.raw_paused = raw_paused;
      result.untracked_mode = untracked_now();
      result.inflight_count = inflight;
      if (!pins.active) begin
        // Held empty in every cycle that is not checking-active: nothing inserted, removed or
        // flagged.
        clear();
        return result;
      end
      stored_count = stored.size();
      // The completion applies to the oldest in flight, counting a same-cycle insert: the
      // stored entries older than the gap, then the gap, then the younger stored entries,
      // then the fallback's instructions.
      underrun = pins.fire && (inflight == 0) && !pins.issue;
      comp = pins.fire && !underrun;
      comp_stored = comp && (inflight != 0) && ((stored_ahead() > 0) || (gap == 0 && stored_count > 0));
      comp_gap = comp && !comp_stored && (gap != 0);
      overrun = overrun_of(pins.issue, comp);
      // The issue is judged against the scoreboard as the completion leaves it.
      stored_after = stored_count - int'(comp_stored);
      gap_after = gap - int'(comp_gap);
      ahead_after = (gap != 0) ? ahead - int'(comp_stored && ahead > 0) : 0;
      if (gap_after == 0) ahead_after = 0;
      full_after = (stored_after == sb_size + sb_spare);
      saturated_issue = pins.issue && !comp && (inflight == InflightMax);
      start_gap = 1'b0;
      join_gap = 1'b0;
      start_fallback = 1'b0;
      insert = 1'b0;
      if (pins.issue && !fallback) begin
        // At the saturated count an issue is counted neither in flight nor in the gap; it may
        // still start the fallback.
        if (!full_after) insert = 1'b1;
        else if (gap_after == 0) start_gap = !saturated_issue;
        else if (stored_after == ahead_after) join_gap = !saturated_issue;
        else start_fallback = 1'b1;
      end
      new_entry.pc = pins.pc;
      new_entry.instr = pins.instr;
      new_entry.kind = pins.kind;
      new_entry.dst = pins.rd;
      new_entry.dst_valid = pins.rd_used;
      new_entry.static_target = pins.pc + {{43{pins.offset[20]}}, pins.offset};
      new_entry.offset_is_4 = (pins.offset == 21'd4);
      new_entry.spare = overrun;
      new_entry.behind = (gap_after != 0);
      // Wrong by epoch on every issue: the first issue of a session is judged against the
      // adopted epoch, later ones against the monitor epoch.
      new_entry.wrong = (epoch_mask(pins.decode_epoch) != epoch_mask(pins.mon_epoch));
      // RAW: every stored entry in flight at the start of the cycle, spare slots and wrong-path
      // ones included, unless RAW is paused at the start of the cycle. Only a stored entry
      // that completes now is the producer completing in the issue cycle.
      if (pins.issue && !raw_paused) begin
        for (int i = 0; i < stored_count; i++) begin
          logic hits, completing, blocks;
          hits = stored[i].dst_valid &&
              ((pins.rs1_used && pins.rs1 != `APRON_REG_X0 && pins.rs1 == stored[i].dst) ||
               (pins.rs2_used && pins.rs2 != `APRON_REG_X0 && pins.rs2 == stored[i].dst));
          completing = comp_stored && (i == 0);
          case (bypass)
            0: blocks = 1'b1;
            1: blocks = !completing || (stored[i].kind == `APRON_KIND_LOAD);
            default: blocks = !completing;
          endcase
          if (hits && blocks) result.raw_flag = 1'b1;
        end
      end
      comp_is_insert = 1'b0;
      if (comp) begin
        result.comp_valid = 1'b1;
        if (comp_stored) begin
          // A stored entry: its bit OR path_resync; unmarked by its stored bit alone.
          result.comp_tracked = 1'b1;
          result.comp = stored[0];
          result.comp.wrong = stored[0].wrong || pins.path_resync;
          result.comp_unmarked = !stored[0].wrong;
          result.resync_comp = pins.path_resync && !stored[0].wrong;
          result.younger_comp = stored[0].behind;
        end else if (insert && inflight == 0) begin
          // The same-cycle insert is judged against mon_epoch only, and is unmarked.
          result.comp_tracked = 1'b1;
          result.comp = new_entry;
          result.comp_unmarked = 1'b1;
          result.resync_insert_comp = pins.path_resync;
          comp_is_insert = 1'b1;
        end else begin
          result.comp_tracked = 1'b0;
          result.comp = '{default: '0};
          result.gap_comp = comp_gap;
        end
      end
      // The one tracked right-path decision: stored (or same-cycle insert), not wrong-path.
      result.comp_right = result.comp_valid && result.comp_tracked && !result.comp.wrong;
      result.comp_is_insert = comp_is_insert;
      result.underrun_flag = underrun;
      result.overrun_flag = overrun;
      result.rp_redirect = result.comp_valid && pins.redirect && !pins.kill &&
          (!result.comp_tracked || !result.comp.wrong);
      // The oldest in flight: a stored entry (no gap ahead of it), or the same-cycle insert
      // with nothing else in flight.
      if (inflight != 0 && ((stored_ahead() > 0) || (gap == 0 && stored_count > 0))) begin
        result.old_valid = 1'b1;
        result.old = stored[0];
        result.old.wrong = stored[0].wrong || pins.path_resync;
        result.resync_old = pins.path_resync && !stored[0].wrong;
      end else if (insert && inflight == 0) begin
        result.old_valid = 1'b1;
        result.old = new_entry;
      end
      result.spare_insert = insert && overrun;
      result.gap_start = start_gap;
      result.gap_join = join_gap;
      result.fallback_start = start_fallback;
      result.behind_gap = insert && (gap_after != 0);
      result.overrun_untracked = overrun && untracked_now();
      result.overrun_with_comp = overrun && comp;
      // State at the end of the cycle.
      if (comp_stored) void'(stored.pop_front());
      // A right-path redirect or a resync marks every remaining stored entry, spare slots
      // included; the resync leaves the issuing instruction to its epoch judgement.
      if (result.rp_redirect || pins.path_resync) begin
        foreach (stored[i]) begin
          if (!stored[i].wrong) begin
            if (result.rp_redirect) result.marked_positional = 1'b1;
            if (pins.path_resync) result.resync_marks = 1'b1;
            if (pins.path_resync && stored[i].spare) result.resync_spare = 1'b1;
          end
          stored[i].wrong = 1'b1;
        end
      end
      if (insert && !comp_is_insert) begin
        // The positional rule: an issue beside a right-path redirect is behind it.
        if (result.rp_redirect) begin
          new_entry.wrong = 1'b1;
          result.marked_positional = 1'b1;
        end
        result.resync_insert = pins.path_resync;
        stored.push_back(new_entry);
      end
      if (start_gap) begin
        gap_after   = 1;
        ahead_after = stored_after;
      end else if (join_gap) begin
        gap_after = gap_after + 1;
      end
      gap = gap_after;
      ahead = (gap != 0) ? ahead_after : 0;
      inflight = inflight_after(pins.issue && !saturated_issue, comp);
      result.pause_ends = (raw_paused || overrun) && (inflight == 0);
      raw_paused = (raw_paused || overrun) && (inflight != 0);
      fallback = (fallback || start_fallback) && (inflight != 0);
      if (inflight == 0) begin
        gap   = 0;
        ahead = 0;
      end
      return result;
    endfunction
  endclass

  // Stimulus builders and the mismatch report. Class methods are compiled once rather than
  // copied into every call site, which keeps the testbench quick to build.
  class tb_util;
    static logic [31:0] rng_state  = 32'h1;
    static logic [63:0] pc_counter = 64'h1000;

    // xorshift32: fixed-seed stimulus independent of the simulator's generator.
    static function logic [31:0] rng_next();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction

    static function bit chance(int percent);
      return (rng_next() % 100) < percent;
    endfunction

    static function stim_t idle(logic active = 1'b1);
      stim_t pins;
      pins = '{default: '0};
      pins.active = active;
      pins.kind = `APRON_KIND_UNKNOWN;
      pins.epoch_relative = 1'b1;
      return pins;
    endfunction

    // An issue with the given kind, destination and sources (-1: not used), in the monitor's
    // epoch plus epoch_offset.
    static function stim_t issue_of(stim_t base, logic [2:0] kind, int rd, int rs1, int rs2,
                                    logic [3:0] epoch_offset = 4'd0);
      stim_t pins = base;
      pins.issue = 1'b1;
      pc_counter = pc_counter + 4;
      pins.pc = {rng_next(), pc_counter[31:0]};
      pins.instr = rng_next();
      pins.epoch_relative = 1'b1;
      pins.epoch_offset = epoch_offset;
      pins.known = (kind != `APRON_KIND_UNKNOWN);
      pins.kind = kind;
      pins.rd = (rd > 0) ? 5'(rd) : 5'(rng_next());
      pins.rd_used = (rd > 0);
      pins.rs1 = (rs1 >= 0) ? 5'(rs1) : 5'(rng_next());
      pins.rs1_used = (rs1 >= 0);
      pins.rs2 = (rs2 >= 0) ? 5'(rs2) : 5'(rng_next());
      pins.rs2_used = (rs2 >= 0);
      // Any offset, as the decoder gives for BRANCH and JAL; 4 and small negatives often.
      case (rng_next() % 4)
        0: pins.offset = 21'd4;
        1: pins.offset = 21'h1FFFF0 - 21'(rng_next() % 64);
        default: pins.offset = 21'(rng_next());
      endcase
      return pins;
    endfunction

    static function stim_t complete_of(stim_t base, logic kill = 1'b0, logic redirect = 1'b0);
      stim_t pins = base;
      pins.fire = 1'b1;
      pins.kill = kill;
      pins.redirect = redirect;
      return pins;
    endfunction

    static function void check(int cycle, string signal_name, logic [63:0] expected_value,
                               logic [63:0] got_value, stim_t pins, int inflight, int stored_count,
                               logic untracked);
      if (got_value !== expected_value)
        $fatal(
            1,
            "cycle %0d: %s expected %0h got %0h (active %0b issue %0b decode epoch %0h mon_epoch %0h fire %0b kill %0b redirect %0b path_resync %0b, in flight %0d, stored %0d, untracked %0b)",
            cycle,
            signal_name,
            expected_value,
            got_value,
            pins.active,
            pins.issue,
            pins.decode_epoch,
            pins.mon_epoch,
            pins.fire,
            pins.kill,
            pins.redirect,
            pins.path_resync,
            inflight,
            stored_count,
            untracked
        );
    endfunction
  endclass

  // Outputs a directed step can name.
  typedef enum int {
    OUT_COMP_VALID,
    OUT_COMP_TRACKED,
    OUT_COMP_PC,
    OUT_COMP_DST,
    OUT_COMP_WRONG,
    OUT_COMP_RIGHT,
    OUT_COMP_UNMARKED,
    OUT_OLD_VALID,
    OUT_OLD_WRONG,
    OUT_RP_REDIRECT,
    OUT_RAW,
    OUT_OVERRUN,
    OUT_UNDERRUN,
    OUT_RAW_PAUSED,
    OUT_UNTRACKED,
    OUT_INFLIGHT
  } output_e;

  typedef struct {
    int          step;
    output_e     signal;
    logic [63:0] value;
    string       what;
  } check_t;

  // The directed cases as a list of cycles plus the outputs each must show, worked out by hand
  // from the specification (the reference model checks every output besides).
  class directed_program;
    static stim_t  steps [$];
    static check_t checks[$];

    static function void add(stim_t pins, logic reset_now = 1'b0);
      pins.reset = reset_now;
      steps.push_back(pins);
    endfunction

    static function void expect_out(output_e signal, logic [63:0] value, string what);
      checks.push_back('{steps.size() - 1, signal, value, what});
    endfunction

    // A count as an expected value, summed at 32 bits before it is widened.
    static function logic [63:0] count_value(int value);
      return 64'(value);
    endfunction

    // One inactive cycle empties the scoreboard and clears the epoch.
    static function void flush();
      add(tb_util::idle(1'b0));
    endfunction

    static function void build(int sb_size, int sb_spare, int bypass);
      stim_t pins;
      steps.delete();
      checks.delete();
      add(tb_util::idle(1'b0), 1'b1);
      add(tb_util::idle(1'b0), 1'b1);
      add(tb_util::idle(1'b0));
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "inflight_count after reset");
      // Two-stage core: issue and complete in one cycle from an empty scoreboard.
      pins = tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 5, 1, 2));
      add(pins);
      expect_out(OUT_COMP_VALID, 1, "two-stage comp_valid");
      expect_out(OUT_COMP_TRACKED, 1, "two-stage comp_tracked");
      expect_out(OUT_COMP_UNMARKED, 1, "two-stage: the same-cycle insert is unmarked");
      expect_out(OUT_COMP_PC, pins.pc, "two-stage comp_pc");
      expect_out(OUT_COMP_DST, 5, "two-stage comp_dst");
      expect_out(OUT_OLD_VALID, 1, "two-stage old_valid");
      expect_out(OUT_RAW, 0, "two-stage raw_flag");
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "two-stage leaves nothing in flight");
      // Underrun: a fire with nothing in flight and no issue.
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_UNDERRUN, 1, "underrun_flag");
      expect_out(OUT_COMP_UNMARKED, 0, "an underrun is not unmarked");
      expect_out(OUT_COMP_VALID, 0, "underrun comp_valid");
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "underrun removes nothing");
      // Fill the scoreboard with stores, then issue and complete in one cycle: no overrun.
      for (int k = 0; k < sb_size; k++)
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_STORE, 0, 1, 2));
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 64'(sb_size), "full after SB_SIZE issues");
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 3, 4)));
      expect_out(OUT_OVERRUN, 0, "full issue+complete overrun_flag");
      expect_out(OUT_COMP_TRACKED, 1, "full issue+complete comp_tracked");
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 64'(sb_size), "still full");
      expect_out(OUT_UNTRACKED, 0, "not untracked");
      // Issue into the full scoreboard: an overrun on every issue beyond SB_SIZE. With spare
      // slots the overrunning issues are stored (RAW paused, not untracked); the issue that
      // finds all SB_SIZE + SB_SPARE slots stored starts the untracked mode.
      for (int k = 0; k < sb_spare; k++) begin
        pins = tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 6, 0, -1);
        add(pins);
        expect_out(OUT_OVERRUN, 1, "overrun into a spare slot");
        expect_out(OUT_RAW_PAUSED, 64'(k > 0), "RAW pause starts after the first overrun");
        add(tb_util::idle());
        expect_out(OUT_RAW_PAUSED, 1, "raw_paused after an overrun");
        expect_out(OUT_UNTRACKED, 0, "a spare slot is not the untracked mode");
        expect_out(OUT_INFLIGHT, count_value(sb_size + k + 1),
                   "inflight after a spare-slot overrun");
      end
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 6, 0, -1));
      expect_out(OUT_OVERRUN, 1, "overrun that finds every slot full");
      add(tb_util::idle());
      expect_out(OUT_UNTRACKED, 1, "untracked_mode after exhaustion");
      expect_out(OUT_RAW_PAUSED, 1, "raw_paused in the untracked mode");
      expect_out(OUT_INFLIGHT, count_value(sb_size + sb_spare + 1), "inflight after exhaustion");
      // RAW is paused: x6 is the destination of untracked or spare entries, and the stores
      // have none, so a RAW here could only come from a broken pause. The issue still
      // overruns: every issue that leaves more than SB_SIZE in flight.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 7, 6, 6));
      expect_out(OUT_RAW, 0, "no RAW while paused");
      expect_out(OUT_OVERRUN, 1, "overrun again in the untracked mode");
      // Drain: stored entries first (spare slots included, tracked), then untracked ones.
      for (int k = 0; k < sb_size + sb_spare; k++) begin
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 1, "stored completion first");
        expect_out(OUT_COMP_RIGHT, 1, "stored right-path completion comp_right");
      end
      add(tb_util::complete_of(tb_util::idle(), 1'b0, 1'b1));
      expect_out(OUT_COMP_VALID, 1, "untracked completion comp_valid");
      expect_out(OUT_COMP_TRACKED, 0, "untracked completion comp_tracked");
      expect_out(OUT_COMP_RIGHT, 0, "untracked completion is not comp_right");
      expect_out(OUT_RP_REDIRECT, 1, "untracked completion redirect is followed");
      expect_out(OUT_COMP_UNMARKED, 0, "an untracked completion is not unmarked");
      expect_out(OUT_OLD_VALID, 0, "old_valid with only untracked in flight");
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_COMP_TRACKED, 0, "last untracked completion");
      add(tb_util::idle());
      expect_out(OUT_UNTRACKED, 0, "untracked mode ends at zero");
      expect_out(OUT_RAW_PAUSED, 0, "RAW pause ends at zero");
      expect_out(OUT_INFLIGHT, 0, "drained");
      // RAW paused also against stored producers: fill with real destinations, overrun, read.
      flush();
      for (int k = 0; k < sb_size; k++)
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 10 + k, -1, -1));
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 20, 10, -1));
      expect_out(OUT_OVERRUN, 1, "overrun issue reading a stored producer");
      expect_out(OUT_RAW, 1, "the overrun issue itself is still searched");
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 21, 10, 10));
      expect_out(OUT_RAW, 0, "RAW paused against a stored producer");
      expect_out(OUT_OVERRUN, 1, "second overrun");
      // With SB_SIZE + 1 or more in flight, an issue with a completion still leaves more than
      // SB_SIZE in flight: an overrun, and (with a slot freed first) stored.
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 22, 20, -1)));
      expect_out(OUT_OVERRUN, 1, "issue and completion above SB_SIZE");
      expect_out(OUT_RAW, 0, "still paused");
      // Drain to zero: the pause ends, and RAW is searched again.
      for (int k = 0; k < sb_size + 2; k++) add(tb_util::complete_of(tb_util::idle()));
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "drained after the pause");
      expect_out(OUT_RAW_PAUSED, 0, "pause over");
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 9, 1, 2));
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 4, 9, -1));
      expect_out(OUT_RAW, 1, "RAW searched again after the pause");
      // A spare-slot entry completes tracked with its own pc and destination, and a
      // right-path redirect marks spare-slot entries wrong-path like any other.
      flush();
      if (sb_spare > 0) begin
        for (int k = 0; k < sb_size; k++)
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 1, 2));
        pins = tb_util::issue_of(tb_util::idle(), `APRON_KIND_LOAD, 13, 1, -1);
        add(pins);
        expect_out(OUT_OVERRUN, 1, "overrun into the first spare slot");
        for (int k = 0; k < sb_size; k++) add(tb_util::complete_of(tb_util::idle()));
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 1, "spare-slot entry completes tracked");
        expect_out(OUT_COMP_PC, pins.pc, "spare-slot entry comp_pc");
        expect_out(OUT_COMP_DST, 13, "spare-slot entry comp_dst");
        expect_out(OUT_COMP_RIGHT, 1, "spare-slot entry comp_right");
        flush();
        for (int k = 0; k < sb_size; k++)
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 1, 2));
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 14, 1, -1));
        add(tb_util::complete_of(tb_util::idle(), 1'b0, 1'b1));
        expect_out(OUT_RP_REDIRECT, 1, "redirect with a spare-slot entry held");
        for (int k = 1; k < sb_size; k++) add(tb_util::complete_of(tb_util::idle(), 1'b1));
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 1, "marked spare-slot entry tracked");
        expect_out(OUT_COMP_WRONG, 1, "spare-slot entry marked wrong-path");
        expect_out(OUT_COMP_RIGHT, 0, "marked spare-slot entry not comp_right");
        flush();
      end
      // The gap and the fallback: fill every slot, two issues form a gap, an issue with a
      // completion takes the freed slot behind the gap, the next issue with the slots full
      // would start a second gap and starts the fallback, in which an issue finding a free slot
      // is not stored. Completions: the stored entries older than the gap, the gap (untracked,
      // nothing oldest), the entry behind it (tracked, its own pc), the fallback's (untracked).
      flush();
      for (int k = 0; k < sb_size + sb_spare; k++)
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1 + k % 7, -1, -1));
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 9, -1, -1));
      expect_out(OUT_OVERRUN, 1, "the issue that starts the gap overruns");
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 9, -1, -1));
      add(tb_util::idle());
      expect_out(OUT_UNTRACKED, 1, "a gap open");
      expect_out(OUT_RAW_PAUSED, 1, "RAW paused with a gap open");
      expect_out(OUT_INFLIGHT, count_value(sb_size + sb_spare + 2), "slots and gap in flight");
      pins = tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_LOAD, 11, -1, -1));
      add(pins);
      expect_out(OUT_COMP_TRACKED, 1, "the oldest stored entry completes before the gap");
      expect_out(OUT_OVERRUN, 1, "an issue with a completion above SB_SIZE overruns");
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 12, -1, -1));
      expect_out(OUT_OVERRUN, 1, "the issue that starts the fallback overruns");
      for (int k = 1; k < sb_size + sb_spare; k++) begin
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 1, "stored entries older than the gap complete first");
      end
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 13, -1, -1));
      for (int k = 0; k < 2; k++) begin
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 0, "the gap completes untracked");
        expect_out(OUT_OLD_VALID, 0, "nothing stored is oldest with the gap at the head");
      end
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_COMP_TRACKED, 1, "the entry behind the gap completes tracked");
      expect_out(OUT_COMP_PC, pins.pc, "the entry behind the gap keeps its pc");
      expect_out(OUT_COMP_DST, 11, "the entry behind the gap keeps its destination");
      for (int k = 0; k < 2; k++) begin
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 0, "the fallback's instructions complete untracked");
      end
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "drained after the fallback");
      expect_out(OUT_UNTRACKED, 0, "the fallback ends at zero");
      expect_out(OUT_RAW_PAUSED, 0, "the RAW pause ends at zero");
      // x0: a source x0 never matches, even beside an x0-destination entry.
      flush();
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 0, 1, -1));
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, 0, 0));
      expect_out(OUT_RAW, 0, "x0 source, x0 destination outstanding");
      flush();
      // Bad decoder input: an entry claiming x0 as a destination still never matches x0.
      pins = tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 0, 1, -1);
      pins.rd = `APRON_REG_X0;
      pins.rd_used = 1'b1;
      add(pins);
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, 0, 0));
      expect_out(OUT_RAW, 0, "x0 source, entry with rd_used and rd 0");
      flush();
      // A plain RAW and the bypass table for a completing producer.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 9, 1, 2));
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 4, 9, -1));
      expect_out(OUT_RAW, 1, "RAW on an in-flight producer");
      flush();
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 9, 1, 2));
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 4, -1, 9)));
      expect_out(OUT_RAW, 64'(bypass == 0), "RAW, completing ALU producer");
      flush();
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_LOAD, 9, 1, -1));
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 4, 9, -1)));
      expect_out(OUT_RAW, 64'(bypass <= 1), "RAW, completing load producer");
      flush();
      // The issuing instruction never matches itself.
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 9, 9, 9)));
      expect_out(OUT_RAW, 0, "no RAW on itself");
      flush();
      // Wrong path by epoch: the first issue sets the epoch; a later one in another is wrong.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1));
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1, 4'd1));
      if (sb_size >= 2) begin
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 0, "right-path completion comp_wrong");
        expect_out(OUT_OLD_WRONG, 0, "right-path oldest old_wrong");
        add(tb_util::idle());
        expect_out(OUT_OLD_VALID, 1, "wrong-path oldest old_valid");
        expect_out(OUT_OLD_WRONG, 1, "wrong-path oldest old_wrong");
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 1, "epoch-mismatch completion comp_wrong");
      end
      flush();
      // A first issue in the adopted epoch is right-path, whatever the last session's epoch.
      add(tb_util::complete_of(
          tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1, 4'd3)));
      expect_out(OUT_COMP_WRONG, 0, "first issue in the adopted epoch is right-path");
      flush();
      // A first issue fetched before the last redirect (older than the adopted epoch) waits in
      // decode at arming: it is wrong-path, completes with kill, and the target path after it,
      // in the adopted epoch, is the right path.
      pins = tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 6, 0, -1);
      pins.adopted_lead = 4'd1;
      add(pins);
      expect_out(OUT_OLD_VALID, 1, "old-epoch first issue is the oldest");
      expect_out(OUT_OLD_WRONG, 1, "old-epoch first issue is wrong-path");
      add(tb_util::idle());
      expect_out(OUT_OLD_WRONG, 1, "old-epoch first issue stored wrong-path");
      pins = tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 7, 0, -1);
      add(tb_util::complete_of(pins, 1'b1));
      expect_out(OUT_COMP_TRACKED, 1, "old-epoch first issue completes tracked");
      expect_out(OUT_COMP_WRONG, 1, "old-epoch first issue completes wrong-path");
      expect_out(OUT_COMP_UNMARKED, 0, "old-epoch first issue is stored marked");
      expect_out(OUT_COMP_RIGHT, 0, "old-epoch first issue is not comp_right");
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_COMP_WRONG, 0, "target path in the adopted epoch comp_wrong");
      expect_out(OUT_COMP_RIGHT, 1, "target path in the adopted epoch comp_right");
      flush();
      // Two-stage: an old-epoch first issue that completes with a redirect at once is
      // wrong-path and its redirect is not followed; the next issue in the adopted epoch is
      // right-path.
      pins = tb_util::complete_of(
          tb_util::issue_of(tb_util::idle(), `APRON_KIND_JAL, 1, -1, -1, 4'd2), 1'b0, 1'b1);
      pins.adopted_lead = 4'd1;
      add(pins);
      expect_out(OUT_COMP_WRONG, 1, "two-stage old-epoch first issue comp_wrong");
      expect_out(OUT_RP_REDIRECT, 0, "two-stage old-epoch first issue redirect not followed");
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1)));
      expect_out(OUT_COMP_RIGHT, 1, "next issue in the adopted epoch comp_right");
      flush();
      // Load-use after a misprediction while a wrong-path entry holds a slot.
      if (sb_size >= 2) begin
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 1, 2));  // mispredicts
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 5, 1, -1
            ));  // wrong path, same epoch
        add(tb_util::complete_of(tb_util::idle(), 1'b0, 1'b1));  // the branch redirects
        expect_out(OUT_RP_REDIRECT, 1, "branch rp_redirect");
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_LOAD, 6, 2, -1
            ));  // the load at the target
        add(tb_util::complete_of(
            tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 7, 6, 5), 1'b1));
        // x6: the load is still in flight; x5: the killed wrong-path entry completes now.
        expect_out(OUT_RAW, 1, "load-use after misprediction RAW");
        expect_out(OUT_COMP_WRONG, 1, "killed wrong-path completion comp_wrong");
        expect_out(OUT_OVERRUN, 0, "load-use issue with a completion");
        flush();
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 1, 2));
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 5, 1, -1));
        add(tb_util::complete_of(tb_util::idle(), 1'b0, 1'b1));
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 8, 5, -1));
        expect_out(OUT_RAW, 1, "RAW on a wrong-path entry holding a slot");
        flush();
      end
      // Positional rule: a redirect marks every remaining entry and the same-cycle issue.
      if (sb_size >= 2) begin
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 1, 2));
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, -1, -1));
        add(tb_util::complete_of(
            tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 4, -1, -1), 1'b0, 1'b1));
        expect_out(OUT_RP_REDIRECT, 1, "positional rp_redirect");
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 1, "remaining entry marked wrong");
        add(tb_util::complete_of(tb_util::idle(), 1'b0, 1'b1));
        expect_out(OUT_COMP_WRONG, 1, "same-cycle issue marked wrong");
        expect_out(OUT_RP_REDIRECT, 0, "wrong-path redirect not followed");
        flush();
      end
      // A two-stage redirect: the issuing instruction is the redirecting one, not marked.
      add(tb_util::complete_of(
          tb_util::issue_of(tb_util::idle(), `APRON_KIND_JAL, 1, -1, -1), 1'b0, 1'b1));
      expect_out(OUT_RP_REDIRECT, 1, "two-stage redirect");
      expect_out(OUT_COMP_WRONG, 0, "two-stage redirecting instruction is right-path");
      // Killed redirect: not right-path.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_BRANCH, 0, 1, 2, 4'd0));
      add(tb_util::complete_of(tb_util::idle(), 1'b1, 1'b1));
      expect_out(OUT_RP_REDIRECT, 0, "killed redirect rp_redirect");
      // Inactive cycles hold the scoreboard empty and flag nothing.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, -1, -1));
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(1'b0), `APRON_KIND_OTHER, 4, 3, 3)));
      expect_out(OUT_COMP_VALID, 0, "inactive comp_valid");
      expect_out(OUT_RAW, 0, "inactive raw_flag");
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "held empty after an inactive cycle");
      add(tb_util::complete_of(tb_util::idle(1'b0)));
      expect_out(OUT_UNDERRUN, 0, "inactive underrun_flag");
      // The in-flight count saturates at 255 in the untracked mode; an issue with a completion
      // leaves it unchanged.
      flush();
      for (int k = 0; k < 300; k++)
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, 1, 1));
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 255, "in-flight count saturated");
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, 1, 1)));
      add(tb_util::complete_of(tb_util::idle()));
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 254, "saturated count after a completion");
      // Reset in operation with the untracked mode on.
      add(tb_util::idle(), 1'b1);
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "reset clears the count");
      expect_out(OUT_RAW_PAUSED, 0, "reset clears the RAW pause");
      expect_out(OUT_UNTRACKED, 0, "reset clears the untracked mode");
      // An inactive cycle (OFF, WAIT_EMPTY) with spare slots in use clears the pause too.
      for (int k = 0; k <= sb_size; k++)
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, -1, -1));
      add(tb_util::idle());
      expect_out(OUT_RAW_PAUSED, 1, "paused before an inactive cycle");
      flush();
      add(tb_util::idle());
      expect_out(OUT_RAW_PAUSED, 0, "an inactive cycle clears the RAW pause");
      expect_out(OUT_INFLIGHT, 0, "an inactive cycle clears the count");
      build_resync(sb_size, sb_spare);
    endfunction

    static function stim_t resync_of(stim_t base, logic [3:0] shift = 4'd0);
      stim_t pins = base;
      pins.path_resync = 1'b1;
      pins.force_shift = shift;
      return pins;
    endfunction

    // The undecided path's resync (path_resync): every stored entry becomes wrong-path in the
    // cycle, the oldest and the completing one included, and stays marked, spare slots too; the
    // issuing instruction is judged against the epoch in force (shift: that epoch minus the
    // register), a same-cycle insert that completes as well; comp_unmarked shows the stored bit.
    static function void build_resync(int sb_size, int sb_spare);
      stim_t pins;
      flush();
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1));
      add(resync_of(tb_util::idle()));
      expect_out(OUT_OLD_VALID, 1, "resync: a stored oldest");
      expect_out(OUT_OLD_WRONG, 1, "resync: the oldest is wrong-path in the resync cycle");
      add(tb_util::idle());
      expect_out(OUT_OLD_WRONG, 1, "resync: the oldest stays marked");
      add(tb_util::complete_of(tb_util::idle(), 1'b1));
      expect_out(OUT_COMP_TRACKED, 1, "resync: the marked entry completes tracked");
      expect_out(OUT_COMP_WRONG, 1, "resync: the marked entry completes wrong-path");
      expect_out(OUT_COMP_UNMARKED, 0, "resync: the marked entry is not unmarked");
      expect_out(OUT_COMP_RIGHT, 0, "resync: the marked entry is not comp_right");
      flush();
      // The completing entry in the resync cycle: wrong-path, yet unmarked by its stored bit.
      if (sb_size >= 2) begin
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1));
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, -1, -1));
        add(resync_of(tb_util::complete_of(tb_util::idle(), 1'b1), 4'd1));
        expect_out(OUT_COMP_WRONG, 1, "resync: the completing entry is wrong-path");
        expect_out(OUT_COMP_UNMARKED, 1, "resync: the completing entry was unmarked");
        expect_out(OUT_COMP_RIGHT, 0, "resync: the completing entry is not comp_right");
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 1, "resync: the younger entry marked");
        expect_out(OUT_COMP_UNMARKED, 0, "resync: the younger entry stored marked");
        flush();
      end
      // A monitor reset while the front end waits: 0x1020 issues first in the working epoch;
      // its kill comes as 0x105C issues in the epoch in force, one on, with the resync; the
      // target path is right-path.
      pins = tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 6, 0, -1);
      add(pins);
      expect_out(OUT_OLD_WRONG, 0, "reset while waiting: 0x1020 judged against its working epoch");
      add(resync_of(
          tb_util::complete_of(
              tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 7, 0, -1), 1'b1
          ),
          4'd1
          ));
      expect_out(OUT_COMP_PC, pins.pc, "reset while waiting: 0x1020 completes");
      expect_out(OUT_COMP_WRONG, 1, "reset while waiting: 0x1020 killed wrong-path");
      expect_out(OUT_COMP_UNMARKED, 1, "reset while waiting: 0x1020 was unmarked");
      expect_out(OUT_COMP_RIGHT, 0, "reset while waiting: 0x1020 not comp_right");
      expect_out(OUT_RAW, 0, "reset while waiting: no RAW from x0");
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 8, 0, -1)));
      expect_out(OUT_COMP_WRONG, 0, "reset while waiting: 0x105C right-path");
      expect_out(OUT_COMP_RIGHT, 1, "reset while waiting: 0x105C comp_right");
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_COMP_RIGHT, 1, "reset while waiting: the target path comp_right");
      flush();
      // A stored insert in the resync cycle is judged against the epoch in force.
      if (sb_size >= 2) begin
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1));
        add(resync_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1), 4'd1));
        expect_out(OUT_OLD_WRONG, 1, "resync beside an issue: the oldest wrong-path");
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 1, "resync beside an issue: the older entry marked");
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 0, "resync beside an issue in the epoch in force");
        expect_out(OUT_COMP_UNMARKED, 1, "resync beside an issue in the epoch in force: unmarked");
        expect_out(OUT_COMP_RIGHT, 1, "resync beside an issue in the epoch in force: comp_right");
        flush();
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1));
        add(resync_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1, 4'hF), 4'd1
            ));
        add(tb_util::complete_of(tb_util::idle()));
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_WRONG, 1, "resync beside an issue of the working epoch");
        expect_out(OUT_COMP_UNMARKED, 0, "resync beside an issue of the working epoch: marked");
        flush();
      end
      // A same-cycle insert that completes in the resync cycle: judged against mon_epoch alone.
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1)));
      add(resync_of(
          tb_util::complete_of(
              tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1)
          ),
          4'd1
          ));
      expect_out(OUT_COMP_TRACKED, 1, "resync, same-cycle insert: tracked");
      expect_out(OUT_COMP_WRONG, 0, "resync, same-cycle insert in the epoch in force");
      expect_out(OUT_COMP_UNMARKED, 1, "resync, same-cycle insert: unmarked");
      expect_out(OUT_COMP_RIGHT, 1, "resync, same-cycle insert in the epoch in force: comp_right");
      expect_out(OUT_OLD_WRONG, 0, "resync, same-cycle insert in the epoch in force: old_wrong");
      add(resync_of(
          tb_util::complete_of(
              tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 3, -1, -1, 4'hF), 1'b1
          ),
          4'd1
          ));
      expect_out(OUT_COMP_WRONG, 1, "resync, same-cycle insert of another epoch");
      expect_out(OUT_COMP_UNMARKED, 1, "resync, same-cycle insert of another epoch: unmarked");
      expect_out(OUT_OLD_WRONG, 1, "resync, same-cycle insert of another epoch: old_wrong");
      flush();
      // Every slot, the spare ones included, is marked by one resync.
      if (sb_spare > 0) begin
        for (int k = 0; k < sb_size + sb_spare; k++)
        add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1 + k % 7, -1, -1));
        add(resync_of(tb_util::idle()));
        for (int k = 0; k < sb_size + sb_spare; k++) begin
          add(tb_util::complete_of(tb_util::idle()));
          expect_out(OUT_COMP_TRACKED, 1, "resync of every slot: tracked");
          expect_out(OUT_COMP_WRONG, 1, "resync of every slot: wrong-path");
          expect_out(OUT_COMP_UNMARKED, 0, "resync of every slot: marked");
        end
        flush();
      end
      // A resync while not checking-active changes nothing: the scoreboard is held empty.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1));
      add(resync_of(tb_util::idle(1'b0)));
      add(tb_util::complete_of(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 2, -1, -1)));
      expect_out(OUT_COMP_WRONG, 0, "after an inactive resync: a first issue right-path");
      expect_out(OUT_COMP_UNMARKED, 1, "after an inactive resync: unmarked");
      flush();
    endfunction
  endclass

endpackage
