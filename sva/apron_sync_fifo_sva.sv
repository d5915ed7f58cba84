// Bound checker for apron_sync_fifo: no write without room, level within DEPTH (FIFO_DEPTH + 1
// at the top level), level following writes, reads and the write-through path, and room and
// full from the level register alone, never from rd_ready (the stream's tready).
module apron_sync_fifo_sva #(
    parameter integer WIDTH = 129,
    parameter integer DEPTH = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             wr_room,
    input wire             rd_ready,
    input wire             rd_valid,
    input wire [WIDTH-1:0] rd_data,
    input wire             full,
    input wire [      5:0] level
);

  wire read_fire = rd_valid && rd_ready;

  a_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> level == 6'd0)
  else $error("sync_fifo: level %0d after reset", level);

  // A write without room would overwrite the oldest entry: the writer must not do it.
  a_no_write_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_room)
  else $error("sync_fifo: write without room (level %0d)", level);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH)
  else $error("sync_fifo: level %0d above DEPTH %0d", level, DEPTH);

  // Room is decided from registers only: in the same cycle it does not depend on rd_ready.
  a_room_rule :
  assert property (@(posedge clk) disable iff (!rst_n) wr_room == (32'(level) < DEPTH))
  else $error("sync_fifo: wr_room %0b at level %0d rd_ready %0b", wr_room, level, rd_ready);

  a_room_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> $stable(wr_room) || $changed(level))
  else $error("sync_fifo: wr_room changed with the level held");

  c_full_with_read :
  cover property (@(posedge clk) disable iff (!rst_n) full && rd_ready);

  a_full_rule :
  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(level) == DEPTH))
  else $error("sync_fifo: full %0b at level %0d", full, level);

  a_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == ((level != 6'd0) || wr_en))
  else $error("sync_fifo: rd_valid %0b at level %0d wr_en %0b", rd_valid, level, wr_en);

  a_write_through_data :
  assert property (@(posedge clk) disable iff (!rst_n) (level == 6'd0) && wr_en |->
      rd_data == wr_data)
  else $error("sync_fifo: write-through data differs from the written word");

  a_level_up :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !read_fire |=> level == $past(
      level
  ) + 6'd1)
  else $error("sync_fifo: level did not rise on a write");

  a_level_down :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en && read_fire |=> level == $past(
      level
  ) - 6'd1)
  else $error("sync_fifo: level did not fall on a read");

  // Both or neither: the level holds, including a write-through when empty.
  a_level_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en == read_fire |=> $stable(level))
  else $error("sync_fifo: level changed without a net write or read");

endmodule

bind apron_sync_fifo apron_sync_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sync_fifo_sva (.*);
