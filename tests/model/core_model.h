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
    int      sb_spare;      /* the monitor's SB_SPARE (0..8): the situation bits and the deep overfill */
} core_config_t;

/* Fault kinds, one per violation class (plus variants). */
typedef enum {
    FAULT_NONE = 0,
    FAULT_SKIP_RAW_STALL,     /* RAW: 3-stage, decode issues over a hazard; 2-stage, an instruction
                                 reading a waiting load's destination issues behind it */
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
    FAULT_LOST_WB,            /* LOST_WB: a right-path completion with a destination shows no register write */
    FAULT_LATE_FETCH_BY_ONE,  /* REDIRECT: the target fetch comes REDIRECT_LAT+1 cycles after the redirect */
    FAULT_SB_DEEP_OVERFILL,   /* OVERRUN: issues into a full scoreboard, execute held, until one finds all
                                 SB_SIZE + SB_SPARE slots full (untracked: it starts the gap) */
    FAULT_KIND_COUNT
} fault_kind_t;

/* Where an armed fault may fire (core_arm_fault_at). */
enum {
    FAULT_PLACE_ANY          = 0,
    FAULT_PLACE_BACK_TO_BACK = 1,  /* within REDIRECT_LAT + 3 cycles of two right-path redirects in a row */
    FAULT_PLACE_WITH_OTHER   = 2   /* in the pin cycle of another fault of another class */
};

/* The model's state at a fault (fault_record_t.situation), for the reason of a miss. The
   overrun bits follow the specification's rules on the model's own instructions in flight, taking
   the monitor as armed from the model's first cycle with the config's sb_size and sb_spare: an
   issue that leaves more than SB_SIZE in flight pauses RAW until the count returns to zero; an
   issue that finds all SB_SIZE + SB_SPARE slots stored starts or joins the gap (untracked), or,
   with a stored entry younger than the gap, starts the fallback (nothing stored until the count
   is zero); the other issues are stored, behind the gap too. */
enum {
    FAULT_AT_UNTRACKED_MODE  = 1,  /* STATUS.UNTRACKED at the start of the cycle: a gap open or the fallback */
    FAULT_AT_UNTRACKED_INSTR = 2,  /* the instruction the fault acts on is untracked (in the gap or the fallback) */
    FAULT_AT_WITH_OTHER      = 4,  /* another fault has the same pin cycle */
    FAULT_AT_BACK_TO_BACK    = 8,  /* two right-path redirects within REDIRECT_LAT + 3 cycles */
    FAULT_AT_FIRST_PASS      = 16, /* in the program's first pass (cycle 0 is the monitor's arming cycle) */
    FAULT_AT_RAW_PAUSED      = 32, /* RAW was paused at the start of the cycle (an overrun, not drained) */
    FAULT_AT_SPARE_INSTR     = 64  /* the instruction the fault acts on issued beyond SB_SIZE into a spare slot */
};

typedef struct {
    fault_kind_t kind;
    int          class_bit;   /* expected class (tap.h CLASS_*) */
    uint64_t     pin_cycle;   /* core cycle in which the offending pins were driven */
    uint64_t     fire_cycle;  /* core cycle in which the model applied it (earlier for fetch faults) */
    unsigned     situation;   /* FAULT_AT_* bits */
    uint64_t     pc;          /* the instruction the fault acts on (0 and instr 0 when none) */
    uint32_t     instr;
} fault_record_t;

int      core_init(const core_config_t *cfg, const char *elf_path);  /* 0 on success */
void     core_step(tap_pins_t *pins);      /* advance one cycle and return that cycle's pins */
uint64_t core_cycle(void);                 /* cycles stepped so far (the next pin cycle) */
int      core_done(void);                  /* program reached its end (ecall) and the pipe drained */
uint64_t core_retired(void);               /* right-path instructions retired */
uint64_t core_reg(int index);              /* architectural register value */

/* Injection: arm one fault of a kind; it fires at the first cycle at or after 'not_before'
   where it can apply. Each fired fault is appended to the ground-truth list. At most one
   fault fires in a cycle, except one placed FAULT_PLACE_WITH_OTHER. */
void     core_arm_fault(fault_kind_t kind, uint64_t not_before);
void     core_arm_fault_at(fault_kind_t kind, uint64_t not_before, int place);
int      core_armed_count(int place);      /* armed faults of a place (-1: any) not yet fired */
int      core_fault_count(void);
const fault_record_t *core_fault(int index);

/* Additions beside the fixed API. */
const char *core_error(void);              /* why the model stopped early (bad ELF, unsupported
                                              right-path instruction, access outside memory), or NULL */
int      core_elf_xlen(const char *elf_path); /* 32 or 64 from the ELF class, 0 if not a RISC-V ELF */
/* Runs the program 'passes' times (1 by default): each ECALL but the last redirects to the
   entry point and restores the registers and memory of the loaded image. */
void     core_set_passes(int passes);
/* A front end that keeps an instruction fetched before a redirect in decode through the target
   fetch (the target waits in a buffer behind it) and stalls decode on it, percent of the cycles a
   redirect is pending; the old epoch drops it in execute, so it may issue at pipe_empty. 0 (off) is
   the default that core_init sets. */
void     core_set_hold_stale(int percent);
/* A front end that stalls around a monitor reset the testbench applies, as in a debug halt:
   decode and fetch wait for at least min_cycles cycles and until the pipe has drained, decode
   resumes in a drawn pipe_empty cycle (the first to the tenth), and fetch a drawn 0 to 5 cycles
   after it; a target buffered behind an old-epoch instruction waits with fetch in half of the
   stalls. In half of the stalls fetch runs on through the first min_cycles cycles into a queue of
   one or two instructions behind decode's (three wait in all), and the redirect's target is
   fetched behind what waits, so that two or three old-epoch instructions may issue, and be
   killed, before the target. A redirect's target is still fetched in its cycle; the draws come
   from a generator of the model's own, seeded by the config's seed. */
void     core_stall_front_end(int min_cycles);
int      core_pass(void);                  /* the pass now running, from 0 */
int      core_untracked(void);             /* a gap open or the fallback (STATUS.UNTRACKED) as the model follows it */
int      core_raw_paused(void);            /* RAW paused (an overrun not yet drained), as the model follows it */
int      core_raw_place(void);             /* 1: on two stages, the next step can issue behind a waiting
                                              load (the place of FAULT_SKIP_RAW_STALL) */

#endif
