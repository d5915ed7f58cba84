// Test-plan cover points of apron_jtag (doc/testplan.rst), bound to the top and judged from its
// ports alone: a TAP follower of its own gives every state, the IR codes and the fields of the
// captures and updates the debugger shifted; the clk side gives bus errors, halts and resets.
// `make coverage` requires each by name.
module apron_jtag_cover #(
    parameter integer ADDR_W   = 32,
    parameter integer NUM_TRIG = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire                tck,
    input wire                trst_n,
    input wire                tms,
    input wire                tdi,
    input wire                tdo,
    input wire                m_axil_awvalid,
    input wire                m_axil_arvalid,
    input wire                m_axil_bvalid,
    input wire                m_axil_bready,
    input wire [         1:0] m_axil_bresp,
    input wire                m_axil_rvalid,
    input wire                m_axil_rready,
    input wire [         1:0] m_axil_rresp,
    input wire                halt_req,
    input wire                resume_req,
    input wire                halted,
    input wire [NUM_TRIG-1:0] trig_in
);

  // IEEE 1149.1 state codes, as the specification's table
  localparam logic [3:0] Tlr = 4'hF, Rti = 4'hC, SelDr = 4'h7, CapDr = 4'h6, ShDr = 4'h2;
  localparam logic [3:0] Ex1Dr = 4'h1, PaDr = 4'h3, Ex2Dr = 4'h0, UpdDr = 4'h5, SelIr = 4'h4;
  localparam logic [3:0] CapIr = 4'hE, ShIr = 4'hA, Ex1Ir = 4'h9, PaIr = 4'hB, Ex2Ir = 4'h8;
  localparam logic [3:0] UpdIr = 4'hD;
  localparam logic [4:0] IrIdcode = 5'h01, IrControl = 5'h08, IrBus = 5'h09;
  localparam logic [4:0] IrRunctl = 5'h0A, IrBypass = 5'h1F;
  localparam integer MaxBits = 72;

  function automatic logic [3:0] next_state(logic [3:0] state, logic tms_value);
    case (state)
      Tlr: return tms_value ? Tlr : Rti;
      Rti: return tms_value ? SelDr : Rti;
      SelDr: return tms_value ? SelIr : CapDr;
      CapDr: return tms_value ? Ex1Dr : ShDr;
      ShDr: return tms_value ? Ex1Dr : ShDr;
      Ex1Dr: return tms_value ? UpdDr : PaDr;
      PaDr: return tms_value ? Ex2Dr : PaDr;
      Ex2Dr: return tms_value ? UpdDr : ShDr;
      UpdDr: return tms_value ? SelDr : Rti;
      SelIr: return tms_value ? Tlr : CapIr;
      CapIr: return tms_value ? Ex1Ir : ShIr;
      ShIr: return tms_value ? Ex1Ir : ShIr;
      Ex1Ir: return tms_value ? UpdIr : PaIr;
      PaIr: return tms_value ? Ex2Ir : PaIr;
      Ex2Ir: return tms_value ? UpdIr : ShIr;
      default: return tms_value ? SelDr : Rti;
    endcase
  endfunction

  // ------------------------------------------------------------------ the TAP, followed
  // Known from the first trst_n edge or five TMS-high edges; until then nothing counts.
  logic               known = 1'b0;
  logic [        2:0] tms_run = 3'd0;
  logic [        3:0] state;
  logic [        4:0] ir;
  logic [        4:0] ir_shift;
  logic [        4:0] scan_ir;
  logic [MaxBits-1:0] out_bits;
  logic [MaxBits-1:0] in_bits;
  logic [        7:0] shift_count;
  // events of the edge that leaves Update-DR or Update-IR
  logic               ir_updated = 1'b0;
  logic               dr_updated = 1'b0;
  logic               trst_in_operation = 1'b0;
  logic               tms_reset = 1'b0;

  always @(posedge tck) begin
    ir_updated <= 1'b0;
    dr_updated <= 1'b0;
    trst_in_operation <= 1'b0;
    tms_reset <= 1'b0;
    tms_run <= (tms && trst_n) ? ((tms_run == 3'd7) ? tms_run : tms_run + 3'd1) : 3'd0;
    if (!trst_n) begin
      trst_in_operation <= known && (state != Tlr);
      known <= 1'b1;
      state <= Tlr;
      ir <= IrIdcode;
    end else if (known) begin
      state <= next_state(state, tms);
      if (tms && state != Tlr && next_state(state, tms) == Tlr) tms_reset <= 1'b1;
      if (state == Tlr) ir <= IrIdcode;
      case (state)
        CapIr: ir_shift <= 5'b00001;
        ShIr: ir_shift <= {tdi, ir_shift[4:1]};
        UpdIr: begin
          ir <= ir_shift;
          ir_updated <= 1'b1;
        end
        CapDr: begin
          scan_ir <= ir;
          shift_count <= 8'd0;
        end
        ShDr: begin
          if (shift_count < 8'(MaxBits)) begin
            out_bits[shift_count[6:0]] <= tdo;
            in_bits[shift_count[6:0]]  <= tdi;
          end
          if (shift_count != 8'hFF) shift_count <= shift_count + 8'd1;
        end
        UpdDr: dr_updated <= 1'b1;
        default: ;
      endcase
    end else if (tms_run >= 3'd4 && tms) begin
      known <= 1'b1;
      state <= Tlr;
      ir <= IrIdcode;
    end
  end

  wire full_bus = (scan_ir == IrBus) && (shift_count >= 8'(37 + ADDR_W));
  wire full_control = (scan_ir == IrControl) && (shift_count == 8'd32);
  wire full_runctl = (scan_ir == IrRunctl) && (shift_count == 8'd72);
  // the RUNCTL capture's STATUS_VALID and CAUSE, and the update's STEP and STEP_COUNT
  wire runctl_valid = full_runctl && out_bits[3];
  wire [2:0] runctl_cause = out_bits[8:6];
  wire [15:0] step_count = in_bits[39:24];

  // ---- every TAP state
  c_tap_test_logic_reset :
  cover property (@(posedge tck) known && state == Tlr);
  c_tap_run_test_idle :
  cover property (@(posedge tck) known && state == Rti);
  c_tap_select_dr :
  cover property (@(posedge tck) known && state == SelDr);
  c_tap_capture_dr :
  cover property (@(posedge tck) known && state == CapDr);
  c_tap_shift_dr :
  cover property (@(posedge tck) known && state == ShDr);
  c_tap_exit1_dr :
  cover property (@(posedge tck) known && state == Ex1Dr);
  c_tap_pause_dr :
  cover property (@(posedge tck) known && state == PaDr);
  c_tap_exit2_dr :
  cover property (@(posedge tck) known && state == Ex2Dr);
  c_tap_update_dr :
  cover property (@(posedge tck) known && state == UpdDr);
  c_tap_select_ir :
  cover property (@(posedge tck) known && state == SelIr);
  c_tap_capture_ir :
  cover property (@(posedge tck) known && state == CapIr);
  c_tap_shift_ir :
  cover property (@(posedge tck) known && state == ShIr);
  c_tap_exit1_ir :
  cover property (@(posedge tck) known && state == Ex1Ir);
  c_tap_pause_ir :
  cover property (@(posedge tck) known && state == PaIr);
  c_tap_exit2_ir :
  cover property (@(posedge tck) known && state == Ex2Ir);
  c_tap_update_ir :
  cover property (@(posedge tck) known && state == UpdIr);

  // ---- every IR code: the four instructions, BYPASS and an unused code
  c_ir_idcode :
  cover property (@(posedge tck) ir_updated && ir == IrIdcode);
  c_ir_control :
  cover property (@(posedge tck) ir_updated && ir == IrControl);
  c_ir_bus :
  cover property (@(posedge tck) ir_updated && ir == IrBus);
  c_ir_runctl :
  cover property (@(posedge tck) ir_updated && ir == IrRunctl);
  c_ir_bypass :
  cover property (@(posedge tck) ir_updated && ir == IrBypass);
  c_ir_unused :
  cover property (@(posedge tck) ir_updated && ir != IrIdcode && ir != IrControl && ir != IrBus &&
                  ir != IrRunctl && ir != IrBypass);

  // ---- busy: a BUS capture with BUSY, a CONTROL capture with BUSY_STICKY
  c_bus_busy :
  cover property (@(posedge tck) dr_updated && full_bus && out_bits[2]);
  c_busy_sticky :
  cover property (@(posedge tck) dr_updated && full_control && out_bits[20]);

  // ---- bus errors on the master's pins, each kind and direction
  c_bus_slverr_write :
  cover property (@(posedge clk) rst_n && m_axil_bvalid && m_axil_bready && m_axil_bresp == 2'b10);
  c_bus_decerr_write :
  cover property (@(posedge clk) rst_n && m_axil_bvalid && m_axil_bready && m_axil_bresp == 2'b11);
  c_bus_slverr_read :
  cover property (@(posedge clk) rst_n && m_axil_rvalid && m_axil_rready && m_axil_rresp == 2'b10);
  c_bus_decerr_read :
  cover property (@(posedge clk) rst_n && m_axil_rvalid && m_axil_rready && m_axil_rresp == 2'b11);

  // ---- each halt cause, as the debugger reads it in RUNCTL
  c_halt_debugger :
  cover property (@(posedge tck) dr_updated && runctl_valid && runctl_cause == 3'd1);
  c_halt_step :
  cover property (@(posedge tck) dr_updated && runctl_valid && runctl_cause == 3'd2);
  c_halt_trigger :
  cover property (@(posedge tck) dr_updated && runctl_valid && runctl_cause == 3'd3);
  c_halt_core :
  cover property (@(posedge tck) dr_updated && runctl_valid && runctl_cause == 3'd4);
  // the trigger path on the pins: a trigger input high and halt_req rising in the next cycle
  c_trigger_to_halt_req :
  cover property (@(posedge clk) rst_n && (trig_in != '0) && !halt_req && !halted ##1 halt_req);

  // ---- steps: STEP commands of count 1 and of a larger count
  c_step_1 :
  cover property (@(posedge tck) dr_updated && full_runctl && in_bits[2] && step_count == 16'd1);
  c_step_n :
  cover property (@(posedge tck) dr_updated && full_runctl && in_bits[2] && step_count > 16'd1);
  c_resume_wait :
  cover property (@(posedge clk) rst_n && resume_req && halted);

  // ---- resets of each side in operation: rst_n falling after a run out of reset with the bus or
  // the core handshake busy
  logic clk_reset_seen = 1'b0;
  logic clk_ran = 1'b0;
  logic bus_or_core_busy = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) clk_reset_seen <= 1'b1;
    if (rst_n && clk_reset_seen) clk_ran <= 1'b1;
    bus_or_core_busy <= rst_n && (m_axil_awvalid || m_axil_arvalid || m_axil_bready ||
                                  m_axil_rready || halt_req || resume_req);
  end
  c_clk_reset_in_operation :
  cover property (@(posedge clk) clk_ran && !rst_n && bus_or_core_busy);
  c_tap_reset_by_trst :
  cover property (@(posedge tck) trst_in_operation);
  c_tap_reset_by_tms :
  cover property (@(posedge tck) tms_reset);

endmodule

bind apron_jtag apron_jtag_cover #(
    .ADDR_W  (ADDR_W),
    .NUM_TRIG(NUM_TRIG)
) u_jtag_cover (.*);
