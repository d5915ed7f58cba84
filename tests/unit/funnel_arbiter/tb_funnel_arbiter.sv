// Unit test of apron_funnel_arbiter against the reference of the run rule: random FIFO-shaped
// q_* stimulus (the inputs are reference FIFOs fed at random), random out_ready, HOLD 0, 1 and
// larger, RUN_IDLE 0, 1, small and changed during a run, enable changes, resets in operation;
// every offered beat, pop and run state compared.
module tb_funnel_arbiter #(
    parameter integer NUM_SOURCES = 4,
    parameter integer TDATA_WIDTH = 128
);
  import funnel_ref_pkg::*;

  localparam int N = NUM_SOURCES;
  localparam int W = TDATA_WIDTH;
  localparam int Cycles = 80000;
  localparam int Depth = 3;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic [  N-1:0] q_valid;
  logic [  N-1:0] q_final;
  logic [  N-1:0] q_last;
  logic [N*W-1:0] q_data;
  wire  [  N-1:0] q_pop;
  logic [  N-1:0] enable;
  logic [   15:0] hold;
  logic [   15:0] run_idle;
  logic [   63:0] ts_value;
  wire            out_valid;
  logic           out_ready;
  wire  [  W-1:0] out_data;
  wire            out_last;
  wire  [    2:0] out_tid;
  wire            run_open;
  wire  [    2:0] run_source;

  apron_funnel_arbiter #(
      .NUM_SOURCES(NUM_SOURCES),
      .TDATA_WIDTH(TDATA_WIDTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid),
      .q_final   (q_final),
      .q_last    (q_last),
      .q_data    (q_data),
      .q_pop     (q_pop),
      .enable    (enable),
      .hold      (hold),
      .run_idle  (run_idle),
      .ts_value  (ts_value),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_last  (out_last),
      .out_tid   (out_tid),
      .run_open  (run_open),
      .run_source(run_source)
  );

  always #5 clk = ~clk;

  int unsigned rng_state = 32'h9E37_79B9;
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

  arbiter_model model;
  input_model fifo[N];
  int cycle;
  bit reset_done;
  int write_pm[N];
  int last_pm, ready_pm, enable_pm;
  int n_closing, n_hold_end, n_last_end, n_final_end, n_disabled_end, n_wait, n_open;
  // idle closes (no other input waiting, the input enabled), those racing a record written in
  // the idle_reached cycle, and those after a RUN_IDLE change during the run
  int n_idle_close, n_idle_race, n_idle_changed;
  bit run_idle_changed;

  task automatic fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endtask

  initial begin
    record_t heads[MaxSources];
    bit [7:0] v, f, l, e;
    model = new(N);
    for (int i = 0; i < N; i++) fifo[i] = new(Depth);
    enable = '1;
    hold = 16;
    run_idle = 16'd256;
    run_idle_changed = 1'b0;
    ts_value = {rnd(), rnd()};
    repeat (2) @(posedge clk);
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle % 1500 == 0) begin
        for (int i = 0; i < N; i++) write_pm[i] = (rnd() % 3 == 0) ? 0 : int'(rnd() % 1001);
        last_pm   = int'(rnd() % 400);
        ready_pm  = (rnd() % 3 == 0) ? 1000 : int'(rnd() % 1001);
        enable_pm = (rnd() % 2 == 0) ? 0 : int'(rnd() % 60);
        case (rnd() % 5)
          0: hold = 0;
          1: hold = 1;
          2: hold = 2;
          3: hold = 16;
          default: hold = 16'(rnd() % 8);
        endcase
        case (rnd() % 6)
          0: run_idle = 0;
          1: run_idle = 1;
          2: run_idle = 2;
          3: run_idle = 16'd256;
          default: run_idle = 16'(3 + rnd() % 40);
        endcase
      end
      rst_n = !(cycle < 2 || cycle % 9973 == 500);
      if (!rst_n) for (int i = 0; i < N; i++) fifo[i].reset();
      // FIFO-shaped inputs: a write this cycle is seen by q_final, not by q_valid
      v = 0;
      f = 0;
      l = 0;
      e = 0;
      for (int i = 0; i < N; i++) begin
        record_t r;
        r = '0;
        for (int b = 0; b < W; b += 32) r[b+:32] = rnd();
        fifo[i].evaluate(chance(write_pm[i]), r, chance(last_pm), 1'b1);
        if (chance(enable_pm)) enable[i] = !enable[i];
        v[i] = fifo[i].q_valid();
        f[i] = fifo[i].q_final();
        l[i] = fifo[i].q_last();
        e[i] = enable[i];
        heads[i] = fifo[i].q_data();
        q_data[i*W+:W] = fifo[i].q_valid() ? heads[i][W-1:0] : {(W / 32) {rnd()}};
      end
      for (int i = N; i < MaxSources; i++) heads[i] = '0;
      q_valid = v[N-1:0];
      q_final = f[N-1:0];
      // q_last is don't care without q_valid: random there
      for (int i = 0; i < N; i++) q_last[i] = v[i] ? l[i] : chance(500);
      if (chance(3)) hold = 16'(rnd());
      if (chance(2)) begin
        run_idle = 16'(rnd() % 24);
        run_idle_changed = 1'b1;
      end
      out_ready = chance(ready_pm);
      #1;
      if (!rst_n) begin
        model.reset();
        reset_done = 1;
        ts_value   = {rnd(), rnd()};
      end else if (reset_done) begin
        int popped;
        model.evaluate(v, f, l, heads, e, hold, run_idle, ts_value);
        if (run_open !== model.run_open || run_source !== 3'(model.run_source))
          fail($sformatf(
               "run_open/run_source expected %0b/%0d got %b/%0d",
               model.run_open,
               model.run_source,
               run_open,
               run_source
               ));
        if (out_valid !== model.out_valid)
          fail($sformatf("out_valid expected %0b got %b", model.out_valid, out_valid));
        if (model.out_valid) begin
          if (out_data !== model.out_data[W-1:0])
            fail($sformatf("out_data expected %h got %h", model.out_data[W-1:0], out_data));
          if (out_last !== model.out_last)
            fail($sformatf(
                 "out_last expected %0b got %b (hold %0d count %0d)",
                 model.out_last,
                 out_last,
                 hold,
                 model.run_count
                 ));
          if (out_tid !== 3'(model.out_tid))
            fail($sformatf("out_tid expected %0d got %0d", model.out_tid, out_tid));
        end
        if (model.out_valid && out_ready) begin
          if (model.offer_opens) n_open++;
          else if (!model.offer_is_record) begin
            int s;
            bit others;
            s = model.run_source;
            others = 1'b0;
            for (int i = 0; i < N; i++) if (i != s && v[i]) others = 1'b1;
            n_closing++;
            if (!others && e[s]) begin
              n_idle_close++;
              if (fifo[s].write) n_idle_race++;
              if (run_idle_changed) n_idle_changed++;
            end
          end else if (model.offer_ends) begin
            int s;
            s = model.run_source;
            if (f[s] && !e[s]) n_disabled_end++;
            else if (l[s]) n_last_end++;
            else if (f[s]) n_final_end++;
            else n_hold_end++;
          end
        end
        if (model.run_open && !model.out_valid) n_wait++;
        popped = model.commit(out_ready);
        if (!model.run_open) run_idle_changed = 1'b0;
        for (int i = 0; i < N; i++)
        if (q_pop[i] !== (popped == i)) fail($sformatf("q_pop expected %0d got %b", popped, q_pop));
        ts_value++;
      end
      for (int i = 0; i < N; i++) fifo[i].commit(q_pop[i] && rst_n, 1'b0);
    end
    $display(
        "tb_funnel_arbiter: %0d cycles; runs %0d; ends at tlast %0d, at the last record %0d, at HOLD %0d, disabled %0d; closing %0d; waiting %0d",
        Cycles, n_open, n_last_end, n_final_end, n_hold_end, n_disabled_end, n_closing, n_wait);
    $display("tb_funnel_arbiter: idle closes %0d, racing a record %0d, after a RUN_IDLE change %0d",
             n_idle_close, n_idle_race, n_idle_changed);
    if (n_open == 0 || n_wait == 0 || n_disabled_end == 0 || n_idle_close == 0 ||
        n_idle_race == 0 || n_idle_changed == 0 ||
        (N > 1 && (n_last_end == 0 || n_final_end == 0 || n_hold_end == 0 || n_closing == 0)))
      fail("a case of the specification was not reached");
    $display("TEST PASSED");
    $finish;
  end
endmodule
