// Arming probe, bound into the top-level testbench: on a fault-free run every violation pulse is
// false, whatever the reference predicts, and fails the run. It counts the arming events by their
// first issue and its old-epoch issues in a row; for a first issue with no fetch captured since
// the monitor reset (the specification's undecided path), the first evidence on the pins after
// it and, for a resynchronised path, what decides it. On with +arm_probe.

module tb_arm_probe #(
    parameter int XLEN         = 32,
    parameter int EPOCH_W      = 1,
    parameter int REDIRECT_LAT = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tap_fetch_valid,
    input logic [EPOCH_W-1:0] tap_fetch_epoch,
    input logic               tap_decode_fire,
    input logic [   XLEN-1:0] tap_decode_pc,
    input logic [EPOCH_W-1:0] tap_decode_epoch,
    input logic               tap_exec_fire,
    input logic               tap_exec_kill,
    input logic               tap_exec_redirect,
    input logic [        7:0] violation_pulse,
    // the monitor's arming cycle, checking-active cycle and captured issue
    input logic               arm_start,
    input logic               check_active,
    input logic               cap_decode_fire
);

  localparam int RING = 1024;  // completions kept for a first issue captured after its own
  localparam int REPORT_LIMIT = 8;
  // a session armed this many cycles after a taken redirect arms while the front end refills
  localparam int REFILL_SPAN = REDIRECT_LAT + 4;

  // the first evidence after a first issue on an undecided path, in the order of the rows of
  // the specification's table (a right-path redirect's cycle has no row: the redirect decides)
  typedef enum int {
    EV_NONE,
    EV_FETCH_OWN,    // a fetch in the first issue's own cycle
    EV_FETCH_LATER,
    EV_YOUNGER,      // an issue whose epoch differs from the first issue's
    EV_KILL,
    EV_REDIRECT,     // a right-path redirect
    EV_SESSION_END,  // none before the session ended
    EV_COUNT
  } evidence_t;

  typedef struct {
    int unsigned id;
    longint cycle;
    longint mon_cycle;
    longint arm_cycle;
    bit [XLEN-1:0] pc;
    bit [EPOCH_W-1:0] epoch;
    bit fetch_seen;  // a fetch was captured since the reset, in a cycle before the issue's
    bit [EPOCH_W-1:0] fetch_epoch;
    bit in_arming_cycle;
    bit near_redirect;  // armed within REFILL_SPAN cycles of a taken redirect
    evidence_t evidence;  // the undecided path's first evidence (EV_NONE while there is none)
    longint evidence_cycle;
    bit [7:0] false_classes;
    bit resolved;
    bit old_epoch;  // the core drops it: it completes with kill
    // the issues from the first on that complete with kill, in a row (the old-epoch ones that
    // waited), counted until the first completion without kill
    int unsigned old_in_row;
    bit row_open;
    // after a resynchronisation (first evidence an issue or a kill): the epoch then in force,
    // an issue of another epoch behind it before the path was decided, and what decided it
    bit [EPOCH_W-1:0] resync_epoch;
    bit issue_behind_resync;
    evidence_t decided_by;  // EV_FETCH_LATER, EV_REDIRECT or EV_SESSION_END; EV_NONE while open
  } first_issue_t;

  typedef struct {
    longint cycle;
    longint mon_cycle;
    bit [7:0] classes;
    int session;
  } violation_t;

  bit enabled;
  // the monitor has come out of a reset (its outputs are undefined before the first one)
  bit live;
  bit prev_rst_n;
  longint cycle;  // clock cycles since the start of the run
  longint mon_cycle;  // cycles since the monitor's reset ended (cycle 0 the first)
  // the core's in-order stream on the pins: each issue numbered, completions in order
  int unsigned next_id;
  int unsigned in_flight[$];
  int unsigned ring_id[RING];
  bit ring_valid[RING];
  bit ring_kill[RING];
  // the pins of the previous cycle as the capture stage holds them now
  bit cap_issue_valid;
  int unsigned cap_issue_id;
  bit [XLEN-1:0] cap_issue_pc;
  bit [EPOCH_W-1:0] cap_issue_epoch;
  bit cap_fetch_valid;
  bit [EPOCH_W-1:0] cap_fetch_epoch;
  bit cap_exec_fire;
  bit cap_exec_kill;
  bit cap_exec_redirect;
  // the fetch side since the monitor's reset
  bit fetch_seen;
  bit [EPOCH_W-1:0] fetch_epoch;
  // sessions
  int session;
  bit awaiting_first;
  longint arm_cycle;
  bit arm_near_redirect;
  int unresolved[$];  // sessions whose first issue has not completed yet
  int prev_cycle_session;  // the session of the previous capture cycle, -1 for none
  bit armed_since_reset;
  longint last_redirect;
  // the session whose undecided path has had no evidence yet, -1 for none
  int watched;
  // the session whose undecided path is resynchronised and not yet decided, -1 for none
  int resynced;
  int row_watch[$];  // sessions whose first issue's run of killed issues is still open
  first_issue_t first[int];
  violation_t pending[$];
  // figures
  longint arms, arms_after_reset, arms_after_redirect, first_issues, first_in_arming_cycle;
  longint first_old, first_old_after_redirect, first_epoch_differs;
  longint undecided, undecided_old, evidence_count[EV_COUNT];
  longint false_pulses, false_sessions, false_undecided_sessions, false_reported;
  longint resync_by_issue, resync_by_kill, resync_issue_behind, resync_decided[EV_COUNT];
  longint several_old_undecided, three_old_undecided, several_old_decided;
  int min_arms, min_undecided;

  initial begin
    enabled = $test$plusargs("arm_probe");
    live = 0;
    prev_rst_n = 1;
    cycle = 0;
    mon_cycle = 0;
    next_id = 0;
    foreach (ring_valid[k]) ring_valid[k] = 0;
    cap_issue_valid = 0;
    cap_fetch_valid = 0;
    cap_exec_fire = 0;
    cap_exec_kill = 0;
    cap_exec_redirect = 0;
    fetch_seen = 0;
    session = 0;
    awaiting_first = 0;
    prev_cycle_session = -1;
    armed_since_reset = 0;
    last_redirect = -1000;
    arm_cycle = 0;
    arm_near_redirect = 0;
    watched = -1;
    resynced = -1;
    resync_by_issue = 0;
    resync_by_kill = 0;
    resync_issue_behind = 0;
    foreach (resync_decided[k]) resync_decided[k] = 0;
    several_old_undecided = 0;
    three_old_undecided = 0;
    several_old_decided = 0;
    arms = 0;
    arms_after_reset = 0;
    arms_after_redirect = 0;
    first_issues = 0;
    first_in_arming_cycle = 0;
    first_old = 0;
    first_old_after_redirect = 0;
    first_epoch_differs = 0;
    undecided = 0;
    undecided_old = 0;
    foreach (evidence_count[k]) evidence_count[k] = 0;
    false_pulses = 0;
    false_sessions = 0;
    false_undecided_sessions = 0;
    false_reported = 0;
  end

  function automatic string class_names(input bit [7:0] vec);
    string names[8] = '{
        "RAW",
        "STALE_REG",
        "STALE_MEM",
        "REDIRECT",
        "PCSEQ",
        "ORPHAN",
        "OVERRUN",
        "LOST_WB"
    };
    string text = "";
    for (int b = 0; b < 8; b++) if (vec[b]) text = {text, (text == "") ? "" : "+", names[b]};
    return (text == "") ? "none" : text;
  endfunction

  function automatic string evidence_name(input evidence_t e);
    case (e)
      EV_FETCH_OWN: return "a fetch in its own cycle";
      EV_FETCH_LATER: return "a later fetch";
      EV_YOUNGER: return "a younger issue of another epoch";
      EV_KILL: return "a kill";
      EV_REDIRECT: return "a right-path redirect";
      EV_SESSION_END: return "none before the session ended";
      default: return "none yet";
    endcase
  endfunction

  function automatic string undecided_text(input first_issue_t f);
    string text = "undecided path: no fetch captured since the reset; first evidence ";
    if (f.evidence == EV_NONE) return {text, "none yet"};
    text = {text, $sformatf("%s at cycle %0d", evidence_name(f.evidence), f.evidence_cycle)};
    if (f.evidence != EV_YOUNGER && f.evidence != EV_KILL) return text;
    text = {text, $sformatf(", resynchronised to epoch %0d", f.resync_epoch)};
    if (f.issue_behind_resync) text = {text, ", an issue of another epoch behind it"};
    if (f.decided_by == EV_NONE) return {text, ", not decided yet"};
    return {text, ", then ", evidence_name(f.decided_by)};
  endfunction

  // Every pulse of a fault-free run is false: counted, the first ones reported with their
  // session's first issue, and the run fails at its end.
  function automatic void judge(input violation_t v);
    bit known = v.session >= 0 && first.exists(v.session);
    false_pulses++;
    if (known) begin
      if (first[v.session].false_classes == 0) begin
        false_sessions++;
        if (!first[v.session].fetch_seen) false_undecided_sessions++;
      end
      first[v.session].false_classes |= v.classes;
    end
    false_reported++;
    if (false_reported > longint'(REPORT_LIMIT)) return;
    if (known) begin
      first_issue_t f = first[v.session];
      string path = f.old_epoch ? "old epoch, killed" : "right path";
      string side = f.fetch_seen ? $sformatf("fetch epoch %0d", f.fetch_epoch) : undecided_text(f);
      $display(
          "arm probe: FALSE violation %s raised in capture cycle %0d (monitor cycle %0d), session %0d armed at cycle %0d; first issue pc %h epoch %0d at cycle %0d (%s, %s)",
          class_names(v.classes), v.cycle, v.mon_cycle, v.session, f.arm_cycle, f.pc, f.epoch,
          f.cycle, path, side);
    end else begin
      $display(
          "arm probe: FALSE violation %s raised in capture cycle %0d (monitor cycle %0d), session %0d before its first issue",
          class_names(v.classes), v.cycle, v.mon_cycle, v.session);
    end
  endfunction

  // a session with false violations after a first issue on an undecided path
  function automatic void report_session(input int s);
    string path = first[s].old_epoch ? "old epoch" : "right path";
    $display("arm probe: session %0d (first issue at cycle %0d, %s, %s) raised %s", s,
             first[s].cycle, path, undecided_text(first[s]), class_names(first[s].false_classes));
  endfunction

  // The core completed a session's first issue: its path is known, and its pulses are judged.
  function automatic void resolve(input int s, input bit killed);
    violation_t keep[$];
    first[s].resolved  = 1;
    first[s].old_epoch = killed;
    if (killed) begin
      first_old++;
      if (first[s].near_redirect) first_old_after_redirect++;
      if (!first[s].fetch_seen) undecided_old++;
    end
    foreach (pending[k]) begin
      if (pending[k].session == s) judge(pending[k]);
      else keep.push_back(pending[k]);
    end
    pending = keep;
  endfunction

  // The first evidence of the watched path. An issue of another epoch or a kill resynchronises
  // it: from the next cycle on only a fetch or a right-path redirect decides it.
  function automatic void settle(input evidence_t e);
    first[watched].evidence = e;
    first[watched].evidence_cycle = cycle;
    evidence_count[e]++;
    if (e == EV_YOUNGER || e == EV_KILL) begin
      first[watched].resync_epoch = (e == EV_YOUNGER) ? cap_issue_epoch : first[watched].epoch + 1'b1;
      if (e == EV_YOUNGER) resync_by_issue++;
      else resync_by_kill++;
      resynced = watched;
    end
    watched = -1;
  endfunction

  function automatic void decide_resynced(input evidence_t e);
    first[resynced].decided_by = e;
    resync_decided[e]++;
    resynced = -1;
  endfunction

  // One capture cycle of a resynchronised path after the cycle of its resynchronisation: a
  // right-path redirect or a fetch decides it; an issue of another epoch than the one in force
  // is judged against it (an old-epoch instruction still waiting behind, on a correct core).
  function automatic void watch_resynced();
    if (cap_exec_fire && cap_exec_redirect && !cap_exec_kill) decide_resynced(EV_REDIRECT);
    else if (cap_fetch_valid) decide_resynced(EV_FETCH_LATER);
    else if (cap_issue_valid && cap_issue_epoch != first[resynced].resync_epoch &&
             !first[resynced].issue_behind_resync) begin
      first[resynced].issue_behind_resync = 1;
      resync_issue_behind++;
    end
  endfunction

  // The killed issues in a row from a session's first issue, from the completions on the pins;
  // returns 1 once the row has ended (a completion without kill).
  function automatic bit advance_row(input int s);
    forever begin
      automatic int unsigned id = first[s].id + first[s].old_in_row;
      automatic int slot = int'(id % RING);
      if (!ring_valid[slot] || ring_id[slot] != id) return 0;
      if (!ring_kill[slot]) begin
        close_row(s);
        return 1;
      end
      first[s].old_in_row++;
    end
  endfunction

  function automatic void close_row(input int s);
    if (!first[s].row_open) return;
    first[s].row_open = 0;
    if (first[s].old_in_row < 2) return;
    if (first[s].fetch_seen) several_old_decided++;
    else begin
      several_old_undecided++;
      if (first[s].old_in_row >= 3) three_old_undecided++;
    end
  endfunction

  // One capture cycle of an undecided path with no evidence yet, the first issue's own included:
  // the first evidence of the cycle in the order of the specification's table.
  function automatic void watch_cycle(input bit first_issue_cycle);
    if (cap_exec_fire && cap_exec_redirect && !cap_exec_kill) settle(EV_REDIRECT);
    else if (cap_fetch_valid) settle(first_issue_cycle ? EV_FETCH_OWN : EV_FETCH_LATER);
    else if (cap_issue_valid && !first_issue_cycle && cap_issue_epoch != first[watched].epoch)
      settle(EV_YOUNGER);
    // before any evidence no entry is marked wrong-path, so every kill is of an unmarked one
    else if (cap_exec_fire && cap_exec_kill) settle(EV_KILL);
  endfunction

  always @(posedge clk) begin
    if (enabled) begin
      automatic int this_session = -1;
      // violation_pulse now holds the classes of the previous capture cycle
      if (rst_n && !prev_rst_n) live = 1;
      prev_rst_n = rst_n;
      if (live && violation_pulse != 0) begin
        automatic violation_t v;
        v.cycle = cycle - 1;
        v.mon_cycle = mon_cycle - 1;
        v.classes = violation_pulse;
        v.session = prev_cycle_session;
        if (v.session >= 0 && first.exists(v.session) && !first[v.session].resolved)
          pending.push_back(v);
        else judge(v);
      end
      // the capture cycle: arming, the first issue, the fetch side
      if (!rst_n || !live) begin
        fetch_seen = 0;
        awaiting_first = 0;
        armed_since_reset = 0;
        if (watched >= 0) settle(EV_SESSION_END);
        if (resynced >= 0) decide_resynced(EV_SESSION_END);
      end else begin
        if (cap_decode_fire !== cap_issue_valid)
          $fatal(
              1,
              "arm probe: cycle %0d: the captured issue is not the pins of the cycle before",
              cycle
          );
        if (arm_start === 1'b1) begin
          session++;
          arms++;
          if (!armed_since_reset) arms_after_reset++;
          arm_near_redirect = cycle - last_redirect <= longint'(REFILL_SPAN);
          if (arm_near_redirect) arms_after_redirect++;
          armed_since_reset = 1;
          awaiting_first = 1;
          arm_cycle = cycle;
        end
        if (check_active === 1'b1) begin
          this_session = session;
        end else begin
          awaiting_first = 0;
          if (watched >= 0) settle(EV_SESSION_END);
          if (resynced >= 0) decide_resynced(EV_SESSION_END);
        end
        if (resynced >= 0) watch_resynced();
        if (watched >= 0) watch_cycle(0);
        if (awaiting_first && cap_issue_valid) begin
          automatic first_issue_t f;
          automatic int slot = int'(cap_issue_id % RING);
          f.id = cap_issue_id;
          f.cycle = cycle;
          f.mon_cycle = mon_cycle;
          f.arm_cycle = arm_cycle;
          f.pc = cap_issue_pc;
          f.epoch = cap_issue_epoch;
          f.fetch_seen = fetch_seen;
          f.fetch_epoch = fetch_epoch;
          f.in_arming_cycle = arm_start;
          f.near_redirect = arm_near_redirect;
          f.evidence = EV_NONE;
          f.evidence_cycle = -1;
          f.false_classes = 0;
          f.resolved = 0;
          f.old_epoch = 0;
          f.old_in_row = 0;
          f.row_open = 1;
          f.resync_epoch = 0;
          f.issue_behind_resync = 0;
          f.decided_by = EV_NONE;
          first[session] = f;
          row_watch.push_back(session);
          awaiting_first = 0;
          first_issues++;
          if (arm_start) first_in_arming_cycle++;
          if (fetch_seen && fetch_epoch != cap_issue_epoch) first_epoch_differs++;
          if (!fetch_seen) begin
            undecided++;
            watched = session;
            watch_cycle(1);
          end
          if (ring_valid[slot] && ring_id[slot] == cap_issue_id) resolve(session, ring_kill[slot]);
          else unresolved.push_back(session);
        end
        if (cap_fetch_valid) begin
          fetch_seen  = 1;
          fetch_epoch = cap_fetch_epoch;
        end
      end
      prev_cycle_session = this_session;
      // the pins of this cycle: the core's stream (it runs through monitor resets), and what
      // the capture stage takes at this edge
      if (tap_decode_fire) begin
        in_flight.push_back(next_id);
        cap_issue_id = next_id;
        next_id++;
      end
      if (tap_exec_fire && in_flight.size() > 0) begin
        automatic int unsigned done = in_flight.pop_front();
        automatic int slot = int'(done % RING);
        ring_id[slot] = done;
        ring_valid[slot] = 1;
        ring_kill[slot] = tap_exec_kill;
        for (int k = unresolved.size() - 1; k >= 0; k--) begin
          automatic int s = unresolved[k];
          if (first[s].id == done) begin
            resolve(s, tap_exec_kill);
            unresolved.delete(k);
          end
        end
        if (tap_exec_redirect && !tap_exec_kill) last_redirect = cycle;
      end
      for (int k = row_watch.size() - 1; k >= 0; k--) begin
        if (advance_row(row_watch[k])) row_watch.delete(k);
      end
      cap_issue_valid = rst_n && tap_decode_fire;
      cap_issue_pc = tap_decode_pc;
      cap_issue_epoch = tap_decode_epoch;
      cap_fetch_valid = rst_n && tap_fetch_valid;
      cap_fetch_epoch = tap_fetch_epoch;
      cap_exec_fire = rst_n && tap_exec_fire;
      cap_exec_kill = tap_exec_kill;
      cap_exec_redirect = tap_exec_redirect;
      mon_cycle = rst_n ? mon_cycle + 1 : 0;
      cycle++;
    end
  end

  final
    if (enabled) begin
      foreach (pending[k]) judge(pending[k]);
      if (watched >= 0) settle(EV_SESSION_END);
      if (resynced >= 0) decide_resynced(EV_SESSION_END);
      foreach (row_watch[k]) close_row(row_watch[k]);
      foreach (first[s]) if (first[s].false_classes != 0 && !first[s].fetch_seen) report_session(s);
      $display(
          "arm probe: arming events %0d (%0d first after a monitor reset, %0d within %0d cycles of a taken redirect); first issues %0d (%0d in the arming cycle, %0d of another epoch than the captured fetch side)",
          arms, arms_after_reset, arms_after_redirect, REFILL_SPAN, first_issues,
          first_in_arming_cycle, first_epoch_differs);
      $display(
          "arm probe: old-epoch first issues %0d (%0d armed after a redirect); false violations %0d in %0d sessions (%0d with an undecided path)",
          first_old, first_old_after_redirect, false_pulses, false_sessions,
          false_undecided_sessions);
      $display(
          "arm probe: undecided paths %0d (%0d of an old epoch); first evidence: a fetch in the first issue's cycle %0d, a later fetch %0d, a younger issue of another epoch %0d, a kill %0d, a right-path redirect %0d, none before the session's end %0d",
          undecided, undecided_old, evidence_count[EV_FETCH_OWN], evidence_count[EV_FETCH_LATER],
          evidence_count[EV_YOUNGER], evidence_count[EV_KILL], evidence_count[EV_REDIRECT],
          evidence_count[EV_SESSION_END]);
      // a line of its own, so that the lines above keep their figures
      $display(
          "arm probe: resynchronised undecided paths: by an issue %0d, by a kill %0d (%0d with an issue of another epoch than the one in force behind it before the decision), then decided by a later fetch %0d, a right-path redirect %0d, none before the session's end %0d; two or more old-epoch first issues in a row: undecided paths %0d (%0d with three or more), decided paths %0d",
          resync_by_issue, resync_by_kill, resync_issue_behind, resync_decided[EV_FETCH_LATER],
          resync_decided[EV_REDIRECT], resync_decided[EV_SESSION_END], several_old_undecided,
          three_old_undecided, several_old_decided);
      if (false_pulses > 0)
        $fatal(1, "arm probe: a fault-free run raised %0d violation pulses", false_pulses);
      // +arm_probe_min=N: a run that armed fewer times probed too little
      if ($value$plusargs("arm_probe_min=%d", min_arms) && arms < longint'(min_arms))
        $fatal(1, "arm probe: %0d arming events, fewer than the %0d asked for", arms, min_arms);
      // +arm_probe_undecided_min=N: as many first issues with no fetch captured since the reset
      if (!$value$plusargs("arm_probe_undecided_min=%d", min_undecided)) min_undecided = 0;
      if (undecided < longint'(min_undecided))
        $fatal(
            1,
            "arm probe: %0d undecided paths, fewer than the %0d asked for",
            undecided,
            min_undecided
        );
    end

endmodule

bind tb_top tb_arm_probe #(
    .XLEN        (XLEN),
    .EPOCH_W     (EPOCH_W),
    .REDIRECT_LAT(REDIRECT_LAT)
) arm_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_fetch_valid  (tap_fetch_valid),
    .tap_fetch_epoch  (tap_fetch_epoch),
    .tap_decode_fire  (tap_decode_fire),
    .tap_decode_pc    (tap_decode_pc),
    .tap_decode_epoch (tap_decode_epoch),
    .tap_exec_fire    (tap_exec_fire),
    .tap_exec_kill    (tap_exec_kill),
    .tap_exec_redirect(tap_exec_redirect),
    .violation_pulse  (violation_pulse),
    .arm_start        (dut.arm_start),
    .check_active     (dut.check_active),
    .cap_decode_fire  (dut.cap_decode_fire)
);
