// Bound checker of apron_lockstep_delay: the bundle comes out exactly STAGES cycles after it
// went in, the reset bits 0 until the line has filled since reset.
module apron_lockstep_delay_sva #(
    parameter integer WIDTH  = 448,
    parameter integer CTRL_W = 10,
    parameter integer STAGES = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire [WIDTH-1:0] in_bundle,
    input wire [WIDTH-1:0] out_bundle
);

  // Cycles since reset, up to STAGES: the line is full at STAGES.
  int filled;
  always @(posedge clk) begin
    if (!rst_n) filled <= 0;
    else if (filled < STAGES) filled <= filled + 1;
  end

  generate
    if (STAGES == 0) begin : g_wire
      a_wire :
      assert property (@(posedge clk) out_bundle == in_bundle)
      else $error("lockstep_delay: a line of no stage is not a wire");
    end else begin : g_stages
      a_delay :
      assert property (@(posedge clk) disable iff (!rst_n) filled == STAGES |-> out_bundle == $past(
          in_bundle, STAGES
      ))
      else $error("lockstep_delay: output is not the input of %0d cycles before", STAGES);
      a_reset_bits :
      assert property (@(posedge clk) disable iff (!rst_n) filled < STAGES |->
          out_bundle[CTRL_W-1:0] == '0)
      else $error("lockstep_delay: a reset bit set before the line filled");
    end
  endgenerate

endmodule

bind apron_lockstep_delay apron_lockstep_delay_sva #(
    .WIDTH (WIDTH),
    .CTRL_W(CTRL_W),
    .STAGES(STAGES)
) u_lockstep_delay_sva (.*);
