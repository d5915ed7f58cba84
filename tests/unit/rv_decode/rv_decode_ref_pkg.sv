// Reference RV32I/RV64I decode written from the decode table of the block specification.
// Table-driven: one row per legal encoding (fixed fields, base width, kind, register format).
`include "apron_defs.vh"
package rv_decode_ref_pkg;

  // Which register fields an encoding's format uses.
  typedef enum int {
    FMT_NONE,
    FMT_U,  // rd
    FMT_J,  // rd
    FMT_I,  // rs1, rd
    FMT_B,  // rs1, rs2
    FMT_S,  // rs1, rs2
    FMT_R  // rs1, rs2, rd
  } format_e;

  // Which fields besides the opcode an encoding fixes.
  typedef enum int {
    FIX_OPCODE,     // instr[6:0]
    FIX_FUNCT3,     // and instr[14:12]
    FIX_FUNCT7,     // and instr[31:25]
    FIX_FUNCT6,     // and instr[31:26] (RV64 shift immediates: shamt[5] is free)
    FIX_EVERYTHING  // the whole word
  } fixed_e;

  typedef struct {
    string       name;
    logic [31:0] mask;
    logic [31:0] match;
    int          min_xlen;  // 64: RV64I only
    int          max_xlen;  // 32: this form only at RV32
    logic [2:0]  kind;
    format_e     format;
  } encoding_t;

  typedef struct packed {
    logic        known;
    logic [2:0]  kind;
    logic [4:0]  rs1;
    logic        rs1_used;
    logic [4:0]  rs2;
    logic        rs2_used;
    logic [4:0]  rd;
    logic        rd_used;
    logic [20:0] offset;
  } decode_t;

  encoding_t encoding_table[$];

  function automatic void add_row(string name, fixed_e fixed, logic [6:0] funct7,
                                  logic [2:0] funct3, logic [6:0] opcode, int min_xlen,
                                  int max_xlen, logic [2:0] kind, format_e format);
    encoding_t row;
    row.name = name;
    case (fixed)
      FIX_OPCODE: row.mask = 32'h0000_007f;
      FIX_FUNCT3: row.mask = 32'h0000_707f;
      FIX_FUNCT7: row.mask = 32'hfe00_707f;
      FIX_FUNCT6: row.mask = 32'hfc00_707f;
      default: row.mask = 32'hffff_ffff;
    endcase
    row.match = {funct7, 10'd0, funct3, 5'd0, opcode} & row.mask;
    row.min_xlen = min_xlen;
    row.max_xlen = max_xlen;
    row.kind = kind;
    row.format = format;
    encoding_table.push_back(row);
  endfunction

  // The legal encodings of the specification's decode table.
  function automatic void build_table();
    encoding_table.delete();
    add_row("lui", FIX_OPCODE, 0, 0, `APRON_OPC_LUI, 32, 64, `APRON_KIND_OTHER, FMT_U);
    add_row("auipc", FIX_OPCODE, 0, 0, `APRON_OPC_AUIPC, 32, 64, `APRON_KIND_OTHER, FMT_U);
    add_row("jal", FIX_OPCODE, 0, 0, `APRON_OPC_JAL, 32, 64, `APRON_KIND_JAL, FMT_J);
    add_row("jalr", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_JALR, 32, 64, `APRON_KIND_JALR, FMT_I);
    add_row("beq", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_BRANCH, 32, 64, `APRON_KIND_BRANCH, FMT_B);
    add_row("bne", FIX_FUNCT3, 0, 3'b001, `APRON_OPC_BRANCH, 32, 64, `APRON_KIND_BRANCH, FMT_B);
    add_row("blt", FIX_FUNCT3, 0, 3'b100, `APRON_OPC_BRANCH, 32, 64, `APRON_KIND_BRANCH, FMT_B);
    add_row("bge", FIX_FUNCT3, 0, 3'b101, `APRON_OPC_BRANCH, 32, 64, `APRON_KIND_BRANCH, FMT_B);
    add_row("bltu", FIX_FUNCT3, 0, 3'b110, `APRON_OPC_BRANCH, 32, 64, `APRON_KIND_BRANCH, FMT_B);
    add_row("bgeu", FIX_FUNCT3, 0, 3'b111, `APRON_OPC_BRANCH, 32, 64, `APRON_KIND_BRANCH, FMT_B);
    add_row("lb", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_LOAD, 32, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("lh", FIX_FUNCT3, 0, 3'b001, `APRON_OPC_LOAD, 32, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("lw", FIX_FUNCT3, 0, 3'b010, `APRON_OPC_LOAD, 32, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("ld", FIX_FUNCT3, 0, 3'b011, `APRON_OPC_LOAD, 64, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("lbu", FIX_FUNCT3, 0, 3'b100, `APRON_OPC_LOAD, 32, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("lhu", FIX_FUNCT3, 0, 3'b101, `APRON_OPC_LOAD, 32, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("lwu", FIX_FUNCT3, 0, 3'b110, `APRON_OPC_LOAD, 64, 64, `APRON_KIND_LOAD, FMT_I);
    add_row("sb", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_STORE, 32, 64, `APRON_KIND_STORE, FMT_S);
    add_row("sh", FIX_FUNCT3, 0, 3'b001, `APRON_OPC_STORE, 32, 64, `APRON_KIND_STORE, FMT_S);
    add_row("sw", FIX_FUNCT3, 0, 3'b010, `APRON_OPC_STORE, 32, 64, `APRON_KIND_STORE, FMT_S);
    add_row("sd", FIX_FUNCT3, 0, 3'b011, `APRON_OPC_STORE, 64, 64, `APRON_KIND_STORE, FMT_S);
    add_row("addi", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_OP_IMM, 32, 64, `APRON_KIND_OTHER, FMT_I);
    add_row("slti", FIX_FUNCT3, 0, 3'b010, `APRON_OPC_OP_IMM, 32, 64, `APRON_KIND_OTHER, FMT_I);
    add_row("sltiu", FIX_FUNCT3, 0, 3'b011, `APRON_OPC_OP_IMM, 32, 64, `APRON_KIND_OTHER, FMT_I);
    add_row("xori", FIX_FUNCT3, 0, 3'b100, `APRON_OPC_OP_IMM, 32, 64, `APRON_KIND_OTHER, FMT_I);
    add_row("ori", FIX_FUNCT3, 0, 3'b110, `APRON_OPC_OP_IMM, 32, 64, `APRON_KIND_OTHER, FMT_I);
    add_row("andi", FIX_FUNCT3, 0, 3'b111, `APRON_OPC_OP_IMM, 32, 64, `APRON_KIND_OTHER, FMT_I);
    // Shift immediates: RV32 fixes imm[11:5]; RV64 only imm[11:6], shamt[5] being free.
    add_row("slli32", FIX_FUNCT7, 7'b0000000, 3'b001, `APRON_OPC_OP_IMM, 32, 32, `APRON_KIND_OTHER,
            FMT_I);
    add_row("srli32", FIX_FUNCT7, 7'b0000000, 3'b101, `APRON_OPC_OP_IMM, 32, 32, `APRON_KIND_OTHER,
            FMT_I);
    add_row("srai32", FIX_FUNCT7, 7'b0100000, 3'b101, `APRON_OPC_OP_IMM, 32, 32, `APRON_KIND_OTHER,
            FMT_I);
    add_row("slli64", FIX_FUNCT6, 7'b0000000, 3'b001, `APRON_OPC_OP_IMM, 64, 64, `APRON_KIND_OTHER,
            FMT_I);
    add_row("srli64", FIX_FUNCT6, 7'b0000000, 3'b101, `APRON_OPC_OP_IMM, 64, 64, `APRON_KIND_OTHER,
            FMT_I);
    add_row("srai64", FIX_FUNCT6, 7'b0100000, 3'b101, `APRON_OPC_OP_IMM, 64, 64, `APRON_KIND_OTHER,
            FMT_I);
    add_row("add", FIX_FUNCT7, 7'b0000000, 3'b000, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("sub", FIX_FUNCT7, 7'b0100000, 3'b000, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("sll", FIX_FUNCT7, 7'b0000000, 3'b001, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("slt", FIX_FUNCT7, 7'b0000000, 3'b010, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("sltu", FIX_FUNCT7, 7'b0000000, 3'b011, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER,
            FMT_R);
    add_row("xor", FIX_FUNCT7, 7'b0000000, 3'b100, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("srl", FIX_FUNCT7, 7'b0000000, 3'b101, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("sra", FIX_FUNCT7, 7'b0100000, 3'b101, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("or", FIX_FUNCT7, 7'b0000000, 3'b110, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("and", FIX_FUNCT7, 7'b0000000, 3'b111, `APRON_OPC_OP, 32, 64, `APRON_KIND_OTHER, FMT_R);
    add_row("addiw", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_OP_IMM_32, 64, 64, `APRON_KIND_OTHER, FMT_I);
    add_row("slliw", FIX_FUNCT7, 7'b0000000, 3'b001, `APRON_OPC_OP_IMM_32, 64, 64,
            `APRON_KIND_OTHER, FMT_I);
    add_row("srliw", FIX_FUNCT7, 7'b0000000, 3'b101, `APRON_OPC_OP_IMM_32, 64, 64,
            `APRON_KIND_OTHER, FMT_I);
    add_row("sraiw", FIX_FUNCT7, 7'b0100000, 3'b101, `APRON_OPC_OP_IMM_32, 64, 64,
            `APRON_KIND_OTHER, FMT_I);
    add_row("addw", FIX_FUNCT7, 7'b0000000, 3'b000, `APRON_OPC_OP_32, 64, 64, `APRON_KIND_OTHER,
            FMT_R);
    add_row("subw", FIX_FUNCT7, 7'b0100000, 3'b000, `APRON_OPC_OP_32, 64, 64, `APRON_KIND_OTHER,
            FMT_R);
    add_row("sllw", FIX_FUNCT7, 7'b0000000, 3'b001, `APRON_OPC_OP_32, 64, 64, `APRON_KIND_OTHER,
            FMT_R);
    add_row("srlw", FIX_FUNCT7, 7'b0000000, 3'b101, `APRON_OPC_OP_32, 64, 64, `APRON_KIND_OTHER,
            FMT_R);
    add_row("sraw", FIX_FUNCT7, 7'b0100000, 3'b101, `APRON_OPC_OP_32, 64, 64, `APRON_KIND_OTHER,
            FMT_R);
    add_row("fence", FIX_FUNCT3, 0, 3'b000, `APRON_OPC_MISC_MEM, 32, 64, `APRON_KIND_OTHER,
            FMT_NONE);
    // SYSTEM: two exact words; add_row has no field for imm[0], so the match is set whole.
    add_row("ecall", FIX_EVERYTHING, 0, 0, `APRON_OPC_SYSTEM, 32, 64, `APRON_KIND_SYSTEM, FMT_NONE);
    encoding_table[encoding_table.size()-1].match = `APRON_INSTR_ECALL;
    add_row("ebreak", FIX_EVERYTHING, 0, 0, `APRON_OPC_SYSTEM, 32, 64, `APRON_KIND_SYSTEM,
            FMT_NONE);
    encoding_table[encoding_table.size()-1].match = `APRON_INSTR_EBREAK;
  endfunction

  // Index of the row that matches instr at this width, or -1.
  function automatic int find_encoding(logic [31:0] instr, int xlen);
    if (encoding_table.size() == 0) build_table();
    foreach (encoding_table[i]) begin
      if (xlen < encoding_table[i].min_xlen || xlen > encoding_table[i].max_xlen) continue;
      if ((instr & encoding_table[i].mask) == encoding_table[i].match) return i;
    end
    return -1;
  endfunction

  function automatic logic [20:0] branch_offset(logic [31:0] instr);
    logic [12:0] imm13;
    imm13 = {instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
    return {{8{imm13[12]}}, imm13};
  endfunction

  function automatic logic [20:0] jal_offset(logic [31:0] instr);
    return {instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};
  endfunction

  function automatic decode_t ref_decode(logic [31:0] instr, int xlen, int nregs);
    decode_t result;
    int row;
    logic uses_rs1, uses_rs2, uses_rd;
    result = '0;
    result.kind = `APRON_KIND_UNKNOWN;
    result.rs1 = instr[19:15];
    result.rs2 = instr[24:20];
    result.rd = instr[11:7];
    row = find_encoding(instr, xlen);
    if (row < 0) return result;
    uses_rs1 = encoding_table[row].format inside {FMT_I, FMT_B, FMT_S, FMT_R};
    uses_rs2 = encoding_table[row].format inside {FMT_B, FMT_S, FMT_R};
    uses_rd  = encoding_table[row].format inside {FMT_U, FMT_J, FMT_I, FMT_R};
    // Any register index of the format at or above NREGS makes the instruction unknown.
    if (uses_rs1 && int'(instr[19:15]) >= nregs) return result;
    if (uses_rs2 && int'(instr[24:20]) >= nregs) return result;
    if (uses_rd && int'(instr[11:7]) >= nregs) return result;
    result.known = 1'b1;
    result.kind = encoding_table[row].kind;
    result.rs1_used = uses_rs1;
    result.rs2_used = uses_rs2;
    result.rd_used = uses_rd && (instr[11:7] != `APRON_REG_X0);
    if (result.kind == `APRON_KIND_BRANCH) result.offset = branch_offset(instr);
    else if (result.kind == `APRON_KIND_JAL) result.offset = jal_offset(instr);
    return result;
  endfunction

endpackage
