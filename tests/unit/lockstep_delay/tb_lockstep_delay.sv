// Unit test of apron_lockstep_delay against doc/lockstep.rst, "Timing" and "Unit interfaces":
// lines of 0 to 3 stages side by side on one random input, resets in operation; the reset
// bits read 0 until the line has filled, every bit then comes out STAGES cycles late.
module tb_lockstep_delay;
  localparam int Width = 448;
  localparam int CtrlW = 10;
  localparam int Lines = 4;  // STAGES 0, 1, 2 and 3
  localparam int Cycles = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Width-1:0] in_bundle;
  wire [Width-1:0] out_bundle[Lines];
  always #5 clk = ~clk;

  genvar line;
  generate
    for (line = 0; line < Lines; line++) begin : g_line
      apron_lockstep_delay #(
          .WIDTH (Width),
          .CTRL_W(CtrlW),
          .STAGES(line)
      ) u_delay (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_bundle (in_bundle),
          .out_bundle(out_bundle[line])
      );
    end
  endgenerate

  bit [31:0] rng_state = 32'h1234_5678;
  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // the reference: each line's stages and which of their bits are known since reset
  logic [Width-1:0] stage[Lines][3];
  logic [Width-1:0] known[Lines][3];
  int errors = 0, checks = 0, resets = 0, ctrl_zero_checks = 0;

  task automatic check_outputs();
    for (int l = 0; l < Lines; l++) begin
      logic [Width-1:0] expect_value, mask;
      if (l == 0) begin
        expect_value = in_bundle;
        mask = '1;
      end else begin
        expect_value = stage[l][l-1];
        mask = known[l][l-1];
      end
      if (((out_bundle[l] ^ expect_value) & mask) != '0 || (^(out_bundle[l] & mask) === 1'bx)) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR: STAGES %0d: out %h, expected %h (mask %h)",
              l,
              out_bundle[l],
              expect_value,
              mask
          );
      end
      checks++;
      if (l > 0 && mask[Width-1:CtrlW] == '0) ctrl_zero_checks++;
    end
  endtask

  task automatic clock_reference();
    for (int l = 1; l < Lines; l++) begin
      for (int s = l - 1; s > 0; s--) begin
        stage[l][s] = stage[l][s-1];
        known[l][s] = known[l][s-1];
      end
      if (!rst_n) begin
        // every stage: the reset bits 0, the others not reset
        for (int s = 0; s < l; s++) begin
          stage[l][s][CtrlW-1:0] = '0;
          known[l][s] = {{(Width - CtrlW) {1'b0}}, {CtrlW{1'b1}}};
        end
      end else begin
        stage[l][0] = in_bundle;
        known[l][0] = '1;
      end
    end
  endtask

  initial begin
    automatic int reset_left = 3;
    for (int l = 0; l < Lines; l++)
    for (int s = 0; s < 3; s++) begin
      stage[l][s] = '0;
      known[l][s] = '0;
    end
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // a reset in operation now and then, one to four cycles
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
      end else begin
        rst_n = 1'b1;
        if (rnd() % 200 == 0) begin
          reset_left = 1 + int'(rnd() % 4);
          resets++;
        end
      end
      for (int w = 0; w < Width / 32; w++) in_bundle[32*w+:32] = rnd();
      // runs of all-zero and all-one reset bits as well as random ones
      if (rnd() % 8 == 0) in_bundle[CtrlW-1:0] = rnd() % 2 == 0 ? '0 : '1;
      #1 check_outputs();
      @(posedge clk);
      clock_reference();
    end
    $display("tb_lockstep_delay: %0d checks (%0d with only the reset bits known), %0d resets",
             checks, ctrl_zero_checks, resets);
    if (checks == 0 || ctrl_zero_checks == 0 || resets == 0) begin
      $display("TEST FAILED: too little was checked");
    end else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
