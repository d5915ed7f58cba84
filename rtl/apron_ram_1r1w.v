// Storage wrapper: DEPTH words of WIDTH bits in flops, one write port, one combinational read port.
// The only storage array of the design. A macro with the same ports can be swapped in here; a
// registered-read macro would also need a prefetch stage in apron_sync_fifo.
`include "apron_defs.vh"

module apron_ram_1r1w #(
    parameter integer WIDTH  = 129,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    // The storage is deliberately not reset; rst_n only keeps the port list of every
    // state-holding unit uniform.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // No reset of the array: the FIFO pointers and level say which words are valid.
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  // Read before write: a word written in this cycle is read back from the next cycle on.
  assign rd_data = mem_reg[rd_addr];

endmodule
