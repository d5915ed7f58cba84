// Unit test of the clock-domain crossing wrappers, apron_sync_handshake and apron_sync_bit,
// at random clock ratios (either clock up to twelve times the other) that change during the
// run, with random phases: a handshake lane each way (the request and the status widths), and
// a bit synchronizer each way (RESET_VALUE 0 and 1) whose every change must show once, after
// the second or third destination edge. Resets in operation as the link gives them.
module tb_sync_handshake;
  import jtag_tb_pkg::*;

  localparam int NumPhases = 60;
  localparam time PhaseLength = 4_000_000;  // ps

  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  int unsigned half_a = 5000;
  int unsigned half_b = 5000;
  logic reset_request = 1'b0;
  logic quiet = 1'b0;
  bit running = 1'b1;
  xorshift rng;
  int errors = 0;

  always begin
    #(half_a) clk_a = ~clk_a;
  end
  always begin
    #(half_b) clk_b = ~clk_b;
  end

  sync_hs_lane #(
      .WIDTH(34),
      .SEED (11)
  ) u_lane_ab (
      .src_clk      (clk_a),
      .dst_clk      (clk_b),
      .reset_request(reset_request),
      .quiet        (quiet)
  );

  sync_hs_lane #(
      .WIDTH(66),
      .SEED (23)
  ) u_lane_ba (
      .src_clk      (clk_b),
      .dst_clk      (clk_a),
      .reset_request(reset_request),
      .quiet        (quiet)
  );

  // ------------------------------------------------------------------ bit synchronizers
  sync_bit_lane #(
      .RESET_VALUE(1'b0),
      .SEED       (5)
  ) u_bit_ab (
      .src_clk(clk_a),
      .dst_clk(clk_b),
      .running(running)
  );

  sync_bit_lane #(
      .RESET_VALUE(1'b1),
      .SEED       (9)
  ) u_bit_ba (
      .src_clk(clk_b),
      .dst_clk(clk_a),
      .running(running)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 17;
    rng = new(seed);
    for (int phase = 0; phase < NumPhases; phase++) begin
      // ratio profile: either side up to twelve times faster, or about equal
      automatic int unsigned base = rng.range(1500, 6000);
      case (rng.below(
          3
      ))
        0: begin
          half_a = base;
          half_b = base * rng.range(1, 12) + rng.below(base);
        end
        1: begin
          half_b = base;
          half_a = base * rng.range(1, 12) + rng.below(base);
        end
        default: begin
          half_a = base;
          half_b = base + rng.below(base / 4) + 1;
        end
      endcase
      if (rng.chance(30)) begin
        #(rng.range(100_000, 1_000_000));
        reset_request = 1'b1;
        #(2 * (half_a + half_b) + 10);
        reset_request = 1'b0;
      end
      #(PhaseLength);
    end
    // drain: nothing sent for a while, every word sent must have been taken
    quiet = 1'b1;
    #(200 * (half_a + half_b));
    running = 1'b0;
    #(20 * (half_a + half_b));
    errors += u_lane_ab.errors + u_lane_ba.errors + u_bit_ab.errors + u_bit_ba.errors;
    if (u_lane_ab.expected.size() != 0 || u_lane_ba.expected.size() != 0) begin
      errors++;
      $display("ERROR: words sent and never taken: %0d and %0d", u_lane_ab.expected.size(),
               u_lane_ba.expected.size());
    end
    $display(
        "lane a->b: %0d sent, %0d taken, %0d sends while busy, %0d resets, load at edge 3/4: %0d/%0d, busy fall earliest/between/latest: %0d/%0d/%0d",
        u_lane_ab.n_sent, u_lane_ab.n_taken, u_lane_ab.n_ignored_sends, u_lane_ab.n_resets,
        u_lane_ab.n_lat[3], u_lane_ab.n_lat[4], u_lane_ab.n_busy_lat[0], u_lane_ab.n_busy_lat[1],
        u_lane_ab.n_busy_lat[2]);
    $display(
        "lane b->a: %0d sent, %0d taken, %0d sends while busy, %0d resets, load at edge 3/4: %0d/%0d, busy fall earliest/between/latest: %0d/%0d/%0d",
        u_lane_ba.n_sent, u_lane_ba.n_taken, u_lane_ba.n_ignored_sends, u_lane_ba.n_resets,
        u_lane_ba.n_lat[3], u_lane_ba.n_lat[4], u_lane_ba.n_busy_lat[0], u_lane_ba.n_busy_lat[1],
        u_lane_ba.n_busy_lat[2]);
    $display("bit synchronizers: %0d and %0d changes, shown after 2/3 edges: %0d/%0d and %0d/%0d",
             u_bit_ab.n_changes, u_bit_ba.n_changes, u_bit_ab.n_lat[2], u_bit_ab.n_lat[3],
             u_bit_ba.n_lat[2], u_bit_ba.n_lat[3]);
    if (u_lane_ab.n_taken < 1000 || u_lane_ba.n_taken < 1000 || u_lane_ab.n_resets == 0 ||
        u_lane_ab.n_ignored_sends == 0 || u_bit_ab.n_changes < 1000 ||
        u_bit_ba.n_changes < 1000 || u_bit_ab.n_resets < 2) begin
      errors++;
      $display("ERROR: too little traffic");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
