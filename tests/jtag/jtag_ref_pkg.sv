// Reference of the run-control tests, written from the specification of apron_jtag (sections
// "Instructions", "The CONTROL DR", "The BUS DR", "The RUNCTL DR" and "Run control"): the
// instruction codes and DR layouts, and a cycle model of the clk-side run control.
package jtag_ref_pkg;

  // Instructions and DR lengths
  localparam bit [4:0] IrIdcode = 5'h01;
  localparam bit [4:0] IrControl = 5'h08;
  localparam bit [4:0] IrBus = 5'h09;
  localparam bit [4:0] IrRunctl = 5'h0A;
  localparam bit [4:0] IrBypass = 5'h1F;
  localparam bit [4:0] IrCapture = 5'b00001;
  localparam int IrLength = 5;
  localparam int IdcodeLength = 32;
  localparam int ControlLength = 32;
  localparam int BusHeaderLength = 37;
  localparam int RunctlLength = 72;

  // CONTROL bits
  localparam int CtlBusy = 20;
  localparam int CtlBusErr = 21;
  localparam int CtlLinkReset = 22;
  localparam int CtlLinkUp = 23;

  // BUS ops and responses
  localparam bit [1:0] OpNop = 2'b00;
  localparam bit [1:0] OpRead = 2'b01;
  localparam bit [1:0] OpWrite = 2'b10;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespExokay = 2'b01;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  // Run-control states and causes
  localparam bit [1:0] StRun = 2'd0;
  localparam bit [1:0] StHaltWait = 2'd1;
  localparam bit [1:0] StHalted = 2'd2;
  localparam bit [1:0] StResumeWait = 2'd3;
  localparam bit [2:0] CauseNone = 3'd0;
  localparam bit [2:0] CauseDebugger = 3'd1;
  localparam bit [2:0] CauseStep = 3'd2;
  localparam bit [2:0] CauseTrigger = 3'd3;
  localparam bit [2:0] CauseCore = 3'd4;

  // A RUNCTL command as the debugger shifts it in (update side of the RUNCTL DR)
  typedef struct packed {
    bit [15:0] step_count;
    bit [7:0]  trig_mask;
    bit        clear;
    bit        set_mask;
    bit        step;
    bit        resume;
    bit        halt;
  } command_t;

  // The run-control status of one clk cycle: the status handshake's word
  typedef struct packed {
    bit [31:0] halt_cycle;
    bit [15:0] step_remaining;
    bit [7:0]  trig_mask;
    bit [2:0]  trig_index;
    bit [2:0]  cause;
    bit [1:0]  state;
    bit        stepping;
    bit        halted;
  } status_t;

  function automatic bit [RunctlLength-1:0] runctl_update_bits(command_t command);
    bit [RunctlLength-1:0] bits = '0;
    bits[0] = command.halt;
    bits[1] = command.resume;
    bits[2] = command.step;
    bits[3] = command.set_mask;
    bits[4] = command.clear;
    bits[23:16] = command.trig_mask;
    bits[39:24] = command.step_count;
    return bits;
  endfunction

  // The RUNCTL capture of a status snapshot (STATUS_VALID set), or all zero without one.
  function automatic bit [RunctlLength-1:0] runctl_capture_bits(status_t status, bit valid);
    bit [RunctlLength-1:0] bits = '0;
    if (!valid) return bits;
    bits[0] = status.halted;
    bits[1] = (status.state == StRun);
    bits[2] = status.stepping;
    bits[3] = 1'b1;
    bits[5:4] = status.state;
    bits[8:6] = status.cause;
    bits[11:9] = status.trig_index;
    bits[23:16] = status.trig_mask;
    bits[39:24] = status.step_remaining;
    bits[71:40] = status.halt_cycle;
    return bits;
  endfunction

  function automatic string state_name(bit [1:0] state);
    case (state)
      StRun: return "RUN";
      StHaltWait: return "HALT_WAIT";
      StHalted: return "HALTED";
      default: return "RESUME_WAIT";
    endcase
  endfunction

  // Cycle model of the clk-side run control. step() takes the inputs of one cycle (the pins
  // and a command presented in it) and moves to the next cycle; the outputs and status are those
  // of the present cycle.
  class runctl_model #(
      int NUM_TRIG = 4
  );
    bit [1:0] state;
    bit [NUM_TRIG-1:0] mask;
    bit stepping;
    bit [15:0] remaining;
    bit [2:0] cause;
    bit [2:0] index;
    bit [31:0] halt_cycle;
    bit [31:0] cycle;
    // what the last step() did, for the tests' counts and latency figures
    bit last_halt_decided;
    bit [2:0] last_reason;
    bit [2:0] last_index;
    bit last_record_written;

    function new();
      reset();
    endfunction

    function void reset();
      state = StRun;
      mask = '1;
      stepping = 1'b0;
      remaining = '0;
      cause = CauseNone;
      index = '0;
      halt_cycle = '0;
      cycle = '0;
      last_halt_decided = 1'b0;
      last_reason = CauseNone;
      last_index = '0;
      last_record_written = 1'b0;
    endfunction

    function void copy_from(runctl_model#(NUM_TRIG) other);
      state = other.state;
      mask = other.mask;
      stepping = other.stepping;
      remaining = other.remaining;
      cause = other.cause;
      index = other.index;
      halt_cycle = other.halt_cycle;
      cycle = other.cycle;
      last_halt_decided = other.last_halt_decided;
      last_reason = other.last_reason;
      last_index = other.last_index;
      last_record_written = other.last_record_written;
    endfunction

    function bit halt_req();
      return state == StHaltWait;
    endfunction
    function bit resume_req();
      return state == StResumeWait;
    endfunction

    function status_t status(bit halted_pin);
      status_t value;
      value.halt_cycle = halt_cycle;
      value.step_remaining = remaining;
      value.trig_mask = 8'(mask);
      value.trig_index = index;
      value.cause = cause;
      value.state = state;
      value.stepping = stepping;
      value.halted = halted_pin;
      return value;
    endfunction

    function void step(bit halted, bit exec_fire, bit exec_kill, bit [NUM_TRIG-1:0] trig_in,
                       bit command_valid, command_t command);
      bit running = (state == StRun) || (state == StResumeWait && !halted);
      bit retire = exec_fire && !exec_kill;
      bit [NUM_TRIG-1:0] unmasked = trig_in & ~mask;
      bit [2:0] reason = CauseNone;
      bit [2:0] reason_index = '0;
      bit [1:0] next_state = state;
      bit write_record = 1'b0;
      bit [2:0] new_cause = CauseNone;
      bit [2:0] new_index = '0;
      bit next_stepping = stepping;
      bit [15:0] next_remaining = remaining;
      bit halt_cmd = command_valid && command.halt;
      bit resume_cmd = command_valid && command.resume;
      bit step_cmd = command_valid && command.step && (command.step_count != 0);

      if (unmasked != 0) begin
        reason = CauseTrigger;
        for (int bit_index = NUM_TRIG - 1; bit_index >= 0; bit_index--) begin
          if (unmasked[bit_index]) reason_index = 3'(bit_index);
        end
      end else if (stepping && retire && remaining == 1) begin
        reason = CauseStep;
      end else if (halt_cmd) begin
        reason = CauseDebugger;
      end

      if (running && stepping && retire) next_remaining = remaining - 1;

      last_halt_decided = 1'b0;
      if (running && reason != CauseNone) begin
        next_state = StHaltWait;
        write_record = 1'b1;
        new_cause = reason;
        new_index = (reason == CauseTrigger) ? reason_index : 3'd0;
        last_halt_decided = 1'b1;
      end else if (state == StRun && halted) begin
        next_state = StHalted;
        write_record = 1'b1;
        new_cause = CauseCore;
      end else if (state == StResumeWait && !halted) begin
        next_state = StRun;
      end else if (state == StHaltWait && halted) begin
        next_state = StHalted;
      end else if (state == StHalted && !halted) begin
        next_state = StRun;
      end else if (state == StHalted && step_cmd) begin
        next_state = StResumeWait;
        next_stepping = 1'b1;
        next_remaining = command.step_count;
      end else if (state == StHalted && resume_cmd) begin
        next_state = StResumeWait;
      end
      if (next_state == StHaltWait || next_state == StHalted) begin
        next_stepping  = 1'b0;
        next_remaining = '0;
      end
      last_reason = write_record ? new_cause : CauseNone;
      last_index = new_index;
      last_record_written = write_record;

      if (write_record) begin
        cause = new_cause;
        index = new_index;
        halt_cycle = cycle;
      end else if (command_valid && command.clear) begin
        cause = CauseNone;
        index = '0;
        halt_cycle = '0;
      end
      if (command_valid && command.set_mask) mask = command.trig_mask[NUM_TRIG-1:0];
      state = next_state;
      stepping = next_stepping;
      remaining = next_remaining;
      cycle = cycle + 1;
    endfunction
  endclass

endpackage
