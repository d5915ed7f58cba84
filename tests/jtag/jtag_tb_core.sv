// Core-side responder of the run-control tests: a core that retires at random while running
// (exec_fire, some of them killed), answers halt_req by raising halted and resume_req by
// dropping it, each after a random latency in clk cycles, and stops retiring while halted.
module jtag_tb_core (
    input  logic        clk,
    input  logic        halt_req,
    input  logic        resume_req,
    output logic        halted,
    output logic        exec_fire,
    output logic        exec_kill,
    // test controls
    input  int unsigned seed,
    input  int unsigned halt_lat_max,
    input  int unsigned resume_lat_max,
    input  int unsigned fire_percent,
    input  int unsigned kill_percent
);
  import jtag_tb_pkg::*;

  xorshift rng;
  int unsigned countdown;
  bit counting;
  longint unsigned retires;
  int unsigned halts;
  int unsigned resumes;

  initial begin
    rng = new(seed);
    halted = 1'b0;
    exec_fire = 1'b0;
    exec_kill = 1'b0;
    counting = 1'b0;
    countdown = 0;
    retires = 0;
    halts = 0;
    resumes = 0;
  end

  // Outputs change just after the rising edge; a request seen at an edge starts the latency.
  // No instruction retires in a cycle in which halted is high.
  always @(posedge clk) begin
    bit next_halted;
    bit fire;
    bit kill;
    next_halted = halted;
    if (!halted && halt_req) begin
      if (!counting) begin
        counting  <= 1'b1;
        countdown <= rng.range(0, halt_lat_max);
      end else if (countdown == 0) begin
        counting <= 1'b0;
        next_halted = 1'b1;
        halts++;
      end else begin
        countdown <= countdown - 1;
      end
    end else if (halted && resume_req) begin
      if (!counting) begin
        counting  <= 1'b1;
        countdown <= rng.range(0, resume_lat_max);
      end else if (countdown == 0) begin
        counting <= 1'b0;
        next_halted = 1'b0;
        resumes++;
      end else begin
        countdown <= countdown - 1;
      end
    end else begin
      counting <= 1'b0;
    end
    fire = !next_halted && rng.chance(fire_percent);
    kill = fire && rng.chance(kill_percent);
    halted <= next_halted;
    exec_fire <= fire;
    exec_kill <= kill;
    if (fire && !kill) retires++;
  end
endmodule
