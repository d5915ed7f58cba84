// The sky130 primitives used by the netlist's cells, as modules for the gate run in Verilator,
// which evaluates a sequential UDP like combinational logic with an edge test: a flop's new
// value reaches the next flop within the same clock edge (a flop chain collapses, with or
// without UNIT_DELAY). Here the flop updates with a nonblocking assignment. The tables of
// primitives.v, written as expressions; used with -DNO_PRIMITIVES.

// Positive-edge D flop (udp_dff$P): the storage of dfxtp and edfxtp.
module sky130_fd_sc_hd__udp_dff$P (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule

// Two to one multiplexer: S = 0 selects A0.
module sky130_fd_sc_hd__udp_mux_2to1 (
    X,
    A0,
    A1,
    S
);
  output X;
  input A0;
  input A1;
  input S;

  assign X = S ? A1 : A0;
endmodule

// Two to one multiplexer with inverting output.
module sky130_fd_sc_hd__udp_mux_2to1_N (
    Y,
    A0,
    A1,
    S
);
  output Y;
  input A0;
  input A1;
  input S;

  assign Y = !(S ? A1 : A0);
endmodule

// Four to one multiplexer: {S1, S0} selects A0 .. A3.
module sky130_fd_sc_hd__udp_mux_4to2 (
    X,
    A0,
    A1,
    A2,
    A3,
    S0,
    S1
);
  output X;
  input A0;
  input A1;
  input A2;
  input A3;
  input S0;
  input S1;

  assign X = S1 ? (S0 ? A3 : A2) : (S0 ? A1 : A0);
endmodule
