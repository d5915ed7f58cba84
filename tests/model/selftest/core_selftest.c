/* Self-test of the core model: every program on both pipelines, every BYPASS and REDIRECT_LAT,
   checking each program's own verdict, architectural agreement across configurations and the
   tap contract on every cycle; then each fault kind, checking its ground truth against the pins;
   then repeated passes, and faults placed back to back, in pairs, on spare-slot entries and in
   the untracked mode, with the model's overrun bits checked against this checker's own view;
   then the front end that holds an old-epoch instruction until pipe_empty, and the front end
   that stalls as around a monitor reset, with two or three old-epoch instructions waiting. */
#include "core_model.h"
#include "core_decode.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CYCLE_LIMIT      200000u
#define IDLE_TAIL        8          /* cycles run past core_done() to check the core stays idle */
#define STORED_LIMIT     64
#define FETCH_LOG_LIMIT  64
#define FLAG_LOG_LIMIT   16
#define PROGRAM_LIMIT    256
#define RESULT_REG       10         /* a0: each program leaves 0 here on pass */
#define SPEC_FAULT_LIMIT 4
#define PASSES           3          /* the multi-pass runs */
#define HOLD_STALE       50         /* percent of the redirect-pending cycles decode holds an old-epoch instruction */
#define STALL_GAP        40         /* the front-end stall runs: cycles from one stall to the next, on average */

/* ---- a pin-level checker after the specification's monitor rules --------------------------- */

typedef struct {
    uint64_t       pc;
    core_decoded_t dec;
    int            wrong_path;
    int            spare;          /* stored by an overrun, in a spare slot */
} entry_t;

typedef struct {
    int      strict;               /* fault-free run: every contract detail must hold exactly */
    int      xlen;
    int      stages;
    int      sb_size;
    int      sb_spare;
    int      bypass;
    int      redirect_lat;
    unsigned epoch_mask;

    entry_t  stored[STORED_LIMIT];
    int      stored_count;
    int      in_flight;            /* stored plus untracked */
    int      gap;                  /* the gap's untracked instructions in flight */
    int      ahead;                /* stored entries older than the gap while it is open */
    int      fallback;             /* nothing stored until the count is zero */
    int      untracked;            /* STATUS.UNTRACKED: a gap open or the fallback */
    int      raw_paused;
    /* the overrun bits of the last cycle checked, for the model's situation bits */
    int      untracked_at_start;
    int      raw_paused_at_start;
    unsigned issue_bits;           /* FAULT_AT_UNTRACKED_INSTR or FAULT_AT_SPARE_INSTR of the issue */
    unsigned completion_bits;      /* ... of the completing instruction */

    int      epoch_set;
    unsigned epoch;
    int      expected_set;
    uint64_t expected_pc;
    int      window_open;
    uint64_t window_target;
    unsigned window_epoch;
    uint64_t window_deadline;

    /* contract tracking from the pins */
    int      pending;              /* a redirect whose target fetch has not been seen */
    uint64_t pending_target;
    unsigned pending_epoch;
    uint64_t pending_due;
    int      fetched_any;
    uint64_t last_fetch_pc;
    unsigned last_fetch_epoch;
    uint64_t fetch_log_pc[FETCH_LOG_LIMIT];
    unsigned fetch_log_epoch[FETCH_LOG_LIMIT];
    int      fetch_log_head;
    int      fetch_log_count;

    uint64_t retires;
    int      errors;
    char     first_error[256];
} checker_t;

static uint64_t as_xlen(const checker_t *ck, uint64_t value)
{
    return ck->xlen == 32 ? (value & 0xffffffffull) : value;
}

static void contract_error(checker_t *ck, uint64_t cycle, const char *fmt, ...)
{
    va_list ap;
    if (ck->errors++ > 0)
        return;
    int prefix = snprintf(ck->first_error, sizeof ck->first_error, "cycle %llu: ", (unsigned long long)cycle);
    va_start(ap, fmt);
    vsnprintf(ck->first_error + prefix, sizeof ck->first_error - (size_t)prefix, fmt, ap);
    va_end(ap);
}

static void checker_init(checker_t *ck, const core_config_t *cfg, int strict)
{
    memset(ck, 0, sizeof *ck);
    ck->strict = strict;
    ck->xlen = cfg->xlen;
    ck->stages = cfg->stages;
    ck->sb_size = cfg->sb_size;
    ck->sb_spare = cfg->sb_spare;
    ck->bypass = cfg->bypass;
    ck->redirect_lat = cfg->redirect_lat;
    ck->epoch_mask = (1u << cfg->epoch_w) - 1;
}

static void fetch_log_push(checker_t *ck, uint64_t pc, unsigned epoch)
{
    int at;
    if (ck->fetch_log_count == FETCH_LOG_LIMIT) {
        ck->fetch_log_head = (ck->fetch_log_head + 1) % FETCH_LOG_LIMIT;
        ck->fetch_log_count--;
    }
    at = (ck->fetch_log_head + ck->fetch_log_count) % FETCH_LOG_LIMIT;
    ck->fetch_log_pc[at] = pc;
    ck->fetch_log_epoch[at] = epoch;
    ck->fetch_log_count++;
}

/* Decode may take only fetched instructions, in fetch order; fetch may drop unissued ones. */
static int fetch_log_take(checker_t *ck, uint64_t pc, unsigned epoch)
{
    while (ck->fetch_log_count > 0) {
        int at = ck->fetch_log_head;
        ck->fetch_log_head = (ck->fetch_log_head + 1) % FETCH_LOG_LIMIT;
        ck->fetch_log_count--;
        if (ck->fetch_log_pc[at] == pc && ck->fetch_log_epoch[at] == epoch)
            return 1;
    }
    return 0;
}

