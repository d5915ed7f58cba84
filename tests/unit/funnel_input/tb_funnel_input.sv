// Unit test of apron_funnel_input: the tready rule, FIFO order and capacity, q_final with and
// without a same-cycle write, the record-sequence check and the MALFORMED rewrite of each kind,
// the enable gate and the counters, against the reference input model, with random traffic,
// resets in operation and random pops.
module tb_funnel_input #(
    parameter integer TDATA_WIDTH = 128,
    parameter integer IN_DEPTH    = 4
);
  import funnel_ref_pkg::*;

  localparam int W = TDATA_WIDTH;
  localparam int Cycles = 60000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         s_axis_tvalid = 1'b0;
  wire          s_axis_tready;
  logic [W-1:0] s_axis_tdata = '0;
  logic         s_axis_tlast = 1'b0;
  logic         enable = 1'b1;
  logic         counter_clear = 1'b0;
  wire          q_valid;
  wire  [W-1:0] q_data;
  wire          q_last;
  wire          q_final;
  logic         q_pop = 1'b0;
  wire          in_session;
  wire          err_type;
  wire          err_first;
  wire          err_end_no_last;
  wire  [ 31:0] passed_count;
  wire  [ 31:0] discarded_count;
  wire  [ 31:0] stall_count;
  wire  [ 31:0] malformed_count;

  apron_funnel_input #(
      .TDATA_WIDTH(TDATA_WIDTH),
      .IN_DEPTH   (IN_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .enable         (enable),
      .counter_clear  (counter_clear),
      .q_valid        (q_valid),
      .q_data         (q_data),
      .q_last         (q_last),
      .q_final        (q_final),
      .q_pop          (q_pop),
      .in_session     (in_session),
      .err_type       (err_type),
      .err_first      (err_first),
      .err_end_no_last(err_end_no_last),
      .passed_count   (passed_count),
      .discarded_count(discarded_count),
      .stall_count    (stall_count),
      .malformed_count(malformed_count)
  );

  always #5 clk = ~clk;

  int unsigned rng_state = 32'h2545_F491;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction
  function automatic bit chance(int per_mille);
    return int'(rnd() % 1000) < per_mille;
  endfunction

  input_model model;
  int cycle;
  bit reset_done;
  bit presenting;
  record_t offered;
  bit offered_last;
  int valid_pm, pop_pm, disable_pm;
  int n_full, n_final_write, n_err_type, n_err_first, n_err_end, n_discard, n_pop_write_full;
  // reset cycles: a record held off, a first reset cycle in which the rule out of reset
  // would give tready 1, and one of those with the input disabled
  int n_reset_held, n_reset_first_room, n_reset_first_disabled;
  // the kind of every queued record (0 well formed, 1 TYPE, 2 FIRST, 3 END_NO_LAST), and the
  // heads popped per kind: a malformed one must leave as type 15 with its other bits
  int kinds[$];
  int n_popped_kind[4] = '{0, 0, 0, 0};
  bit prev_rst_n;

  task automatic fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endtask

  function automatic record_t random_record();
    record_t r = '0;
    int pick = int'(rnd() % 100);
    for (int i = 0; i < W; i += 32) r[i+:32] = rnd();
    // mostly the monitor's table, some of everything else
    if (pick < 20) r[3:0] = 4'd1;
    else if (pick < 35) r[3:0] = 4'd7;
    else if (pick < 85) r[3:0] = 4'(2 + rnd() % 5);
    else r[3:0] = 4'(rnd());
    return r;
  endfunction

  initial begin
    model = new(IN_DEPTH);
    valid_pm = 700;
    pop_pm = 500;
    disable_pm = 30;
    // random initial state, then reset for a few cycles; tready is 0 from the very first
    // cycle, before any clock edge
    for (int k = 0; k < 3; k++) begin
      #3;
      if (s_axis_tready !== 1'b0)
        fail($sformatf(
             "s_axis_tready in initial reset cycle %0d expected 0 got %b", k, s_axis_tready));
      @(posedge clk);
    end
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      // phases: the traffic mix changes every 2000 cycles
      if (cycle % 2000 == 0) begin
        valid_pm = int'(rnd() % 1001);
        pop_pm = int'(rnd() % 1001);
        disable_pm = (rnd() % 4 == 0) ? 0 : int'(rnd() % 100);
      end
      // resets in operation: two cycles as traffic has it, one cycle with the input disabled
      rst_n = !(cycle < 3 || (cycle % 7919 == 100) || (cycle % 7919 == 101) ||
                (cycle % 7919 == 4000));
      if (!presenting && chance(valid_pm)) begin
        presenting = 1;
        offered = random_record();
        offered_last = chance(500);
      end
      s_axis_tvalid = presenting;
      s_axis_tdata  = presenting ? offered[W-1:0] : random_record();
      s_axis_tlast  = presenting ? offered_last : chance(500);
      if (chance(disable_pm)) enable = !enable;
      if (cycle % 7919 == 4000) enable = 0;
      if (cycle % 7919 == 4001) enable = 1;
      counter_clear = chance(5);
      #1;
      // the pop is only asked with q_valid, as the arbiter does
      q_pop = q_valid && chance(pop_pm);
      #1;
      if (!rst_n) begin
        // every reset cycle, the first included: tready 0, whatever the level and enable
        if (prev_rst_n && !enable) n_reset_first_disabled++;
        if (prev_rst_n && enable && model.level() < IN_DEPTH) n_reset_first_room++;
        model.reset_cycle();
        kinds.delete();
        if (s_axis_tready !== model.tready)
          fail($sformatf(
               "s_axis_tready in reset expected %0b got %b (enable %0b)",
               model.tready,
               s_axis_tready,
               enable
               ));
        if (s_axis_tvalid) n_reset_held++;
        reset_done = 1;
      end else if (reset_done) begin
        model.evaluate(s_axis_tvalid, offered, s_axis_tlast, enable);
        if (s_axis_tready !== model.tready)
          fail($sformatf(
               "s_axis_tready expected %0b got %b (level %0d, enable %0b)",
               model.tready,
               s_axis_tready,
               model.level(),
               enable
               ));
        if (q_valid !== model.q_valid())
          fail($sformatf("q_valid expected %0b got %b", model.q_valid(), q_valid));
        if (model.q_valid() && (q_data !== model.q_data() || q_last !== model.q_last()))
          fail($sformatf(
               "head expected %0b/%h got %b/%h", model.q_last(), model.q_data(), q_last, q_data));
        if (q_final !== model.q_final())
          fail($sformatf("q_final expected %0b got %b", model.q_final(), q_final));
        if (in_session !== model.in_session)
          fail($sformatf("in_session expected %0b got %b", model.in_session, in_session));
        if ({err_type, err_first, err_end_no_last} !==
            {model.err_type, model.err_first, model.err_end_no_last})
          fail($sformatf(
               "errors expected %b got %b (type %0d last %0b session %0b)",
               {
                 model.err_type, model.err_first, model.err_end_no_last
               },
               {
                 err_type, err_first, err_end_no_last
               },
               offered[3:0],
               s_axis_tlast,
               model.in_session
               ));
        if (passed_count !== model.passed || discarded_count !== model.discarded ||
            stall_count !== model.stalled || malformed_count !== model.malformed)
          fail($sformatf(
               "counters expected %0d/%0d/%0d/%0d got %0d/%0d/%0d/%0d",
               model.passed,
               model.discarded,
               model.stalled,
               model.malformed,
               passed_count,
               discarded_count,
               stall_count,
               malformed_count
               ));
        if (!model.tready) n_full++;
        if (model.level() == 1 && model.write) n_final_write++;
        if (model.err_type) n_err_type++;
        if (model.err_first) n_err_first++;
        if (model.err_end_no_last) n_err_end++;
        if (model.discard) n_discard++;
        if (q_pop && model.write && model.level() == IN_DEPTH - 1) n_pop_write_full++;
        if (q_pop && kinds.size() > 0) begin
          int kind;
          kind = kinds.pop_front();
          n_popped_kind[kind]++;
          if (kind != 0 && q_data[3:0] != 4'd15)
            fail($sformatf("a malformed record (kind %0d) popped with type %0d", kind, q_data[3:0]
                 ));
        end
        if (model.write)
          kinds.push_back(model.err_type ? 1 : model.err_first ? 2 : model.err_end_no_last ? 3 : 0);
        model.commit(q_pop, counter_clear);
      end
      if (s_axis_tvalid && s_axis_tready) presenting = 0;
      prev_rst_n = rst_n;
    end
    $display(
        "tb_funnel_input: %0d cycles; full %0d, final with write %0d, TYPE %0d, FIRST %0d, END_NO_LAST %0d, discarded %0d",
        Cycles, n_full, n_final_write, n_err_type, n_err_first, n_err_end, n_discard);
    $display(
        "tb_funnel_input: reset cycles with a record held off %0d, first reset cycles with room %0d, disabled %0d",
        n_reset_held, n_reset_first_room, n_reset_first_disabled);
    $display(
        "tb_funnel_input: heads popped well formed %0d, as MALFORMED after TYPE %0d, FIRST %0d, END_NO_LAST %0d",
        n_popped_kind[0], n_popped_kind[1], n_popped_kind[2], n_popped_kind[3]);
    if (n_popped_kind[1] == 0 || n_popped_kind[2] == 0 || n_popped_kind[3] == 0)
      fail("a MALFORMED rewrite of each kind was not popped");
    if (n_full == 0 || n_final_write == 0 || n_err_type == 0 || n_err_first == 0 ||
        n_err_end == 0 || n_discard == 0 || n_reset_held == 0 || n_reset_first_room == 0 ||
        n_reset_first_disabled == 0)
      fail("a case of the specification was not reached");
    $display("TEST PASSED");
    $finish;
  end
endmodule
