// Unit test of apron_jtag_tap against the package's own sixteen-state table (IEEE 1149.1's TAP
// controller) and the specification's "The TAP controller" section: every state left with
// each TMS value, the DR strobes and tck_rst before every rising edge, the IR capture, shift and
// update, IDCODE after every reset (trst_n sampled on TCK, or Test-Logic-Reset), and TDO with its
// enable after every falling edge; random TMS, TDI, trst_n and DR bits, random initial state.
module tb_jtag_tap;
  import jtag_tb_pkg::*;
  import jtag_ref_pkg::*;

  localparam int NumEdges = 40000;
  localparam int MinVisits = 20;  // each (state, TMS) pair at least this often

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic dr_tdo = 1'b0;
  wire tck_rst;
  wire [4:0] ir;
  wire capture_dr;
  wire shift_dr;
  wire update_dr;
  wire tdo;
  wire tdo_en;

  apron_jtag_tap u_dut (
      .tck       (tck),
      .trst_n    (trst_n),
      .tms       (tms),
      .tdi       (tdi),
      .dr_tdo    (dr_tdo),
      .tck_rst   (tck_rst),
      .ir        (ir),
      .capture_dr(capture_dr),
      .shift_dr  (shift_dr),
      .update_dr (update_dr),
      .tdo       (tdo),
      .tdo_en    (tdo_en)
  );

  xorshift rng;
  tap_state_e state;
  bit known = 1'b0;
  bit [4:0] ref_ir;
  bit [4:0] ref_ir_shift;
  int errors = 0, checks = 0;
  int visits[NumTapStates][2];
  int n_trst = 0, n_tms_reset = 0, n_ir_updates = 0, n_ir_codes[32];

  task automatic fail(string what);
    errors++;
    if (errors < 30) $display("ERROR %0t (%s): %s", $time, tap_name(state), what);
  endtask

  // Before a rising edge: the combinational outputs for the present state and inputs.
  task automatic check_before_rise();
    bit expect_rst = !trst_n || (state == TLR);
    checks++;
    if (tck_rst !== expect_rst) fail($sformatf("tck_rst %b, expected %b", tck_rst, expect_rst));
    if (capture_dr !== (state == CAP_DR)) fail($sformatf("capture_dr %b", capture_dr));
    if (shift_dr !== (state == SH_DR)) fail($sformatf("shift_dr %b", shift_dr));
    if (update_dr !== (state == UPD_DR)) fail($sformatf("update_dr %b", update_dr));
    if (ir !== ref_ir) fail($sformatf("ir %h, expected %h", ir, ref_ir));
  endtask

  // The rising edge, on the reference.
  task automatic reference_rise();
    bit reset_edge = !trst_n || (state == TLR);
    tap_state_e next_state = trst_n ? tap_next(state, tms) : TLR;
    visits[int'(state)][tms]++;
    if (!trst_n) n_trst++;
    if (trst_n && tms && state != TLR && next_state == TLR) n_tms_reset++;
    if (reset_edge) begin
      ref_ir = IrIdcode;
    end else begin
      case (state)
        CAP_IR:  ref_ir_shift = IrCapture;
        SH_IR:   ref_ir_shift = {tdi, ref_ir_shift[4:1]};
        UPD_IR: begin
          ref_ir = ref_ir_shift;
          n_ir_updates++;
          n_ir_codes[ref_ir_shift]++;
        end
        default: ;
      endcase
    end
    state = next_state;
  endtask

  // After a falling edge: TDO and its enable from the state and the shift registers.
  task automatic check_after_fall(bit dr_bit);
    bit expect_en = (state == SH_DR) || (state == SH_IR);
    bit expect_tdo = (state == SH_IR) ? ref_ir_shift[0] : ((state == SH_DR) ? dr_bit : 1'b0);
    checks++;
    if (tdo_en !== expect_en) fail($sformatf("tdo_en %b, expected %b", tdo_en, expect_en));
    if (tdo !== expect_tdo) fail($sformatf("tdo %b, expected %b", tdo, expect_tdo));
  endtask

  initial begin
    int unsigned seed;
    int mode;
    mode = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 3;
    rng = new(seed);
    foreach (visits[index, value]) visits[index][value] = 0;
    foreach (n_ir_codes[index]) n_ir_codes[index] = 0;
    // From the random initial state: five TMS-high edges reach Test-Logic-Reset.
    repeat (5) begin
      #10 tck = 1'b1;
      #10 tck = 1'b0;
    end
    state = TLR;
    known = 1'b1;
    ref_ir = IrIdcode;
    ref_ir_shift = IrCapture;
    for (int edge_number = 0; edge_number < NumEdges; edge_number++) begin
      bit dr_bit;
      // TMS: random, or a walk to a random state, or a run of highs (TAP reset by TMS)
      if (rng.chance(2)) mode = rng.below(3);
      case (mode)
        0: tms = rng.chance(50);
        1: tms = rng.chance(20);
        default: tms = rng.chance(85);
      endcase
      tdi = rng.chance(50);
      trst_n = !(rng.below(400) == 0);
      dr_tdo = rng.chance(50);
      #10;
      check_before_rise();
      tck = 1'b1;
      #1;
      reference_rise();
      // The DR bit changes after the rising edge, as the DR shift register would; the TAP
      // samples it at the falling edge.
      dr_bit = rng.chance(50);
      dr_tdo = dr_bit;
      #9 tck = 1'b0;
      #1;
      check_after_fall(dr_bit);
    end
    for (int index = 0; index < NumTapStates; index++) begin
      for (int value = 0; value < 2; value++) begin
        if (visits[index][value] < MinVisits) begin
          errors++;
          $display("ERROR: %s left with TMS %0d only %0d times", tap_name(tap_state_e'(index)),
                   value, visits[index][value]);
        end
      end
    end
    if (n_trst == 0 || n_tms_reset == 0 || n_ir_updates == 0 || n_ir_codes[IrBypass] == 0) begin
      errors++;
      $display("ERROR: a reset or IR case was not reached");
    end
    $display("edges %0d, checks %0d, trst_n resets %0d, TMS resets %0d, IR updates %0d", NumEdges,
             checks, n_trst, n_tms_reset, n_ir_updates);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