/* Checks one cycle of pins; returns the class vector the monitor rules raise in it. */
static unsigned check_cycle(checker_t *ck, uint64_t cycle, const tap_pins_t *pins)
{
    unsigned cls = 0;
    int start_in_flight = ck->in_flight;
    int untracked_at_start = ck->untracked;
    int raw_paused_at_start = ck->raw_paused;
    int issued = 0;
    entry_t incoming;
    int rp_redirect = 0;
    /* the completion takes the oldest in flight: the stored entries older than the gap, the gap,
       the younger stored entries, the fallback's instructions, else a same-cycle insert */
    enum { COMP_NONE, COMP_STORED, COMP_GAP, COMP_FALLBACK, COMP_NEW, COMP_UNDERRUN } comp = COMP_NONE;
    int gap_at_head = ck->gap > 0 && ck->ahead == 0;
    int head_untracked = gap_at_head || (ck->stored_count == 0 && start_in_flight > 0);
    enum { PLACE_STORED, PLACE_GAP_START, PLACE_GAP_JOIN, PLACE_FALLBACK } place = PLACE_STORED;
    int stored_left, gap_left, ahead_left;
    if (pins->exec_fire)
        comp = gap_at_head ? COMP_GAP : ck->stored_count > 0 ? COMP_STORED : start_in_flight > 0 ? COMP_FALLBACK
               : pins->decode_fire ? COMP_NEW : COMP_UNDERRUN;
    /* an issue is judged against the scoreboard as the completion leaves it */
    stored_left = ck->stored_count - (comp == COMP_STORED);
    gap_left = ck->gap - (comp == COMP_GAP);
    ahead_left = gap_left > 0 ? ck->ahead - (comp == COMP_STORED && ck->ahead > 0) : 0;

    if (ck->strict) {
        if (pins->exec_kill && !pins->exec_fire)
            contract_error(ck, cycle, "kill without fire");
        if (pins->exec_redirect && (!pins->exec_fire || pins->exec_kill))
            contract_error(ck, cycle, "redirect without a live fire");
        if (pins->wb_en && (!pins->exec_fire || pins->exec_kill || pins->wb_rd == 0))
            contract_error(ck, cycle, "writeback outside a right-path completion");
        if (pins->dmem_write && !pins->dmem_valid)
            contract_error(ck, cycle, "memory write without request");
        if (pins->pipe_empty != (start_in_flight == 0 && !ck->pending))
            contract_error(ck, cycle, "pipe_empty %d with %d in flight, redirect pending %d",
                           pins->pipe_empty, start_in_flight, ck->pending);
    }

    /* Fetch: sequential within an epoch; a new epoch starts at the redirect target on time. */
    if (pins->fetch_valid) {
        unsigned fetch_epoch = pins->fetch_epoch & ck->epoch_mask;
        if (ck->strict && ck->fetched_any) {
            if (ck->pending && fetch_epoch == ck->pending_epoch) {
                if (pins->fetch_pc != ck->pending_target || cycle != ck->pending_due)
                    contract_error(ck, cycle, "target fetch at 0x%llx, expected 0x%llx in cycle %llu",
                                   (unsigned long long)pins->fetch_pc, (unsigned long long)ck->pending_target,
                                   (unsigned long long)ck->pending_due);
            } else if (fetch_epoch != ck->last_fetch_epoch) {
                contract_error(ck, cycle, "fetch epoch changed without a redirect");
            } else if (pins->fetch_pc != as_xlen(ck, ck->last_fetch_pc + 4)) {
                contract_error(ck, cycle, "non-sequential fetch at 0x%llx", (unsigned long long)pins->fetch_pc);
            }
        }
        if (ck->pending && fetch_epoch == ck->pending_epoch)
            ck->pending = 0;
        ck->fetched_any = 1;
        ck->last_fetch_pc = pins->fetch_pc;
        ck->last_fetch_epoch = fetch_epoch;
        fetch_log_push(ck, pins->fetch_pc, fetch_epoch);
        if (ck->window_open && fetch_epoch == ck->window_epoch) {
            ck->window_open = 0;
            if (pins->fetch_pc != ck->window_target)
                cls |= 1u << CLASS_REDIRECT;
        }
    } else if (ck->strict && ck->pending && cycle == ck->pending_due) {
        contract_error(ck, cycle, "no target fetch in its cycle");
    }
    if (ck->window_open && cycle == ck->window_deadline) {
        ck->window_open = 0;
        cls |= 1u << CLASS_REDIRECT;
    }

    /* Issue: the RAW search sees the entries in flight at the start of the cycle. */
    if (pins->decode_fire) {
        unsigned decode_epoch = pins->decode_epoch & ck->epoch_mask;
        issued = 1;
        memset(&incoming, 0, sizeof incoming);
        incoming.pc = pins->decode_pc;
        core_decode(pins->decode_instr, ck->xlen, &incoming.dec);
        if (!ck->epoch_set) {
            ck->epoch_set = 1;
            ck->epoch = decode_epoch;
        }
        incoming.wrong_path = decode_epoch != ck->epoch;
        if (ck->strict && !fetch_log_take(ck, pins->decode_pc, decode_epoch))
            contract_error(ck, cycle, "issue of 0x%llx that was not fetched in order", (unsigned long long)pins->decode_pc);
        if (!raw_paused_at_start) {
            int sources[2] = { incoming.dec.rs1, incoming.dec.rs2 };
            for (int k = 0; k < 2; k++) {
                if (sources[k] <= 0)
                    continue;
                for (int i = 0; i < ck->stored_count; i++) {
                    int completing = i == 0 && comp == COMP_STORED;
                    if (ck->stored[i].dec.rd != sources[k])
                        continue;
                    if (!completing || ck->bypass == 0 ||
                        (ck->bypass == 1 && ck->stored[i].dec.kind == CORE_KIND_LOAD))
                        cls |= 1u << CLASS_RAW;
                }
            }
        }
        /* every issue that leaves more than SB_SIZE in flight overruns and pauses RAW; one that
           finds all SB_SIZE + SB_SPARE slots full starts the gap or joins it, or with a stored
           entry younger than the gap starts the fallback; nothing is stored in the fallback */
        if (start_in_flight + 1 - (pins->exec_fire ? 1 : 0) > ck->sb_size) {
            cls |= 1u << CLASS_OVERRUN;
            ck->raw_paused = 1;
            incoming.spare = 1;
        }
        if (ck->fallback)
            place = PLACE_FALLBACK;
        else if (comp == COMP_NEW || stored_left < ck->sb_size + ck->sb_spare)
            place = PLACE_STORED;
        else if (gap_left == 0)
            place = PLACE_GAP_START;
        else if (ahead_left == stored_left)
            place = PLACE_GAP_JOIN;
        else
            place = PLACE_FALLBACK;                           /* it would start a second gap */
        ck->issue_bits = place != PLACE_STORED ? FAULT_AT_UNTRACKED_INSTR : incoming.spare ? FAULT_AT_SPARE_INSTR : 0u;
        if (place == PLACE_STORED && ck->stored_count < STORED_LIMIT)
            ck->stored[ck->stored_count++] = incoming;
        ck->in_flight++;
        if (ck->strict && ck->stages == 2 && !pins->exec_fire &&
            !(incoming.dec.kind == CORE_KIND_LOAD && !incoming.wrong_path))
            contract_error(ck, cycle, "two-stage issue without completion");
    }

    /* Memory requests by the oldest in-flight instruction. */
    if (pins->dmem_valid) {
        const entry_t *oldest = !head_untracked && ck->stored_count > 0 ? &ck->stored[0] : NULL;
        if (pins->dmem_write && oldest != NULL && oldest->wrong_path)
            cls |= 1u << CLASS_STALE_MEM;
        if (ck->strict) {
            if (oldest == NULL)
                contract_error(ck, cycle, "memory request with nothing in flight");
            else if (pins->dmem_write && !(pins->exec_fire && oldest->dec.kind == CORE_KIND_STORE))
                contract_error(ck, cycle, "memory write not by a completing store");
            else if (!pins->dmem_write && (pins->exec_fire || oldest->dec.kind != CORE_KIND_LOAD || oldest->wrong_path))
                contract_error(ck, cycle, "memory read not by a right-path load starting its wait");
        }
    }

    /* Completion of the oldest, counting a same-cycle insert. */
    ck->completion_bits = head_untracked ? FAULT_AT_UNTRACKED_INSTR
                          : ck->stored_count > 0 && ck->stored[0].spare ? FAULT_AT_SPARE_INSTR : 0u;
    if (pins->exec_fire) {
        if (comp == COMP_UNDERRUN) {
            cls |= 1u << CLASS_OVERRUN;                       /* underrun */
            if (pins->wb_en && pins->wb_rd != 0)
                cls |= 1u << CLASS_ORPHAN;
        } else if (comp == COMP_STORED || comp == COMP_NEW) {
            entry_t entry = ck->stored[0];
            memmove(&ck->stored[0], &ck->stored[1], sizeof(entry_t) * (size_t)(ck->stored_count - 1));
            ck->stored_count--;
            ck->in_flight--;
            if (pins->wb_en && pins->wb_rd != 0 && (entry.dec.rd == 0 || entry.dec.rd != pins->wb_rd))
                cls |= 1u << CLASS_ORPHAN;
            if (entry.wrong_path) {
                if (!pins->exec_kill)
                    cls |= 1u << CLASS_PCSEQ;
                if (pins->wb_en && pins->wb_rd != 0)
                    cls |= 1u << CLASS_STALE_REG;
            } else if (pins->exec_kill) {
                cls |= 1u << CLASS_PCSEQ;                     /* skipped retire */
                ck->expected_set = 1;
                ck->expected_pc = as_xlen(ck, entry.pc + 4);
            } else {
                if (ck->expected_set && entry.pc != ck->expected_pc)
                    cls |= 1u << CLASS_PCSEQ;
                ck->expected_set = 1;
                ck->expected_pc = pins->exec_redirect ? pins->exec_target : as_xlen(ck, entry.pc + 4);
                if (pins->exec_redirect && (entry.dec.kind == CORE_KIND_BRANCH || entry.dec.kind == CORE_KIND_JAL) &&
                    pins->exec_target != as_xlen(ck, entry.pc + (uint64_t)entry.dec.imm))
                    cls |= 1u << CLASS_PCSEQ;
                if (!pins->exec_redirect && entry.dec.kind == CORE_KIND_JAL && entry.dec.imm != 4)
                    cls |= 1u << CLASS_PCSEQ;
                rp_redirect = pins->exec_redirect;
                ck->retires++;
                if (entry.dec.rd != 0 && !(pins->wb_en && pins->wb_rd != 0))
                    cls |= 1u << CLASS_LOST_WB;
                if (ck->strict && entry.dec.rd != 0 && !(pins->wb_en && pins->wb_rd == entry.dec.rd))
                    contract_error(ck, cycle, "right-path completion of 0x%llx without its writeback",
                                   (unsigned long long)entry.pc);
            }
            if (ck->strict && pins->exec_kill != entry.wrong_path)
                contract_error(ck, cycle, "kill %d on a %s-path completion", pins->exec_kill,
                               entry.wrong_path ? "wrong" : "right");
        } else {
            /* untracked: taken as right-path at the expected PC */
            ck->in_flight--;
            if (!pins->exec_kill) {
                ck->expected_pc = pins->exec_redirect ? pins->exec_target : as_xlen(ck, ck->expected_pc + 4);
                rp_redirect = pins->exec_redirect;
                ck->retires++;
            }
        }
    } else if (pins->wb_en && pins->wb_rd != 0) {
        cls |= 1u << CLASS_ORPHAN;
    }

    if (rp_redirect) {
        if (ck->window_open)
            cls |= 1u << CLASS_REDIRECT;
        for (int i = 0; i < ck->stored_count; i++)
            ck->stored[i].wrong_path = 1;
        ck->epoch = (ck->epoch + 1) & ck->epoch_mask;
        ck->window_open = 1;
        ck->window_target = pins->exec_target;
        ck->window_epoch = ck->epoch;
        ck->window_deadline = cycle + (uint64_t)ck->redirect_lat;
        if (ck->strict && ck->pending)
            contract_error(ck, cycle, "redirect while another is pending");
        ck->pending = 1;
        ck->pending_target = pins->exec_target;
        ck->pending_epoch = ck->epoch;
        ck->pending_due = cycle + (uint64_t)ck->redirect_lat;
    }
    ck->gap = gap_left;
    ck->ahead = ahead_left;
    if (issued && place == PLACE_GAP_START) {
        ck->gap = 1;
        ck->ahead = stored_left;
    } else if (issued && place == PLACE_GAP_JOIN) {
        ck->gap++;
    } else if (issued && place == PLACE_FALLBACK) {
        ck->fallback = 1;
    }
    if (ck->in_flight == 0) {
        ck->fallback = 0;
        ck->raw_paused = 0;
    }
    ck->untracked = ck->gap > 0 || ck->fallback;
    ck->untracked_at_start = untracked_at_start;
    ck->raw_paused_at_start = raw_paused_at_start;
    if (ck->strict && cls != 0)
        contract_error(ck, cycle, "monitor rules raise class vector 0x%02x", cls);
    return cls;
}

