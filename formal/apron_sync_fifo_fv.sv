// Formal harness of apron_sync_fifo over apron_ram_1r1w (doc/spec.rst, "FIFO and stream"):
// free writer, reader and reset, and the properties as immediate assertions for sby: the level
// is writes minus reads, no overflow and no underflow, room and full from the level alone, and
// order and data kept, by the tagged-data argument: one write chosen freely is followed to the
// read whose ordinal matches its own, which must return its data. Only the ports are observed.
module apron_sync_fifo_fv #(
    parameter integer WIDTH = 2,
    parameter integer DEPTH = 5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_ready,
    // Chooses the write to follow.
    input wire             f_pick
);

  wire             wr_room;
  wire             rd_valid;
  wire [WIDTH-1:0] rd_data;
  wire             full;
  wire [      5:0] level;

  apron_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sync_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_room (wr_room),
      .rd_ready(rd_ready),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .full    (full),
      .level   (level)
  );

  // ------------------------------------------------------------------ environment
  // Nothing is assumed of the writer: a write without room (a protocol error of the writer)
  // must simply not be taken. The run starts in reset; reset in operation is free.
  reg f_past_valid = 1'b0;
  always @(posedge clk) f_past_valid <= 1'b1;

  always @(*) if (!f_past_valid) assume (!rst_n);

  // ------------------------------------------------------------------ shadow model
  // Words taken minus words read (7 bits, so that an underflow shows as a bound breach), and
  // the followed word: its data and the number of words ahead of it.
  localparam [6:0] F_DEPTH = DEPTH[6:0];

  reg  [      6:0] f_level;
  reg              f_following;
  reg  [WIDTH-1:0] f_data;
  reg  [      6:0] f_ahead;
  // For the covers only: words ahead of the followed one when written, and writes since reset.
  reg  [      6:0] f_start_ahead;
  reg  [      6:0] f_writes;
  reg  [      6:0] f_start_writes;

  wire             f_write = wr_en && wr_room;
  wire             f_read = rd_valid && rd_ready;
  wire             f_start = f_write && f_pick && !f_following;
  // Words ahead of the followed one at this cycle's read, and whether this read returns it.
  wire [      6:0] f_ahead_now = f_start ? f_level : f_ahead;
  wire             f_its_turn = (f_following || f_start) && f_read && f_ahead_now == 7'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_level     <= 7'd0;
      f_following <= 1'b0;
      f_ahead     <= 7'd0;
    end else begin
      f_level <= f_level + {6'd0, f_write} - {6'd0, f_read};
      if (f_its_turn) begin
        f_following <= 1'b0;
      end else if (f_following || f_start) begin
        f_following <= 1'b1;
        f_ahead     <= f_ahead_now - {6'd0, f_read};
      end
    end
    if (f_start) begin
      f_data         <= wr_data;
      f_start_ahead  <= f_level;
      f_start_writes <= f_writes;
    end
    if (!rst_n) f_writes <= 7'd0;
    else if (f_write && f_writes != 7'h7F) f_writes <= f_writes + 7'd1;
  end

  wire [WIDTH-1:0] f_expected = f_start ? wr_data : f_data;

  // ------------------------------------------------------------------ properties
  always @(*) begin
    if (f_past_valid && rst_n) begin
      // Level is writes minus reads; a write-through word passes with the level at zero.
      a_level_exact : assert ({1'b0, level} == f_level);
      a_no_overflow : assert (f_level <= F_DEPTH);
      // Room and full from the level register alone, never from the reader's ready.
      a_room_rule : assert (wr_room == (f_level < F_DEPTH));
      a_full_rule : assert (full == (f_level == F_DEPTH));
      // No underflow: data is offered only when a word is stored or being written.
      a_valid_rule : assert (rd_valid == (f_level != 7'd0 || wr_en));
      // Order and data: the read whose ordinal is the followed word's returns its data.
      a_order_kept : assert (!f_its_turn || rd_data == f_expected);
      a_followed_stored : assert (!f_following || f_ahead < f_level);
    end
  end

`ifdef FV_LEMMAS
  // Lemmas for k-induction at the larger depths, where abc pdr does not find the invariant
  // through the ports: the pointers and the followed word's slot in the storage (hierarchical
  // references, read by read_slang). They are proved with the rest, so they assume nothing.
  reg  [5:0] f_slot;
  wire [6:0] f_rd_ptr = {1'b0, u_sync_fifo.rd_ptr_reg};
  wire [6:0] f_wr_ptr = {1'b0, u_sync_fifo.wr_ptr_reg};
  wire [6:0] f_wr_sum = f_rd_ptr + {1'b0, level};
  wire [6:0] f_slot_sum = f_rd_ptr + f_ahead;

  always @(posedge clk) if (f_start) f_slot <= u_sync_fifo.wr_ptr_reg;

  always @(*) begin
    if (f_past_valid && rst_n) begin
      a_lemma_rd_ptr : assert (f_rd_ptr < F_DEPTH);
      a_lemma_wr_ptr : assert (f_wr_ptr == (f_wr_sum >= F_DEPTH ? f_wr_sum - F_DEPTH : f_wr_sum));
      if (f_following) begin
        a_lemma_slot :
        assert ({1'b0, f_slot} == (f_slot_sum >= F_DEPTH ? f_slot_sum - F_DEPTH : f_slot_sum));
        a_lemma_stored : assert (u_sync_fifo.u_ram.mem_reg[f_slot] == f_data);
      end
    end
  end
`endif

  // ------------------------------------------------------------------ reachability
  always @(posedge clk) begin
    if (f_past_valid && rst_n) begin
      c_full : cover (full && rd_ready);
      c_followed_last_slot : cover (f_its_turn && f_following && f_start_ahead == F_DEPTH - 7'd1);
      c_write_through : cover (f_its_turn && f_start);
      // The followed word sits in a slot used before: the pointers have wrapped.
      c_wrap : cover (f_its_turn && f_following && f_start_writes >= F_DEPTH);
    end
  end

endmodule
