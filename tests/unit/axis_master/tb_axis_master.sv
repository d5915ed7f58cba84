// Unit test of apron_axis_master (AXI4-Stream register slice): random tready and source
// patterns against a reference register, payload stability, sustained rate, reset in operation.
module tb_axis_master #(
    parameter integer WIDTH = 128
);

  localparam longint unsigned WatchdogCycles = 1_000_000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             s_valid = 1'b0;
  logic [WIDTH-1:0] s_data = '0;
  logic             s_last = 1'b0;
  logic             m_axis_tready = 1'b0;
  wire              s_ready;
  wire              m_axis_tvalid;
  wire  [WIDTH-1:0] m_axis_tdata;
  wire              m_axis_tlast;

  apron_axis_master #(
      .WIDTH(WIDTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_data       (s_data),
      .s_last       (s_last),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  always #5 clk = ~clk;

  longint unsigned bench_cycle = 0;
  always @(posedge clk) begin
    bench_cycle <= bench_cycle + 1;
    if (bench_cycle > WatchdogCycles)
      $fatal(1, "watchdog: test still running at cycle %0d", bench_cycle);
  end

  // Reference output register, and the beats handed over in order (checked at the sink).
  bit                          ref_defined = 1'b0;
  bit                          ref_valid = 1'b0;
  logic            [WIDTH-1:0] ref_data;
  bit                          ref_last;
  logic            [  WIDTH:0] accepted                            [$];
  bit                          prev_stalled = 1'b0;
  logic            [WIDTH-1:0] prev_data;
  bit                          prev_last;
  int unsigned                 beats_out = 0;
  bit                          rst_n_prev = 1'b0;

  bit                          stim_rst_n = 1'b0;
  bit                          stim_valid = 1'b0;
  bit                          stim_ready = 1'b0;

  longint unsigned             rng_state = 64'h853C_49E6_748F_EA9B;
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction
  function automatic bit chance(int unsigned per_mille);
    return (rand32() % 1000) < per_mille;
  endfunction
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = rand32();
    return word;
  endfunction

  task automatic fail(string signal, logic [WIDTH-1:0] expected, logic [WIDTH-1:0] got);
    $fatal(1, "cycle %0d: %s expected %h got %h", bench_cycle, signal, expected, got);
  endtask

  task automatic step();
    bit load;
    @(posedge clk);
    #1;
    rst_n         = stim_rst_n;
    s_valid       = stim_valid;
    m_axis_tready = stim_ready;
    // The source may change its word every cycle, offered or not.
    s_data        = random_word();
    s_last        = chance(300);
    #2;
    if (ref_defined) begin
      if (m_axis_tvalid !== ref_valid)
        fail("m_axis_tvalid", WIDTH'(ref_valid), WIDTH'(m_axis_tvalid));
      if (s_ready !== (!ref_valid || stim_ready))
        fail("s_ready", WIDTH'(!ref_valid || stim_ready), WIDTH'(s_ready));
      if (ref_valid && (m_axis_tdata !== ref_data)) fail("m_axis_tdata", ref_data, m_axis_tdata);
      if (ref_valid && (m_axis_tlast !== ref_last))
        fail("m_axis_tlast", WIDTH'(ref_last), WIDTH'(m_axis_tlast));
      // Stability is also checked from the previous cycle's pins, independent of the reference.
      if (prev_stalled && rst_n_prev) begin
        if (!m_axis_tvalid) fail("m_axis_tvalid held while stalled", '1, '0);
        if ((m_axis_tdata !== prev_data) || (m_axis_tlast !== prev_last))
          fail("m_axis_tdata stable while stalled", prev_data, m_axis_tdata);
      end
      if (m_axis_tvalid && stim_ready) begin
        logic [WIDTH:0] expected_beat;
        if (accepted.size() == 0) fail("beat at the sink with none accepted", '0, m_axis_tdata);
        expected_beat = accepted.pop_front();
        if ({m_axis_tlast, m_axis_tdata} !== expected_beat)
          fail("beat order at the sink", expected_beat[WIDTH-1:0], m_axis_tdata);
        beats_out++;
      end
    end
    prev_stalled = m_axis_tvalid && !stim_ready;
    prev_data    = m_axis_tdata;
    prev_last    = m_axis_tlast;
    rst_n_prev   = stim_rst_n;
    load         = stim_valid && (!ref_valid || stim_ready);
    if (!stim_rst_n) begin
      ref_defined = 1'b1;
      ref_valid   = 1'b0;
      accepted.delete();
    end else if (ref_defined) begin
      if (load) begin
        ref_data = s_data;
        ref_last = s_last;
        accepted.push_back({s_last, s_data});
      end
      if (!ref_valid || stim_ready) ref_valid = load;
    end
  endtask

  task automatic reset_for(int unsigned cycles);
    stim_rst_n = 1'b0;
    repeat (cycles) begin
      stim_valid = chance(500);
      stim_ready = chance(500);
      step();
    end
    stim_rst_n = 1'b1;
  endtask

  // tready and the source both high: one beat every cycle after the first load.
  task automatic sustained(int unsigned cycles);
    int unsigned start_beats;
    stim_valid = 1'b1;
    stim_ready = 1'b1;
    step();
    start_beats = beats_out;
    repeat (cycles) begin
      step();
      if (m_axis_tvalid !== 1'b1) fail("m_axis_tvalid every cycle at full rate", '1, '0);
    end
    if (beats_out - start_beats != cycles)
      $fatal(
          1,
          "cycle %0d: sustained rate %0d beats in %0d cycles",
          bench_cycle,
          beats_out - start_beats,
          cycles
      );
    $display("axis_master: sustained %0d beats in %0d cycles (%0.3f per cycle)",
             beats_out - start_beats, cycles, real'(beats_out - start_beats) / real'(cycles));
  endtask

  // tready patterns: random, long stalls, alternating, rare; source random or always valid.
  task automatic random_phase(int unsigned cycles, int unsigned valid_per_mille,
                              int unsigned ready_per_mille, int unsigned reset_per_mille);
    int unsigned hold = 0;
    repeat (cycles) begin
      if (chance(reset_per_mille)) reset_for(1 + rand32() % 2);
      stim_valid = chance(valid_per_mille);
      if (hold != 0) hold--;
      else if (chance(50)) begin
        stim_ready = chance(500);
        hold = rand32() % 40;
      end else stim_ready = chance(ready_per_mille);
      step();
    end
  endtask

  initial begin
    static longint unsigned seeds[4] = '{64'h1, 64'hFACE_B00C, 64'h1357_9BDF_2468_ACE0, 64'h4242};
    reset_for(3);
    // Directed: nothing offered, then a stall with a waiting beat, then drain.
    stim_valid = 1'b0;
    stim_ready = 1'b1;
    repeat (3) step();
    stim_valid = 1'b1;
    stim_ready = 1'b0;
    repeat (6) step();
    stim_valid = 1'b0;
    repeat (2) step();
    stim_ready = 1'b1;
    repeat (2) step();
    sustained(2000);
    // Reset with a beat stalled in the register: tvalid must fall.
    stim_ready = 1'b0;
    repeat (3) step();
    reset_for(1);
    stim_valid = 1'b0;
    step();
    foreach (seeds[i]) begin
      rng_state = seeds[i];
      random_phase(15000, 500, 500, 1);
      random_phase(15000, 950, 200, 1);
      random_phase(15000, 200, 950, 1);
      random_phase(5000, 1000, 1000, 2);
    end
    sustained(1000);
    $display("axis_master WIDTH %0d: %0d beats delivered in %0d cycles", WIDTH, beats_out,
             bench_cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
