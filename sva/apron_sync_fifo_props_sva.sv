// Bound checker of apron_sync_fifo's proved properties (formal/apron_sync_fifo_fv.sv proves them
// unbounded): the level is writes minus reads, no overflow or underflow, room and full from the
// level alone, and order and data kept, checked here on every word against a queue
// (doc/spec.rst, "FIFO and stream").
module apron_sync_fifo_props_sva #(
    parameter integer WIDTH = 129,
    parameter integer DEPTH = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_room,
    input logic             rd_ready,
    input logic             rd_valid,
    input logic [WIDTH-1:0] rd_data,
    input logic             full,
    input logic [      5:0] level
);

  // Words taken and not yet read, oldest first; a write without room is not taken.
  logic [WIDTH-1:0] stored[$];
  logic [WIDTH-1:0] expected_word;

  wire word_in = wr_en && wr_room;
  wire word_out = rd_valid && rd_ready;

  always_comb expected_word = (stored.size() != 0) ? stored[0] : wr_data;

  // Queue operations act at once, so the size is taken before either of them.
  always_ff @(posedge clk) begin
    int held;
    held = stored.size();
    if (!rst_n) begin
      stored.delete();
    end else begin
      if (word_out && held != 0) void'(stored.pop_front());
      // A write-through word is read in its own cycle and never held.
      if (word_in && !(word_out && held == 0)) stored.push_back(wr_data);
    end
  end

  a_props_level_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) == stored.size())
  else $error("sync_fifo: level %0d, words held %0d", level, stored.size());

  a_props_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH)
  else $error("sync_fifo: level %0d above %0d entries", level, DEPTH);

  a_props_room_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_room == (32'(level) < DEPTH) && full == (32'(level) == DEPTH))
  else $error("sync_fifo: room %0b full %0b at level %0d", wr_room, full, level);

  // No underflow: data is offered only when a word is held or being written.
  a_props_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (level != 6'd0 || wr_en))
  else $error("sync_fifo: rd_valid %0b at level %0d", rd_valid, level);

  // Order and data: every read returns the oldest word taken (write-through when empty).
  a_props_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n) word_out |-> rd_data == expected_word)
  else $error("sync_fifo: read returned a word out of order");

endmodule

bind apron_sync_fifo apron_sync_fifo_props_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sync_fifo_props_sva (.*);
