// apron_lockstep register stages on a bundle: the primary's delay line (SKEW stages) and each
// side's capture stage (one). The low CTRL_W bits, valids and fires, reset to 0; data does not.
module apron_lockstep_delay #(
    parameter integer WIDTH  = 448,
    parameter integer CTRL_W = 10,
    parameter integer STAGES = 1
) (
    // A line of no stage (STAGES = 0) is a wire and uses neither.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             clk,
    input  wire             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] in_bundle,
    output wire [WIDTH-1:0] out_bundle
);

  localparam integer DATA_W = WIDTH - CTRL_W;

  generate
    if (STAGES == 0) begin : g_wire
      assign out_bundle = in_bundle;
    end else begin : g_stages
      // Stage s holds the bundle of s + 1 cycles ago; stage 0 is loaded from the input.
      reg  [STAGES*CTRL_W-1:0] ctrl_reg;
      reg  [STAGES*DATA_W-1:0] data_reg;
      wire [STAGES*CTRL_W-1:0] ctrl_next;
      wire [STAGES*DATA_W-1:0] data_next;

      if (STAGES > 1) begin : g_chain
        assign ctrl_next = {ctrl_reg[(STAGES-1)*CTRL_W-1:0], in_bundle[CTRL_W-1:0]};
        assign data_next = {data_reg[(STAGES-1)*DATA_W-1:0], in_bundle[WIDTH-1:CTRL_W]};
      end else begin : g_single
        assign ctrl_next = in_bundle[CTRL_W-1:0];
        assign data_next = in_bundle[WIDTH-1:CTRL_W];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          ctrl_reg <= {(STAGES * CTRL_W) {1'b0}};
        end else begin
          ctrl_reg <= ctrl_next;
        end
      end

      // Payloads are compared only under their valids, so they carry no reset.
      always @(posedge clk) begin
        data_reg <= data_next;
      end

      assign out_bundle = {
        data_reg[(STAGES-1)*DATA_W+:DATA_W], ctrl_reg[(STAGES-1)*CTRL_W+:CTRL_W]
      };
    end
  endgenerate

endmodule
