// AXI4-Stream master register slice: tvalid, tdata and tlast are registers.
// It loads whenever the output is empty or being taken, so tvalid never waits for tready.
`include "apron_defs.vh"

module apron_axis_master #(
    parameter integer WIDTH = 128
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             s_last,
    output wire             m_axis_tvalid,
    input  wire             m_axis_tready,
    output wire [WIDTH-1:0] m_axis_tdata,
    output wire             m_axis_tlast
);

  reg              tvalid_reg;
  reg              tvalid_next;
  reg  [WIDTH-1:0] tdata_reg;
  reg  [WIDTH-1:0] tdata_next;
  reg              tlast_reg;
  reg              tlast_next;

  wire             load;

  // Ready depends only on the slice's own state and tready, never on s_valid.
  assign s_ready = !tvalid_reg || m_axis_tready;
  assign load = s_valid && s_ready;

  always @* begin
    tvalid_next = tvalid_reg;
    tdata_next  = tdata_reg;
    tlast_next  = tlast_reg;
    if (s_ready) begin
      tvalid_next = s_valid;
    end
    if (load) begin
      tdata_next = s_data;
      tlast_next = s_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
    end else begin
      tvalid_reg <= tvalid_next;
    end
  end

  // Payload is qualified by tvalid and needs no reset.
  always @(posedge clk) begin
    tdata_reg <= tdata_next;
    tlast_reg <= tlast_next;
  end

  assign m_axis_tvalid = tvalid_reg;
  assign m_axis_tdata  = tdata_reg;
  assign m_axis_tlast  = tlast_reg;

endmodule