/* ---- runs -------------------------------------------------------------------------------- */

typedef struct {
    int      ok;
    char     why[320];
    uint64_t regs[32];
    uint64_t retired;
    uint64_t cycles;
    int      flag_count;
    uint64_t flag_cycle[FLAG_LOG_LIMIT];
    unsigned flag_class[FLAG_LOG_LIMIT];
    uint64_t first_flag_cycle;
    int      any_flag;
    int      reached_untracked;    /* the checker saw the untracked mode */
    int      old_epoch_at_empty;   /* issues at pipe_empty of another epoch than the last fetch */
    int      stalls;               /* front-end stalls asked for */
    int      old_runs_two;         /* such an issue with at least one more of another epoch than the
                                      last fetch right behind it */
    int      old_runs_three;       /* ... at least two more */
} run_result_t;

static void describe(char *out, size_t size, const char *path, const core_config_t *cfg)
{
    snprintf(out, size, "%s stages=%d bypass=%d lat=%d sb=%d spare=%d epoch_w=%d mem_lat=%d seed=%u", path,
             cfg->stages, cfg->bypass, cfg->redirect_lat, cfg->sb_size, cfg->sb_spare, cfg->epoch_w,
             cfg->mem_lat_max, (unsigned)cfg->seed);
}

static const char *fault_name(fault_kind_t k)
{
    static const char *names[FAULT_KIND_COUNT] = {
        "none", "skip_raw_stall", "wrong_path_wb", "wrong_path_store", "late_target_fetch",
        "misdirected_fetch", "skip_retire", "wrong_target", "spurious_wb", "misdirected_wb",
        "sb_overfill", "dup_retire", "lost_wb", "late_fetch_by_one", "sb_deep_overfill"
    };
    return names[k];
}

