// apron-trace instruction decode: RV32I or RV64I base encodings to kind, sources, destination
// and static branch/JAL offset (block specification, section "Decode"). Combinational.
`include "apron_defs.vh"

module apron_rv_decode #(
    parameter integer XLEN  = 32,
    parameter integer NREGS = 32
) (
    input  wire [             31:0] instr,
    output reg                      dec_known,
    output reg  [`APRON_KIND_W-1:0] dec_kind,
    output wire [              4:0] dec_rs1,
    output reg                      dec_rs1_used,
    output wire [              4:0] dec_rs2,
    output reg                      dec_rs2_used,
    output wire [              4:0] dec_rd,
    output reg                      dec_rd_used,
    output reg  [             20:0] dec_offset
);

  localparam RV64 = (XLEN == 64);
  localparam REGS16 = (NREGS == 16);

  localparam [2:0] F3_000 = 3'b000;
  localparam [2:0] F3_001 = 3'b001;
  localparam [2:0] F3_010 = 3'b010;
  localparam [2:0] F3_011 = 3'b011;
  localparam [2:0] F3_100 = 3'b100;
  localparam [2:0] F3_101 = 3'b101;
  localparam [2:0] F3_110 = 3'b110;
  localparam [6:0] F7_ZERO = 7'b0000000;
  localparam [6:0] F7_ALT = 7'b0100000;
  // RV64 shift immediates take one more shamt bit, so their function field is imm[11:6].
  localparam [5:0] F6_ZERO = 6'b000000;
  localparam [5:0] F6_ALT = 6'b010000;

  wire [ 6:0] opcode;
  wire [ 2:0] funct3;
  wire [ 6:0] funct7;
  wire [ 5:0] funct6;
  wire [20:0] imm_b;
  wire [20:0] imm_j;

  assign opcode  = instr[6:0];
  assign funct3  = instr[14:12];
  assign funct7  = instr[31:25];
  assign funct6  = instr[31:26];
  assign dec_rs1 = instr[19:15];
  assign dec_rs2 = instr[24:20];
  assign dec_rd  = instr[11:7];
  // B-type and J-type immediates, sign-extended to the common 21-bit offset.
  assign imm_b   = {{8{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
  assign imm_j   = {instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};

  // With 16 registers an index with bit 4 set names no register.
  wire rs1_in_range;
  wire rs2_in_range;
  wire rd_in_range;

  assign rs1_in_range = !(REGS16 && dec_rs1[4]);
  assign rs2_in_range = !(REGS16 && dec_rs2[4]);
  assign rd_in_range  = !(REGS16 && dec_rd[4]);

  // Encoding legality and the register fields the format uses, before the range check.
  reg                     legal;
  reg [`APRON_KIND_W-1:0] kind;
  reg                     uses_rs1;
  reg                     uses_rs2;
  reg                     uses_rd;
  reg                     has_offset_b;
  reg                     has_offset_j;

  always @* begin
    legal        = 1'b0;
    kind         = `APRON_KIND_OTHER;
    uses_rs1     = 1'b0;
    uses_rs2     = 1'b0;
    uses_rd      = 1'b0;
    has_offset_b = 1'b0;
    has_offset_j = 1'b0;
    case (opcode)
      `APRON_OPC_LUI, `APRON_OPC_AUIPC: begin
        legal   = 1'b1;
        uses_rd = 1'b1;
      end
      `APRON_OPC_JAL: begin
        legal        = 1'b1;
        kind         = `APRON_KIND_JAL;
        uses_rd      = 1'b1;
        has_offset_j = 1'b1;
      end
      `APRON_OPC_JALR: begin
        legal    = (funct3 == F3_000);
        kind     = `APRON_KIND_JALR;
        uses_rs1 = 1'b1;
        uses_rd  = 1'b1;
      end
      `APRON_OPC_BRANCH: begin
        legal        = (funct3 != F3_010) && (funct3 != F3_011);
        kind         = `APRON_KIND_BRANCH;
        uses_rs1     = 1'b1;
        uses_rs2     = 1'b1;
        has_offset_b = 1'b1;
      end
      `APRON_OPC_LOAD: begin
        legal = (funct3 == F3_000) || (funct3 == F3_001) || (funct3 == F3_010)
             || (funct3 == F3_100) || (funct3 == F3_101)
             || (RV64 && ((funct3 == F3_011) || (funct3 == F3_110)));
        kind = `APRON_KIND_LOAD;
        uses_rs1 = 1'b1;
        uses_rd = 1'b1;
      end
      `APRON_OPC_STORE: begin
        legal = (funct3 == F3_000) || (funct3 == F3_001) || (funct3 == F3_010)
             || (RV64 && (funct3 == F3_011));
        kind = `APRON_KIND_STORE;
        uses_rs1 = 1'b1;
        uses_rs2 = 1'b1;
      end
      `APRON_OPC_OP_IMM: begin
        case (funct3)
          F3_001:  legal = RV64 ? (funct6 == F6_ZERO) : (funct7 == F7_ZERO);
          F3_101: begin
            legal = RV64 ? ((funct6 == F6_ZERO) || (funct6 == F6_ALT))
                         : ((funct7 == F7_ZERO) || (funct7 == F7_ALT));
          end
          default: legal = 1'b1;
        endcase
        uses_rs1 = 1'b1;
        uses_rd  = 1'b1;
      end
      `APRON_OPC_OP: begin
        legal = (funct7 == F7_ZERO)
             || ((funct7 == F7_ALT) && ((funct3 == F3_000) || (funct3 == F3_101)));
        uses_rs1 = 1'b1;
        uses_rs2 = 1'b1;
        uses_rd = 1'b1;
      end
      `APRON_OPC_OP_IMM_32: begin
        case (funct3)
          F3_000:  legal = RV64;
          F3_001:  legal = RV64 && (funct7 == F7_ZERO);
          F3_101:  legal = RV64 && ((funct7 == F7_ZERO) || (funct7 == F7_ALT));
          default: legal = 1'b0;
        endcase
        uses_rs1 = 1'b1;
        uses_rd  = 1'b1;
      end
      `APRON_OPC_OP_32: begin
        case (funct3)
          F3_000, F3_101: legal = RV64 && ((funct7 == F7_ZERO) || (funct7 == F7_ALT));
          F3_001:         legal = RV64 && (funct7 == F7_ZERO);
          default:        legal = 1'b0;
        endcase
        uses_rs1 = 1'b1;
        uses_rs2 = 1'b1;
        uses_rd  = 1'b1;
      end
      `APRON_OPC_MISC_MEM: begin
        // FENCE: its other fields are ignored, so no register field is checked.
        legal = (funct3 == F3_000);
      end
      `APRON_OPC_SYSTEM: begin
        legal = (instr == `APRON_INSTR_ECALL) || (instr == `APRON_INSTR_EBREAK);
        kind  = `APRON_KIND_SYSTEM;
      end
      default: begin
        legal = 1'b0;
      end
    endcase
  end

  always @* begin
    dec_known = legal
             && (!uses_rs1 || rs1_in_range)
             && (!uses_rs2 || rs2_in_range)
             && (!uses_rd || rd_in_range);
    if (dec_known) begin
      dec_kind     = kind;
      dec_rs1_used = uses_rs1;
      dec_rs2_used = uses_rs2;
      // x0 as a destination is no destination; x0 as a source is used but never matches.
      dec_rd_used  = uses_rd && (dec_rd != `APRON_REG_X0);
      if (has_offset_b) begin
        dec_offset = imm_b;
      end else if (has_offset_j) begin
        dec_offset = imm_j;
      end else begin
        dec_offset = 21'd0;
      end
    end else begin
      dec_kind     = `APRON_KIND_UNKNOWN;
      dec_rs1_used = 1'b0;
      dec_rs2_used = 1'b0;
      dec_rd_used  = 1'b0;
      dec_offset   = 21'd0;
    end
  end

endmodule
