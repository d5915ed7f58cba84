// Unit tests of apron_axi_check's combinational byte-lane calculator and address rules at every
// DATA_W and ADDR_W, and of one handshake unit and one statistics unit, against references of
// doc/axi_check.rst (the lanes also against the pseudocode of the AMBA AXI specification).
module tb_axi_check_units;
  import axi_rules_pkg::*;
  import axi_check_ref_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  int errors = 0;
  longint checks = 0;
  rng_c rng = new(32'h5EED_0001);

  function automatic void fail(input string what);
    errors++;
    $display("ERROR: %s", what);
    if (errors >= 20) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endfunction

  // ------------------------------------------------------------------ lanes, three widths
  logic [ 7:0] ln_addr = '0;
  logic [ 2:0] ln_size = '0;
  logic [ 1:0] ln_burst = '0;
  logic [ 7:0] ln_len = '0;
  logic [ 8:0] ln_beat = '0;
  wire  [ 3:0] lanes32;
  wire  [ 7:0] lanes64;
  wire  [15:0] lanes128;

  apron_axi_check_lanes #(
      .DATA_W(32)
  ) u_lanes32 (
      .addr_lo(ln_addr),
      .size   (ln_size),
      .burst  (ln_burst),
      .len    (ln_len),
      .beat   (ln_beat),
      .lanes  (lanes32)
  );
  apron_axi_check_lanes #(
      .DATA_W(64)
  ) u_lanes64 (
      .addr_lo(ln_addr),
      .size   (ln_size),
      .burst  (ln_burst),
      .len    (ln_len),
      .beat   (ln_beat),
      .lanes  (lanes64)
  );
  apron_axi_check_lanes #(
      .DATA_W(128)
  ) u_lanes128 (
      .addr_lo(ln_addr),
      .size   (ln_size),
      .burst  (ln_burst),
      .len    (ln_len),
      .beat   (ln_beat),
      .lanes  (lanes128)
  );

  // Every lane-checked shape (sizes up to the bus, FIXED and INCR at every address, WRAP of
  // 2, 4, 8 and 16 beats at every aligned address) at beats 0 .. 40, the last beats of the
  // 9-bit count and some between.
  task automatic test_lanes();
    int beats[$];
    longint n_shapes = 0;
    for (int b = 0; b <= 40; b++) beats.push_back(b);
    for (int b = 250; b <= 260; b++) beats.push_back(b);
    for (int b = 500; b <= 511; b++) beats.push_back(b);
    for (int k = 0; k < 8; k++) beats.push_back(41 + int'(rng.below(450)));
    for (int a = 0; a < 256; a++) begin
      for (int size = 0; size <= 4; size++) begin
        for (int burst = 0; burst < 3; burst++) begin
          for (int wl = 0; wl < (burst == 2 ? 4 : 1); wl++) begin
            req_t r;
            bit [7:0] len = burst == 2 ? 8'((2 << wl) - 1) : 8'(rng.next());
            if (burst == 2 && (a % (1 << size)) != 0) continue;
            r = '{
                id: 0,
                addr: addr_t'(a),
                len: len,
                size: 3'(size),
                burst: 2'(burst),
                lock: 0,
                cache: 0,
                prot: 0,
                qos: 0,
                region: 0
            };
            n_shapes++;
            foreach (beats[i]) begin
              ln_addr  = 8'(a);
              ln_size  = 3'(size);
              ln_burst = 2'(burst);
              ln_len   = len;
              ln_beat  = 9'(beats[i]);
              #1;
              if (size <= 2) check_lanes(r, beats[i], 4, 16'(lanes32));
              if (size <= 3) check_lanes(r, beats[i], 8, 16'(lanes64));
              check_lanes(r, beats[i], 16, lanes128);
            end
          end
        end
      end
    end
    $display("tb_axi_check_units: lanes: %0d shapes at %0d beats each, three widths", n_shapes,
             beats.size());
  endtask

  function automatic void check_lanes(req_t r, int beat, int dbb, bit [15:0] got);
    lanes_t want = beat_lanes(r, beat, dbb, 64);
    lanes_t by_formula = spec_lanes(r.addr, r.size, r.burst, r.len, beat, dbb);
    checks++;
    if (want != by_formula)
      fail($sformatf(
           "reference disagreement: addr %h size %0d burst %0d len %0d beat %0d: %h / %h",
           r.addr,
           r.size,
           r.burst,
           r.len,
           beat,
           want,
           by_formula
           ));
    if (got != 16'(want))
      fail($sformatf(
           "lanes DATA_W %0d: addr %h size %0d burst %0d len %0d beat %0d: %h, expected %h",
           dbb * 8,
           r.addr,
           r.size,
           r.burst,
           r.len,
           beat,
           got,
           want
           ));
  endfunction

  // ------------------------------------------------------------------ address rules, six sets
  logic [63:0] ad_addr = '0;
  logic [7:0] ad_len = '0;
  logic [2:0] ad_size = '0;
  logic [1:0] ad_burst = '0;
  logic ad_lock = 1'b0;
  logic [3:0] ad_cache = '0;
  wire [7:0] ad_rules[6];
  wire ad_lane_ok[6];

  for (genvar g = 0; g < 6; g++) begin : g_addr
    localparam int AW = g < 3 ? 32 : 64;
    localparam int DW = 32 << (g % 3);
    apron_axi_check_addr #(
        .ADDR_W(AW),
        .DATA_W(DW)
    ) u_addr (
        .addr   (ad_addr[AW-1:0]),
        .len    (ad_len),
        .size   (ad_size),
        .burst  (ad_burst),
        .lock   (ad_lock),
        .cache  (ad_cache),
        .rules  (ad_rules[g]),
        .lane_ok(ad_lane_ok[g])
    );
  end

  function automatic void check_addr();
    for (int g = 0; g < 6; g++) begin
      int aw = g < 3 ? 32 : 64;
      int dbb = 4 << (g % 3);
      bit lane_ok;
      bit [7:0] want;
      want = spec_addr_rules(mask_addr(ad_addr, aw), ad_len, ad_size, ad_burst, ad_lock, ad_cache,
                             dbb, lane_ok);
      checks++;
      if (ad_rules[g] !== want || ad_lane_ok[g] !== lane_ok)
        fail($sformatf(
             "address rules ADDR_W %0d DATA_W %0d: addr %h len %0d size %0d burst %0d lock %0d cache %b: %b/%b, expected %b/%b",
             aw,
             dbb * 8,
             ad_addr,
             ad_len,
             ad_size,
             ad_burst,
             ad_lock,
             ad_cache,
             ad_rules[g],
             ad_lane_ok[g],
             want,
             lane_ok
             ));
    end
  endfunction

  // Every length, size, burst and lock, each at the edges of its rules: the 4 KB page
  // exactly filled and one size over, WRAP and exclusive alignment and one size off, the
  // top of the address space; every AxCACHE code.
  task automatic test_addr();
    longint n = 0;
    for (int len = 0; len < 256; len++) begin
      for (int size = 0; size < 8; size++) begin
        for (int burst = 0; burst < 4; burst++) begin
          for (int lock = 0; lock < 2; lock++) begin
            longint unsigned s = 64'd1 << size;
            longint unsigned total = s * (len + 1);
            addr_t base = {rng.next(), rng.next()} & ~addr_t'(64'hFFF);
            addr_t cand[7];
            cand[0] = base + ((4096 - (total % 4096)) % 4096);  // page exactly filled
            cand[1] = cand[0] + s;  // one size over the page
            cand[2] = (base | addr_t'(rng.below(4096))) & ~addr_t'(s - 1);
            cand[3] = cand[2] + 1;
            cand[4] = total <= 4096 ? base + total * rng.below(4096 / total) : base;
            cand[5] = cand[4] + s;
            cand[6] = 64'hFFFF_FFFF_FFFF_FFFF - addr_t'(rng.below(256));
            foreach (cand[k]) begin
              ad_addr  = cand[k];
              ad_len   = 8'(len);
              ad_size  = 3'(size);
              ad_burst = 2'(burst);
              ad_lock  = 1'(lock);
              ad_cache = 4'(rng.next());
              #1;
              check_addr();
              n++;
            end
          end
        end
      end
    end
    for (int cache = 0; cache < 16; cache++) begin
      ad_cache = 4'(cache);
      ad_burst = BurstIncr;
      ad_len   = 0;
      ad_size  = 0;
      ad_lock  = 0;
      ad_addr  = 64'h1000;
      #1;
      check_addr();
      n++;
    end
    $display("tb_axi_check_units: address rules: %0d requests at six parameter sets", n);
  endtask

  // ------------------------------------------------------------------ one handshake unit
  logic hs_rst_n = 1'b0;
  logic hs_aresetn = 1'b0;
  logic hs_valid = 1'b0;
  logic hs_ready = 1'b0;
  logic [7:0] hs_payload = '0;
  logic [15:0] hs_timeout = '0;
  wire hs_fire, hs_reset_valid, hs_valid_drop, hs_rule_payload, hs_ready_timeout;

  apron_axi_check_hs #(
      .PAYLOAD_W(8)
  ) u_hs (
      .clk               (clk),
      .rst_n             (hs_rst_n),
      .cap_aresetn       (hs_aresetn),
      .cap_valid         (hs_valid),
      .cap_ready         (hs_ready),
      .cap_payload       (hs_payload),
      .ready_timeout     (hs_timeout),
      .fire              (hs_fire),
      .rule_reset_valid  (hs_reset_valid),
      .rule_valid_drop   (hs_valid_drop),
      .rule_payload      (hs_rule_payload),
      .rule_ready_timeout(hs_ready_timeout)
  );

  // reference state: the cycle before, and the wait count
  bit h_prev_valid, h_prev_ready, h_prev_prt;
  bit [7:0] h_prev_payload;
  int h_wait;
  longint n_hs_rules[5];

  // The unit's inputs are the capture registers of the cycle: applied after the rising edge,
  // judged before the next.
  task automatic hs_cycle(bit rst_n_v, bit aresetn, bit valid, bit ready, bit [7:0] payload);
    bit prt, waiting, in_wait;
    int new_wait;
    bit e_fire, e_rv, e_drop, e_pay, e_to;
    @(negedge clk);
    hs_rst_n   = rst_n_v;
    hs_aresetn = aresetn;
    hs_valid   = valid;
    hs_ready   = ready;
    hs_payload = payload;
    #1;
    prt = !aresetn;
    waiting = !prt && !h_prev_prt && h_prev_valid && !h_prev_ready;
    in_wait = valid && !ready && !prt;
    new_wait = in_wait ? (h_wait >= 65535 ? 65535 : h_wait + 1) : 0;
    e_fire = !prt && valid && ready;
    e_rv = prt && valid;
    e_drop = waiting && !valid;
    e_pay = waiting && valid && payload != h_prev_payload;
    e_to = hs_timeout != 0 && in_wait && h_wait < 65535 && new_wait == int'(hs_timeout);
    if (rst_n_v) begin
      checks++;
      if ({hs_fire, hs_reset_valid, hs_valid_drop, hs_rule_payload, hs_ready_timeout} !==
          {e_fire, e_rv, e_drop, e_pay, e_to})
        fail($sformatf(
             "handshake unit: fire/reset_valid/valid_drop/payload/ready_timeout %b%b%b%b%b, expected %b%b%b%b%b (wait %0d, timeout %0d)",
             hs_fire,
             hs_reset_valid,
             hs_valid_drop,
             hs_rule_payload,
             hs_ready_timeout,
             e_fire,
             e_rv,
             e_drop,
             e_pay,
             e_to,
             h_wait,
             hs_timeout
             ));
      if (e_rv) n_hs_rules[0]++;
      if (e_drop) n_hs_rules[1]++;
      if (e_pay) n_hs_rules[2]++;
      if (e_to) n_hs_rules[3]++;
      if (e_fire) n_hs_rules[4]++;
    end
    // the state after the edge (the unit's reset leaves no history)
    if (!rst_n_v) begin
      h_prev_valid = 0;
      h_prev_ready = 0;
      h_prev_prt = 1;
      h_prev_payload = payload;
      h_wait = 0;
    end else begin
      h_prev_valid = valid;
      h_prev_ready = ready;
      h_prev_prt = prt;
      h_prev_payload = payload;
      h_wait = prt ? 0 : new_wait;
    end
  endtask

  task automatic test_hs();
    bit valid = 0, ready = 0, aresetn = 1;
    bit [7:0] payload = 0;
    repeat (3) hs_cycle(0, 0, 0, 0, 0);
    // random handshakes with drops, payload changes, port resets and time-outs of 1 to 9
    for (int k = 0; k < 40000; k++) begin
      if (k % 2000 == 0) begin
        @(negedge clk);
        hs_timeout = 16'(rng.below(10));
      end
      if (rng.chance(2)) aresetn = !aresetn;
      else if (!aresetn && rng.chance(30)) aresetn = 1;
      if (valid && !ready) begin
        // mostly legal: hold VALID and payload; sometimes drop or change
        if (rng.chance(3)) valid = 0;
        else if (rng.chance(3)) payload = 8'(rng.next());
      end else begin
        valid   = rng.chance(50);
        payload = rng.chance(50) ? 8'(rng.next()) : payload;
      end
      ready = rng.chance(40);
      hs_cycle(k % 9000 == 8999 ? 1'b0 : 1'b1, aresetn, valid, ready, payload);
    end
    // the wait count's end: a wait of 65,535 cycles fires at TIMEOUT 65,535 once, and a
    // longer one never again
    @(negedge clk);
    hs_timeout = 16'hFFFF;
    for (int k = 0; k < 65600; k++) hs_cycle(1, 1, 1, 0, 8'h5A);
    hs_cycle(1, 1, 1, 1, 8'h5A);
    @(negedge clk);
    hs_timeout = 16'd1;
    hs_cycle(1, 1, 1, 0, 8'h11);
    hs_cycle(1, 1, 0, 0, 8'h11);
    $display(
        "tb_axi_check_units: handshake unit: %0d reset-valid, %0d valid-drop, %0d payload, %0d time-out, %0d fires",
        n_hs_rules[0], n_hs_rules[1], n_hs_rules[2], n_hs_rules[3], n_hs_rules[4]);
    if (n_hs_rules[0] == 0 || n_hs_rules[1] == 0 || n_hs_rules[2] == 0 || n_hs_rules[3] < 2)
      fail("a handshake rule was never reached");
  endtask

  // ------------------------------------------------------------------ one statistics unit
  logic st_rst_n = 1'b0;
  logic st_clear = 1'b0;
  logic st_complete = 1'b0;
  logic [15:0] st_latency = '0;
  logic [4:0] st_tracked = '0;
  wire [31:0] st_completed;
  wire [63:0] st_lat_sum;
  wire [15:0] st_lat_max;
  wire [4:0] st_high_water;

  apron_axi_check_stats u_stats (
      .clk             (clk),
      .rst_n           (st_rst_n),
      .clear           (st_clear),
      .complete        (st_complete),
      .complete_latency(st_latency),
      .tracked_next    (st_tracked),
      .completed       (st_completed),
      .lat_sum         (st_lat_sum),
      .lat_max         (st_lat_max),
      .high_water      (st_high_water)
  );

  task automatic test_stats();
    stats_t want = '{default: 0};
    for (int k = 0; k < 20000; k++) begin
      bit rst_now = (k < 2) || rng.chance(0) || (k % 7001 == 7000);
      @(negedge clk);
      checks++;
      if (st_completed !== want.completed || st_lat_sum !== want.lat_sum ||
          st_lat_max !== want.lat_max || st_high_water !== want.high_water)
        fail($sformatf(
             "statistics: %0d %0d %0d %0d, expected %0d %0d %0d %0d",
             st_completed,
             st_lat_sum,
             st_lat_max,
             st_high_water,
             want.completed,
             want.lat_sum,
             want.lat_max,
             want.high_water
             ));
      st_rst_n = !rst_now;
      st_clear = rng.chance(2);
      st_complete = rng.chance(40);
      st_latency = rng.chance(2) ? 16'hFFFF : 16'(1 + rng.below(rng.chance(10) ? 60000 : 40));
      st_tracked = 5'(rng.below(17));
      if (rst_now) want = '{default: 0};
      else begin
        if (st_clear) want = '{default: 0};
        if (st_complete) begin
          want.completed++;
          want.lat_sum += 64'(st_latency);
          if (st_latency > want.lat_max) want.lat_max = st_latency;
        end
        if (st_tracked > want.high_water) want.high_water = st_tracked;
      end
    end
    $display("tb_axi_check_units: statistics: %0d completions counted", want.completed);
  endtask

  initial begin
    test_lanes();
    test_addr();
    test_hs();
    test_stats();
    $display("tb_axi_check_units: %0d checks", checks);
    if (checks == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