static int expected_class(fault_kind_t k)
{
    switch (k) {
    case FAULT_SKIP_RAW_STALL: return CLASS_RAW;
    case FAULT_WRONG_PATH_WB: return CLASS_STALE_REG;
    case FAULT_WRONG_PATH_STORE: return CLASS_STALE_MEM;
    case FAULT_LATE_TARGET_FETCH:
    case FAULT_LATE_FETCH_BY_ONE:
    case FAULT_MISDIRECTED_FETCH: return CLASS_REDIRECT;
    case FAULT_SKIP_RETIRE:
    case FAULT_WRONG_TARGET: return CLASS_PCSEQ;
    case FAULT_SPURIOUS_WB:
    case FAULT_MISDIRECTED_WB: return CLASS_ORPHAN;
    case FAULT_LOST_WB: return CLASS_LOST_WB;
    default: return CLASS_OVERRUN;
    }
}

/* A run: the passes and the faults armed before the first cycle. */
typedef struct {
    int          passes;
    int          hold_stale;
    int          stall_gap;        /* front-end stalls about every this many cycles (0: none) */
    int          count;
    fault_kind_t kind[SPEC_FAULT_LIMIT];
    uint64_t     not_before[SPEC_FAULT_LIMIT];
    int          place[SPEC_FAULT_LIMIT];
} run_spec_t;

static uint8_t cycle_classes[CYCLE_LIMIT + IDLE_TAIL];   /* the checker's class vector per cycle */

static int is_completion_fault(fault_kind_t k)
{
    return k == FAULT_WRONG_PATH_WB || k == FAULT_WRONG_PATH_STORE || k == FAULT_LATE_TARGET_FETCH ||
           k == FAULT_MISDIRECTED_FETCH || k == FAULT_LATE_FETCH_BY_ONE || k == FAULT_SKIP_RETIRE ||
           k == FAULT_WRONG_TARGET || k == FAULT_MISDIRECTED_WB || k == FAULT_LOST_WB;
}

/* The model's overrun bits of a fault fired in this cycle against the checker's own view of
   the cycle; returns 0 when they agree. */
static int situation_mismatch(const fault_record_t *rec, const checker_t *ck)
{
    unsigned bits = FAULT_AT_UNTRACKED_INSTR | FAULT_AT_SPARE_INSTR;
    int mode = (rec->situation & FAULT_AT_UNTRACKED_MODE) != 0;
    int paused = (rec->situation & FAULT_AT_RAW_PAUSED) != 0;
    if (mode != ck->untracked_at_start || paused != ck->raw_paused_at_start)
        return 1;
    if (is_completion_fault(rec->kind))
        return (rec->situation & bits) != ck->completion_bits;
    if (rec->kind == FAULT_SKIP_RAW_STALL || rec->kind == FAULT_SB_OVERFILL || rec->kind == FAULT_SB_DEEP_OVERFILL)
        return (rec->situation & bits) != ck->issue_bits;
    return (rec->situation & bits) != 0;
}

/* The specification leaves a fault unseen: a RAW while RAW is paused, and the completion
   faults of an untracked instruction (an overrun is raised in the untracked mode too). */
static int spec_blind(const fault_record_t *rec)
{
    if (rec->kind == FAULT_SKIP_RAW_STALL)
        return (rec->situation & (FAULT_AT_RAW_PAUSED | FAULT_AT_UNTRACKED_MODE)) != 0;
    return is_completion_fault(rec->kind) && rec->kind != FAULT_LATE_TARGET_FETCH &&
           rec->kind != FAULT_LATE_FETCH_BY_ONE && rec->kind != FAULT_MISDIRECTED_FETCH &&
           (rec->situation & FAULT_AT_UNTRACKED_INSTR) != 0;
}

static uint32_t stall_draw(uint32_t *state)
{
    *state ^= *state << 13;
    *state ^= *state >> 17;
    *state ^= *state << 5;
    return *state;
}

/* Closes a run of issues of another epoch than the last fetch that began at pipe_empty. */
static void close_old_run(run_result_t *result, int *old_run)
{
    result->old_runs_two += *old_run >= 2;
    result->old_runs_three += *old_run >= 3;
    *old_run = 0;
}

