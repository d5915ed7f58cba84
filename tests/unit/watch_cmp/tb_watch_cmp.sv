// Unit test of apron_watch_cmp against a reference of doc/watch.rst, "Comparators": every
// source and mode at the range edges A - 1, A, B - 1, B, masks, WB with rd 0, disabled, the
// reserved codes, then random vectors around the edges on a fixed seed.
module tb_watch_cmp;
  parameter int XLEN = 32;

  logic            enable;
  logic [     2:0] cfg_src;
  logic [     1:0] cfg_mode;
  logic [     4:0] cfg_rd;
  logic [XLEN-1:0] cfg_a;
  logic [XLEN-1:0] cfg_b;
  logic            cap_fetch_valid;
  logic [XLEN-1:0] cap_fetch_pc;
  logic            cap_decode_fire;
  logic [XLEN-1:0] cap_decode_pc;
  logic            retire_valid;
  logic            head_valid;
  logic [XLEN-1:0] head_pc;
  logic            cap_exec_fire;
  logic            cap_exec_kill;
  logic            cap_exec_redirect;
  logic [XLEN-1:0] cap_exec_target;
  logic            cap_wb_en;
  logic [     4:0] cap_wb_rd;
  logic [XLEN-1:0] cap_wb_data;
  logic            cap_dmem_valid;
  logic            cap_dmem_write;
  wire             hit;
  wire  [XLEN-1:0] event_pc;
  wire             event_pc_valid;

  apron_watch_cmp #(
      .XLEN(XLEN)
  ) u_dut (
      .enable           (enable),
      .cfg_src          (cfg_src),
      .cfg_mode         (cfg_mode),
      .cfg_rd           (cfg_rd),
      .cfg_a            (cfg_a),
      .cfg_b            (cfg_b),
      .cap_fetch_valid  (cap_fetch_valid),
      .cap_fetch_pc     (cap_fetch_pc),
      .cap_decode_fire  (cap_decode_fire),
      .cap_decode_pc    (cap_decode_pc),
      .retire_valid     (retire_valid),
      .head_valid       (head_valid),
      .head_pc          (head_pc),
      .cap_exec_fire    (cap_exec_fire),
      .cap_exec_kill    (cap_exec_kill),
      .cap_exec_redirect(cap_exec_redirect),
      .cap_exec_target  (cap_exec_target),
      .cap_wb_en        (cap_wb_en),
      .cap_wb_rd        (cap_wb_rd),
      .cap_wb_data      (cap_wb_data),
      .cap_dmem_valid   (cap_dmem_valid),
      .cap_dmem_write   (cap_dmem_write),
      .hit              (hit),
      .event_pc         (event_pc),
      .event_pc_valid   (event_pc_valid)
  );

  int errors = 0;
  int checks = 0;
  int hits_seen  [8][4];
  int misses_seen[8][4];

  // ------------------------------------------------------------------ reference
  typedef struct {
    bit hit;
    bit [XLEN-1:0] pc;
    bit pc_valid;
  } expect_t;

  function automatic expect_t reference();
    expect_t e;
    bit event_happens, is_match, always_matches;
    bit [XLEN-1:0] value, pc;
    bit pc_known;
    always_matches = 1'b0;
    value = '0;
    pc = head_pc;
    pc_known = head_valid;
    case (cfg_src)
      3'd0: begin
        event_happens = cap_fetch_valid;
        value = cap_fetch_pc;
        pc = cap_fetch_pc;
        pc_known = 1'b1;
      end
      3'd1: begin
        event_happens = cap_decode_fire;
        value = cap_decode_pc;
        pc = cap_decode_pc;
        pc_known = 1'b1;
      end
      3'd2: begin
        event_happens = retire_valid;
        value = head_pc;
        pc_known = 1'b1;
      end
      3'd3: begin
        event_happens = cap_exec_fire && cap_exec_redirect && !cap_exec_kill;
        value = cap_exec_target;
      end
      3'd4, 3'd5: begin
        event_happens = cap_wb_en && cap_wb_rd == cfg_rd && cfg_rd != 5'd0;
        value = cap_wb_data;
        always_matches = cfg_src == 3'd5;
        pc_known = cap_exec_fire && !cap_exec_kill && head_valid;
      end
      3'd6: begin
        event_happens = cap_dmem_valid && cap_dmem_write && head_valid;
        value = head_pc;
        pc_known = 1'b1;
      end
      default: event_happens = 1'b0;
    endcase
    case (cfg_mode)
      2'd0: is_match = ((value ^ cfg_a) & cfg_b) == '0;
      2'd1: is_match = cfg_a <= value && value < cfg_b;
      2'd2: is_match = value < cfg_a || value >= cfg_b;
      default: is_match = 1'b0;
    endcase
    e.hit = enable && event_happens && (always_matches || is_match);
    e.pc_valid = event_happens && pc_known;
    e.pc = e.pc_valid ? pc : '0;
    return e;
  endfunction

  task automatic check(input string what);
    expect_t e;
    // the queue's retire is exactly a completion without kill with a known head
    retire_valid = cap_exec_fire && !cap_exec_kill && head_valid;
    #1;
    e = reference();
    checks++;
    if (hit !== e.hit || event_pc_valid !== e.pc_valid || event_pc !== e.pc) begin
      errors++;
      if (errors <= 20)
        $display(
            "ERROR %s: src %0d mode %0d rd %0d en %b A %h B %h: hit %b pc %h valid %b, expected hit %b pc %h valid %b",
            what,
            cfg_src,
            cfg_mode,
            cfg_rd,
            enable,
            cfg_a,
            cfg_b,
            hit,
            event_pc,
            event_pc_valid,
            e.hit,
            e.pc,
            e.pc_valid
        );
    end
    if (cfg_mode != 2'd3 && cfg_src != 3'd7) begin
      if (e.hit) hits_seen[cfg_src][cfg_mode]++;
      else misses_seen[cfg_src][cfg_mode]++;
    end
  endtask

  // ------------------------------------------------------------------ stimulus helpers
  int unsigned rng_state = 32'h2545_F491;
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction
  function automatic logic [XLEN-1:0] rnd_x();
    return XLEN'({rnd(), rnd()});
  endfunction

  task automatic quiet();
    cap_fetch_valid = 1'b0;
    cap_decode_fire = 1'b0;
    retire_valid = 1'b0;
    head_valid = 1'b0;
    cap_exec_fire = 1'b0;
    cap_exec_kill = 1'b0;
    cap_exec_redirect = 1'b0;
    cap_wb_en = 1'b0;
    cap_dmem_valid = 1'b0;
    cap_dmem_write = 1'b0;
    cap_fetch_pc = rnd_x();
    cap_decode_pc = rnd_x();
    head_pc = rnd_x();
    cap_exec_target = rnd_x();
    cap_wb_rd = 5'(rnd());
    cap_wb_data = rnd_x();
  endtask

  // Makes the source's event happen with the given value (and a known head).
  task automatic present(input logic [XLEN-1:0] value);
    quiet();
    case (cfg_src)
      3'd0: begin
        cap_fetch_valid = 1'b1;
        cap_fetch_pc = value;
      end
      3'd1: begin
        cap_decode_fire = 1'b1;
        cap_decode_pc   = value;
      end
      3'd2: begin
        cap_exec_fire = 1'b1;
        head_valid = 1'b1;
        retire_valid = 1'b1;
        head_pc = value;
      end
      3'd3: begin
        cap_exec_fire = 1'b1;
        cap_exec_redirect = 1'b1;
        head_valid = 1'b1;
        retire_valid = 1'b1;
        cap_exec_target = value;
      end
      3'd4, 3'd5: begin
        cap_exec_fire = 1'b1;
        head_valid = 1'b1;
        retire_valid = 1'b1;
        cap_wb_en = 1'b1;
        cap_wb_rd = cfg_rd;
        cap_wb_data = value;
      end
      3'd6: begin
        cap_dmem_valid = 1'b1;
        cap_dmem_write = 1'b1;
        head_valid = 1'b1;
        head_pc = value;
      end
      default: ;
    endcase
  endtask

  // The edges A - 1, A, B - 1, B (and the ends of the range) for the current A and B.
  task automatic edges(input string what);
    logic [XLEN-1:0] points[8];
    points = '{cfg_a - 1, cfg_a, cfg_a + 1, cfg_b - 1, cfg_b, cfg_b + 1, '0, '1};
    foreach (points[k]) begin
      present(points[k]);
      check($sformatf("%s value %h", what, points[k]));
    end
  endtask

  initial begin
    logic [XLEN-1:0] a_values[6];
    logic [XLEN-1:0] spans[5];
    logic [XLEN-1:0] masks[6];
    enable = 1'b1;
    cfg_rd = 5'd5;
    cfg_a = '0;
    cfg_b = '0;
    cfg_src = 3'd0;
    cfg_mode = 2'd0;
    quiet();
    a_values = '{
        XLEN'(32'h0000_1000),
        XLEN'(32'h8000_0000),
        '0,
        '1,
        XLEN'(1) << (XLEN - 1),
        rnd_x()
    };
    spans = '{XLEN'(1), XLEN'(4), XLEN'(256), '0, XLEN'(-4)};
    masks = '{'1, ~XLEN'(3), ~XLEN'(32'hFF), XLEN'(32'hFFFF_0000), '0, rnd_x()};

    // ---- every source and range mode at the edges, enabled and disabled
    for (int src = 0; src < 7; src++) begin
      for (int mode = 1; mode < 3; mode++) begin
        foreach (a_values[ai]) begin
          foreach (spans[si]) begin
            for (int en = 0; en < 2; en++) begin
              cfg_src = 3'(src);
              cfg_mode = 2'(mode);
              enable = 1'(en);
              cfg_rd = 5'(1 + (rnd() % 31));
              cfg_a = a_values[ai];
              cfg_b = a_values[ai] + spans[si];
              edges($sformatf("range src %0d mode %0d", src, mode));
            end
          end
        end
      end
      // ---- masked equality: bits inside and outside the mask
      foreach (masks[mi]) begin
        cfg_src = 3'(src);
        cfg_mode = 2'd0;
        enable = 1'b1;
        cfg_rd = 5'(1 + (rnd() % 31));
        cfg_a = rnd_x();
        cfg_b = masks[mi];
        present(cfg_a);
        check("masked equal value");
        for (int bit_index = 0; bit_index < XLEN; bit_index += 3) begin
          present(cfg_a ^ (XLEN'(1) << bit_index));
          check($sformatf("masked one bit %0d flipped", bit_index));
        end
        present(cfg_a ^ ~cfg_b);
        check("masked all bits outside the mask flipped");
        edges("masked edges");
      end
    end

    // ---- writeback sources: rd 0, another rd, kill, no head
    for (int src = 4; src < 6; src++) begin
      for (int mode = 0; mode < 4; mode++) begin
        cfg_src = 3'(src);
        cfg_mode = 2'(mode);
        enable = 1'b1;
        cfg_a = '0;
        cfg_b = '1;
        cfg_rd = 5'd0;
        present(XLEN'(5));
        cap_wb_rd = 5'd0;
        check("WB rd 0 configured and written");
        cfg_rd = 5'd7;
        present(XLEN'(5));
        cap_wb_rd = 5'd8;
        check("WB another rd");
        present(XLEN'(5));
        cap_exec_kill = 1'b1;
        check("WB with a killed completion (pc not known)");
        present(XLEN'(5));
        cap_exec_fire = 1'b0;
        retire_valid  = 1'b0;
        check("WB without a completion (pc not known)");
        present(XLEN'(5));
        head_valid   = 1'b0;
        retire_valid = 1'b0;
        check("WB with no known head");
        present(XLEN'(5));
        cap_wb_en = 1'b0;
        check("WB not enabled");
      end
    end

    // ---- event qualifiers of the other sources
    cfg_mode = 2'd0;
    cfg_b = '0;  // empty mask: every value matches
    enable = 1'b1;
    cfg_src = 3'd3;
    present(XLEN'(32'h40));
    cap_exec_kill = 1'b1;
    check("redirect with kill");
    present(XLEN'(32'h40));
    cap_exec_redirect = 1'b0;
    check("completion without redirect");
    present(XLEN'(32'h40));
    head_valid   = 1'b0;
    retire_valid = 1'b0;
    check("redirect with no known head");
    cfg_src = 3'd6;
    present(XLEN'(32'h80));
    cap_dmem_write = 1'b0;
    check("dmem read");
    present(XLEN'(32'h80));
    head_valid = 1'b0;
    check("dmem write with no known head");
    cfg_src = 3'd2;
    present(XLEN'(32'h80));
    cap_exec_kill = 1'b1;
    check("killed completion: no retire");
    present(XLEN'(32'h80));
    head_valid = 1'b0;
    check("completion with no known head: no retire");

    // ---- reserved codes: SRC 7 has no event, MODE 3 never matches (WB_ANY still hits)
    for (int src = 0; src < 8; src++) begin
      cfg_src = 3'(src);
      cfg_mode = 2'd3;
      cfg_rd = 5'd3;
      cfg_a = '0;
      cfg_b = '1;
      present(XLEN'(32'h10));
      check("mode 3");
      cfg_mode = 2'(rnd() % 3);
      present(XLEN'(32'h10));
      check("any mode");
    end

    // ---- random vectors near the edges
    for (int k = 0; k < 40000; k++) begin
      enable = (rnd() % 8) != 0;
      cfg_src = 3'(rnd() % 8);
      cfg_mode = 2'(rnd() % 4);
      cfg_rd = 5'(rnd() % 4);
      cfg_a = (rnd() % 4 == 0) ? rnd_x() : XLEN'(rnd() % 64);
      cfg_b = (rnd() % 4 == 0) ? rnd_x() : cfg_a + XLEN'($signed(rnd() % 16) - 4);
      if (cfg_mode == 2'd0 && rnd() % 2 == 0) cfg_b = ~XLEN'(rnd() % 16);
      cap_fetch_valid = 1'(rnd());
      cap_decode_fire = 1'(rnd());
      head_valid = 1'(rnd());
      cap_exec_fire = 1'(rnd());
      cap_exec_kill = 1'(rnd());
      cap_exec_redirect = 1'(rnd());
      retire_valid = cap_exec_fire && !cap_exec_kill && head_valid;
      cap_wb_en = 1'(rnd());
      cap_wb_rd = 5'(rnd() % 4);
      cap_dmem_valid = 1'(rnd());
      cap_dmem_write = 1'(rnd());
      cap_fetch_pc = cfg_a + XLEN'($signed(rnd() % 8) - 4);
      cap_decode_pc = cfg_b + XLEN'($signed(rnd() % 8) - 4);
      head_pc = (rnd() % 2 == 0) ? cfg_a + XLEN'($signed(rnd() % 4) - 2) : cfg_b - XLEN'(rnd() % 3);
      cap_exec_target = cfg_b + XLEN'($signed(rnd() % 4) - 2);
      cap_wb_data = cfg_a + XLEN'($signed(rnd() % 4) - 2);
      check("random");
    end

    for (int src = 0; src < 7; src++)
    for (int mode = 0; mode < 3; mode++)
    if (hits_seen[src][mode] == 0 || misses_seen[src][mode] == 0) begin
      errors++;
      $display("ERROR coverage: source %0d mode %0d hits %0d misses %0d", src, mode,
               hits_seen[src][mode], misses_seen[src][mode]);
    end
    $display("tb_watch_cmp XLEN %0d: %0d checks, %0d errors", XLEN, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
