// Bit-banged JTAG debugger of the run-control tests: TCK, TMS and TDI from tasks, TDO sampled
// on the rising edge, the TAP state followed with the package's own table. TCK half periods are
// drawn for every bit from a range the test sets, so the TCK-to-clk phase keeps moving.
package jtag_tb_driver_pkg;
  import jtag_tb_pkg::*;

  localparam int MaxScan = 128;

  class jtag_driver;
    virtual jtag_tb_if vif;
    xorshift rng;
    tap_state_e state;
    bit state_known;
    int unsigned half_min_ps;
    int unsigned half_max_ps;
    int errors;
    longint unsigned tck_count;
    int unsigned state_visits[NumTapStates];
    // the time of the last rising edge, and the last Update-DR / Update-IR edge (the edge that
    // leaves the update state)
    time last_rise;
    time last_update_dr;

    function new(virtual jtag_tb_if pins, int unsigned seed);
      vif = pins;
      rng = new(seed);
      state = TLR;
      state_known = 1'b0;
      half_min_ps = 50_000;
      half_max_ps = 50_000;
      errors = 0;
      tck_count = 0;
      foreach (state_visits[index]) state_visits[index] = 0;
    endfunction

    function void set_half_range(int unsigned low_ps, int unsigned high_ps);
      half_min_ps = low_ps;
      half_max_ps = (high_ps < low_ps) ? low_ps : high_ps;
    endfunction

    task automatic wait_ps(int unsigned delay_ps);
      #(delay_ps);
    endtask

    // Pins at rest: TCK low, TMS high (so a stray edge stays in or goes to Test-Logic-Reset).
    task automatic init_pins();
      vif.tck = 1'b0;
      vif.tms = 1'b1;
      vif.tdi = 1'b0;
      vif.trst_n = 1'b1;
    endtask

    // One TCK period. TMS and TDI change while TCK is low; TDO and its enable are sampled at the
    // rising edge, where the state advances. The enable must be high exactly in Shift-DR and
    // Shift-IR (the falling-edge flop followed the state of the previous falling edge, which is
    // the state before this rising edge).
    task automatic clock(bit tms, bit tdi, output bit tdo);
      int unsigned low_ps = rng.range(half_min_ps, half_max_ps);
      int unsigned high_ps = rng.range(half_min_ps, half_max_ps);
      vif.tms = tms;
      vif.tdi = tdi;
      #(low_ps);
      vif.tck   = 1'b1;
      last_rise = $time;
      tck_count++;
      tdo = vif.tdo;
      if (state_known) begin
        bit expect_en = (state == SH_DR) || (state == SH_IR);
        if (vif.tdo_en !== expect_en) begin
          errors++;
          $display("ERROR %0t: TDO enable %b in %s, expected %b", $time, vif.tdo_en, tap_name(state
                   ), expect_en);
        end
        if (expect_en && $isunknown(vif.tdo)) begin
          errors++;
          $display("ERROR %0t: TDO unknown in %s", $time, tap_name(state));
        end
        if (state == UPD_DR) last_update_dr = $time;
      end
      if (!vif.trst_n) begin
        state = TLR;
        state_known = 1'b1;
      end else begin
        state = tap_next(state, tms);
      end
      if (state_known) state_visits[int'(state)]++;
      #(high_ps);
      vif.tck = 1'b0;
    endtask

    task automatic step(bit tms);
      bit unused_tdo;
      clock(tms, rng.chance(50), unused_tdo);
    endtask

    // TAP reset by TMS: five TCK with TMS high reach Test-Logic-Reset from every state.
    task automatic reset_by_tms();
      repeat (5) step(1'b1);
      state = TLR;
      state_known = 1'b1;
    endtask

    // TAP reset by trst_n, which the TAP samples on TCK; TMS random during it.
    task automatic reset_by_trst(int unsigned edges = 1);
      vif.trst_n = 1'b0;
      repeat (edges) step(rng.chance(50));
      vif.trst_n = 1'b1;
    endtask

    // Walk a shortest path; in a state with a self-loop, stay there `stay` more TCK.
    task automatic goto_state(tap_state_e target, int unsigned stay = 0);
      bit path[$];
      tms_path(state, target, path);
      foreach (path[index]) step(path[index]);
      if (stay > 0 && target inside {TLR, RTI, SH_DR, PA_DR, SH_IR, PA_IR}) begin
        bit loop_tms;
        case (target)
          TLR: loop_tms = 1'b1;
          RTI, SH_DR, PA_DR, SH_IR, PA_IR: loop_tms = 1'b0;
          default: begin
            $display("ERROR: %s has no self-loop", tap_name(target));
            errors++;
            return;
          end
        endcase
        repeat (stay) step(loop_tms);
      end
    endtask

    // One IR or DR scan of `length` bits (bit 0 first), from the current state through Capture
    // and Shift, with an excursion Exit1 - Pause - Exit2 - Shift after every bit whose
    // pause_after bit is set, ending in `finish` through Update (optionally through Pause before
    // Update). Returns the bits seen on TDO.
    task automatic scan(bit is_ir, bit [MaxScan-1:0] data_in, int length,
                        output bit [MaxScan-1:0] data_out, input bit [MaxScan-1:0] pause_after = '0,
                        input bit pause_at_end = 1'b0, input tap_state_e finish = RTI);
      tap_state_e shift_state = is_ir ? SH_IR : SH_DR;
      tap_state_e exit2_state = is_ir ? EX2_IR : EX2_DR;
      data_out = '0;
      goto_state(shift_state);
      for (int index = 0; index < length; index++) begin
        bit last = (index == length - 1);
        bit out_bit;
        clock(last || pause_after[index], data_in[index], out_bit);
        data_out[index] = out_bit;
        if (!last && pause_after[index]) begin
          step(1'b0);  // Exit1 -> Pause
          repeat (rng.below(3)) step(1'b0);
          step(1'b1);  // Pause -> Exit2
          step(1'b0);  // Exit2 -> Shift
          if (state != shift_state) begin
            errors++;
            $display("ERROR: driver lost its way in a pause excursion");
          end
        end
      end
      if (pause_at_end) begin
        step(1'b0);  // Exit1 -> Pause
        repeat (rng.below(3)) step(1'b0);
        step(1'b1);  // Pause -> Exit2
        if (state != exit2_state) begin
          errors++;
          $display("ERROR: driver lost its way before Update");
        end
      end
      goto_state(is_ir ? UPD_IR : UPD_DR);
      goto_state(finish);
    endtask

    // A DR scan of `length` bits (bit 0 first, TDI only, no random bits) that stops in Pause-DR
    // with its Update-DR still to come, so that a test can place the update at a chosen edge.
    task automatic scan_to_pause(bit [MaxScan-1:0] data_in, int length,
                                 output bit [MaxScan-1:0] data_out);
      data_out = '0;
      goto_state(SH_DR);
      for (int index = 0; index < length; index++) begin
        bit out_bit;
        clock(index == length - 1, data_in[index], out_bit);
        data_out[index] = out_bit;
      end
      step(1'b0);  // Exit1 -> Pause
    endtask

    // From Pause-DR: `stay` more edges in Pause-DR, then Exit2-DR and Update-DR. The update
    // takes effect at the (stay + 3)-th rising edge from now, the one that leaves Update-DR for
    // Run-Test/Idle (or Select-DR-Scan when `to_select` is set).
    task automatic update_from_pause(int unsigned stay, bit to_select = 1'b0);
      if (state != PA_DR) begin
        errors++;
        $display("ERROR: update_from_pause outside Pause-DR (%s)", tap_name(state));
        return;
      end
      repeat (stay) step(1'b0);
      step(1'b1);  // Pause -> Exit2
      step(1'b1);  // Exit2 -> Update
      step(to_select);  // the update edge
    endtask

    // TCK held low for a while (a debugger between operations).
    task automatic idle(int unsigned delay_ps);
      vif.tck = 1'b0;
      #(delay_ps);
    endtask
  endclass

endpackage
