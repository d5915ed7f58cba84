// apron_sync_bit: two-flop synchronizer of one quasi-static bit into the destination clock
// domain. The first flop samples the asynchronous input; only the second one is used.
module apron_sync_bit #(
    parameter [0:0] RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire bit_in,
    output wire bit_out
);

  reg meta_reg;
  reg sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= RESET_VALUE;
      sync_reg <= RESET_VALUE;
    end else begin
      meta_reg <= bit_in;
      sync_reg <= meta_reg;
    end
  end

  assign bit_out = sync_reg;

endmodule