static void run_spec(const char *path, const core_config_t *cfg, const run_spec_t *spec, run_result_t *result)
{
    checker_t ck;
    tap_pins_t pins;
    const char *err;
    int strict = spec->count == 0;
    /* the stalls as the testbench asks for them around a monitor reset of 1 to 3 cycles, half of
       them right after a taken redirect */
    uint32_t stall_state = cfg->seed * 2654435761u + 1u;
    int stall_countdown = spec->stall_gap, stall_at_redirect = 0, after_redirect = 0, old_run = 0;

    memset(result, 0, sizeof *result);
    memset(cycle_classes, 0, sizeof cycle_classes);
    if (core_init(cfg, path) != 0) {
        snprintf(result->why, sizeof result->why, "core_init failed: %s", core_error() ? core_error() : "?");
        return;
    }
    core_set_passes(spec->passes);
    core_set_hold_stale(spec->hold_stale);
    for (int i = 0; i < spec->count; i++)
        core_arm_fault_at(spec->kind[i], spec->not_before[i], spec->place[i]);
    checker_init(&ck, cfg, strict);
    while (!core_done() && core_cycle() < CYCLE_LIMIT) {
        uint64_t now = core_cycle();
        int records_before = core_fault_count();
        unsigned cls;
        int old_issue;
        if (spec->stall_gap > 0 && --stall_countdown <= 0 && (!stall_at_redirect || after_redirect)) {
            core_stall_front_end(1 + (int)(stall_draw(&stall_state) % 3u));
            result->stalls++;
            stall_countdown = spec->stall_gap / 2 + (int)(stall_draw(&stall_state) % (uint32_t)spec->stall_gap);
            stall_at_redirect = (int)(stall_draw(&stall_state) % 2u);
        }
        core_step(&pins);
        after_redirect = pins.exec_fire && pins.exec_redirect && !pins.exec_kill;
        old_issue = pins.decode_fire && ck.fetched_any && (pins.decode_epoch & ck.epoch_mask) != ck.last_fetch_epoch;
        result->old_epoch_at_empty += pins.pipe_empty && old_issue;
        if (old_issue && (old_run > 0 || pins.pipe_empty))
            old_run++;
        else if (pins.decode_fire)
            close_old_run(result, &old_run);
        cls = check_cycle(&ck, now, &pins);
        result->reached_untracked |= ck.untracked;
        for (int i = records_before; i < core_fault_count(); i++)
            if (situation_mismatch(core_fault(i), &ck)) {
                snprintf(result->why, sizeof result->why,
                         "fault %s in cycle %llu: situation bits %u, the checker sees untracked %d, RAW paused %d, "
                         "issue bits %u, completion bits %u",
                         fault_name(core_fault(i)->kind), (unsigned long long)now, core_fault(i)->situation & 0x63u,
                         ck.untracked_at_start, ck.raw_paused_at_start, ck.issue_bits, ck.completion_bits);
                return;
            }
        cycle_classes[now] = (uint8_t)cls;
        if (cls != 0) {
            if (!result->any_flag)
                result->first_flag_cycle = now;
            result->any_flag = 1;
            if (result->flag_count < FLAG_LOG_LIMIT) {
                result->flag_cycle[result->flag_count] = now;
                result->flag_class[result->flag_count] = cls;
                result->flag_count++;
            }
        }
    }
    result->cycles = core_cycle();
    result->retired = core_retired();
    for (int i = 0; i < 32; i++)
        result->regs[i] = core_reg(i);
    err = core_error();
    if (err != NULL) {
        snprintf(result->why, sizeof result->why, "model stopped: %s", err);
        return;
    }
    if (!core_done()) {
        snprintf(result->why, sizeof result->why, "no end within %u cycles", CYCLE_LIMIT);
        return;
    }
    if (strict) {
        for (int i = 0; i < IDLE_TAIL; i++) {
            uint64_t now = core_cycle();
            core_step(&pins);
            check_cycle(&ck, now, &pins);
            if (pins.fetch_valid || pins.decode_fire || pins.exec_fire || pins.wb_en || pins.dmem_valid ||
                !pins.pipe_empty)
                contract_error(&ck, now, "activity after the end");
        }
        if (ck.retires != result->retired)
            contract_error(&ck, result->cycles, "checker saw %llu retires, model reports %llu",
                           (unsigned long long)ck.retires, (unsigned long long)result->retired);
        if (ck.errors > 0) {
            snprintf(result->why, sizeof result->why, "tap contract (%d errors), first: %s", ck.errors, ck.first_error);
            return;
        }
    }
    if (result->regs[RESULT_REG] != 0) {
        snprintf(result->why, sizeof result->why, "program check %llu failed", (unsigned long long)result->regs[RESULT_REG]);
        return;
    }
    result->ok = 1;
}

static void run_program(const char *path, const core_config_t *cfg, fault_kind_t fault, uint64_t not_before,
                        run_result_t *result)
{
    run_spec_t spec;
    memset(&spec, 0, sizeof spec);
    spec.passes = 1;
    if (fault != FAULT_NONE) {
        spec.count = 1;
        spec.kind[0] = fault;
        spec.not_before[0] = not_before;
    }
    run_spec(path, cfg, &spec, result);
}

/* ---- main ---------------------------------------------------------------------------------- */

/* Every fired fault of a multi-fault run: the checker raises its class in its pin cycle,
   unless the specification leaves it unseen (RAW paused, an untracked instruction). Its
   place bits must hold: a back-to-back fault is flagged so, a paired one shares its pin cycle
   with a fault of another class. Returns the number of failures, printed. */
