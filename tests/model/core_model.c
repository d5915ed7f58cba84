/* Cycle-level two- and three-stage RV32I/RV64I core after "Pipelined RISC-V Processors"
   (sections 1.1, 1.2 and 2.1): it runs an ELF program (once or several passes), drives the tap
   pins every cycle and injects faults on request, keeping their ground truth (class, pin cycle
   and the model's state at the fault). */
#include "core_model.h"
#include "core_decode.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MEM_EXTRA_BYTES   (64u * 1024u)          /* zeroed data region above the program */
#define MEM_LIMIT_BYTES   (64ull * 1024u * 1024u)
#define ELF_LIMIT_BYTES   (64l * 1024 * 1024)
#define INFLIGHT_LIMIT    32                     /* SB_SIZE 8 and SB_SPARE 8 plus headroom for overfill faults */
#define ARMED_LIMIT       256                    /* armed faults not yet fired */
#define MEM_LAT_LIMIT     64
#define LATE_FETCH_EXTRA  2                      /* a late target fetch misses the window by two cycles */
#define BACK_TO_BACK_SPAN 3                      /* cycles past REDIRECT_LAT that make two redirects back to back */
#define PIN_LOOKBACK      4                      /* a fault's pin cycle is at most REDIRECT_LAT after it fired */
#define WRONG_TARGET_SKEW 8                      /* a wrong static target, two instructions past the real one */
#define MISDIRECT_SKEW    4                      /* a misdirected fetch lands one instruction past the target */
#define SPURIOUS_WB_DATA  0x5a5a5a5au
#define STALL_QUEUE_LIMIT 2                      /* a stalled front end's queue behind decode: three wait in all */

enum { MEM_NONE = 0, MEM_LOAD = 1, MEM_STORE = 2 };
/* where the specification's scoreboard puts an issue */
enum { ISSUE_STORED = 0, ISSUE_GAP = 1, ISSUE_FALLBACK = 2 };
/* the front-end stall around a monitor reset: decode and fetch wait, then fetch alone */
enum { STALL_OFF = 0, STALL_DECODE = 1, STALL_FETCH = 2 };

/* What one instruction does, evaluated against the architectural state when it executes. */
typedef struct {
    uint64_t    next_pc;
    int         writes;       /* a register write (rd != x0) */
    uint64_t    value;
    int         mem;
    uint64_t    addr;
    int         size;
    uint64_t    store_data;
    int         ecall;
    const char *error;        /* why it cannot execute, NULL if it can */
} outcome_t;

/* One issued instruction between issue and completion (the core's scoreboard slot). */
typedef struct {
    uint64_t       pc;
    uint32_t       instr;
    unsigned       epoch;
    core_decoded_t dec;
    int            in_load_wait;
    int            wait_left;
    int            untracked;   /* not stored by the specification's scoreboard: in the gap or the fallback */
    int            in_gap;      /* one of the gap's untracked instructions */
    int            spare;       /* issued beyond SB_SIZE into a spare slot (stored, RAW paused) */
    outcome_t      out;
} slot_t;

typedef struct {
    int      valid;
    uint64_t pc;
    uint32_t instr;
    unsigned epoch;
} fetched_t;

/* Facts about the current cycle that later stages of the same cycle need. */
typedef struct {
    int completed;            /* an in-flight instruction completed (killed or not) */
    int completed_rd;
    int completed_kind;
    int dup_fired;
    int fault_used;           /* at most one injected fault per cycle keeps the ground truth unambiguous */
    int redirecting;          /* a right-path completion redirects in this cycle */
} cycle_info_t;

typedef struct {
    fault_kind_t kind;
    uint64_t     not_before;
    int          place;
    int          fired;
} armed_fault_t;

static struct {
    core_config_t  cfg;
    int            loaded;
    uint8_t       *mem;
    uint8_t       *mem_image;        /* memory as loaded, restored at the start of every pass */
    uint64_t       entry;
    int            passes;
    int            pass;
    uint64_t       mem_base;
    uint64_t       mem_size;
    uint64_t       reg[32];          /* XLEN 32 values are kept sign-extended to 64 bits */
    uint64_t       cycle;
    uint64_t       retired;
    uint32_t       rng;
    unsigned       epoch_mask;
    uint64_t       fetch_pc;
    unsigned       fetch_epoch;
    fetched_t      fetched;          /* fetch-to-decode register (fetch-to-execute on two stages) */
    fetched_t      buffered;         /* a redirect's target, fetched behind an old-epoch instruction kept in decode */
    fetched_t      queued[STALL_QUEUE_LIMIT]; /* fetched behind 'fetched' (and before 'buffered') in a stall */
    int            queued_count;
    int            hold_stale;       /* percent: decode waits on an old-epoch instruction while a redirect is pending */
    uint32_t       hold_rng;
    int            stall_phase;      /* STALL_*: which of decode and fetch wait in this cycle */
    int            stall_min_left;   /* STALL_DECODE: cycles before the pipe_empty count starts */
    int            stall_empty_left; /* STALL_DECODE: pipe_empty cycles still to wait */
    int            stall_fetch_left; /* fetch resumes this many cycles after decode */
    int            stall_buffer_free; /* the buffered target may move to decode while fetch waits */
    int            stall_queue_room; /* entries 'queued' may take in this stall (0: fetch waits at once) */
    int            stall_run_left;   /* STALL_DECODE: cycles still to come in which fetch runs on into the queue */
    int            stall_fetch_runs; /* this cycle is one of them */
    uint32_t       stall_rng;
    unsigned       exec_epoch;
    int            halted;
    int            pending;          /* a redirect whose target has not been fetched yet */
    uint64_t       redirect_target;
    uint64_t       target_fetch_cycle;
    int            misdirect;
    slot_t         slot[INFLIGHT_LIMIT];
    int            head;
    int            count;
    int            untracked_mode;   /* STATUS.UNTRACKED on the model's in flight: a gap open or the fallback */
    int            untracked_at_start;
    int            fallback;         /* the specification's fallback: nothing stored until the count is zero */
    int            raw_paused;       /* RAW paused: from an issue beyond SB_SIZE until the count is zero */
    int            raw_paused_at_start;
    int            deep_fill;        /* a deep overfill is issuing towards the untracked mode */
    int            redirects;        /* right-path redirects so far, and the cycles of the last two */
    uint64_t       last_redirect;
    uint64_t       prev_redirect;
    armed_fault_t  armed[ARMED_LIMIT];
    int            armed_count;
    fault_record_t *record;
    int            record_count;
    int            record_room;
    char           error[200];
} core;

/* ---- utilities -------------------------------------------------------------------------- */

static int64_t sign_extend(uint64_t value, int bits)
{
    uint64_t sign = 1ull << (bits - 1);
    value &= (sign << 1) - 1;
    return (int64_t)((value ^ sign) - sign);
}

/* Register representation: at XLEN 32 a value is sign-extended, so 64-bit compares order it right. */
static uint64_t to_reg(uint64_t value)
{
    return core.cfg.xlen == 32 ? (uint64_t)sign_extend(value, 32) : value;
}

/* Address and pin representation: XLEN bits, zero above. */
static uint64_t to_xlen(uint64_t value)
{
    return core.cfg.xlen == 32 ? (value & 0xffffffffull) : value;
}

static uint32_t next_random(void)
{
    uint32_t state = core.rng;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    core.rng = state;
    return state;
}

static void set_error(const char *what, uint64_t pc)
{
    if (core.error[0] == '\0')
        snprintf(core.error, sizeof core.error, "%slot at pc 0x%llx, cycle %llu", what,
                 (unsigned long long)pc, (unsigned long long)core.cycle);
}

