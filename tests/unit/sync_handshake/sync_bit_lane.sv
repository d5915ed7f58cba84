// One bit synchronizer of the crossing test: a change of bit_in (at a source falling edge) must
// show on bit_out after the second or third destination edge, bit_out moves at no other time,
// and both flops read RESET_VALUE in reset.
module sync_bit_lane #(
    parameter bit RESET_VALUE = 1'b0,
    parameter int SEED = 1
) (
    input logic src_clk,
    input logic dst_clk,
    input logic running
);
  import jtag_tb_pkg::*;

  logic dst_rst_n = 1'b0;
  logic bit_in = RESET_VALUE;
  wire  bit_out;

  apron_sync_bit #(
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk    (dst_clk),
      .rst_n  (dst_rst_n),
      .bit_in (bit_in),
      .bit_out(bit_out)
  );

  xorshift rng = new(SEED);
  int errors = 0;
  int n_changes = 0;
  int n_resets = 0;
  int n_lat[8];
  time dst_rise_times[$];

  always @(posedge dst_clk) begin
    dst_rise_times.push_back($time);
    if (dst_rise_times.size() > 8) void'(dst_rise_times.pop_front());
  end

  task automatic reset_check();
    dst_rst_n = 1'b0;
    repeat (2) @(negedge dst_clk);
    if (bit_out !== RESET_VALUE) begin
      errors++;
      $display("ERROR %0t: bit synchronizer reads %b in reset, expected %b", $time, bit_out,
               RESET_VALUE);
    end
    @(negedge src_clk);
    bit_in = RESET_VALUE;
    @(negedge dst_clk);
    dst_rst_n = 1'b1;
    n_resets++;
    repeat (4) @(posedge dst_clk);
  endtask

  initial begin
    logic last_out;
    bit   coincident;
    time  change_time;
    foreach (n_lat[index]) n_lat[index] = 0;
    bit_in = ~RESET_VALUE;  // reset must win over the input
    reset_check();
    while (running) begin
      automatic int edges = 0;
      @(negedge src_clk);
      if (rng.below(3000) == 0) begin
        bit_in = ~RESET_VALUE;
        reset_check();
        continue;
      end
      if (!rng.chance(30)) continue;
      bit_in = ~bit_in;
      change_time = $time;
      while (bit_out !== bit_in && edges < 8) begin
        @(posedge dst_clk);
        edges++;
        #1;
      end
      // a destination edge at the very time of the change may or may not have sampled it
      coincident = 1'b0;
      foreach (dst_rise_times[index]) if (dst_rise_times[index] == change_time) coincident = 1'b1;
      if (edges < (coincident ? 1 : 2) || edges > 3) begin
        errors++;
        $display("ERROR %0t: bit change shown after %0d destination edges", $time, edges);
      end else if (!coincident) n_lat[edges]++;
      n_changes++;
      last_out = bit_out;
      repeat (rng.range(
          1, 4
      )) begin
        @(posedge dst_clk);
        #1;
        if (bit_out !== last_out) begin
          errors++;
          $display("ERROR %0t: bit synchronizer output moved with a steady input", $time);
        end
      end
    end
  end
endmodule