static int check_records(const char *name, const run_spec_t *spec, int *fired_places)
{
    int failures = 0;
    for (int i = 0; i < core_fault_count(); i++) {
        const fault_record_t *rec = core_fault(i);
        int blind = spec_blind(rec);
        int place = FAULT_PLACE_ANY, partner = 0;
        for (int j = 0; j < spec->count; j++)
            if (spec->kind[j] == rec->kind)
                place = spec->place[j];
        for (int j = 0; j < core_fault_count(); j++)
            if (j != i && core_fault(j)->pin_cycle == rec->pin_cycle && core_fault(j)->class_bit != rec->class_bit)
                partner = 1;
        if (rec->class_bit != expected_class(rec->kind) || rec->pin_cycle >= CYCLE_LIMIT) {
            printf("FAIL %s fault %s: bad ground-truth record\n", name, fault_name(rec->kind));
            failures++;
            continue;
        }
        if (!blind && !(cycle_classes[rec->pin_cycle] & (1u << rec->class_bit))) {
            printf("FAIL %s fault %s at %llu: class %d not raised (situation %u)\n", name, fault_name(rec->kind),
                   (unsigned long long)rec->pin_cycle, rec->class_bit, rec->situation);
            failures++;
        }
        if (place == FAULT_PLACE_BACK_TO_BACK && !(rec->situation & FAULT_AT_BACK_TO_BACK)) {
            printf("FAIL %s fault %s: placed back to back, not flagged so\n", name, fault_name(rec->kind));
            failures++;
        }
        if (((rec->situation & FAULT_AT_WITH_OTHER) != 0) != partner ||
            (place == FAULT_PLACE_WITH_OTHER && !partner)) {
            printf("FAIL %s fault %s: pairing flag %d, partner %d\n", name, fault_name(rec->kind),
                   (rec->situation & FAULT_AT_WITH_OTHER) != 0, partner);
            failures++;
        }
        if (place != FAULT_PLACE_ANY)
            fired_places[place]++;
    }
    return failures;
}

