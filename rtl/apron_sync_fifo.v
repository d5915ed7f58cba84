// Trace FIFO: DEPTH entries of WIDTH bits in apron_ram_1r1w, with a write-through path when empty.
// Room comes from the level register alone. DEPTH (2 .. 63) need not be a power of two: the
// pointers wrap at DEPTH.
`include "apron_defs.vh"

module apron_sync_fifo #(
    parameter integer WIDTH = 129,
    parameter integer DEPTH = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_room,
    input  wire             rd_ready,
    output wire             rd_valid,
    output wire [WIDTH-1:0] rd_data,
    output wire             full,
    output wire [      5:0] level
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ADDR_ZERO = {ADDR_W{1'b0}};
  localparam [ADDR_W-1:0] ADDR_ONE = {{(ADDR_W - 1) {1'b0}}, 1'b1};
  localparam [5:0] LEVEL_ZERO = 6'd0;
  localparam [5:0] LEVEL_ONE = 6'd1;
  localparam [5:0] LEVEL_FULL = DEPTH[5:0];

  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] wr_ptr_next;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_next;
  reg  [       5:0] level_reg;
  reg  [       5:0] level_next;

  wire              fifo_empty;
  wire              fifo_full;
  wire              write_through;
  wire              push;
  wire              ram_write;
  wire              pop;
  wire [ WIDTH-1:0] ram_rd_data;

  assign fifo_empty = (level_reg == LEVEL_ZERO);
  assign fifo_full = (level_reg == LEVEL_FULL);

  // Room is a register: the reader's ready never reaches the writer's decisions or its data.
  // A full FIFO therefore takes no write even while it is read; the writer sizes DEPTH with
  // one entry of slack for that. Nothing here depends on rd_valid, so the writer and the
  // stream register see no combinational loop through the FIFO.
  assign wr_room = !fifo_full;
  assign rd_valid = !fifo_empty || wr_en;
  assign rd_data = fifo_empty ? wr_data : ram_rd_data;
  assign full = fifo_full;

  // Empty and read in the same cycle: the word goes straight to the reader and is not stored.
  assign write_through = fifo_empty && wr_en && rd_ready;
  // A write without room is a protocol error (bound checker); it is not stored, so the level
  // never passes DEPTH.
  assign push = wr_en && wr_room && !write_through;
  assign pop = rd_ready && !fifo_empty;
  // The storage takes every write with room, a write-through one too: the word lands in the
  // free slot at the write pointer, which does not move, so it is never read. This keeps the
  // reader's ready off the write enable of every storage word; only the pointers and the
  // level depend on it.
  assign ram_write = wr_en && wr_room;

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    level_next  = level_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_ADDR) ? ADDR_ZERO : wr_ptr_reg + ADDR_ONE;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ADDR) ? ADDR_ZERO : rd_ptr_reg + ADDR_ONE;
    end
    if (push && !pop) begin
      level_next = level_reg + LEVEL_ONE;
    end else if (pop && !push) begin
      level_next = level_reg - LEVEL_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= ADDR_ZERO;
      rd_ptr_reg <= ADDR_ZERO;
      level_reg  <= LEVEL_ZERO;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      level_reg  <= level_next;
    end
  end

  assign level = level_reg;

  apron_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(wr_data),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

endmodule
