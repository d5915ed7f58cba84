// Formal model of apron_sync_bit for multiclock proofs (read instead of the RTL unit): the two
// flops of "Clock-domain crossings", except that an edge coming right after a change of bit_in
// may resolve the first flop to the old value or the new one, as a free choice of the solver.
module apron_sync_bit #(
    parameter [0:0] RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire bit_in,
    output wire bit_out
);

  // bit_in one solver step earlier: a change in the step before an edge is near that edge.
  reg in_before_reg;
  always @($global_clock) in_before_reg <= bit_in;

  // Which value a first flop sampling near a change settles to.
  (* anyseq *)reg  f_settle_old;
  wire sampled = f_settle_old ? in_before_reg : bit_in;

  reg  meta_reg;
  reg  sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= RESET_VALUE;
      sync_reg <= RESET_VALUE;
    end else begin
      meta_reg <= sampled;
      sync_reg <= meta_reg;
    end
  end

  assign bit_out = sync_reg;

endmodule
