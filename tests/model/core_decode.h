/* RV32I/RV64I decode after the specification's decode table, shared by the core model and its self-test. */
#ifndef APRON_CORE_DECODE_H
#define APRON_CORE_DECODE_H
#include <stdint.h>

/* Kind codes as in the specification's decode section. */
enum {
    CORE_KIND_OTHER   = 0,
    CORE_KIND_LOAD    = 1,
    CORE_KIND_STORE   = 2,
    CORE_KIND_BRANCH  = 3,
    CORE_KIND_JAL     = 4,
    CORE_KIND_JALR    = 5,
    CORE_KIND_SYSTEM  = 6,
    CORE_KIND_UNKNOWN = 7
};

typedef struct {
    int      kind;
    int      rs1;       /* source index, -1 when the format reads none */
    int      rs2;
    int      rd;        /* destination index, 0 when none: x0 is no destination */
    int64_t  imm;       /* the format's immediate, sign-extended (the static offset of BRANCH and JAL) */
    unsigned opcode;
    unsigned funct3;
} core_decoded_t;

void core_decode(uint32_t instr, int xlen, core_decoded_t *out);

#endif