static int mem_in_range(uint64_t addr, int size)
{
    return addr >= core.mem_base && addr - core.mem_base <= core.mem_size - (uint64_t)size;
}

static uint64_t mem_read(uint64_t addr, int size)
{
    uint64_t value = 0;
    for (int i = size - 1; i >= 0; i--)
        value = (value << 8) | core.mem[addr - core.mem_base + (uint64_t)i];
    return value;
}

static void mem_write(uint64_t addr, int size, uint64_t value)
{
    for (int i = 0; i < size; i++)
        core.mem[addr - core.mem_base + (uint64_t)i] = (uint8_t)(value >> (8 * i));
}

/* Wrong-path fetches may run off the program; they read as zero, an unknown encoding. */
static uint32_t fetch_word(uint64_t pc)
{
    if ((pc & 3) != 0 || !mem_in_range(pc, 4))
        return 0;
    return (uint32_t)mem_read(pc, 4);
}

/* ---- decode ------------------------------------------------------------------------------ */

void core_decode(uint32_t in, int xlen, core_decoded_t *dec)
{
    unsigned opcode = in & 0x7f;
    unsigned rd     = (in >> 7) & 31;
    unsigned funct3 = (in >> 12) & 7;
    unsigned rs1    = (in >> 15) & 31;
    unsigned rs2    = (in >> 20) & 31;
    unsigned funct7 = in >> 25;
    unsigned imm_hi6 = in >> 26;          /* imm[11:6] of a 64-bit shift */
    int known = 0;
    int use_rs1 = 0, use_rs2 = 0, use_rd = 0;

    dec->kind   = CORE_KIND_UNKNOWN;
    dec->imm    = 0;
    dec->opcode = opcode;
    dec->funct3 = funct3;

    switch (opcode) {
    case 0x37: /* LUI */
    case 0x17: /* AUIPC */
        known = 1; dec->kind = CORE_KIND_OTHER; use_rd = 1;
        dec->imm = sign_extend(in & 0xfffff000u, 32);
        break;
    case 0x6f: /* JAL */
        known = 1; dec->kind = CORE_KIND_JAL; use_rd = 1;
        dec->imm = sign_extend((((uint64_t)in >> 31) & 1) << 20 | ((in >> 12) & 0xff) << 12 |
                             ((in >> 20) & 1) << 11 | ((in >> 21) & 0x3ff) << 1, 21);
        break;
    case 0x67: /* JALR */
        if (funct3 == 0) {
            known = 1; dec->kind = CORE_KIND_JALR; use_rs1 = 1; use_rd = 1;
            dec->imm = sign_extend(in >> 20, 12);
        }
        break;
    case 0x63: /* BRANCH */
        if (funct3 != 2 && funct3 != 3) {
            known = 1; dec->kind = CORE_KIND_BRANCH; use_rs1 = 1; use_rs2 = 1;
            dec->imm = sign_extend((((uint64_t)in >> 31) & 1) << 12 | ((in >> 7) & 1) << 11 |
                                 ((in >> 25) & 0x3f) << 5 | ((in >> 8) & 0xf) << 1, 13);
        }
        break;
    case 0x03: /* LOAD */
        if (funct3 == 0 || funct3 == 1 || funct3 == 2 || funct3 == 4 || funct3 == 5 ||
            (xlen == 64 && (funct3 == 3 || funct3 == 6))) {
            known = 1; dec->kind = CORE_KIND_LOAD; use_rs1 = 1; use_rd = 1;
            dec->imm = sign_extend(in >> 20, 12);
        }
        break;
    case 0x23: /* STORE */
        if (funct3 <= 2 || (xlen == 64 && funct3 == 3)) {
            known = 1; dec->kind = CORE_KIND_STORE; use_rs1 = 1; use_rs2 = 1;
            dec->imm = sign_extend((uint64_t)(in >> 25) << 5 | ((in >> 7) & 31), 12);
        }
        break;
    case 0x13: /* OP-IMM */
        if (funct3 == 1)
            known = xlen == 32 ? funct7 == 0 : imm_hi6 == 0;
        else if (funct3 == 5)
            known = xlen == 32 ? (funct7 == 0 || funct7 == 0x20) : (imm_hi6 == 0 || imm_hi6 == 0x10);
        else
            known = 1;
        if (known) {
            dec->kind = CORE_KIND_OTHER; use_rs1 = 1; use_rd = 1;
            dec->imm = sign_extend(in >> 20, 12);
        }
        break;
    case 0x33: /* OP */
        if (funct7 == 0 || (funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) {
            known = 1; dec->kind = CORE_KIND_OTHER; use_rs1 = 1; use_rs2 = 1; use_rd = 1;
        }
        break;
    case 0x1b: /* OP-IMM-32 */
        if (xlen == 64 && (funct3 == 0 || (funct3 == 1 && funct7 == 0) ||
                           (funct3 == 5 && (funct7 == 0 || funct7 == 0x20)))) {
            known = 1; dec->kind = CORE_KIND_OTHER; use_rs1 = 1; use_rd = 1;
            dec->imm = sign_extend(in >> 20, 12);
        }
        break;
    case 0x3b: /* OP-32 */
        if (xlen == 64 && (((funct3 == 0 || funct3 == 5) && (funct7 == 0 || funct7 == 0x20)) ||
                           (funct3 == 1 && funct7 == 0))) {
            known = 1; dec->kind = CORE_KIND_OTHER; use_rs1 = 1; use_rs2 = 1; use_rd = 1;
        }
        break;
    case 0x0f: /* MISC-MEM: FENCE only; its other fields are ignored */
        if (funct3 == 0) {
            known = 1; dec->kind = CORE_KIND_OTHER;
        }
        break;
    case 0x73: /* SYSTEM: ECALL and EBREAK only */
        if (in == 0x00000073u || in == 0x00100073u) {
            known = 1; dec->kind = CORE_KIND_SYSTEM;
        }
        break;
    default:
        break;
    }
    if (!known) {
        dec->kind = CORE_KIND_UNKNOWN;
        dec->imm = 0;
    }
    dec->rs1 = use_rs1 ? (int)rs1 : -1;
    dec->rs2 = use_rs2 ? (int)rs2 : -1;
    dec->rd  = use_rd ? (int)rd : 0;
}

/* ---- execute ----------------------------------------------------------------------------- */

static uint64_t alu(unsigned funct3, int alternate, uint64_t lhs, uint64_t rhs)
{
    int xlen = core.cfg.xlen;
    unsigned shamt = (unsigned)(rhs & (xlen == 64 ? 63 : 31));
    switch (funct3) {
    case 0: return alternate ? lhs - rhs : lhs + rhs;
    case 1: return lhs << shamt;
    case 2: return (int64_t)lhs < (int64_t)rhs;
    case 3: return lhs < rhs;
    case 4: return lhs ^ rhs;
    case 5:
        if (xlen == 32)
            return alternate ? (uint64_t)((int32_t)(uint32_t)lhs >> shamt) : (uint64_t)((uint32_t)lhs >> shamt);
        return alternate ? (uint64_t)((int64_t)lhs >> shamt) : lhs >> shamt;
    case 6: return lhs | rhs;
    default: return lhs & rhs;
    }
}

static uint64_t alu_word(unsigned funct3, int alternate, uint64_t lhs, uint64_t rhs)
{
    uint32_t lhs32 = (uint32_t)lhs, rhs32 = (uint32_t)rhs, result;
    unsigned shamt = rhs32 & 31;
    if (funct3 == 0)
        result = alternate ? lhs32 - rhs32 : lhs32 + rhs32;
    else if (funct3 == 1)
        result = lhs32 << shamt;
    else
        result = alternate ? (uint32_t)((int32_t)lhs32 >> shamt) : lhs32 >> shamt;
    return (uint64_t)sign_extend(result, 32);
}

static int branch_taken(unsigned funct3, uint64_t lhs, uint64_t rhs)
{
    switch (funct3) {
    case 0: return lhs == rhs;
    case 1: return lhs != rhs;
    case 4: return (int64_t)lhs < (int64_t)rhs;
    case 5: return (int64_t)lhs >= (int64_t)rhs;
    case 6: return lhs < rhs;
    default: return lhs >= rhs;
    }
}

/* Evaluates the instruction against the current architectural state; loads read memory here,
   which is exact because nothing else executes while a load waits. */
static void evaluate(const slot_t *slot, outcome_t *out)
{
    const core_decoded_t *dec = &slot->dec;
    uint64_t src1 = dec->rs1 >= 0 ? core.reg[dec->rs1] : 0;
    uint64_t src2 = dec->rs2 >= 0 ? core.reg[dec->rs2] : 0;
    uint64_t imm = (uint64_t)dec->imm;
    int alternate = (slot->instr >> 30) & 1;

    memset(out, 0, sizeof *out);
    out->next_pc = to_xlen(slot->pc + 4);
    if (dec->kind == CORE_KIND_UNKNOWN) {
        out->error = "unsupported instruction";
        return;
    }
    switch (dec->opcode) {
    case 0x37: out->value = to_reg(imm); break;
    case 0x17: out->value = to_reg(slot->pc + imm); break;
    case 0x6f:
        out->value = to_reg(slot->pc + 4);
        out->next_pc = to_xlen(slot->pc + imm);
        break;
    case 0x67:
        out->value = to_reg(slot->pc + 4);
        out->next_pc = to_xlen((src1 + imm) & ~1ull);
        break;
    case 0x63:
        if (branch_taken(dec->funct3, src1, src2))
            out->next_pc = to_xlen(slot->pc + imm);
        break;
    case 0x03: {
        static const int sizes[8] = { 1, 2, 4, 8, 1, 2, 4, 0 };
        out->mem = MEM_LOAD;
        out->size = sizes[dec->funct3];
        out->addr = to_xlen(src1 + imm);
        if (!mem_in_range(out->addr, out->size)) {
            out->error = "load outside memory";
            return;
        }
        uint64_t raw = mem_read(out->addr, out->size);
        out->value = dec->funct3 >= 4 ? raw : (uint64_t)sign_extend(raw, 8 * out->size);
        out->value = to_reg(out->value);
        break;
    }
    case 0x23:
        out->mem = MEM_STORE;
        out->size = 1 << dec->funct3;
        out->addr = to_xlen(src1 + imm);
        out->store_data = src2;
        if (!mem_in_range(out->addr, out->size)) {
            out->error = "store outside memory";
            return;
        }
        break;
    case 0x13:
        out->value = to_reg(alu(dec->funct3, dec->funct3 == 5 && alternate, src1, imm));
        break;
    case 0x33:
        out->value = to_reg(alu(dec->funct3, alternate, src1, src2));
        break;
    case 0x1b:
        out->value = alu_word(dec->funct3, dec->funct3 == 5 && alternate, src1, imm);
        break;
    case 0x3b:
        out->value = alu_word(dec->funct3, alternate, src1, src2);
        break;
    case 0x0f:
        break;               /* FENCE: a single in-order hart with one memory needs no ordering */
    case 0x73:
        if (slot->instr != 0x00000073u)
            out->error = "EBREAK is not supported";
        out->ecall = 1;
        break;
    default:
        out->error = "unsupported instruction";
        return;
    }
    out->writes = dec->rd != 0;
    if ((out->next_pc & 3) != 0)
        out->error = "misaligned control-transfer target";
}

static void commit(const slot_t *slot, const outcome_t *out)
{
    if (out->writes)
        core.reg[slot->dec.rd] = out->value;
    if (out->mem == MEM_STORE)
        mem_write(out->addr, out->size, out->store_data);
}

/* ---- faults ------------------------------------------------------------------------------ */

/* The situation bits of an instruction in flight, and of the one issuing now (from the count
   after this cycle's completion, which the model runs first). */
static unsigned slot_bits(const slot_t *slot)
{
    return (slot->untracked ? FAULT_AT_UNTRACKED_INSTR : 0u) | (slot->spare ? FAULT_AT_SPARE_INSTR : 0u);
}

static int issue_place(void);

static unsigned issue_bits(void)
{
    if (issue_place() != ISSUE_STORED)
        return FAULT_AT_UNTRACKED_INSTR;
    return core.count + 1 > core.cfg.sb_size ? FAULT_AT_SPARE_INSTR : 0u;
}

static int class_of(fault_kind_t kind)
{
    switch (kind) {
    case FAULT_SKIP_RAW_STALL:    return CLASS_RAW;
    case FAULT_WRONG_PATH_WB:     return CLASS_STALE_REG;
    case FAULT_WRONG_PATH_STORE:  return CLASS_STALE_MEM;
    case FAULT_LATE_TARGET_FETCH: return CLASS_REDIRECT;
    case FAULT_MISDIRECTED_FETCH: return CLASS_REDIRECT;
    case FAULT_SKIP_RETIRE:       return CLASS_PCSEQ;
    case FAULT_WRONG_TARGET:      return CLASS_PCSEQ;
    case FAULT_SPURIOUS_WB:       return CLASS_ORPHAN;
    case FAULT_MISDIRECTED_WB:    return CLASS_ORPHAN;
    case FAULT_SB_OVERFILL:       return CLASS_OVERRUN;
    case FAULT_DUP_RETIRE:        return CLASS_OVERRUN;
    case FAULT_LOST_WB:           return CLASS_LOST_WB;
    case FAULT_LATE_FETCH_BY_ONE: return CLASS_REDIRECT;
    case FAULT_SB_DEEP_OVERFILL:  return CLASS_OVERRUN;
    default:                      return -1;
    }
}

/* Fetch faults act at the redirect; their pins are those of the window's last cycle. */
static uint64_t pin_cycle_of(fault_kind_t kind)
{
    int fetch = kind == FAULT_LATE_TARGET_FETCH || kind == FAULT_MISDIRECTED_FETCH || kind == FAULT_LATE_FETCH_BY_ONE;
    return core.cycle + (fetch ? (uint64_t)core.cfg.redirect_lat : 0);
}

/* Classes of the faults recorded so far with this pin cycle. */
static unsigned classes_at_pin(uint64_t pin_cycle)
{
    unsigned classes = 0;
    for (int i = core.record_count - 1; i >= 0 && core.record[i].fire_cycle + PIN_LOOKBACK >= core.cycle; i--)
        if (core.record[i].pin_cycle == pin_cycle)
            classes |= 1u << core.record[i].class_bit;
    return classes;
}

/* This cycle is within the span of a right-path redirect that itself followed another one
   within the span (or that redirects now, right behind the last one). */
static int back_to_back(const cycle_info_t *info)
{
    uint64_t span = (uint64_t)core.cfg.redirect_lat + BACK_TO_BACK_SPAN;
    if (core.redirects == 0 || core.cycle - core.last_redirect > span)
        return 0;
    if (info->redirecting)
        return 1;
    return core.redirects >= 2 && core.last_redirect - core.prev_redirect <= span;
}

/* Index of an armed, unfired fault of this kind that may fire in this cycle, or -1. */
static int fault_ready(fault_kind_t kind, const cycle_info_t *info)
{
    for (int i = 0; i < core.armed_count; i++) {
        const armed_fault_t *armed = &core.armed[i];
        if (armed->fired || armed->kind != kind || armed->not_before > core.cycle)
            continue;
        if (armed->place == FAULT_PLACE_WITH_OTHER) {
            unsigned others = classes_at_pin(pin_cycle_of(kind));
            if (others == 0 || (others & (1u << class_of(kind))) != 0)
                continue;
        } else if (info->fault_used || (armed->place == FAULT_PLACE_BACK_TO_BACK && !back_to_back(info))) {
            continue;
        }
        return i;
    }
    return -1;
}

/* Records the ground truth with the model's state at the fault; 'pc' and 'instr' name the
   instruction it acts on, 'instr_bits' its FAULT_AT_UNTRACKED_INSTR and FAULT_AT_SPARE_INSTR bits. */
static void fault_fire(int index, cycle_info_t *info, uint64_t pin_cycle, uint64_t pc, uint32_t instr,
                       unsigned instr_bits)
{
    fault_record_t *rec;
    core.armed[index].fired = 1;
    info->fault_used = 1;
    if (core.record_count == core.record_room) {
        int room = core.record_room == 0 ? 256 : 2 * core.record_room;
        fault_record_t *grown = realloc(core.record, sizeof *grown * (size_t)room);
        if (grown == NULL) {
            set_error("out of memory for the fault records", pc);
            core.halted = 1;
            return;
        }
        core.record = grown;
        core.record_room = room;
    }
    rec = &core.record[core.record_count];
    memset(rec, 0, sizeof *rec);
    rec->kind = core.armed[index].kind;
    rec->class_bit = class_of(rec->kind);
    rec->pin_cycle = pin_cycle;
    rec->fire_cycle = core.cycle;
    rec->pc = pc;
    rec->instr = instr;
    if (core.untracked_at_start)
        rec->situation |= FAULT_AT_UNTRACKED_MODE;
    if (core.raw_paused_at_start)
        rec->situation |= FAULT_AT_RAW_PAUSED;
    rec->situation |= instr_bits & (FAULT_AT_UNTRACKED_INSTR | FAULT_AT_SPARE_INSTR);
    if (back_to_back(info))
        rec->situation |= FAULT_AT_BACK_TO_BACK;
    if (core.pass == 0)
        rec->situation |= FAULT_AT_FIRST_PASS;
    for (int i = core.record_count - 1; i >= 0 && core.record[i].fire_cycle + PIN_LOOKBACK >= core.cycle; i--)
        if (core.record[i].pin_cycle == pin_cycle) {
            core.record[i].situation |= FAULT_AT_WITH_OTHER;
            rec->situation |= FAULT_AT_WITH_OTHER;
        }
    core.record_count++;
}

/* A duplicated retire needs a cycle with nothing in flight, so once one placed anywhere is
   due, decode holds (a legal stall) until the pipe has drained. */
static int dup_retire_due(void)
{
    for (int i = 0; i < core.armed_count; i++)
        if (!core.armed[i].fired && core.armed[i].kind == FAULT_DUP_RETIRE &&
            core.armed[i].place == FAULT_PLACE_ANY && core.armed[i].not_before <= core.cycle)
            return 1;
    return 0;
}

/* ---- pipeline ---------------------------------------------------------------------------- */

static slot_t *slot_at(int age)
{
    return &core.slot[(core.head + age) % INFLIGHT_LIMIT];
}

static void slot_pop(void)
{
    core.head = (core.head + 1) % INFLIGHT_LIMIT;
    core.count--;
}

static void stop_on_error(const char *what, uint64_t pc)
{
    set_error(what, pc);
    core.halted = 1;
    core.count = 0;
    core.pending = 0;
    core.fetched.valid = 0;
    core.buffered.valid = 0;
    core.queued_count = 0;
}

/* A legal decode stall: an instruction fetched before a pending redirect waits in decode, so
   that it is still there when the target is fetched and issues, old epoch, at pipe_empty. */
static int stale_waits(void)
{
    uint32_t state = core.hold_rng;
    if (core.hold_stale <= 0 || !core.pending || !core.fetched.valid || core.fetched.epoch == core.exec_epoch)
        return 0;
    /* a generator of its own, so that the program's memory latencies stay those of the default */
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    core.hold_rng = state;
    return (int)(state % 100u) < core.hold_stale;
}

/* The front-end stall's own generator, so that the program's memory latencies and the holds
   stay those of a run without it. */
static uint32_t stall_random(void)
{
    uint32_t state = core.stall_rng;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    core.stall_rng = state;
    return state;
}

/* The stall's phase for this cycle, from pipe_empty at its start: decode resumes in the
   pipe_empty cycle the draw asked for, fetch the drawn number of cycles after it. */
static void stall_advance(int pipe_empty)
{
    if (core.stall_phase == STALL_DECODE) {
        if (core.stall_min_left > 0)
            core.stall_min_left--;
        else if (pipe_empty && core.stall_empty_left-- == 0)
            core.stall_phase = STALL_FETCH;
    }
    if (core.stall_phase == STALL_FETCH && core.stall_fetch_left-- == 0)
        core.stall_phase = STALL_OFF;
    core.stall_fetch_runs = core.stall_phase == STALL_DECODE && core.stall_run_left > 0;
    if (core.stall_run_left > 0)
        core.stall_run_left--;
}

static int decode_stalled(void) { return core.stall_phase == STALL_DECODE; }

static void note_completion(const slot_t *slot, cycle_info_t *info, tap_pins_t *pins)
{
    info->completed = 1;
    info->completed_rd = slot->dec.rd;
    info->completed_kind = slot->dec.kind;
    pins->exec_fire = 1;
}

static void start_redirect(const slot_t *slot, uint64_t target, cycle_info_t *info)
{
    int late, misdirected;
    uint64_t window_end = core.cycle + (uint64_t)core.cfg.redirect_lat;
    core.exec_epoch = (core.exec_epoch + 1) & core.epoch_mask;
    core.pending = 1;
    core.redirect_target = target;
    core.target_fetch_cycle = window_end;
    core.misdirect = 0;
    /* Late fetch: the sequential wrong-path fetches run two cycles longer (or exactly one);
       the program is unaffected because everything fetched before the target is killed by
       its old epoch. */
    late = fault_ready(FAULT_LATE_TARGET_FETCH, info);
    if (late >= 0) {
        core.target_fetch_cycle += LATE_FETCH_EXTRA;
        fault_fire(late, info, window_end, slot->pc, slot->instr, slot_bits(slot));
    } else if ((late = fault_ready(FAULT_LATE_FETCH_BY_ONE, info)) >= 0) {
        core.target_fetch_cycle += 1;
        fault_fire(late, info, window_end, slot->pc, slot->instr, slot_bits(slot));
    } else {
        /* Misdirected fetch: the first new-epoch fetch goes elsewhere and fetch itself drops
           it; the target follows in the next cycle, so the program stays on its path. */
        misdirected = fault_ready(FAULT_MISDIRECTED_FETCH, info);
        if (misdirected >= 0) {
            core.misdirect = 1;
            fault_fire(misdirected, info, window_end, slot->pc, slot->instr, slot_bits(slot));
        }
    }
    core.prev_redirect = core.last_redirect;
    core.last_redirect = core.cycle;
    core.redirects++;
}

/* A wrong-path instruction reaches execute: it is killed (no writeback, no memory request). */
static void complete_wrong_path(slot_t *slot, tap_pins_t *pins, cycle_info_t *info)
{
    int fault;
    note_completion(slot, info, pins);
    /* Stale register write: the instruction is not killed and writes; the model computes the
       value for the pins but does not commit it, so the architectural state stays right. */
    fault = fault_ready(FAULT_WRONG_PATH_WB, info);
    if (fault >= 0 && slot->dec.kind == CORE_KIND_OTHER && slot->dec.rd != 0) {
        outcome_t out;
        evaluate(slot, &out);
        pins->wb_en = 1;
        pins->wb_rd = (uint8_t)slot->dec.rd;
        pins->wb_data = to_xlen(out.value);
        fault_fire(fault, info, core.cycle, slot->pc, slot->instr, slot_bits(slot));
        return;
    }
    /* Stale memory write: the store is not killed and requests a write on the pins only. */
    fault = fault_ready(FAULT_WRONG_PATH_STORE, info);
    if (fault >= 0 && slot->dec.kind == CORE_KIND_STORE) {
        pins->dmem_valid = 1;
        pins->dmem_write = 1;
        fault_fire(fault, info, core.cycle, slot->pc, slot->instr, slot_bits(slot));
        return;
    }
    pins->exec_kill = 1;
}

/* A right-path instruction completes: commit, then drive the pins (which faults may alter). */
static void complete_right_path(slot_t *slot, tap_pins_t *pins, cycle_info_t *info)
{
    const outcome_t *out = &slot->out;
    /* an ECALL before the last pass traps back to the entry point: a redirect */
    int restart = out->ecall && core.pass + 1 < core.passes;
    uint64_t target = restart ? core.entry : out->next_pc;
    int redirect = target != to_xlen(slot->pc + 4);
    int fault;

    note_completion(slot, info, pins);
    commit(slot, out);
    core.retired++;
    if (restart) {
        memcpy(core.mem, core.mem_image, (size_t)core.mem_size);
        memset(core.reg, 0, sizeof core.reg);
        core.pass++;
    } else if (out->ecall) {
        core.halted = 1;
    }
    info->redirecting = redirect;
    if (out->writes) {
        pins->wb_en = 1;
        pins->wb_rd = (uint8_t)slot->dec.rd;
        pins->wb_data = to_xlen(out->value);
    }
    if (out->mem == MEM_STORE) {
        pins->dmem_valid = 1;
        pins->dmem_write = 1;
    }
    if (redirect) {
        pins->exec_redirect = 1;
        pins->exec_target = target;
    }

    /* Skipped retire: kill on the pins only; the instruction has committed, so the program
       runs on. Redirects and the final ECALL are left alone so fetch and the end still work. */
    fault = fault_ready(FAULT_SKIP_RETIRE, info);
    if (fault >= 0 && !redirect && !out->ecall) {
        pins->exec_kill = 1;
        pins->wb_en = 0;
        pins->wb_rd = 0;
        pins->wb_data = 0;
        pins->dmem_valid = 0;
        pins->dmem_write = 0;
        fault_fire(fault, info, core.cycle, slot->pc, slot->instr, slot_bits(slot));
    }
    /* Lost writeback: the register is written, but the tap shows no write in the completion
       cycle, so the program runs on unchanged. */
    fault = fault_ready(FAULT_LOST_WB, info);
    if (fault >= 0 && pins->wb_en) {
        pins->wb_en = 0;
        pins->wb_rd = 0;
        pins->wb_data = 0;
        fault_fire(fault, info, core.cycle, slot->pc, slot->instr, slot_bits(slot));
    }
    /* Misdirected writeback: the pins name another register; the right one is written. */
    fault = fault_ready(FAULT_MISDIRECTED_WB, info);
    if (fault >= 0 && pins->wb_en) {
        pins->wb_rd = (uint8_t)(slot->dec.rd == 1 ? 2 : (slot->dec.rd ^ 1));
        fault_fire(fault, info, core.cycle, slot->pc, slot->instr, slot_bits(slot));
    }
    /* Wrong target: the pins show a target other than the static one while fetch follows the
       real target, so the program stays right (the monitor then also sees the fetch miss the
       shown target). */
    fault = fault_ready(FAULT_WRONG_TARGET, info);
    if (fault >= 0 && redirect && (slot->dec.kind == CORE_KIND_BRANCH || slot->dec.kind == CORE_KIND_JAL)) {
        pins->exec_target = to_xlen(target + WRONG_TARGET_SKEW);
        fault_fire(fault, info, core.cycle, slot->pc, slot->instr, slot_bits(slot));
    }
    if (redirect)
        start_redirect(slot, target, info);
}

/* Execute on the oldest in-flight instruction: a kill, the start of a load wait, a completion. */
static void execute_oldest(tap_pins_t *pins, cycle_info_t *info)
{
    slot_t *slot = slot_at(0);
    if (slot->in_load_wait) {
        if (--slot->wait_left > 0)
            return;
        complete_right_path(slot, pins, info);
        slot_pop();
        return;
    }
    if (slot->epoch != core.exec_epoch) {
        complete_wrong_path(slot, pins, info);
        slot_pop();
        return;
    }
    evaluate(slot, &slot->out);
    if (slot->out.error != NULL) {
        stop_on_error(slot->out.error, slot->pc);
        return;
    }
    if (slot->dec.kind == CORE_KIND_LOAD) {
        pins->dmem_valid = 1;
        pins->dmem_write = 0;
        slot->in_load_wait = 1;
        slot->wait_left = 1 + (int)(next_random() % (uint32_t)core.cfg.mem_lat_max);
        return;
    }
    complete_right_path(slot, pins, info);
    slot_pop();
}

/* The specification's placement of an issue, judged against the instructions in flight as this
   cycle's completion (which the model runs first) leaves them: stored while a slot is free (behind
   the gap if one is open); with every slot full it starts the gap or joins it, unless a stored
   entry is younger than the gap, which starts the fallback; nothing is stored in the fallback. */
static int issue_place(void)
{
    int stored = 0, gap_open = 0, younger = 0;
    if (core.fallback)
        return ISSUE_FALLBACK;
    for (int age = 0; age < core.count; age++) {
        const slot_t *slot = slot_at(age);
        if (slot->in_gap) {
            gap_open = 1;
        } else if (!slot->untracked) {
            stored++;
            younger |= gap_open;
        }
    }
    if (stored < core.cfg.sb_size + core.cfg.sb_spare)
        return ISSUE_STORED;
    return younger ? ISSUE_FALLBACK : ISSUE_GAP;
}

/* STATUS.UNTRACKED on the model's instructions in flight: a gap open or the fallback. */
static int gap_or_fallback(void)
{
    if (core.fallback)
        return 1;
    for (int age = 0; age < core.count; age++)
        if (slot_at(age)->in_gap)
            return 1;
    return 0;
}

static void issue(const core_decoded_t *dec, tap_pins_t *pins)
{
    slot_t *slot = slot_at(core.count);
    int place = issue_place();
    memset(slot, 0, sizeof *slot);
    slot->pc = core.fetched.pc;
    slot->instr = core.fetched.instr;
    slot->epoch = core.fetched.epoch;
    slot->dec = *dec;
    /* the overrun rules on the count after this cycle's completion, which ran first: an issue
       that leaves more than SB_SIZE in flight pauses RAW and, stored, takes a spare slot */
    if (core.count + 1 > core.cfg.sb_size)
        core.raw_paused = 1;
    if (place == ISSUE_FALLBACK)
        core.fallback = 1;
    slot->untracked = place != ISSUE_STORED;
    slot->in_gap = place == ISSUE_GAP;
    slot->spare = place == ISSUE_STORED && core.count + 1 > core.cfg.sb_size;
    core.count++;
    core.fetched.valid = 0;
    pins->decode_fire = 1;
    pins->decode_pc = slot->pc;
    pins->decode_instr = slot->instr;
    pins->decode_epoch = (uint8_t)slot->epoch;
}

/* With nothing in flight: an execute fire that completes nothing. Returns 1 if it fired. */
static int fire_duplicate_retire(tap_pins_t *pins, cycle_info_t *info)
{
    int fault = fault_ready(FAULT_DUP_RETIRE, info);
    if (fault < 0)
        return 0;
    pins->exec_fire = 1;
    info->dup_fired = 1;
    fault_fire(fault, info, core.cycle, 0, 0, 0u);
    return 1;
}

/* Does the instruction read the destination of the one in flight? */
static int reads_rd_of(const core_decoded_t *dec, const slot_t *producer)
{
    int rd = producer->dec.rd;
    return rd > 0 && (dec->rs1 == rd || dec->rs2 == rd);
}

/* Skipped RAW stall on two stages: while a load waits for memory and does not complete in
   this cycle, the next instruction, which reads the load's destination, issues behind it
   instead of holding in fetch. It executes only once the load has completed, in order, so
   the result is still right; only the issue cycle on the pins is early. An issue needs a free
   slot, as on three stages. */
static void skip_load_wait_stall(tap_pins_t *pins, cycle_info_t *info)
{
    core_decoded_t dec;
    int fault;
    if (core.count != 1 || core.count >= core.cfg.sb_size || !slot_at(0)->in_load_wait || info->completed ||
        core.halted || !core.fetched.valid)
        return;
    core_decode(core.fetched.instr, core.cfg.xlen, &dec);
    if (!reads_rd_of(&dec, slot_at(0)))
        return;
    fault = fault_ready(FAULT_SKIP_RAW_STALL, info);
    if (fault < 0)
        return;
    fault_fire(fault, info, core.cycle, core.fetched.pc, core.fetched.instr, issue_bits());
    issue(&dec, pins);
}

/* The place of that fault in the next step, for a scheduler that arms it there: one load in
   flight and a slot free, the load waiting with more than this cycle of its wait left, or a
   right-path load about to start its wait (it does not complete in its request cycle), and the
   fetched instruction reading its destination. */
int core_raw_place(void)
{
    const slot_t *load = slot_at(0);
    core_decoded_t dec;
    if (!core.loaded || core.cfg.stages != 2 || core.halted || !core.fetched.valid || core.count != 1 ||
        core.count >= core.cfg.sb_size)
        return 0;
    if (load->in_load_wait ? load->wait_left <= 1
                           : (load->dec.kind != CORE_KIND_LOAD || load->epoch != core.exec_epoch))
        return 0;
    core_decode(core.fetched.instr, core.cfg.xlen, &dec);
    return reads_rd_of(&dec, load);
}

static int raw_hazard(const core_decoded_t *dec, const cycle_info_t *info);
static int system_in_flight(void);

/* Two stages: E decodes, issues and executes; a load holds E through its load wait. */
static void stage_execute_two(tap_pins_t *pins, cycle_info_t *info)
{
    core_decoded_t dec;
    if (core.count > 0) {
        execute_oldest(pins, info);
        skip_load_wait_stall(pins, info);
        return;
    }
    if (fire_duplicate_retire(pins, info))
        return;
    if (core.halted || !core.fetched.valid || decode_stalled() || stale_waits())
        return;
    core_decode(core.fetched.instr, core.cfg.xlen, &dec);
    issue(&dec, pins);
    execute_oldest(pins, info);
}

/* A deep overfill holds execute (a legal stall) in every cycle in which decode can issue, so
   that the in-flight count climbs through the spare slots; a hazard, a serializing instruction
   or an empty fetch register lets execute run instead. */
static int deep_fill_holds(void)
{
    core_decoded_t dec;
    cycle_info_t none;
    if (!core.deep_fill || core.halted || !core.fetched.valid || dup_retire_due() || system_in_flight() ||
        decode_stalled() || core.count >= INFLIGHT_LIMIT - 1)
        return 0;
    memset(&none, 0, sizeof none);
    core_decode(core.fetched.instr, core.cfg.xlen, &dec);
    return !raw_hazard(&dec, &none);
}

static void stage_execute_three(tap_pins_t *pins, cycle_info_t *info)
{
    if (deep_fill_holds())
        return;
    if (core.count > 0)
        execute_oldest(pins, info);
    else
        fire_duplicate_retire(pins, info);
}

/* The core's own scoreboard search, by the BYPASS rule. Runs after execute, so the entries
   left are those not completing in this cycle; the completing one is in 'info'. */
static int raw_hazard(const core_decoded_t *dec, const cycle_info_t *info)
{
    int sources[2] = { dec->rs1, dec->rs2 };
    for (int k = 0; k < 2; k++) {
        int src = sources[k];
        if (src <= 0)
            continue;
        for (int age = 0; age < core.count; age++)
            if (slot_at(age)->dec.rd == src)
                return 1;
        if (info->completed && info->completed_rd == src &&
            (core.cfg.bypass == 0 || (core.cfg.bypass == 1 && info->completed_kind == CORE_KIND_LOAD)))
            return 1;
    }
    return 0;
}

static int system_in_flight(void)
{
    for (int age = 0; age < core.count; age++)
        if (slot_at(age)->dec.kind == CORE_KIND_SYSTEM)
            return 1;
    return 0;
}

/* Three stages: D issues when the scoreboard shows no uncovered RAW hazard and a slot is free.
   ECALL and EBREAK serialize: nothing issues behind one until it completes. */
static void stage_decode_three(tap_pins_t *pins, cycle_info_t *info)
{
    core_decoded_t dec;
    int hazard, room, fault;
    if (core.halted || !core.fetched.valid || info->dup_fired || dup_retire_due() || system_in_flight() ||
        decode_stalled() || stale_waits())
        return;
    core_decode(core.fetched.instr, core.cfg.xlen, &dec);
    hazard = raw_hazard(&dec, info);
    room = core.count < core.cfg.sb_size;   /* in flight < SB_SIZE, or == SB_SIZE with a completion */
    /* Skipped RAW stall: execute reads the architectural state in order, so the result is
       still right; only the issue cycle on the pins is early. */
    fault = fault_ready(FAULT_SKIP_RAW_STALL, info);
    if (fault >= 0 && hazard && room) {
        hazard = 0;
        fault_fire(fault, info, core.cycle, core.fetched.pc, core.fetched.instr, issue_bits());
    }
    /* Overfilled scoreboard: the queue has headroom, so one issue too many is harmless here. */
    fault = fault_ready(FAULT_SB_OVERFILL, info);
    if (fault >= 0 && !room && !hazard && core.count < INFLIGHT_LIMIT - 1) {
        room = 1;
        fault_fire(fault, info, core.cycle, core.fetched.pc, core.fetched.instr, issue_bits());
    }
    /* Deep overfill: the same, and issues go on past the full scoreboard (execute held while
       they can) until one leaves more than SB_SIZE + SB_SPARE in flight. Its pins are those of
       the first issue too many. */
    fault = fault_ready(FAULT_SB_DEEP_OVERFILL, info);
    if (fault >= 0 && !room && !hazard && core.count < INFLIGHT_LIMIT - 1) {
        room = 1;
        core.deep_fill = 1;
        fault_fire(fault, info, core.cycle, core.fetched.pc, core.fetched.instr, issue_bits());
    } else if (core.deep_fill && !room && !hazard && core.count < INFLIGHT_LIMIT - 1) {
        room = 1;
    }
    if (hazard || !room)
        return;
    issue(&dec, pins);
    if (slot_at(core.count - 1)->untracked)
        core.deep_fill = 0;
}

/* The next sequential fetch, in the fetch epoch, into one front-end register. */
static void fetch_into(fetched_t *dest, tap_pins_t *pins)
{
    pins->fetch_valid = 1;
    pins->fetch_pc = core.fetch_pc;
    pins->fetch_epoch = (uint8_t)core.fetch_epoch;
    dest->valid = 1;
    dest->pc = core.fetch_pc;
    dest->instr = fetch_word(core.fetch_pc);
    dest->epoch = core.fetch_epoch;
    core.fetch_pc = to_xlen(core.fetch_pc + 4);
}

/* In the first cycles of a stall with a queue, fetch runs on behind decode while the queue has
   room and no target waits in the buffer (which must stay the youngest). */
static int stall_queue_fetches(void)
{
    int held = core.fetched.valid ? 1 + core.queued_count : 0;
    return core.stall_fetch_runs && !core.buffered.valid && held < 1 + core.stall_queue_room;
}

/* Fetch predicts PC + 4; a redirect's target is fetched REDIRECT_LAT cycles after it, and
   until then fetch runs on sequentially with the old epoch. A front-end stall holds the
   sequential fetches (and, as drawn, the buffer), never a redirect's target fetch; a stall with
   a queue lets them run on during its first cycles. Decode takes 'fetched', then the queue in
   its order, then the buffer, which is fetch order. */
static void stage_fetch(tap_pins_t *pins)
{
    int keep = 0;
    int stalled = core.stall_phase != STALL_OFF;
    int target_due = core.pending && core.cycle == core.target_fetch_cycle;
    if (core.halted)
        return;
    if (!core.fetched.valid && core.queued_count > 0) {
        core.fetched = core.queued[0];
        memmove(&core.queued[0], &core.queued[1], sizeof core.queued[0] * (size_t)(core.queued_count - 1));
        core.queued_count--;
    }
    if (core.buffered.valid && !core.fetched.valid && (!stalled || core.stall_buffer_free)) {
        core.fetched = core.buffered;
        core.buffered.valid = 0;
        return;
    }
    if (stalled && !target_due) {
        if (stall_queue_fetches())
            fetch_into(core.fetched.valid ? &core.queued[core.queued_count++] : &core.fetched, pins);
        return;
    }
    if (target_due) {
        /* The redirect fetch drops fetch's own old-epoch instructions that decode has not taken,
           or, in the front end that keeps them (and in a stall with a queue), fetches the target
           into the buffer behind them. */
        keep = (core.hold_stale > 0 || (stalled && core.stall_queue_room > 0)) && core.fetched.valid &&
               !core.misdirect;
        if (!keep) {
            core.fetched.valid = 0;
            core.queued_count = 0;
        }
        core.fetch_epoch = core.exec_epoch;
        if (core.misdirect) {
            pins->fetch_valid = 1;
            pins->fetch_epoch = (uint8_t)core.fetch_epoch;
            pins->fetch_pc = to_xlen(core.redirect_target + MISDIRECT_SKEW);
            core.misdirect = 0;
            core.target_fetch_cycle = core.cycle + 1;
            return;
        }
        core.fetch_pc = core.redirect_target;
        core.pending = 0;
    } else if (core.fetched.valid) {
        return;
    }
    fetch_into(keep ? &core.buffered : &core.fetched, pins);
}

/* Drops the fired entries, keeping the armed order (the first armed of a kind fires first). */
static void compact_armed(void)
{
    int kept = 0;
    for (int i = 0; i < core.armed_count; i++)
        if (!core.armed[i].fired)
            core.armed[kept++] = core.armed[i];
    core.armed_count = kept;
}

void core_step(tap_pins_t *pins)
{
    cycle_info_t info;
    int fault;
    memset(pins, 0, sizeof *pins);
    memset(&info, 0, sizeof info);
    if (!core.loaded) {
        pins->pipe_empty = 1;
        core.cycle++;
        return;
    }
    compact_armed();
    core.untracked_at_start = core.untracked_mode;
    core.raw_paused_at_start = core.raw_paused;
    pins->pipe_empty = core.count == 0 && !core.pending;
    stall_advance(pins->pipe_empty);
    if (core.cfg.stages == 2) {
        stage_execute_two(pins, &info);
    } else {
        stage_execute_three(pins, &info);
        stage_decode_three(pins, &info);
    }
    stage_fetch(pins);
    /* Spurious writeback: pins only, in a cycle with no completion. */
    fault = fault_ready(FAULT_SPURIOUS_WB, &info);
    if (fault >= 0 && !pins->exec_fire) {
        pins->wb_en = 1;
        pins->wb_rd = (uint8_t)(1 + core.cycle % 15);
        pins->wb_data = to_xlen(SPURIOUS_WB_DATA);
        fault_fire(fault, &info, core.cycle, 0, 0, 0u);
    }
    /* the RAW pause and the fallback end when the in-flight count returns to zero at the end of
       a cycle; the gap closes when its last instruction completes */
    if (core.count == 0) {
        core.fallback = 0;
        core.raw_paused = 0;
        core.deep_fill = 0;
    }
    core.untracked_mode = gap_or_fallback();
    core.cycle++;
}

/* ---- ELF loading ------------------------------------------------------------------------- */

static uint64_t read_le(const uint8_t *bytes, int size)
{
    uint64_t value = 0;
    for (int i = size - 1; i >= 0; i--)
        value = (value << 8) | bytes[i];
    return value;
}

static uint8_t *read_file(const char *path, long *size)
{
    FILE *file = fopen(path, "rb");
    uint8_t *buf;
    if (file == NULL)
        return NULL;
    if (fseek(file, 0, SEEK_END) != 0 || (*size = ftell(file)) < 0 || *size > ELF_LIMIT_BYTES ||
        fseek(file, 0, SEEK_SET) != 0) {
        fclose(file);
        return NULL;
    }
    buf = malloc((size_t)*size + 1);
    if (buf != NULL && fread(buf, 1, (size_t)*size, file) != (size_t)*size) {
        free(buf);
        buf = NULL;
    }
    fclose(file);
    return buf;
}

int core_elf_xlen(const char *elf_path)
{
    uint8_t ident[20];
    FILE *file = fopen(elf_path, "rb");
    size_t got;
    if (file == NULL)
        return 0;
    got = fread(ident, 1, sizeof ident, file);
    fclose(file);
    if (got < sizeof ident || memcmp(ident, "\177ELF", 4) != 0 || ident[5] != 1 || read_le(ident + 18, 2) != 243)
        return 0;
    return ident[4] == 1 ? 32 : ident[4] == 2 ? 64 : 0;
}

/* Loads every PT_LOAD segment into one memory window that also holds a zeroed data region. */
static int load_elf(const char *path)
{
    long size = 0;
    uint8_t *image = read_file(path, &size);
    int is64, phentsize, phnum;
    uint64_t entry, phoff, lo = UINT64_MAX, hi = 0;

    if (image == NULL) {
        set_error("cannot read the ELF file", 0);
        return -1;
    }
    if (size < 64 || memcmp(image, "\177ELF", 4) != 0 || image[5] != 1 || read_le(image + 18, 2) != 243 ||
        (image[4] != 1 && image[4] != 2)) {
        set_error("not a little-endian RISC-V ELF", 0);
        free(image);
        return -1;
    }
    is64 = image[4] == 2;
    if ((is64 ? 64 : 32) != core.cfg.xlen) {
        set_error("ELF class does not match XLEN", 0);
        free(image);
        return -1;
    }
    entry     = read_le(image + 24, is64 ? 8 : 4);
    phoff     = read_le(image + (is64 ? 32 : 28), is64 ? 8 : 4);
    phentsize = (int)read_le(image + (is64 ? 54 : 42), 2);
    phnum     = (int)read_le(image + (is64 ? 56 : 44), 2);

    for (int pass = 0; pass < 2; pass++) {
        for (int i = 0; i < phnum; i++) {
            uint64_t at = phoff + (uint64_t)i * (uint64_t)phentsize;
            const uint8_t *header;
            uint64_t offset, vaddr, filesz, memsz;
            if (at + (is64 ? 56u : 32u) > (uint64_t)size) {
                set_error("truncated program header table", 0);
                free(image);
                return -1;
            }
            header = image + at;
            if (read_le(header, 4) != 1)   /* PT_LOAD */
                continue;
            offset = read_le(header + (is64 ? 8 : 4), is64 ? 8 : 4);
            vaddr  = read_le(header + (is64 ? 16 : 8), is64 ? 8 : 4);
            filesz = read_le(header + (is64 ? 32 : 16), is64 ? 8 : 4);
            memsz  = read_le(header + (is64 ? 40 : 20), is64 ? 8 : 4);
            if (memsz == 0)
                continue;
            if (pass == 0) {
                if (filesz > memsz || offset + filesz > (uint64_t)size || vaddr + memsz < vaddr) {
                    set_error("malformed PT_LOAD segment", vaddr);
                    free(image);
                    return -1;
                }
                lo = vaddr < lo ? vaddr : lo;
                hi = vaddr + memsz > hi ? vaddr + memsz : hi;
            } else {
                memcpy(core.mem + (vaddr - core.mem_base), image + offset, (size_t)filesz);
            }
        }
        if (pass == 0) {
            if (lo == UINT64_MAX) {
                set_error("no PT_LOAD segment", 0);
                free(image);
                return -1;
            }
            core.mem_base = lo & ~0xfffull;
            core.mem_size = ((hi - core.mem_base + MEM_EXTRA_BYTES) + 0xfff) & ~0xfffull;
            if (core.mem_size > MEM_LIMIT_BYTES) {
                set_error("program spans more memory than the model holds", lo);
                free(image);
                return -1;
            }
            core.mem = calloc((size_t)core.mem_size, 1);
            if (core.mem == NULL) {
                set_error("out of memory", 0);
                free(image);
                return -1;
            }
        }
    }
    free(image);
    core.mem_image = malloc((size_t)core.mem_size);
    if (core.mem_image == NULL) {
        set_error("out of memory", 0);
        return -1;
    }
    memcpy(core.mem_image, core.mem, (size_t)core.mem_size);
    core.entry = to_xlen(entry);
    core.fetch_pc = core.entry;
    return 0;
}

/* ---- API --------------------------------------------------------------------------------- */

int core_init(const core_config_t *cfg, const char *elf_path)
{
    free(core.mem);
    free(core.mem_image);
    free(core.record);
    memset(&core, 0, sizeof core);
    core.cfg = *cfg;
    core.passes = 1;
    if ((cfg->xlen != 32 && cfg->xlen != 64) || (cfg->stages != 2 && cfg->stages != 3) ||
        cfg->bypass < 0 || cfg->bypass > 2 || cfg->redirect_lat < 1 || cfg->redirect_lat > 3 ||
        (cfg->stages == 3 && (cfg->sb_size < 1 || cfg->sb_size > 8)) || cfg->sb_spare < 0 || cfg->sb_spare > 8 ||
        cfg->epoch_w < 1 || cfg->epoch_w > 4 ||
        cfg->mem_lat_max < 1 || cfg->mem_lat_max > MEM_LAT_LIMIT) {
        set_error("configuration out of range", 0);
        return -1;
    }
    core.epoch_mask = (1u << cfg->epoch_w) - 1;
    core.rng = cfg->seed != 0 ? cfg->seed : 0x9e3779b9u;
    core.hold_rng = core.rng ^ 0x85ebca6bu;
    if (core.hold_rng == 0)
        core.hold_rng = 1;   /* xorshift's one fixed point */
    core.stall_rng = core.rng ^ 0xc2b2ae35u;
    if (core.stall_rng == 0)
        core.stall_rng = 1;
    if (load_elf(elf_path) != 0) {
        free(core.mem);
        free(core.mem_image);
        core.mem = NULL;
        core.mem_image = NULL;
        return -1;
    }
    core.loaded = 1;
    return 0;
}

uint64_t core_cycle(void)    { return core.cycle; }
/* Instructions the program executed; a skipped-retire fault still counts, as it committed. */
uint64_t core_retired(void)  { return core.retired; }
int      core_fault_count(void) { return core.record_count; }

int core_done(void)
{
    return core.loaded && core.halted && core.count == 0 && !core.pending;
}

uint64_t core_reg(int index)
{
    if (index <= 0 || index >= 32)
        return 0;
    return to_xlen(core.reg[index]);
}

void core_arm_fault_at(fault_kind_t kind, uint64_t not_before, int place)
{
    compact_armed();
    if (kind <= FAULT_NONE || kind >= FAULT_KIND_COUNT || core.armed_count >= ARMED_LIMIT)
        return;
    core.armed[core.armed_count].kind = kind;
    core.armed[core.armed_count].not_before = not_before;
    core.armed[core.armed_count].place = place;
    core.armed[core.armed_count].fired = 0;
    core.armed_count++;
}

void core_arm_fault(fault_kind_t kind, uint64_t not_before)
{
    core_arm_fault_at(kind, not_before, FAULT_PLACE_ANY);
}

int core_armed_count(int place)
{
    int count = 0;
    for (int i = 0; i < core.armed_count; i++)
        count += !core.armed[i].fired && (place < 0 || core.armed[i].place == place);
    return count;
}

void core_set_passes(int passes) { core.passes = passes < 1 ? 1 : passes; }
void core_set_hold_stale(int percent) { core.hold_stale = percent < 0 ? 0 : percent > 100 ? 100 : percent; }

void core_stall_front_end(int min_cycles)
{
    /* pipe_empty cycles before decode resumes (0: in the first), and the cycles fetch waits
       after it (0: it fetches in the cycle of the first issue) */
    static const int empty_waits[] = { 0, 0, 1, 2, 4, 9 };
    static const int fetch_waits[] = { 0, 1, 2, 3, 5 };
    /* the queue's room: none in half of the stalls, else one or two behind decode's register */
    static const int queue_rooms[] = { 0, 0, 1, 2 };
    core.stall_phase = STALL_DECODE;
    core.stall_min_left = min_cycles < 0 ? 0 : min_cycles;
    core.stall_empty_left = empty_waits[stall_random() % (sizeof empty_waits / sizeof empty_waits[0])];
    core.stall_fetch_left = fetch_waits[stall_random() % (sizeof fetch_waits / sizeof fetch_waits[0])];
    core.stall_buffer_free = (int)(stall_random() % 2u);
    core.stall_queue_room = queue_rooms[stall_random() % (sizeof queue_rooms / sizeof queue_rooms[0])];
    /* fetch runs on only through the first min_cycles (the testbench's reset), so that none
       of the queue's fetches is seen before the first issue */
    core.stall_run_left = core.stall_queue_room > 0 ? core.stall_min_left : 0;
}

int  core_pass(void)             { return core.pass; }
int  core_untracked(void)        { return core.untracked_mode; }
int  core_raw_paused(void)       { return core.raw_paused; }

const fault_record_t *core_fault(int index)
{
    if (index < 0 || index >= core.record_count)
        return NULL;
    return &core.record[index];
}

const char *core_error(void)
{
    return core.error[0] != '\0' ? core.error : NULL;
}
