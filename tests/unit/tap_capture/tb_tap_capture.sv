// Unit test of apron_tap_capture: every cap_* output is its tap_* input (and cap_trig_in is
// trig_in) one cycle later, and the valid, fire, enable and pipe_empty bits and cap_trig_in
// are 0 after a reset, also a reset in operation.
module tb_tap_capture #(
    parameter int XLEN    = 32,
    parameter int EPOCH_W = 1
);
  localparam int Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Tap pins, one record per cycle.
  typedef struct packed {
    logic               fetch_valid;
    logic [XLEN-1:0]    fetch_pc;
    logic [EPOCH_W-1:0] fetch_epoch;
    logic               decode_fire;
    logic [XLEN-1:0]    decode_pc;
    logic [31:0]        decode_instr;
    logic [EPOCH_W-1:0] decode_epoch;
    logic               exec_fire;
    logic               exec_kill;
    logic               exec_redirect;
    logic [XLEN-1:0]    exec_target;
    logic               wb_en;
    logic [4:0]         wb_rd;
    logic [XLEN-1:0]    wb_data;
    logic               dmem_valid;
    logic               dmem_write;
    logic               pipe_empty;
    logic               trig_in;
  } pins_t;

  pins_t tap, cap;
  pins_t expected;
  logic expected_known;  // the model holds the previous cycle's pins (not only a reset)
  logic expected_reset;  // the previous edge was a reset edge
  int cycle = -1;
  logic [31:0] rng_state;

  apron_tap_capture #(
      .XLEN   (XLEN),
      .EPOCH_W(EPOCH_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (tap.fetch_valid),
      .tap_fetch_pc     (tap.fetch_pc),
      .tap_fetch_epoch  (tap.fetch_epoch),
      .tap_decode_fire  (tap.decode_fire),
      .tap_decode_pc    (tap.decode_pc),
      .tap_decode_instr (tap.decode_instr),
      .tap_decode_epoch (tap.decode_epoch),
      .tap_exec_fire    (tap.exec_fire),
      .tap_exec_kill    (tap.exec_kill),
      .tap_exec_redirect(tap.exec_redirect),
      .tap_exec_target  (tap.exec_target),
      .tap_wb_en        (tap.wb_en),
      .tap_wb_rd        (tap.wb_rd),
      .tap_wb_data      (tap.wb_data),
      .tap_dmem_valid   (tap.dmem_valid),
      .tap_dmem_write   (tap.dmem_write),
      .tap_pipe_empty   (tap.pipe_empty),
      .trig_in          (tap.trig_in),
      .cap_fetch_valid  (cap.fetch_valid),
      .cap_fetch_pc     (cap.fetch_pc),
      .cap_fetch_epoch  (cap.fetch_epoch),
      .cap_decode_fire  (cap.decode_fire),
      .cap_decode_pc    (cap.decode_pc),
      .cap_decode_instr (cap.decode_instr),
      .cap_decode_epoch (cap.decode_epoch),
      .cap_exec_fire    (cap.exec_fire),
      .cap_exec_kill    (cap.exec_kill),
      .cap_exec_redirect(cap.exec_redirect),
      .cap_exec_target  (cap.exec_target),
      .cap_wb_en        (cap.wb_en),
      .cap_wb_rd        (cap.wb_rd),
      .cap_wb_data      (cap.wb_data),
      .cap_dmem_valid   (cap.dmem_valid),
      .cap_dmem_write   (cap.dmem_write),
      .cap_pipe_empty   (cap.pipe_empty),
      .cap_trig_in      (cap.trig_in)
  );

  always #5 clk = ~clk;

  function automatic logic [31:0] rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic logic [63:0] rng_wide();
    return {rng_next(), rng_next()};
  endfunction

  // The reference: a register of the pins; a reset edge clears the bits the specification names.
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_reset <= 1'b1;
      expected_known <= 1'b0;
    end else begin
      expected_reset <= 1'b0;
      expected_known <= 1'b1;
      expected <= tap;
    end
  end

  task automatic compare(string signal_name, logic [63:0] expected_value, logic [63:0] got_value);
    if (got_value !== expected_value)
      $fatal(
          1, "cycle %0d: %s expected %0h got %0h", cycle, signal_name, expected_value, got_value
      );
  endtask

  task automatic check_outputs();
    if (expected_reset) begin
      compare("cap_fetch_valid after reset", 0, 64'(cap.fetch_valid));
      compare("cap_decode_fire after reset", 0, 64'(cap.decode_fire));
      compare("cap_exec_fire after reset", 0, 64'(cap.exec_fire));
      compare("cap_wb_en after reset", 0, 64'(cap.wb_en));
      compare("cap_dmem_valid after reset", 0, 64'(cap.dmem_valid));
      compare("cap_pipe_empty after reset", 0, 64'(cap.pipe_empty));
      compare("cap_trig_in after reset", 0, 64'(cap.trig_in));
    end else if (expected_known) begin
      compare("cap_fetch_valid", 64'(expected.fetch_valid), 64'(cap.fetch_valid));
      compare("cap_fetch_pc", 64'(expected.fetch_pc), 64'(cap.fetch_pc));
      compare("cap_fetch_epoch", 64'(expected.fetch_epoch), 64'(cap.fetch_epoch));
      compare("cap_decode_fire", 64'(expected.decode_fire), 64'(cap.decode_fire));
      compare("cap_decode_pc", 64'(expected.decode_pc), 64'(cap.decode_pc));
      compare("cap_decode_instr", 64'(expected.decode_instr), 64'(cap.decode_instr));
      compare("cap_decode_epoch", 64'(expected.decode_epoch), 64'(cap.decode_epoch));
      compare("cap_exec_fire", 64'(expected.exec_fire), 64'(cap.exec_fire));
      compare("cap_exec_kill", 64'(expected.exec_kill), 64'(cap.exec_kill));
      compare("cap_exec_redirect", 64'(expected.exec_redirect), 64'(cap.exec_redirect));
      compare("cap_exec_target", 64'(expected.exec_target), 64'(cap.exec_target));
      compare("cap_wb_en", 64'(expected.wb_en), 64'(cap.wb_en));
      compare("cap_wb_rd", 64'(expected.wb_rd), 64'(cap.wb_rd));
      compare("cap_wb_data", 64'(expected.wb_data), 64'(cap.wb_data));
      compare("cap_dmem_valid", 64'(expected.dmem_valid), 64'(cap.dmem_valid));
      compare("cap_dmem_write", 64'(expected.dmem_write), 64'(cap.dmem_write));
      compare("cap_pipe_empty", 64'(expected.pipe_empty), 64'(cap.pipe_empty));
      compare("cap_trig_in", 64'(expected.trig_in), 64'(cap.trig_in));
    end
  endtask

  // Random pins; "pattern" selects all-ones, all-zero or random to toggle every bit both ways.
  task automatic drive_pins(int pattern);
    pins_t value;
    case (pattern)
      0: value = '0;
      1: value = '1;
      default: begin
        for (int word = 0; word < ($bits(pins_t) + 31) / 32; word++)
        value = pins_t'({value, rng_next()});
      end
    endcase
    tap = value;
  endtask

  initial begin
    #(Cycles * 40);
    $fatal(1, "watchdog: the test did not finish by cycle %0d", cycle);
  end

  initial begin
    int reset_left;
    rng_state = 32'h2545_f491;
    expected_known = 1'b0;
    expected_reset = 1'b0;
    // Power-up with random register contents and random pins, held in reset for three cycles.
    drive_pins(2);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    reset_left = 0;
    for (int n = 0; n < Cycles; n++) begin
      @(negedge clk);
      check_outputs();
      // Reset in operation: a pulse of one to three cycles now and then, with the pins busy.
      if (reset_left > 0) begin
        reset_left--;
        rst_n = (reset_left == 0);
      end else if (rng_next() % 500 == 0) begin
        reset_left = 1 + int'(rng_next() % 3);
        rst_n = 1'b0;
      end
      drive_pins(n < 4 ? n % 2 : (rng_next() % 16 == 0 ? int'(rng_next() % 2) : 2));
      cycle++;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