int main(int argc, char **argv)
{
    static const int sb_sizes[] = { 1, 2, 4, 8 };
    static const int spares[] = { 2, 0, 8, 1 };
    static const uint64_t fault_starts[] = { 10, 150, 700 };
    int failures = 0, runs = 0;
    int fired[FAULT_KIND_COUNT] = { 0 }, fault_runs[FAULT_KIND_COUNT] = { 0 };
    int fired_two_stage[FAULT_KIND_COUNT] = { 0 };
    int deep_untracked = 0;
    int hold_old_epoch = 0;
    int stall_runs_two = 0, stall_runs_three = 0, stall_count = 0;
    int fired_places[3] = { 0 }, untracked_faults = 0, spare_faults = 0;
    char name[512];

    if (argc < 2) {
        fprintf(stderr, "usage: %s PROGRAM.elf...\n", argv[0]);
        return 2;
    }
    for (int arg = 1; arg < argc; arg++) {
        const char *path = argv[arg];
        int xlen = core_elf_xlen(path);
        run_result_t base, result;
        int have_base = 0, index = 0;
        uint64_t most_cycles = 0;
        if (xlen == 0) {
            printf("FAIL %s: not a RISC-V ELF\n", path);
            failures++;
            continue;
        }
        /* Fault-free runs over the configuration space. */
        for (int stages = 2; stages <= 3; stages++)
            for (int sb = 0; sb < (stages == 2 ? 1 : 4); sb++)
                for (int bypass = 0; bypass <= 2; bypass++)
                    for (int lat = 1; lat <= 3; lat++) {
                        core_config_t cfg;
                        memset(&cfg, 0, sizeof cfg);
                        cfg.xlen = xlen;
                        cfg.stages = stages;
                        cfg.bypass = bypass;
                        cfg.redirect_lat = lat;
                        cfg.sb_size = stages == 2 ? 1 : sb_sizes[sb];
                        cfg.sb_spare = index % 3;
                        cfg.epoch_w = 1 + index % 4;
                        cfg.mem_lat_max = stages == 2 ? 1 + index % 4 : cfg.sb_size + 4;
                        cfg.seed = 1u + (unsigned)index * 7919u;
                        index++;
                        runs++;
                        run_program(path, &cfg, FAULT_NONE, 0, &result);
                        describe(name, sizeof name, path, &cfg);
                        if (!result.ok) {
                            printf("FAIL %s: %s\n", name, result.why);
                            failures++;
                            continue;
                        }
                        if (result.cycles > most_cycles)
                            most_cycles = result.cycles;
                        if (!have_base) {
                            base = result;
                            have_base = 1;
                        } else if (memcmp(base.regs, result.regs, sizeof result.regs) != 0 || base.retired != result.retired) {
                            printf("FAIL %s: architectural state differs from the first configuration\n", name);
                            failures++;
                        }
                    }
        if (!have_base)
            continue;
        printf("ok   %s: %d configurations, %llu retired, at most %llu cycles\n", path, index,
               (unsigned long long)base.retired, (unsigned long long)most_cycles);

        /* One fault per run: the program must still pass and the pins must show the class. */
        for (int k = FAULT_NONE + 1; k < FAULT_KIND_COUNT; k++)
            for (int stages = 2; stages <= 3; stages++)
                for (int variant = 0; variant < 4; variant++)
                    for (size_t s = 0; s < sizeof fault_starts / sizeof fault_starts[0]; s++) {
                        core_config_t cfg;
                        const fault_record_t *rec;
                        int cls = expected_class((fault_kind_t)k);
                        memset(&cfg, 0, sizeof cfg);
                        cfg.xlen = xlen;
                        cfg.stages = stages;
                        cfg.bypass = variant % 3;
                        cfg.redirect_lat = 1 + variant % 3;
                        /* two slots on two stages, so that a RAW fault has room to issue behind a load */
                        cfg.sb_size = stages == 2 ? 2 : (variant < 2 ? 2 : 8);
                        cfg.sb_spare = stages == 2 ? 0 : spares[variant];
                        cfg.epoch_w = 1 + variant;
                        cfg.mem_lat_max = stages == 2 ? 3 : cfg.sb_size + 4;
                        cfg.seed = 77u + (unsigned)(variant * 13 + k);
                        runs++;
                        fault_runs[k]++;
                        run_program(path, &cfg, (fault_kind_t)k, fault_starts[s], &result);
                        describe(name, sizeof name, path, &cfg);
                        if (!result.ok) {
                            printf("FAIL %s fault %s@%llu: %s\n", name, fault_name((fault_kind_t)k),
                                   (unsigned long long)fault_starts[s], result.why);
                            failures++;
                            continue;
                        }
                        if (memcmp(base.regs, result.regs, sizeof result.regs) != 0) {
                            printf("FAIL %s fault %s: architectural state changed\n", name,
                                   fault_name((fault_kind_t)k));
                            failures++;
                        }
                        if (core_fault_count() == 0) {
                            if (result.any_flag) {
                                printf("FAIL %s fault %s: flags without a fired fault\n", name,
                                       fault_name((fault_kind_t)k));
                                failures++;
                            }
                            continue;
                        }
                        rec = core_fault(0);
                        fired[k]++;
                        if (core_fault_count() != 1 || rec->kind != (fault_kind_t)k || rec->class_bit != cls ||
                            rec->pin_cycle < fault_starts[s]) {
                            printf("FAIL %s fault %s: bad ground-truth record\n", name, fault_name((fault_kind_t)k));
                            failures++;
                            continue;
                        }
                        if (stages == 2)
                            fired_two_stage[k]++;
                        if (k == FAULT_SB_DEEP_OVERFILL)
                            deep_untracked += result.reached_untracked;
                        if (stages == 2 && (k == FAULT_SB_OVERFILL || k == FAULT_SB_DEEP_OVERFILL)) {
                            printf("FAIL %s fault %s: fired on a two-stage core\n", name, fault_name((fault_kind_t)k));
                            failures++;
                        }
                        {
                            int seen = 0;
                            for (int i = 0; i < result.flag_count; i++)
                                if (result.flag_cycle[i] == rec->pin_cycle && (result.flag_class[i] & (1u << cls)))
                                    seen = 1;
                            if (!seen || result.first_flag_cycle < rec->pin_cycle) {
                                printf("FAIL %s fault %s@%llu: class %d %s at pin cycle %llu (first flag %llu)\n",
                                       name, fault_name((fault_kind_t)k), (unsigned long long)fault_starts[s], cls,
                                       seen ? "seen, but earlier flags" : "not raised",
                                       (unsigned long long)rec->pin_cycle, (unsigned long long)result.first_flag_cycle);
                                failures++;
                            }
                        }
                    }

        /* Several passes: architecturally each one is the program again. */
        for (int stages = 2; stages <= 3; stages++) {
            core_config_t cfg;
            run_spec_t spec;
            memset(&cfg, 0, sizeof cfg);
            memset(&spec, 0, sizeof spec);
            cfg.xlen = xlen;
            cfg.stages = stages;
            cfg.bypass = stages == 2 ? 0 : 2;
            cfg.redirect_lat = stages == 2 ? 2 : 3;
            cfg.sb_size = stages == 2 ? 1 : 4;
            cfg.epoch_w = 1;
            cfg.mem_lat_max = 3;
            cfg.seed = 5u + (unsigned)stages;
            spec.passes = PASSES;
            runs++;
            run_spec(path, &cfg, &spec, &result);
            describe(name, sizeof name, path, &cfg);
            if (!result.ok) {
                printf("FAIL %s %d passes: %s\n", name, PASSES, result.why);
                failures++;
            } else if (memcmp(base.regs, result.regs, sizeof result.regs) != 0 ||
                       result.retired != PASSES * base.retired) {
                printf("FAIL %s %d passes: state or retire count differs from one pass\n", name, PASSES);
                failures++;
            }
        }

        /* Placed faults at EPOCH_W 1 over two passes: back to back after two redirects, a pair
           in one cycle, faults behind a deep overfill (in the untracked mode) and behind an
           overfill (on entries in the spare slots, RAW paused). */
        for (int k = FAULT_NONE + 1; k < FAULT_KIND_COUNT; k++)
            for (int stages = 2; stages <= 3; stages++)
                for (int variant = 0; variant < 4; variant++) {
                    core_config_t cfg;
                    run_spec_t spec;
                    fault_kind_t partner = (fault_kind_t)(1 + (k + 4 + variant) % (FAULT_KIND_COUNT - 1));
                    memset(&cfg, 0, sizeof cfg);
                    memset(&spec, 0, sizeof spec);
                    cfg.xlen = xlen;
                    cfg.stages = stages;
                    cfg.bypass = variant % 3;
                    cfg.redirect_lat = 1 + (k + variant) % 3;
                    cfg.sb_size = stages == 2 ? 2 : 2 + variant % 3;
                    cfg.sb_spare = variant == 2 ? 1 + k % 2 : 2;
                    cfg.epoch_w = 1;
                    cfg.mem_lat_max = 3;
                    cfg.seed = 301u + (unsigned)(k * 7 + variant);
                    spec.passes = 2;
                    if (variant == 0) {
                        spec.count = 1;
                        spec.kind[0] = (fault_kind_t)k;
                        spec.not_before[0] = 5;
                        spec.place[0] = FAULT_PLACE_BACK_TO_BACK;
                    } else if (variant == 1) {
                        if (expected_class(partner) == expected_class((fault_kind_t)k))
                            partner = FAULT_SPURIOUS_WB;
                        spec.count = 2;
                        spec.kind[0] = (fault_kind_t)k;
                        spec.kind[1] = partner;
                        spec.not_before[0] = spec.not_before[1] = 20;
                        spec.place[1] = FAULT_PLACE_WITH_OTHER;
                    } else {
                        if (stages == 2 || k == FAULT_SB_OVERFILL || k == FAULT_SB_DEEP_OVERFILL)
                            continue;
                        spec.count = 2;
                        spec.kind[0] = variant == 2 ? FAULT_SB_DEEP_OVERFILL : FAULT_SB_OVERFILL;
                        spec.kind[1] = (fault_kind_t)k;
                        spec.not_before[0] = 20;
                        spec.not_before[1] = 21;
                    }
                    runs++;
                    run_spec(path, &cfg, &spec, &result);
                    describe(name, sizeof name, path, &cfg);
                    if (!result.ok) {
                        printf("FAIL %s placed fault %s (variant %d): %s\n", name, fault_name((fault_kind_t)k),
                               variant, result.why);
                        failures++;
                        continue;
                    }
                    if (memcmp(base.regs, result.regs, sizeof result.regs) != 0) {
                        printf("FAIL %s placed fault %s: architectural state changed\n", name,
                               fault_name((fault_kind_t)k));
                        failures++;
                    }
                    failures += check_records(name, &spec, fired_places);
                    for (int i = 0; i < core_fault_count(); i++) {
                        int overfill = core_fault(i)->kind == FAULT_SB_OVERFILL ||
                                       core_fault(i)->kind == FAULT_SB_DEEP_OVERFILL;
                        untracked_faults += (core_fault(i)->situation & FAULT_AT_UNTRACKED_INSTR) != 0 && !overfill;
                        spare_faults += (core_fault(i)->situation & FAULT_AT_SPARE_INSTR) != 0 && !overfill;
                    }
                }

        /* The front end that keeps an old-epoch instruction in decode through the target fetch:
           a fault-free run on the tap contract and the monitor rules, the program's own result,
           and the old-epoch issues at pipe_empty that the holds are for. */
        for (int stages = 2; stages <= 3; stages++)
            for (int lat = 1; lat <= 3; lat++) {
                core_config_t cfg;
                run_spec_t spec;
                memset(&cfg, 0, sizeof cfg);
                memset(&spec, 0, sizeof spec);
                cfg.xlen = xlen;
                cfg.stages = stages;
                cfg.bypass = lat - 1;
                cfg.redirect_lat = lat;
                cfg.sb_size = stages == 2 ? 1 : 1 + lat;
                cfg.sb_spare = 2;
                cfg.epoch_w = lat == 1 ? 1 : 1 + stages;
                cfg.mem_lat_max = 1 + lat;
                cfg.seed = 911u + (unsigned)(stages * 3 + lat);
                spec.passes = 2;
                spec.hold_stale = HOLD_STALE;
                runs++;
                run_spec(path, &cfg, &spec, &result);
                describe(name, sizeof name, path, &cfg);
                if (!result.ok) {
                    printf("FAIL %s hold_stale %d: %s\n", name, HOLD_STALE, result.why);
                    failures++;
                } else if (memcmp(base.regs, result.regs, sizeof result.regs) != 0 ||
                           result.retired != 2 * base.retired) {
                    printf("FAIL %s hold_stale %d: state or retire count differs from one pass\n", name, HOLD_STALE);
                    failures++;
                }
                hold_old_epoch += result.old_epoch_at_empty;
            }

        /* The front end that stalls as around a monitor reset (with the hold in the runs at
           REDIRECT_LAT 2): a fault-free run on the tap contract and the monitor rules, the
           program's own result, and the stalls with two or three old-epoch instructions waiting
           that issue first at pipe_empty. */
        for (int stages = 2; stages <= 3; stages++)
            for (int lat = 1; lat <= 3; lat++) {
                core_config_t cfg;
                run_spec_t spec;
                memset(&cfg, 0, sizeof cfg);
                memset(&spec, 0, sizeof spec);
                cfg.xlen = xlen;
                cfg.stages = stages;
                cfg.bypass = 3 - lat;
                cfg.redirect_lat = lat;
                cfg.sb_size = stages == 2 ? 1 : 2 + lat;
                cfg.sb_spare = 1;
                cfg.epoch_w = lat == 1 ? 1 : lat;
                cfg.mem_lat_max = lat;
                cfg.seed = 1301u + (unsigned)(stages * 3 + lat);
                spec.passes = 2;
                spec.hold_stale = lat == 2 ? HOLD_STALE : 0;
                spec.stall_gap = STALL_GAP;
                runs++;
                run_spec(path, &cfg, &spec, &result);
                describe(name, sizeof name, path, &cfg);
                if (!result.ok) {
                    printf("FAIL %s front-end stalls: %s\n", name, result.why);
                    failures++;
                } else if (memcmp(base.regs, result.regs, sizeof result.regs) != 0 ||
                           result.retired != 2 * base.retired) {
                    printf("FAIL %s front-end stalls: state or retire count differs from one pass\n", name);
                    failures++;
                }
                stall_count += result.stalls;
                stall_runs_two += result.old_runs_two;
                stall_runs_three += result.old_runs_three;
            }
    }
    printf("placed faults fired: %d back to back, %d paired; %d on untracked instructions, %d on spare-slot "
           "entries\n", fired_places[FAULT_PLACE_BACK_TO_BACK], fired_places[FAULT_PLACE_WITH_OTHER],
           untracked_faults, spare_faults);
    if (fired_places[FAULT_PLACE_BACK_TO_BACK] == 0 || fired_places[FAULT_PLACE_WITH_OTHER] == 0 ||
        untracked_faults == 0 || spare_faults == 0) {
        printf("FAIL a fault place never fired\n");
        failures++;
    }
    for (int k = FAULT_NONE + 1; k < FAULT_KIND_COUNT; k++) {
        printf("fault %-18s fired in %4d of %4d runs\n", fault_name((fault_kind_t)k), fired[k], fault_runs[k]);
        if (fired[k] == 0) {
            printf("FAIL fault %s never found a place to fire\n", fault_name((fault_kind_t)k));
            failures++;
        }
    }
    /* a deep overfill reaches the untracked mode (short of it only where the program ends or
       hazards drain the scoreboard first) */
    printf("fault %-18s reached the untracked mode in %d of %d runs\n", fault_name(FAULT_SB_DEEP_OVERFILL),
           deep_untracked, fired[FAULT_SB_DEEP_OVERFILL]);
    if (2 * deep_untracked < fired[FAULT_SB_DEEP_OVERFILL]) {
        printf("FAIL fault %s reached the untracked mode in fewer than half its runs\n",
               fault_name(FAULT_SB_DEEP_OVERFILL));
        failures++;
    }
    printf("hold_stale %d: %d old-epoch issues at pipe_empty\n", HOLD_STALE, hold_old_epoch);
    if (hold_old_epoch == 0) {
        printf("FAIL hold_stale never issued an old-epoch instruction at pipe_empty\n");
        failures++;
    }
    printf("front-end stalls %d: %d with two or more old-epoch instructions issuing first at pipe_empty "
           "(%d with three)\n", stall_count, stall_runs_two, stall_runs_three);
    if (stall_runs_two == 0 || stall_runs_three == 0) {
        printf("FAIL the front-end stalls never issued two and three old-epoch instructions at pipe_empty\n");
        failures++;
    }
    /* on two stages a RAW fault is an issue behind a waiting load */
    printf("fault %-18s fired in %4d runs on the two-stage core\n", fault_name(FAULT_SKIP_RAW_STALL),
           fired_two_stage[FAULT_SKIP_RAW_STALL]);
    if (fired_two_stage[FAULT_SKIP_RAW_STALL] == 0) {
        printf("FAIL fault %s never fired on the two-stage core\n", fault_name(FAULT_SKIP_RAW_STALL));
        failures++;
    }
    printf("%s: %d runs, %d failures\n", failures == 0 ? "PASS" : "FAIL", runs, failures);
    return failures == 0 ? 0 : 1;
}
