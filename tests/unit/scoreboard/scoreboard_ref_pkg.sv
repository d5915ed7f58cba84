// Cycle-accurate reference of the shadow scoreboard, written from the block specification:
// insert, oldest-first remove, search with the bypass table, wrong-path bits, the untracked mode,
// and the static target (pc + dec_offset and "offset is 4") stored with each entry at issue.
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
    logic        mon_epoch_valid;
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
  } entry_t;

  // Every output of the scoreboard for one cycle.
  typedef struct {
    logic   comp_valid;
    logic   comp_tracked;
    entry_t comp;
    logic   old_valid;
    entry_t old;
    logic   rp_redirect;
    logic   raw_flag;
    logic   overrun_flag;
    logic   underrun_flag;
    logic   untracked_mode;
    int     inflight_count;
    // Events for the coverage summary, not outputs.
    logic   comp_is_insert;
    logic   marked_positional;
  } result_t;

  class scoreboard_model;
    int     sb_size;
    int     bypass;
    int     epoch_w;
    entry_t stored    [$];  // oldest first
    int     inflight;
    logic   untracked;

    function new(int sb_size_value, int bypass_value, int epoch_w_value);
      sb_size = sb_size_value;
      bypass  = bypass_value;
      epoch_w = epoch_w_value;
      clear();
    endfunction

    function void clear();
      stored.delete();
      inflight  = 0;
      untracked = 1'b0;
    endfunction

    function logic [3:0] epoch_mask(logic [3:0] value);
      return value & 4'((1 << epoch_w) - 1);
    endfunction

    // Outputs for the cycle and the state at its end.
    function result_t step(stim_t pins);
      result_t result;
      entry_t  new_entry;
      logic overrun, insert, underrun, comp_is_insert;
      int stored_count;
      result = '{default: '0};
      result.untracked_mode = untracked;
      result.inflight_count = inflight;
      if (!pins.active) begin
        // Held empty in every inactive cycle: nothing is inserted, removed or flagged.
        clear();
        return result;
      end
      stored_count = stored.size();
      // The issue: stored, or counted only (untracked mode, or an overrun that starts it).
      overrun = pins.issue && !untracked && (inflight >= sb_size) && !pins.fire;
      insert = pins.issue && !untracked && !overrun;
      new_entry.pc = pins.pc;
      new_entry.instr = pins.instr;
      new_entry.kind = pins.kind;
      new_entry.dst = pins.rd;
      new_entry.dst_valid = pins.rd_used;
      new_entry.static_target = pins.pc + {{43{pins.offset[20]}}, pins.offset};
      new_entry.offset_is_4 = (pins.offset == 21'd4);
      // Wrong by epoch, unless the monitor epoch is not yet set (the first issue is right-path).
      new_entry.wrong = pins.mon_epoch_valid &&
          (epoch_mask(pins.decode_epoch) != epoch_mask(pins.mon_epoch));
      // RAW: every stored entry in flight at the start of the cycle, wrong-path ones included.
      if (pins.issue && !untracked) begin
        for (int i = 0; i < stored_count; i++) begin
          logic hits, completing, blocks;
          hits = stored[i].dst_valid &&
              ((pins.rs1_used && pins.rs1 != `APRON_REG_X0 && pins.rs1 == stored[i].dst) ||
               (pins.rs2_used && pins.rs2 != `APRON_REG_X0 && pins.rs2 == stored[i].dst));
          completing = pins.fire && (i == 0);
          case (bypass)
            0: blocks = 1'b1;
            1: blocks = !completing || (stored[i].kind == `APRON_KIND_LOAD);
            default: blocks = !completing;
          endcase
          if (hits && blocks) result.raw_flag = 1'b1;
        end
      end
      // The completion applies to the oldest in flight, counting a same-cycle insert.
      underrun = pins.fire && (inflight == 0) && !pins.issue;
      comp_is_insert = 1'b0;
      if (pins.fire && !underrun) begin
        result.comp_valid = 1'b1;
        if (stored_count > 0) begin
          result.comp_tracked = 1'b1;
          result.comp = stored[0];
        end else if (insert && inflight == 0) begin
          result.comp_tracked = 1'b1;
          result.comp = new_entry;
          comp_is_insert = 1'b1;
        end else begin
          result.comp_tracked = 1'b0;
          result.comp = '{default: '0};
        end
      end
      result.comp_is_insert = comp_is_insert;
      result.underrun_flag = underrun;
      result.overrun_flag = overrun;
      result.rp_redirect = result.comp_valid && pins.redirect && !pins.kill &&
          (!result.comp_tracked || !result.comp.wrong);
      // The oldest in flight: a stored entry, or the same-cycle insert with nothing else.
      if (stored_count > 0) begin
        result.old_valid = 1'b1;
        result.old = stored[0];
      end else if (insert && inflight == 0) begin
        result.old_valid = 1'b1;
        result.old = new_entry;
      end
      // State at the end of the cycle.
      if (result.comp_valid && stored_count > 0) void'(stored.pop_front());
      if (insert && !comp_is_insert) begin
        // The positional rule: an issue beside a right-path redirect is behind it.
        if (result.rp_redirect) begin
          new_entry.wrong = 1'b1;
          result.marked_positional = 1'b1;
        end
        stored.push_back(new_entry);
      end
      if (result.rp_redirect) begin
        foreach (stored[i]) begin
          if (!stored[i].wrong) result.marked_positional = 1'b1;
          stored[i].wrong = 1'b1;
        end
      end
      inflight = inflight + int'(pins.issue) - int'(result.comp_valid);
      if (inflight > InflightMax) inflight = InflightMax;
      untracked = (untracked || overrun) && (inflight != 0);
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
            "cycle %0d: %s expected %0h got %0h (active %0b issue %0b fire %0b kill %0b redirect %0b, in flight %0d, stored %0d, untracked %0b)",
            cycle,
            signal_name,
            expected_value,
            got_value,
            pins.active,
            pins.issue,
            pins.fire,
            pins.kill,
            pins.redirect,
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
    OUT_OLD_VALID,
    OUT_OLD_WRONG,
    OUT_RP_REDIRECT,
    OUT_RAW,
    OUT_OVERRUN,
    OUT_UNDERRUN,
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

    // One inactive cycle empties the scoreboard and clears the epoch.
    static function void flush();
      add(tb_util::idle(1'b0));
    endfunction

    static function void build(int sb_size, int bypass);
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
      expect_out(OUT_COMP_PC, pins.pc, "two-stage comp_pc");
      expect_out(OUT_COMP_DST, 5, "two-stage comp_dst");
      expect_out(OUT_OLD_VALID, 1, "two-stage old_valid");
      expect_out(OUT_RAW, 0, "two-stage raw_flag");
      add(tb_util::idle());
      expect_out(OUT_INFLIGHT, 0, "two-stage leaves nothing in flight");
      // Underrun: a fire with nothing in flight and no issue.
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_UNDERRUN, 1, "underrun_flag");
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
      // Issue into the full scoreboard: overrun, then untracked until drained.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 6, 0, -1));
      expect_out(OUT_OVERRUN, 1, "overrun_flag");
      add(tb_util::idle());
      expect_out(OUT_UNTRACKED, 1, "untracked_mode after overrun");
      expect_out(OUT_INFLIGHT, 64'(sb_size + 1), "inflight after overrun");
      // RAW is paused: x6 is the overrun issue's destination (untracked, never stored); the
      // stored stores have no destination, so a RAW here could only come from a broken pause.
      add(tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 7, 6, 6));
      expect_out(OUT_RAW, 0, "no RAW while untracked");
      expect_out(OUT_OVERRUN, 0, "no second overrun");
      // Drain: stored entries first, then untracked completions.
      for (int k = 0; k < sb_size; k++) begin
        add(tb_util::complete_of(tb_util::idle()));
        expect_out(OUT_COMP_TRACKED, 1, "stored completion first");
      end
      add(tb_util::complete_of(tb_util::idle(), 1'b0, 1'b1));
      expect_out(OUT_COMP_VALID, 1, "untracked completion comp_valid");
      expect_out(OUT_COMP_TRACKED, 0, "untracked completion comp_tracked");
      expect_out(OUT_RP_REDIRECT, 1, "untracked completion redirect is followed");
      expect_out(OUT_OLD_VALID, 0, "old_valid with only untracked in flight");
      add(tb_util::complete_of(tb_util::idle()));
      expect_out(OUT_COMP_TRACKED, 0, "last untracked completion");
      add(tb_util::idle());
      expect_out(OUT_UNTRACKED, 0, "untracked mode ends at zero");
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
      // The first issue is right-path whatever its epoch; it also sets the epoch.
      add(tb_util::complete_of(
          tb_util::issue_of(tb_util::idle(), `APRON_KIND_OTHER, 1, -1, -1, 4'd3)));
      expect_out(OUT_COMP_WRONG, 0, "first issue is right-path");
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
      expect_out(OUT_UNTRACKED, 0, "reset clears the untracked mode");
    endfunction
  endclass

endpackage
