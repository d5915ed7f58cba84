// Unit test of apron_sync_fifo over apron_ram_1r1w against a reference queue: room and full
// from the level alone (never from rd_ready), write-through when empty, no write when full
// even with a read, pointer wrap, reset in operation, random traffic.
module tb_sync_fifo #(
    parameter integer WIDTH = 129,
    parameter integer DEPTH = 16
);

  localparam longint unsigned WatchdogCycles = 1_000_000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             wr_en = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  logic             rd_ready = 1'b0;
  wire              wr_room;
  wire              rd_valid;
  wire  [WIDTH-1:0] rd_data;
  wire  [      5:0] level;
  wire              full;

  apron_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_room (wr_room),
      .rd_ready(rd_ready),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .full    (full),
      .level   (level)
  );

  always #5 clk = ~clk;

  longint unsigned bench_cycle = 0;
  always @(posedge clk) begin
    bench_cycle <= bench_cycle + 1;
    if (bench_cycle > WatchdogCycles)
      $fatal(1, "watchdog: test still running at cycle %0d", bench_cycle);
  end

  // Reference: the stored words in order, oldest first.
  logic [WIDTH-1:0] ref_queue[$];
  bit ref_defined = 1'b0;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned through_done = 0;
  int unsigned last_slot_write_read = 0;  // a write and a read at level DEPTH - 1
  int unsigned full_with_read = 0;  // full with rd_ready high: still no room
  int unsigned full_cycles = 0;

  // Stimulus for the next cycle.
  bit stim_rst_n = 1'b0;
  bit stim_wr = 1'b0;
  bit stim_rd = 1'b0;

  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;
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

  // Room from the registered level only: a full FIFO takes no write even while it is read.
  function automatic bit ref_room();
    return ref_queue.size() < DEPTH;
  endfunction

  task automatic fail(string signal, logic [WIDTH-1:0] expected, logic [WIDTH-1:0] got);
    $fatal(1, "cycle %0d: %s expected %h got %h (reference level %0d)", bench_cycle, signal,
           expected, got, ref_queue.size());
  endtask

  // One cycle: drive after the edge, check mid-cycle, then apply the reference transition.
  task automatic step();
    logic [WIDTH-1:0] expected_head;
    bit read_fire;
    @(posedge clk);
    #1;
    rst_n    = stim_rst_n;
    wr_en    = stim_wr;
    rd_ready = stim_rd;
    wr_data  = random_word();
    #2;
    if (stim_rst_n && stim_wr && !ref_room())
      $fatal(1, "cycle %0d: bench error, write without room requested", bench_cycle);
    read_fire = ((ref_queue.size() != 0) || stim_wr) && stim_rd;
    expected_head = (ref_queue.size() != 0) ? ref_queue[0] : wr_data;
    if (ref_defined) begin
      if (level !== 6'(ref_queue.size())) fail("level", WIDTH'(ref_queue.size()), WIDTH'(level));
      if (full !== (ref_queue.size() == DEPTH))
        fail("full", WIDTH'(ref_queue.size() == DEPTH), WIDTH'(full));
      if (wr_room !== ref_room()) fail("wr_room", WIDTH'(ref_room()), WIDTH'(wr_room));
      if (ref_queue.size() == DEPTH) begin
        full_cycles++;
        if (stim_rd) full_with_read++;
      end
      if (rd_valid !== ((ref_queue.size() != 0) || stim_wr))
        fail("rd_valid", WIDTH'((ref_queue.size() != 0) || stim_wr), WIDTH'(rd_valid));
      if (rd_valid && (rd_data !== expected_head)) fail("rd_data", expected_head, rd_data);
    end
    if (!stim_rst_n) begin
      ref_defined = 1'b1;
      ref_queue.delete();
    end else if (ref_defined) begin
      if (stim_wr) begin
        ref_queue.push_back(wr_data);
        writes_done++;
        if (read_fire && (ref_queue.size() == 1)) through_done++;
        if (read_fire && (ref_queue.size() == DEPTH)) last_slot_write_read++;
      end
      if (read_fire) begin
        void'(ref_queue.pop_front());
        reads_done++;
      end
    end
  endtask

  task automatic cycle_with(bit write, bit read);
    stim_wr = write;
    stim_rd = read;
    step();
  endtask

  task automatic reset_for(int unsigned cycles);
    stim_rst_n = 1'b0;
    repeat (cycles) cycle_with(chance(500), chance(500));
    stim_rst_n = 1'b1;
  endtask

  task automatic directed();
    // Empty: no room problem, nothing valid, a read of nothing changes nothing.
    repeat (3) cycle_with(1'b0, 1'b1);
    // Write-through: the word written passes straight to the reader, the level stays zero.
    repeat (5) cycle_with(1'b1, 1'b1);
    // Fill to DEPTH without reads, then see room fall, with rd_ready low and high alike.
    repeat (DEPTH) cycle_with(1'b1, 1'b0);
    cycle_with(1'b0, 1'b0);
    if (wr_room !== 1'b0 || full !== 1'b1)
      fail("wr_room/full when full without a read", 1, {wr_room, full});
    // Full with rd_ready high: still no room in this cycle (the reference checks wr_room).
    cycle_with(1'b0, 1'b1);
    // One slot free after that read: a write and a read in each cycle keep the level.
    repeat (3 * DEPTH) cycle_with(1'b1, 1'b1);
    // Full again: rd_ready high does not give room in the same cycle.
    cycle_with(1'b1, 1'b0);
    repeat (3) begin
      cycle_with(1'b0, 1'b1);
      cycle_with(1'b1, 1'b0);
    end
    repeat (4) cycle_with(1'b0, 1'b1);
    repeat (4) cycle_with(ref_room(), 1'b0);
    repeat (2) cycle_with(ref_room(), 1'b1);
    // Drain, then refill partly and wrap the pointers many times at every fill level.
    repeat (DEPTH + 2) cycle_with(1'b0, 1'b1);
    for (int fill = 1; fill < DEPTH; fill++) begin
      repeat (fill) cycle_with(1'b1, 1'b0);
      repeat (2 * DEPTH + 1) cycle_with(1'b1, 1'b1);
      repeat (fill) cycle_with(1'b0, 1'b1);
    end
    // Reset with the FIFO part full: the old words are gone and write-through works at once.
    repeat (DEPTH / 2 + 1) cycle_with(1'b1, 1'b0);
    reset_for(1);
    cycle_with(1'b1, 1'b1);
    repeat (DEPTH) cycle_with(1'b1, 1'b0);
    reset_for(2);
    cycle_with(1'b0, 1'b0);
  endtask

  task automatic random_phase(int unsigned cycles, int unsigned write_per_mille,
                              int unsigned read_per_mille, int unsigned reset_per_mille);
    repeat (cycles) begin
      bit read = chance(read_per_mille);
      bit write = chance(write_per_mille) && ref_room();
      if (chance(reset_per_mille)) reset_for(1 + rand32() % 3);
      cycle_with(write, read);
    end
  endtask

  initial begin
    static
    longint unsigned
    seeds[4] = '{64'h1, 64'hC0FF_EE00_1234_5678, 64'h0BAD_F00D, 64'h7777_1111};
    reset_for(3);
    directed();
    foreach (seeds[i]) begin
      rng_state = seeds[i];
      random_phase(10000, 500, 500, 1);
      random_phase(10000, 800, 300, 1);  // mostly full
      random_phase(10000, 300, 800, 1);  // mostly empty, write-through
      random_phase(5000, 950, 950, 3);
    end
    $display(
        "sync_fifo WIDTH %0d DEPTH %0d: %0d writes, %0d reads, %0d write-through, %0d write+read at DEPTH - 1, %0d full cycles (%0d with rd_ready)",
        WIDTH, DEPTH, writes_done, reads_done, through_done, last_slot_write_read, full_cycles,
        full_with_read);
    if ((through_done == 0) || (last_slot_write_read == 0) || (full_with_read == 0))
      $fatal(
          1,
          "coverage: write-through %0d, write+read at DEPTH - 1 %0d, full with rd_ready %0d",
          through_done,
          last_slot_write_read,
          full_with_read
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule
