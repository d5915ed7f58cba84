// Unit test of apron_watch_queue against a reference of doc/watch.rst, "The retire-PC queue"
// and "Sync cycles": the first sync, every sync cycle with entries held, in the paused mode
// and after an underrun or a hidden completion, same-cycle issue and completion, overflow and
// drain, kill, underrun, reset in operation; directed, then random on a fixed seed.
module tb_watch_queue;
  parameter int XLEN = 32;
  parameter int INFLIGHT_MAX = 4;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            cap_decode_fire = 1'b0;
  logic [XLEN-1:0] cap_decode_pc = '0;
  logic            cap_exec_fire = 1'b0;
  logic            cap_exec_kill = 1'b0;
  logic            cap_pipe_empty = 1'b0;
  wire             head_valid;
  wire  [XLEN-1:0] head_pc;
  wire             retire_valid;
  wire             synced;
  wire             paused;
  wire  [     7:0] inflight_count;
  wire             overflow_event;
  wire             underrun_event;

  always #5 clk = ~clk;

  apron_watch_queue #(
      .XLEN        (XLEN),
      .INFLIGHT_MAX(INFLIGHT_MAX)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cap_decode_fire(cap_decode_fire),
      .cap_decode_pc  (cap_decode_pc),
      .cap_exec_fire  (cap_exec_fire),
      .cap_exec_kill  (cap_exec_kill),
      .cap_pipe_empty (cap_pipe_empty),
      .head_valid     (head_valid),
      .head_pc        (head_pc),
      .retire_valid   (retire_valid),
      .synced         (synced),
      .paused         (paused),
      .inflight_count (inflight_count),
      .overflow_event (overflow_event),
      .underrun_event (underrun_event)
  );

  // ------------------------------------------------------------------ reference state
  bit ref_synced, ref_paused;
  int ref_inflight;
  logic [XLEN-1:0] ref_stored[$];
  // this cycle's expected outputs
  bit e_head_valid, e_retire, e_overflow, e_underrun;
  logic [XLEN-1:0] e_head_pc;

  int errors = 0, cycles = 0;
  int n_retire = 0, n_overflow = 0, n_underrun = 0, n_kill = 0, n_unknown = 0, n_same_cycle = 0;
  int n_paused_cycles = 0, n_drain = 0, n_resets = 0, n_full = 0;
  // the saturated count: issue and completion together at 255, a drain from 255 to zero
  int n_same_at_max = 0, n_drain_from_max = 0;
  // sync cycles with entries held, per row of the sync-cycle table (issue, completion), and
  // sync cycles that end the paused mode
  int n_sync_row[4] = '{0, 0, 0, 0};
  int n_sync_unpause = 0;
  bit ref_reached_max = 1'b0;

  function automatic void ref_reset();
    ref_synced = 1'b0;
    ref_paused = 1'b0;
    ref_inflight = 0;
    ref_reached_max = 1'b0;
    ref_stored.delete();
  endfunction

  // Evaluates the cycle with the present inputs; commit moves the state to the next cycle.
  function automatic void ref_eval(bit commit);
    bit follow;
    int n;
    bit p;
    logic [XLEN-1:0] st[$];
    follow = ref_synced || cap_pipe_empty;
    n = ref_inflight;
    p = ref_paused;
    st = ref_stored;
    // a sync cycle starts from the empty state, whatever the queue held
    if (cap_pipe_empty) begin
      n = 0;
      p = 1'b0;
      st.delete();
    end
    e_head_valid = 1'b0;
    e_head_pc = '0;
    e_retire = 1'b0;
    e_overflow = 1'b0;
    e_underrun = 1'b0;
    if (!follow) return;
    if (cap_decode_fire) begin
      if (!p && n == INFLIGHT_MAX && !cap_exec_fire) begin
        e_overflow = 1'b1;
        p = 1'b1;
      end else if (!p) st.push_back(cap_decode_pc);
    end
    if (st.size() > 0) begin
      e_head_valid = 1'b1;
      e_head_pc = st[0];
    end
    if (cap_exec_fire) begin
      if (n == 0 && !cap_decode_fire) e_underrun = 1'b1;
      else begin
        if (st.size() > 0) void'(st.pop_front());
        e_retire = e_head_valid && !cap_exec_kill;
      end
    end
    // an issue and a completion together leave the count as it is, also at 255
    if (cap_decode_fire && !cap_exec_fire) n = n < 255 ? n + 1 : 255;
    else if (cap_exec_fire && !cap_decode_fire && n > 0) n--;
    if (n == 0) p = 1'b0;
    if (commit) begin
      if (ref_paused && cap_pipe_empty) n_sync_unpause++;
      else if (ref_paused && !p) n_drain++;
      if (n == 255) ref_reached_max = 1'b1;
      if (ref_paused && !p && ref_reached_max) n_drain_from_max++;
      if (!p) ref_reached_max = 1'b0;
      ref_synced   = 1'b1;
      ref_inflight = n;
      ref_paused   = p;
      ref_stored   = st;
    end
  endfunction

  // ------------------------------------------------------------------ one cycle
  int unsigned rng_state = 32'h5EED_0001;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  logic [XLEN-1:0] next_pc = XLEN'(32'h1000);

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  // Drives one cycle (inputs at the falling edge), checks its outputs and steps the reference.
  task automatic cycle(input bit issue, input bit complete, input bit kill, input bit empty,
                       input bit reset = 1'b0);
    @(negedge clk);
    // registered outputs of this cycle
    if (rst_n) begin
      if (synced !== ref_synced) fail($sformatf("synced %b, expected %b", synced, ref_synced));
      if (paused !== ref_paused) fail($sformatf("paused %b, expected %b", paused, ref_paused));
      if (inflight_count !== 8'(ref_inflight))
        fail($sformatf("inflight_count %0d, expected %0d", inflight_count, ref_inflight));
    end
    rst_n = !reset;
    cap_decode_fire = issue;
    cap_decode_pc = issue ? next_pc : XLEN'({rnd(), rnd()});
    if (issue) next_pc = next_pc + XLEN'(4 * (1 + rnd() % 3));
    cap_exec_fire  = complete;
    cap_exec_kill  = complete ? kill : 1'(rnd());
    cap_pipe_empty = empty;
    #1;
    if (!reset) begin
      int start_inflight;
      ref_eval(1'b0);
      if (head_valid !== e_head_valid)
        fail($sformatf("head_valid %b, expected %b", head_valid, e_head_valid));
      if (e_head_valid && head_pc !== e_head_pc)
        fail($sformatf("head_pc %h, expected %h", head_pc, e_head_pc));
      if (retire_valid !== e_retire)
        fail($sformatf("retire_valid %b, expected %b", retire_valid, e_retire));
      if (overflow_event !== e_overflow)
        fail($sformatf("overflow_event %b, expected %b", overflow_event, e_overflow));
      if (underrun_event !== e_underrun)
        fail($sformatf("underrun_event %b, expected %b", underrun_event, e_underrun));
      if (e_retire) n_retire++;
      if (e_overflow) n_overflow++;
      if (e_underrun) n_underrun++;
      // the in-flight count this cycle starts from (empty in a sync cycle)
      start_inflight = empty ? 0 : ref_inflight;
      if (complete && kill && start_inflight + int'(issue) > 0) n_kill++;
      if (complete && !e_head_valid && (ref_synced || empty) && start_inflight + int'(issue) > 0)
        n_unknown++;
      if (issue && complete && start_inflight == 0 && (ref_synced || empty)) n_same_cycle++;
      if (empty && ref_synced && ref_inflight > 0) n_sync_row[{issue, complete}]++;
      if (ref_paused) n_paused_cycles++;
      if (ref_inflight == INFLIGHT_MAX && !ref_paused) n_full++;
      if (issue && complete && ref_inflight == 255 && ref_synced) n_same_at_max++;
      ref_eval(1'b1);
    end else begin
      ref_reset();
      n_resets++;
    end
    cycles++;
  endtask

  task automatic idle(input int count);
    repeat (count) cycle(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  // A burst of issues without completions, then completions (kill pattern from a mask).
  task automatic fill_and_drain(input int issues, input int unsigned kill_mask);
    for (int k = 0; k < issues; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    for (int k = 0; k < issues; k++) cycle(1'b0, 1'b1, 1'((kill_mask >> (k % 32)) & 1), 1'b0);
  endtask

  // ------------------------------------------------------------------ the test
  initial begin
    ref_reset();
    // reset from a random initial state
    repeat (3) cycle(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);

    // ---- not synced: issues and completions are ignored until a pipe_empty cycle
    cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b1, 1'b0, 1'b0);
    // the sync cycle's issue and completion are followed (a two-stage core)
    cycle(1'b1, 1'b1, 1'b0, 1'b1);
    repeat (5) cycle(1'b1, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b1, 1'b1, 1'b0);  // same-cycle issue, killed
    // ---- in order: a few in flight, completions in issue order
    fill_and_drain(INFLIGHT_MAX, 32'h0000_0000);
    fill_and_drain(INFLIGHT_MAX, 32'h0000_0005);
    // issue and completion in one cycle with INFLIGHT_MAX in flight: no overflow
    for (int k = 0; k < INFLIGHT_MAX; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    repeat (4) cycle(1'b1, 1'b1, 1'b0, 1'b0);
    for (int k = 0; k < INFLIGHT_MAX; k++) cycle(1'b0, 1'b1, 1'b0, 1'b0);
    // ---- overflow: the issue beyond INFLIGHT_MAX, later issues, then the drain (stored
    // entries first, then unknown completions), paused ends at zero in flight
    for (int k = 0; k < INFLIGHT_MAX + 3; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b1, 1'b1, 1'b0, 1'b0);
    for (int k = 0; k < 2; k++) cycle(1'b0, 1'b1, 1'b0, 1'b0);
    // back to INFLIGHT_MAX while paused, then an issue: no second overflow
    while (ref_inflight > INFLIGHT_MAX) cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b0, 1'b0, 1'b0);
    while (ref_inflight > 1) cycle(1'b0, 1'b1, 1'b1, 1'b0);
    // the last completion with a same-cycle issue: in flight stays 1, still paused
    cycle(1'b1, 1'b1, 1'b0, 1'b0);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    // after the drain: stored again
    fill_and_drain(INFLIGHT_MAX, 32'h0000_0002);
    // ---- underrun: completion with nothing in flight and no issue; with an issue it is none
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b0, 1'b1, 1'b1, 1'b0);
    cycle(1'b1, 1'b1, 1'b0, 1'b0);
    // ---- sync cycles with entries held: each row of the sync-cycle table drops them
    for (int row = 0; row < 4; row++) begin
      for (int k = 0; k < INFLIGHT_MAX; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
      cycle(1'(row >> 1), 1'(row & 1), 1'b0, 1'b1);
      // the next completions retire the PCs issued from the sync cycle on
      fill_and_drain(2, 32'h0000_0000);
      while (ref_inflight > 0) cycle(1'b0, 1'b1, 1'b0, 1'b0);
    end
    // a sync cycle in the paused mode ends it; its issue is stored
    for (int k = 0; k < INFLIGHT_MAX + 2; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b1, 1'b0, 1'b0, 1'b1);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    // after an underrun (a completion the queue saw with nothing in flight) and after a
    // completion the tap hid (an entry left over): the next sync cycle puts the PCs right
    cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b1, 1'b0, 1'b0, 1'b1);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    for (int k = 0; k < 3; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b1, 1'b0, 1'b1);
    fill_and_drain(2, 32'h0000_0000);
    // ---- reset in operation with instructions in flight, then not synced again
    for (int k = 0; k < INFLIGHT_MAX; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    cycle(1'b1, 1'b0, 1'b0, 1'b0, 1'b1);
    cycle(1'b0, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b1, 1'b0, 1'b0);
    cycle(1'b1, 1'b0, 1'b0, 1'b1);
    fill_and_drain(INFLIGHT_MAX + 2, 32'h0000_0009);
    // ---- the saturated count: 300 issues without completions (overflow, then 255 in
    // flight), issues with completions at 255 (the count stays), then 255 completions drain
    // it and paused ends at zero; stored again afterwards
    while (ref_inflight > 0) cycle(1'b0, 1'b1, 1'b0, 1'b0);
    for (int k = 0; k < 300; k++) cycle(1'b1, 1'b0, 1'b0, 1'b0);
    for (int k = 0; k < 2 * INFLIGHT_MAX + 3; k++) cycle(1'b1, 1'b1, 1'(k % 3 == 1), 1'b0);
    for (int k = 0; k < 255; k++) cycle(1'b0, 1'b1, 1'b0, 1'b0);
    if (ref_inflight != 0 || ref_paused) fail("the drain from 255 in flight did not end paused");
    fill_and_drain(INFLIGHT_MAX, 32'h0000_0001);

    // ---- random traffic: in-flight level drifting around INFLIGHT_MAX, rare resets
    for (int k = 0; k < 60000; k++) begin
      int unsigned phase, issue_pct;
      bit issue, complete, kill, empty, reset;
      // phases: balanced, filling, draining, near the bound
      phase = (k / 500) % 4;
      issue_pct = phase == 0 ? 50 : phase == 1 ? 70 : phase == 2 ? 30 : 55;
      issue = (rnd() % 100) < issue_pct;
      complete = (rnd() % 100) < (ref_inflight > 3 * INFLIGHT_MAX ? 90 : (ref_inflight == 0 ? 30 : 50));
      kill = (rnd() % 100) < 20;
      empty = (rnd() % 100) < (ref_synced ? 5 : 20);
      reset = (rnd() % 4000) == 0;
      cycle(issue, complete, kill, empty, reset);
    end
    idle(2);

    $display(
        "tb_watch_queue XLEN %0d INFLIGHT_MAX %0d: %0d cycles, %0d retires, %0d overflows, %0d underruns, %0d kills, %0d unknown, %0d same-cycle, %0d paused cycles, %0d drains, %0d full, %0d resets, %0d same-cycle at 255, %0d drains from 255",
        XLEN, INFLIGHT_MAX, cycles, n_retire, n_overflow, n_underrun, n_kill, n_unknown,
        n_same_cycle, n_paused_cycles, n_drain, n_full, n_resets, n_same_at_max, n_drain_from_max);
    $display(
        "tb_watch_queue sync cycles with entries held (none, completion, issue, both): %0d %0d %0d %0d, %0d ending the paused mode",
        n_sync_row[0], n_sync_row[1], n_sync_row[2], n_sync_row[3], n_sync_unpause);
    if (n_retire == 0 || n_overflow == 0 || n_underrun == 0 || n_kill == 0 || n_unknown == 0 ||
        n_same_cycle == 0 || n_drain == 0 || n_resets < 2 || n_same_at_max == 0 ||
        n_drain_from_max == 0 || n_sync_row[0] == 0 || n_sync_row[1] == 0 || n_sync_row[2] == 0 ||
        n_sync_row[3] == 0 || n_sync_unpause == 0)
      fail("a case of the queue was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
