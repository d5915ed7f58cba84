// Testbench package of the JTAG run-control tests: the sixteen TAP states and their next-state
// table, written from IEEE 1149.1 (the TAP controller's state diagram) apart from the design, the
// shortest TMS path between any two states, and a seeded xorshift generator.
package jtag_tb_pkg;

  typedef enum int {
    TLR    = 0,   // Test-Logic-Reset
    RTI    = 1,   // Run-Test/Idle
    SEL_DR = 2,
    CAP_DR = 3,
    SH_DR  = 4,
    EX1_DR = 5,
    PA_DR  = 6,
    EX2_DR = 7,
    UPD_DR = 8,
    SEL_IR = 9,
    CAP_IR = 10,
    SH_IR  = 11,
    EX1_IR = 12,
    PA_IR  = 13,
    EX2_IR = 14,
    UPD_IR = 15
  } tap_state_e;

  localparam int NumTapStates = 16;

  // next_state[state][tms]
  localparam tap_state_e NextState[NumTapStates][2] = '{
      '{RTI, TLR},  // TLR
      '{RTI, SEL_DR},  // RTI
      '{CAP_DR, SEL_IR},  // SEL_DR
      '{SH_DR, EX1_DR},  // CAP_DR
      '{SH_DR, EX1_DR},  // SH_DR
      '{PA_DR, UPD_DR},  // EX1_DR
      '{PA_DR, EX2_DR},  // PA_DR
      '{SH_DR, UPD_DR},  // EX2_DR
      '{RTI, SEL_DR},  // UPD_DR
      '{CAP_IR, TLR},  // SEL_IR
      '{SH_IR, EX1_IR},  // CAP_IR
      '{SH_IR, EX1_IR},  // SH_IR
      '{PA_IR, UPD_IR},  // EX1_IR
      '{PA_IR, EX2_IR},  // PA_IR
      '{SH_IR, UPD_IR},  // EX2_IR
      '{RTI, SEL_DR}  // UPD_IR
  };

  function automatic tap_state_e tap_next(tap_state_e state, bit tms);
    return NextState[int'(state)][tms];
  endfunction

  function automatic string tap_name(tap_state_e state);
    case (state)
      TLR: return "Test-Logic-Reset";
      RTI: return "Run-Test/Idle";
      SEL_DR: return "Select-DR-Scan";
      CAP_DR: return "Capture-DR";
      SH_DR: return "Shift-DR";
      EX1_DR: return "Exit1-DR";
      PA_DR: return "Pause-DR";
      EX2_DR: return "Exit2-DR";
      UPD_DR: return "Update-DR";
      SEL_IR: return "Select-IR-Scan";
      CAP_IR: return "Capture-IR";
      SH_IR: return "Shift-IR";
      EX1_IR: return "Exit1-IR";
      PA_IR: return "Pause-IR";
      EX2_IR: return "Exit2-IR";
      default: return "Update-IR";
    endcase
  endfunction

  // The TMS values of a shortest path from one state to another (breadth-first over the table);
  // empty when they are the same state. The path passes through Test-Logic-Reset and Update-DR
  // only when they are its end: a debugger moving about must not reset the TAP or update a DR
  // with what it last captured.
  function automatic void tms_path(input tap_state_e from, input tap_state_e to, output bit path[$],
                                   input bit restricted = 1'b1);
    int prev_state[NumTapStates];
    bit prev_tms[NumTapStates];
    bit seen[NumTapStates];
    int queue[$];
    bit passable;
    path.delete();
    if (from == to) return;
    foreach (seen[index]) seen[index] = 1'b0;
    seen[int'(from)] = 1'b1;
    queue.push_back(int'(from));
    while (queue.size() > 0) begin
      int current = queue.pop_front();
      for (int tms = 0; tms < 2; tms++) begin
        int next = int'(NextState[current][tms]);
        passable = !restricted || (next == int'(to)) || (next != int'(TLR) && next != int'(UPD_DR));
        if (!seen[next] && passable) begin
          seen[next] = 1'b1;
          prev_state[next] = current;
          prev_tms[next] = 1'(tms);
          queue.push_back(next);
        end
      end
    end
    // out of a DR scan every way leads through Update-DR
    if (!seen[int'(to)]) begin
      tms_path(from, to, path, 1'b0);
      return;
    end
    for (int walk = int'(to); walk != int'(from); walk = prev_state[walk]) begin
      path.push_front(prev_tms[walk]);
    end
  endfunction

  // Seeded xorshift32: every random choice of the benches comes from one of these.
  class xorshift;
    int unsigned state;
    function new(int unsigned seed);
      state = (seed == 0) ? 32'h9E37_79B9 : seed;
      void'(next());
      void'(next());
    endfunction
    function int unsigned next();
      int unsigned value = state;
      value ^= value << 13;
      value ^= value >> 17;
      value ^= value << 5;
      state = value;
      return value;
    endfunction
    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction
    // uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      return (high <= low) ? low : low + below(high - low + 1);
    endfunction
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
    function bit [31:0] word();
      return next();
    endfunction
  endclass

endpackage
