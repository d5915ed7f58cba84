// Unit test of apron_rv_decode: directed encodings, every opcode/funct3/funct7 variant, the
// illegal holes and random words, all compared with the table-driven reference decode.
`include "apron_defs.vh"
module tb_rv_decode #(
    parameter int XLEN  = 32,
    parameter int NREGS = 32
);
  import rv_decode_ref_pkg::*;

  logic [31:0] instr;
  logic        dec_known;
  logic [ 2:0] dec_kind;
  logic [ 4:0] dec_rs1;
  logic        dec_rs1_used;
  logic [ 4:0] dec_rs2;
  logic        dec_rs2_used;
  logic [ 4:0] dec_rd;
  logic        dec_rd_used;
  logic [20:0] dec_offset;

  apron_rv_decode #(
      .XLEN (XLEN),
      .NREGS(NREGS)
  ) dut (
      .instr       (instr),
      .dec_known   (dec_known),
      .dec_kind    (dec_kind),
      .dec_rs1     (dec_rs1),
      .dec_rs1_used(dec_rs1_used),
      .dec_rs2     (dec_rs2),
      .dec_rs2_used(dec_rs2_used),
      .dec_rd      (dec_rd),
      .dec_rd_used (dec_rd_used),
      .dec_offset  (dec_offset)
  );

  int unsigned vector_count = 0;
  int unsigned known_count = 0;
  logic [31:0] rng_state;

  // xorshift32: fixed-seed stimulus that does not depend on the simulator's generator.
  function automatic logic [31:0] rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  task automatic fail(string signal_name, logic [31:0] expected, logic [31:0] got,
                      string context_text);
    $fatal(1, "vector %0d (instr %08h, %s): %s expected %0h got %0h", vector_count, instr,
           context_text, signal_name, expected, got);
  endtask

  // Apply one word and compare every output the specification defines for it.
  task automatic check_word(logic [31:0] word, string context_text);
    decode_t expected;
    instr = word;
    #1;
    vector_count++;
    expected = ref_decode(word, XLEN, NREGS);
    if (expected.known) known_count++;
    if (dec_known !== expected.known)
      fail("dec_known", 32'(expected.known), 32'(dec_known), context_text);
    if (dec_kind !== expected.kind)
      fail("dec_kind", 32'(expected.kind), 32'(dec_kind), context_text);
    if (dec_rs1_used !== expected.rs1_used)
      fail("dec_rs1_used", 32'(expected.rs1_used), 32'(dec_rs1_used), context_text);
    if (dec_rs2_used !== expected.rs2_used)
      fail("dec_rs2_used", 32'(expected.rs2_used), 32'(dec_rs2_used), context_text);
    if (dec_rd_used !== expected.rd_used)
      fail("dec_rd_used", 32'(expected.rd_used), 32'(dec_rd_used), context_text);
    // Index fields only mean something where the format uses them.
    if (expected.rs1_used && dec_rs1 !== expected.rs1)
      fail("dec_rs1", 32'(expected.rs1), 32'(dec_rs1), context_text);
    if (expected.rs2_used && dec_rs2 !== expected.rs2)
      fail("dec_rs2", 32'(expected.rs2), 32'(dec_rs2), context_text);
    if (expected.rd_used && dec_rd !== expected.rd)
      fail("dec_rd", 32'(expected.rd), 32'(dec_rd), context_text);
    if (dec_offset !== expected.offset)
      fail("dec_offset", 32'(expected.offset), 32'(dec_offset), context_text);
  endtask

  typedef struct {
    logic [31:0] word;
    logic        known;
    logic [2:0]  kind;
    int          rs1;     // -1: not used
    int          rs2;
    int          rd;      // 0: no destination
    logic [20:0] offset;
    string       name;
  } directed_t;

  task automatic check_directed(directed_t vector);
    string name = vector.name;
    check_word(vector.word, name);
    if (dec_known !== vector.known)
      fail("dec_known (directed)", 32'(vector.known), 32'(dec_known), name);
    if (dec_kind !== vector.kind)
      fail("dec_kind (directed)", 32'(vector.kind), 32'(dec_kind), name);
    if (dec_offset !== vector.offset)
      fail("dec_offset (directed)", 32'(vector.offset), 32'(dec_offset), name);
    if (vector.known) begin
      if (dec_rs1_used !== (vector.rs1 >= 0))
        fail("dec_rs1_used (directed)", 32'(vector.rs1 >= 0), 32'(dec_rs1_used), name);
      if (dec_rs2_used !== (vector.rs2 >= 0))
        fail("dec_rs2_used (directed)", 32'(vector.rs2 >= 0), 32'(dec_rs2_used), name);
      if (dec_rd_used !== (vector.rd > 0))
        fail("dec_rd_used (directed)", 32'(vector.rd > 0), 32'(dec_rd_used), name);
      if (vector.rs1 >= 0 && dec_rs1 !== 5'(vector.rs1))
        fail("dec_rs1 (directed)", 32'(vector.rs1), 32'(dec_rs1), name);
      if (vector.rs2 >= 0 && dec_rs2 !== 5'(vector.rs2))
        fail("dec_rs2 (directed)", 32'(vector.rs2), 32'(dec_rs2), name);
      if (vector.rd > 0 && dec_rd !== 5'(vector.rd))
        fail("dec_rd (directed)", 32'(vector.rd), 32'(dec_rd), name);
    end else if (dec_rs1_used || dec_rs2_used || dec_rd_used) begin
      fail("used bits of an unknown instruction", 0, 32'({dec_rs1_used, dec_rs2_used, dec_rd_used}),
           name);
    end
  endtask

  // Directed words with values worked out by hand from the ISA manual, independent of the
  // table; built as data so that one loop applies them.
  class directed_list;
    static directed_t vectors[$];

    static function void add(logic [31:0] word, logic known, logic [2:0] kind, int rs1, int rs2,
                             int rd, logic [20:0] offset, string name);
      vectors.push_back('{word, known, kind, rs1, rs2, rd, offset, name});
    endfunction

    static function void unknown(logic [31:0] word, string name);
      add(word, 1'b0, `APRON_KIND_UNKNOWN, -1, -1, -1, 21'd0, name);
    endfunction

    static function void build(bit is64, bit regs16);
      add(32'h00100093, 1, `APRON_KIND_OTHER, 0, -1, 1, 0, "addi x1, x0, 1");
      add(32'h00208033, 1, `APRON_KIND_OTHER, 1, 2, 0, 0, "add x0, x1, x2");
      add(32'h40f70733, 1, `APRON_KIND_OTHER, 14, 15, 14, 0, "sub x14, x14, x15");
      add(32'hfe208ee3, 1, `APRON_KIND_BRANCH, 1, 2, -1, 21'h1ffffc, "beq x1, x2, -4");
      add(32'h7e209fe3, 1, `APRON_KIND_BRANCH, 1, 2, -1, 21'h000ffe, "bne x1, x2, +4094");
      add(32'h80000063, 1, `APRON_KIND_BRANCH, 0, 0, -1, 21'h1ff000, "beq x0, x0, -4096");
      add(32'h001000ef, 1, `APRON_KIND_JAL, -1, -1, 1, 21'h000800, "jal x1, +2048");
      add(32'h8000006f, 1, `APRON_KIND_JAL, -1, -1, 0, 21'h100000, "jal x0, -1048576");
      add(32'h7ffff06f, 1, `APRON_KIND_JAL, -1, -1, 0, 21'h0ffffe, "jal x0, +1048574");
      add(32'h0040006f, 1, `APRON_KIND_JAL, -1, -1, 0, 21'h000004, "jal x0, +4");
      add(32'h000080e7, 1, `APRON_KIND_JALR, 1, -1, 1, 0, "jalr x1, 0(x1)");
      add(32'h00012283, 1, `APRON_KIND_LOAD, 2, -1, 5, 0, "lw x5, 0(x2)");
      add(32'h00512423, 1, `APRON_KIND_STORE, 2, 5, -1, 0, "sw x5, 8(x2)");
      add(32'h123450b7, 1, `APRON_KIND_OTHER, -1, -1, 1, 0, "lui x1, 0x12345");
      add(32'h00000517, 1, `APRON_KIND_OTHER, -1, -1, 10, 0, "auipc x10, 0");
      add(32'h0ff0000f, 1, `APRON_KIND_OTHER, -1, -1, -1, 0, "fence");
      add(32'hffff8f8f, 1, `APRON_KIND_OTHER, -1, -1, -1, 0, "fence with every other field set");
      add(32'h00000073, 1, `APRON_KIND_SYSTEM, -1, -1, -1, 0, "ecall");
      add(32'h00100073, 1, `APRON_KIND_SYSTEM, -1, -1, -1, 0, "ebreak");
      add(32'h41f0d093, 1, `APRON_KIND_OTHER, 1, -1, 1, 0, "srai x1, x1, 31");
      // RV64-only encodings and the sixth shift-amount bit.
      add(32'h00013083, is64, is64 ? `APRON_KIND_LOAD : `APRON_KIND_UNKNOWN, 2, -1, 1, 0,
          "ld x1, 0(x2)");
      add(32'h00016083, is64, is64 ? `APRON_KIND_LOAD : `APRON_KIND_UNKNOWN, 2, -1, 1, 0,
          "lwu x1, 0(x2)");
      add(32'h00113023, is64, is64 ? `APRON_KIND_STORE : `APRON_KIND_UNKNOWN, 2, 1, -1, 0,
          "sd x1, 0(x2)");
      add(32'h02009093, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 1, -1, 1, 0,
          "slli x1, x1, 32");
      add(32'h4200d093, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 1, -1, 1, 0,
          "srai x1, x1, 32");
      add(32'h0010809b, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 1, -1, 1, 0,
          "addiw x1, x1, 1");
      add(32'h41f0d09b, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 1, -1, 1, 0,
          "sraiw x1, x1, 31");
      add(32'h402080bb, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 1, 2, 1, 0,
          "subw x1, x1, x2");
      add(32'h002090bb, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 1, 2, 1, 0,
          "sllw x1, x1, x2");
      // NREGS 16: an index of 16 or more in a used field makes the instruction unknown.
      add(32'h00001a37, !regs16, regs16 ? `APRON_KIND_UNKNOWN : `APRON_KIND_OTHER, -1, -1, 20, 0,
          "lui x20, 1");
      add(32'h000a0093, !regs16, regs16 ? `APRON_KIND_UNKNOWN : `APRON_KIND_OTHER, 20, -1, 1, 0,
          "addi x1, x20, 0");
      add(32'h01f08063, !regs16, regs16 ? `APRON_KIND_UNKNOWN : `APRON_KIND_BRANCH, 1, 31, -1,
          21'd0, "beq x1, x31, 0");
      add(32'h01e0a023, !regs16, regs16 ? `APRON_KIND_UNKNOWN : `APRON_KIND_STORE, 1, 30, -1, 0,
          "sw x30, 0(x1)");
      add(32'h010007ef, 1, `APRON_KIND_JAL, -1, -1, 15, 21'h10, "jal x15, +16");
      add(32'h0100086f, !regs16, regs16 ? `APRON_KIND_UNKNOWN : `APRON_KIND_JAL, -1, -1, 16,
          regs16 ? 21'd0 : 21'h10, "jal x16, +16");
      // Illegal and non-base encodings.
      unknown(32'h00000000, "all zero");
      unknown(32'hffffffff, "all ones");
      unknown(32'h00000001, "c.nop (compressed)");
      unknown(32'h00100092, "addi with instr[1:0] = 10");
      unknown(32'h00100091, "addi with instr[1:0] = 01");
      unknown(32'h00100090, "addi with instr[1:0] = 00");
      unknown(32'h34011073, "csrrw");
      unknown(32'hc0002573, "csrrs (rdcycle)");
      unknown(32'h30200073, "mret");
      unknown(32'h10500073, "wfi");
      unknown(32'h00200073, "system imm 2");
      unknown(32'h000000f3, "ecall with rd set");
      unknown(32'h0000100f, "fence.i");
      unknown(32'h023100b3, "mul x1, x2, x3");
      unknown(32'h0220c0b3, "div x1, x1, x2");
      unknown(32'h0220c0bb, "divw x1, x1, x2");
      unknown(32'h1000a0af, "lr.w");
      unknown(32'h00012087, "flw");
      unknown(32'h00112027, "fsw");
      unknown(32'h00208043, "fmadd.s");
      unknown(32'h002080d3, "fadd.s");
      unknown(32'h00001067, "jalr with funct3 001");
      unknown(32'h00002063, "branch funct3 010");
      unknown(32'h00003063, "branch funct3 011");
      unknown(32'h00007003, "load funct3 111");
      unknown(32'h00004023, "store funct3 100");
      unknown(32'h00007023, "store funct3 111");
      unknown(32'h40001013, "slli with imm[11:5] = 0100000");
      unknown(32'h20005013, "srli with imm[11:5] = 0010000");
      unknown(32'h80005013, "srai with imm[11] set");
      unknown(32'h40001033, "sll with funct7 0100000");
      unknown(32'h40002033, "slt with funct7 0100000");
      unknown(32'h40007033, "and with funct7 0100000");
      unknown(32'h80000033, "add with funct7 1000000");
      add(32'h0000101b, is64, is64 ? `APRON_KIND_OTHER : `APRON_KIND_UNKNOWN, 0, -1, 0, 0,
          "slliw x0, x0, 0");
      unknown(32'h0200101b, "slliw with shamt[5] set");
      unknown(32'h0200503b, "srlw with funct7 0000001");
    endfunction
  endclass

  task automatic run_directed();
    directed_list::build(XLEN == 64, NREGS == 16);
    foreach (directed_list::vectors[i]) check_directed(directed_list::vectors[i]);
  endtask

  // Every opcode, funct3 and a spread of funct7 values, with low and high register fields.
  task automatic run_sweep();
    logic [6:0] funct7_choices[10] = '{
        7'h00,
        7'h20,
        7'h01,
        7'h21,
        7'h10,
        7'h30,
        7'h40,
        7'h7f,
        7'h08,
        7'h02
    };
    for (int opcode = 0; opcode < 128; opcode++) begin
      for (int funct3 = 0; funct3 < 8; funct3++) begin
        foreach (funct7_choices[k]) begin
          for (int fill = 0; fill < 6; fill++) begin
            logic [31:0] word;
            logic [31:0] random_bits;
            random_bits = rng_next();
            word = random_bits;
            // Register fields below 16 for half the words so that NREGS 16 still finds knowns.
            if (fill < 3) word = word & ~32'h01088780;
            word[6:0]   = 7'(opcode);
            word[14:12] = 3'(funct3);
            word[31:25] = funct7_choices[k];
            // shamt[5] lives in instr[25]; half of the words clear it.
            if (fill[0]) word[25] = 1'b0;
            check_word(word, "opcode/funct sweep");
          end
        end
      end
    end
  endtask

  // Every row of the table with random don't-care bits: each must be known when its indices fit.
  task automatic run_table();
    build_table();
    for (int row = 0; row < encoding_table.size(); row++) begin
      for (int n = 0; n < 400; n++) begin
        logic [31:0] word;
        word = (rng_next() & ~encoding_table[row].mask) | encoding_table[row].match;
        if (n[0]) word = word & ~32'h01088780;
        check_word(word, encoding_table[row].name);
      end
    end
  endtask

  task automatic run_random(int count);
    logic [6:0] base_opcodes[13] = '{
        7'h37,
        7'h17,
        7'h6f,
        7'h67,
        7'h63,
        7'h03,
        7'h23,
        7'h13,
        7'h33,
        7'h1b,
        7'h3b,
        7'h0f,
        7'h73
    };
    for (int n = 0; n < count; n++) begin
      logic [31:0] word;
      word = rng_next();
      if (n % 2 == 1) word[6:0] = base_opcodes[rng_next()%13];
      check_word(word, n % 2 == 1 ? "random with a base opcode" : "random word");
    end
  endtask

  initial begin
    #50_000_000;
    $fatal(1, "watchdog: the test did not finish after %0d vectors", vector_count);
  end

  initial begin
    static int seeds[3] = '{32'h1234_5678, 32'h0bad_cafe, 32'h7777_0001};
    $display("tb_rv_decode: XLEN=%0d NREGS=%0d", XLEN, NREGS);
    rng_state = seeds[0];
    run_directed();
    foreach (seeds[s]) begin
      rng_state = seeds[s];
      run_sweep();
      run_table();
      run_random(100_000);
    end
    if (known_count == 0) $fatal(1, "no known instruction was ever decoded");
    $display("tb_rv_decode: %0d vectors, %0d known", vector_count, known_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
