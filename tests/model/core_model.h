/* Cycle-level two- and three-stage RV32I/RV64I core model that drives the tap pins. */
#ifndef APRON_CORE_MODEL_H
#define APRON_CORE_MODEL_H
#include "tap.h"

typedef struct {
    int      xlen;          /* 32 or 64 */
    int      stages;        /* 2 or 3 */
    int      bypass;        /* 0, 1, 2: the core's own forwarding, as the monitor's BYPASS */
    int      redirect_lat;  /* 1..3: cycles from the redirect to the target fetch */
    int      sb_size;       /* the core's scoreboard slots (3-stage) */
    int      epoch_w;       /* epoch width, 1..4 */
    int      mem_lat_max;   /* load wait cycles drawn from 1..mem_lat_max */
    uint32_t seed;
} core_config_t;

/* Fault kinds, one per violation class (plus variants). */
typedef enum {
    FAULT_NONE = 0,
    FAULT_SKIP_RAW_STALL,     /* RAW */
    FAULT_WRONG_PATH_WB,      /* STALE_REG: a wrong-path instruction is not killed and writes a register */
    FAULT_WRONG_PATH_STORE,   /* STALE_MEM: a wrong-path store is not killed and writes memory */
    FAULT_LATE_TARGET_FETCH,  /* REDIRECT: the target fetch comes REDIRECT_LAT+2 cycles after the redirect */
    FAULT_MISDIRECTED_FETCH,  /* REDIRECT: the first new-epoch fetch is not at the target */
    FAULT_SKIP_RETIRE,        /* PCSEQ: a right-path instruction completes with kill high */
    FAULT_WRONG_TARGET,       /* PCSEQ: a branch or JAL redirects to a target other than its static one */
    FAULT_SPURIOUS_WB,        /* ORPHAN: a writeback with no completion */
    FAULT_MISDIRECTED_WB,     /* ORPHAN: a completion writes another rd than its own */
    FAULT_SB_OVERFILL,        /* OVERRUN: an issue into a full scoreboard */
    FAULT_DUP_RETIRE,         /* OVERRUN (underrun sub-code): an extra execute fire with nothing in flight */
    FAULT_KIND_COUNT
} fault_kind_t;

typedef struct {
    fault_kind_t kind;
    int          class_bit;   /* expected class (tap.h CLASS_*) */
    uint64_t     pin_cycle;   /* core cycle in which the offending pins were driven */
} fault_record_t;

int      core_init(const core_config_t *cfg, const char *elf_path);  /* 0 on success */
void     core_step(tap_pins_t *pins);      /* advance one cycle and return that cycle's pins */
uint64_t core_cycle(void);                 /* cycles stepped so far (the next pin cycle) */
int      core_done(void);                  /* program reached its end (ecall) and the pipe drained */
uint64_t core_retired(void);               /* right-path instructions retired */
uint64_t core_reg(int index);              /* architectural register value */

/* Injection: arm one fault of a kind; it fires at the first cycle at or after 'not_before'
   where it can apply. Each fired fault is appended to the ground-truth list. */
void     core_arm_fault(fault_kind_t kind, uint64_t not_before);
int      core_fault_count(void);
const fault_record_t *core_fault(int index);

/* Additions beside the fixed API. */
const char *core_error(void);              /* why the model stopped early (bad ELF, unsupported
                                              right-path instruction, access outside memory), or NULL */
int      core_elf_xlen(const char *elf_path); /* 32 or 64 from the ELF class, 0 if not a RISC-V ELF */

#endif
