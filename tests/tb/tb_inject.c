/* Fault injection at scale for the top-level testbench: fault sites drawn over the whole run,
   hard places among them, the monitor reference's situation in every cycle, and one detection
   file per run with each fault's detection, places and, for a miss, its reason. */
#include "tb_inject.h"
#include "core_model.h"
#include "core_decode.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define STALE_ARMING    60      /* an armed fault with no chance this long stays armed; another is added */
#define WAITING_LIMIT   2       /* armed faults (not pairs) waiting for their first chance */
#define ARMED_CAP       24      /* armed faults waiting for a place, at most */
#define FIRST_CYCLES    8       /* capture cycles after the arming cycle counted as its first cycles */
#define FOLLOW_UNTRACKED 2      /* faults armed right after an overfill, to land in the untracked mode */
#define MODE_FREEZE_EN  (1u << 10)

/* situation of a capture cycle, from the reference */
enum { H_ACTIVE = 1, H_ARMING = 2, H_UNTRACKED = 4, H_DROPS = 8, H_TREADY_LOW = 16, H_FREEZE_COUNT = 32 };

typedef struct {
    uint8_t flags;
    uint8_t state;     /* STATE after the cycle */
    uint8_t raw;       /* class vector before the mask */
    uint8_t classes;   /* masked class vector */
} cycle_sit_t;

enum { HARD_BACK_TO_BACK, HARD_PAIR, HARD_UNTRACKED, HARD_COUNT };

static struct {
    monref_params_t params;
    int          stages;
    uint32_t     rng;
    int          kinds[FAULT_KIND_COUNT];
    int          nkinds;
    int          planned;
    int          gap_lo, gap_hi, hard_percent;
    int          freeze_en;
    uint32_t     post_count;
    /* reference history, indexed by monitor cycle */
    cycle_sit_t *hist;
    size_t       hist_size;
    long long    last_cycle;      /* the last cycle observed, -1 before the first */
    long long    freeze_last;     /* last cycle of the running freeze count, -1 if none */
    long long    frozen_at;       /* first frozen cycle of the session, -1 if none */
    long long    trigger_at;
    /* scheduler */
    uint64_t     next_at;
    uint64_t     armed_at;
    int          seen_records;
    int          follow;
    int          drop_episode;
    /* detection notes from the testbench */
    long long   *note_at;
    long long   *note_seen;
    int          note_room;
} inj;

const char *tb_fault_name(int kind);

static uint32_t rnd(void)
{
    uint32_t x = inj.rng;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    inj.rng = x;
    return x;
}

static int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

static int class_of_kind(int kind)
{
    static const int classes[FAULT_KIND_COUNT] = {
        -1, CLASS_RAW, CLASS_STALE_REG, CLASS_STALE_MEM, CLASS_REDIRECT, CLASS_REDIRECT, CLASS_PCSEQ,
        CLASS_PCSEQ, CLASS_ORPHAN, CLASS_ORPHAN, CLASS_OVERRUN, CLASS_OVERRUN, CLASS_LOST_WB, CLASS_REDIRECT
    };
    return classes[kind];
}

void inject_setup(const monref_params_t *params, int stages, int seed, const int *kinds, int nkinds)
{
    free(inj.hist);
    free(inj.note_at);
    free(inj.note_seen);
    memset(&inj, 0, sizeof inj);
    inj.params = *params;
    inj.stages = stages;
    inj.rng = (uint32_t)seed * 0x85ebca6bu + 0x27d4eb2fu;
    if (inj.rng == 0)
        inj.rng = 1;
    memcpy(inj.kinds, kinds, sizeof(int) * (size_t)nkinds);
    inj.nkinds = nkinds;
    inj.freeze_last = -1;
    inj.frozen_at = -1;
    inj.trigger_at = -1;
    inj.last_cycle = -1;
}

/* ---- the plan and the scheduler ------------------------------------------------------------ */

static int random_kind(void) { return inj.kinds[rnd() % (uint32_t)inj.nkinds]; }

int tb_inject_plan(const char *plan, int mode, const char *detect_path)
{
    int passes = 1;
    const char *p = plan;
    if (detect_path != NULL && detect_path[0] != '\0')
        remove(detect_path);
    inj.gap_lo = 10;
    inj.gap_hi = 50;
    inj.hard_percent = 20;
    while (p != NULL && *p != '\0') {
        int a = 0, b = 0;
        if (sscanf(p, "passes=%d", &a) == 1 && a >= 1)
            passes = a;
        else if (sscanf(p, "gap=%d:%d", &a, &b) == 2 && a >= 1 && b >= a)
            inj.gap_lo = a, inj.gap_hi = b;
        else if (sscanf(p, "hard=%d", &a) == 1 && a >= 0 && a <= 100)
            inj.hard_percent = a;
        else
            return -1;
        p = strchr(p, ',');
        if (p != NULL)
            p++;
    }
    inj.freeze_en = ((uint32_t)mode & MODE_FREEZE_EN) != 0;
    inj.post_count = (uint32_t)mode >> 16;
    inj.planned = 1;
    core_set_passes(passes);
    /* the arming cycle is the capture of the core's cycle 0; its first cycles follow */
    core_arm_fault(rnd() % 2 ? FAULT_DUP_RETIRE : FAULT_SPURIOUS_WB, 0);
    core_arm_fault((fault_kind_t)random_kind(), (uint64_t)rnd_range(1, 4));
    inj.next_at = (uint64_t)rnd_range(inj.gap_lo, inj.gap_hi);
    return 0;
}

static void arm_hard_place(uint64_t now)
{
    int place = (int)(rnd() % HARD_COUNT);
    if (place == HARD_UNTRACKED && inj.stages == 2)
        place = HARD_PAIR;
    switch (place) {
    case HARD_BACK_TO_BACK: {
        static const fault_kind_t kinds[] = { FAULT_MISDIRECTED_FETCH, FAULT_LATE_TARGET_FETCH, FAULT_LATE_FETCH_BY_ONE,
                                              FAULT_WRONG_TARGET, FAULT_WRONG_PATH_WB, FAULT_WRONG_PATH_STORE,
                                              FAULT_LOST_WB, FAULT_MISDIRECTED_WB };
        core_arm_fault_at(kinds[rnd() % (sizeof kinds / sizeof kinds[0])], now, FAULT_PLACE_BACK_TO_BACK);
        break;
    }
    case HARD_PAIR: {
        int first = random_kind(), second = random_kind();
        while (class_of_kind(second) == class_of_kind(first))
            second = random_kind();
        core_arm_fault((fault_kind_t)first, now);
        core_arm_fault_at((fault_kind_t)second, now, FAULT_PLACE_WITH_OTHER);
        break;
    }
    default:
        core_arm_fault(FAULT_SB_OVERFILL, now);
        break;
    }
}

void inject_tick(void)
{
    uint64_t now;
    int records, waiting;
    const cycle_sit_t *last;
    if (!inj.planned || core_done())
        return;
    now = core_cycle();
    records = core_fault_count();
    for (int i = inj.seen_records; i < records; i++) {
        if (core_fault(i)->kind == FAULT_SB_OVERFILL)
            inj.follow = FOLLOW_UNTRACKED;
        inj.next_at = now + (uint64_t)rnd_range(inj.gap_lo, inj.gap_hi);
    }
    inj.seen_records = records;
    waiting = core_armed_count(-1) - core_armed_count(FAULT_PLACE_WITH_OTHER);
    /* hard places that come from the situation: right after an overfill (the untracked mode),
       and once in each stretch with drops waiting and tready low */
    if (inj.follow > 0 && core_untracked()) {
        while (inj.follow > 0) {
            core_arm_fault((fault_kind_t)random_kind(), now);
            inj.follow--;
        }
        inj.armed_at = now;
        return;
    }
    last = inj.last_cycle >= 0 ? &inj.hist[inj.last_cycle] : NULL;
    if (last != NULL && (last->flags & H_DROPS) && (last->flags & H_TREADY_LOW)) {
        if (!inj.drop_episode && waiting < WAITING_LIMIT) {
            core_arm_fault((fault_kind_t)random_kind(), now);
            inj.drop_episode = 1;
            inj.armed_at = now;
            return;
        }
    } else if (last != NULL && !(last->flags & H_DROPS)) {
        inj.drop_episode = 0;
    }
    if (now < inj.next_at || core_armed_count(-1) >= ARMED_CAP)
        return;
    if (waiting >= WAITING_LIMIT && now - inj.armed_at <= STALE_ARMING)
        return;
    if ((int)(rnd() % 100) < inj.hard_percent)
        arm_hard_place(now);
    else
        core_arm_fault((fault_kind_t)random_kind(), now);
    inj.armed_at = now;
    inj.next_at = now + (uint64_t)rnd_range(inj.gap_lo, inj.gap_hi);
}

/* ---- the reference's situation per cycle ----------------------------------------------------- */

void inject_observe(const monref_info_t *info, int tready)
{
    monref_out_t out;
    size_t cycle = (size_t)info->cycle;
    cycle_sit_t *sit;
    if (cycle >= inj.hist_size) {
        size_t size = inj.hist_size == 0 ? 65536 : inj.hist_size;
        cycle_sit_t *grown;
        while (size <= cycle)
            size *= 2;
        grown = realloc(inj.hist, sizeof *grown * size);
        if (grown == NULL)
            return;
        memset(grown + inj.hist_size, 0, sizeof *grown * (size - inj.hist_size));
        inj.hist = grown;
        inj.hist_size = size;
    }
    sit = &inj.hist[cycle];
    memset(sit, 0, sizeof *sit);
    inj.last_cycle = (long long)cycle;
    if (info->arming) {
        inj.freeze_last = -1;
        inj.frozen_at = -1;
        inj.trigger_at = -1;
    }
    sit->flags = (uint8_t)((info->active ? H_ACTIVE : 0) | (info->arming ? H_ARMING : 0) |
                           (info->untracked ? H_UNTRACKED : 0) | (info->drops_waiting ? H_DROPS : 0) |
                           (tready ? 0 : H_TREADY_LOW));
    if (info->active && inj.freeze_last >= 0 && (long long)cycle <= inj.freeze_last)
        sit->flags |= H_FREEZE_COUNT;
    sit->state = (uint8_t)info->state;
    sit->raw = info->raw_classes;
    sit->classes = info->classes;
    if (info->state == 3 && inj.frozen_at < 0)
        inj.frozen_at = (long long)cycle + 1;
    /* the trigger output pulses in the cycle after the trigger's capture cycle */
    monref_outputs(&out);
    if (out.trigger && info->active) {
        inj.trigger_at = (long long)cycle;
        if (inj.freeze_en && inj.freeze_last < 0)
            inj.freeze_last = (long long)cycle + inj.post_count;
    }
}

/* ---- detection file ------------------------------------------------------------------------- */

void tb_detect_note(int index, long long at, long long seen)
{
    if (index < 0)
        return;
    if (index >= inj.note_room) {
        int room = inj.note_room == 0 ? 1024 : inj.note_room;
        long long *at_grown, *seen_grown;
        while (room <= index)
            room *= 2;
        at_grown = realloc(inj.note_at, sizeof *at_grown * (size_t)room);
        if (at_grown == NULL)
            return;
        inj.note_at = at_grown;
        seen_grown = realloc(inj.note_seen, sizeof *seen_grown * (size_t)room);
        if (seen_grown == NULL)
            return;
        inj.note_seen = seen_grown;
        for (int i = inj.note_room; i < room; i++)
            inj.note_at[i] = inj.note_seen[i] = -2;
        inj.note_room = room;
    }
    inj.note_at[index] = at;
    inj.note_seen[index] = seen;
}

static const char *class_name(int bit)
{
    static const char *names[8] = { "RAW", "STALE_REG", "STALE_MEM", "REDIRECT", "PCSEQ", "ORPHAN", "OVERRUN",
                                    "LOST_WB" };
    return bit >= 0 && bit < 8 ? names[bit] : "?";
}

static void class_list(char *out, size_t size, unsigned vector)
{
    size_t used = 0;
    out[0] = '\0';
    for (int b = 0; b < 8; b++)
        if (vector & (1u << b))
            used += (size_t)snprintf(out + used, used < size ? size - used : 0, "%s%s", used ? "+" : "", class_name(b));
    if (used == 0)
        snprintf(out, size, "none");
}

static const cycle_sit_t *sit_at(long long cycle)
{
    return cycle >= 0 && (size_t)cycle < inj.hist_size ? &inj.hist[cycle] : NULL;
}

static void places_of(const fault_record_t *rec, long long capture, char *out, size_t size)
{
    const cycle_sit_t *sit = sit_at(capture);
    size_t used = 0;
#define PLACE(name) used += (size_t)snprintf(out + used, used < size ? size - used : 0, "%s%s", used ? "," : "", name)
    out[0] = '\0';
    if (sit != NULL) {
        if (sit->flags & H_ARMING)
            PLACE("arming_cycle");
        else
            for (long long c = capture - 1; c >= 0 && c >= capture - FIRST_CYCLES; c--)
                if (sit_at(c) != NULL && (sit_at(c)->flags & H_ARMING)) {
                    PLACE("after_arming");
                    break;
                }
        if (!(sit->flags & H_ACTIVE))
            PLACE(sit->state == 3 ? "frozen" : "inactive");
        if ((sit->flags & H_DROPS) && (sit->flags & H_TREADY_LOW))
            PLACE("drops_tready_low");
        if (sit->flags & H_FREEZE_COUNT)
            PLACE("freeze_count");
    }
    if (rec->situation & (FAULT_AT_UNTRACKED_MODE | FAULT_AT_UNTRACKED_INSTR))
        PLACE("untracked");
    if (rec->situation & FAULT_AT_BACK_TO_BACK)
        PLACE(inj.params.epoch_w == 1 ? "back_to_back_epoch_alias" : "back_to_back");
    if (rec->situation & FAULT_AT_WITH_OTHER)
        PLACE("two_in_one_cycle");
    if (rec->kind == FAULT_LATE_FETCH_BY_ONE)
        PLACE("late_by_one");
    if (used == 0)
        snprintf(out, size, "-");
#undef PLACE
}

/* Why the specification leaves a fault unseen, from the ground truth (the model's state at
   the fault) and the reference's situation in the capture cycle; else UNEXPLAINED. */
static void reason_of(const fault_record_t *rec, long long capture, char *out, size_t size)
{
    const cycle_sit_t *sit = sit_at(capture), *before;
    int untracked_mode = (rec->situation & FAULT_AT_UNTRACKED_MODE) != 0;
    int untracked_instr = (rec->situation & FAULT_AT_UNTRACKED_INSTR) != 0;
    core_decoded_t dec;
    char raised[64];
    core_decode(rec->instr, inj.params.xlen, &dec);
    if (sit == NULL) {
        snprintf(out, size, "capture cycle %lld outside the recorded run", capture);
        return;
    }
    class_list(raised, sizeof raised, sit->raw);
    if (!(sit->flags & H_ACTIVE)) {
        if (sit->state == 3 || (inj.frozen_at >= 0 && capture >= inj.frozen_at))
            snprintf(out, size, "monitor frozen: the freeze count after the trigger of cycle %lld ended", inj.trigger_at);
        else if (sit->state == 1)
            snprintf(out, size, "monitor not armed yet (waiting for pipe_empty)");
        else
            snprintf(out, size, "monitor off in the capture cycle");
        return;
    }
    if (sit->raw & ~sit->classes & (1u << rec->class_bit)) {
        snprintf(out, size, "class masked by MODE.CLASS_EN");
        return;
    }
    /* an untracked instruction exists only in the untracked mode, which ends only at the end of
       a cycle: the reference must show the mode on at the start of the capture cycle too */
    before = sit_at(capture - 1);
    if ((untracked_mode || untracked_instr) && (before == NULL || !(before->flags & H_UNTRACKED))) {
        snprintf(out, size, "UNEXPLAINED: the model counts the untracked mode on, the reference does not (raised %s)",
                 raised);
        return;
    }
    switch (rec->kind) {
    case FAULT_SKIP_RAW_STALL:
        if (untracked_mode) {
            snprintf(out, size, "RAW search paused: untracked mode on at the start of the cycle");
            return;
        }
        break;
    case FAULT_SB_OVERFILL:
        if (untracked_mode) {
            snprintf(out, size, "issue into a full scoreboard while the untracked mode is on: no new overrun");
            return;
        }
        break;
    case FAULT_LOST_WB:
        if (untracked_instr) {
            snprintf(out, size, "lost write of an untracked completion: its destination is unknown");
            return;
        }
        break;
    case FAULT_MISDIRECTED_WB:
        if (untracked_instr) {
            snprintf(out, size, "writeback with an untracked completion is accepted");
            return;
        }
        break;
    case FAULT_WRONG_PATH_WB:
        if (untracked_instr) {
            snprintf(out, size, "wrong-path completion is untracked: taken as right-path, stale write not checked");
            return;
        }
        break;
    case FAULT_WRONG_PATH_STORE:
        if (untracked_instr) {
            snprintf(out, size, "oldest in-flight instruction untracked: stale memory write not checked");
            return;
        }
        break;
    case FAULT_SKIP_RETIRE:
        if (untracked_instr) {
            snprintf(out, size, "killed untracked completion: not a retire, the PC sequence does not see it");
            return;
        }
        break;
    case FAULT_WRONG_TARGET:
        if (untracked_instr) {
            snprintf(out, size, "untracked redirect: its static target is not checked (raised %s)", raised);
            return;
        }
        break;
    default:
        break;
    }
    if ((rec->kind == FAULT_LOST_WB || rec->kind == FAULT_MISDIRECTED_WB || rec->kind == FAULT_SKIP_RAW_STALL) &&
        (dec.rd >= inj.params.nregs || dec.rs1 >= inj.params.nregs || dec.rs2 >= inj.params.nregs)) {
        snprintf(out, size, "register index at or above NREGS %d: the instruction is unknown to the monitor",
                 inj.params.nregs);
        return;
    }
    snprintf(out, size, "UNEXPLAINED: the situation leaves %s to be raised (reference raised %s)",
             class_name(rec->class_bit), raised);
}

int tb_detect_write(const char *path)
{
    FILE *file = fopen(path, "w");
    int total = core_fault_count(), detected = 0;
    if (file == NULL)
        return -1;
    fprintf(file, "detect v1 faults=%d\n", total);
    for (int i = 0; i < total; i++) {
        const fault_record_t *rec = core_fault(i);
        long long at = i < inj.note_room ? inj.note_at[i] : -2;
        long long seen = i < inj.note_room ? inj.note_seen[i] : -2;
        char places[160], reason[200];
        if (at == -2) {
            fclose(file);
            return -1;
        }
        places_of(rec, at + 1, places, sizeof places);
        if (seen >= 0) {
            detected++;
            snprintf(reason, sizeof reason, "-");
        } else {
            reason_of(rec, at + 1, reason, sizeof reason);
        }
        fprintf(file, "fault %d kind=%s class=%s pin=%llu cycle=%lld detected=%lld pc=0x%llx places=%s reason=%s\n", i,
                tb_fault_name(rec->kind), class_name(rec->class_bit), (unsigned long long)rec->pin_cycle, at, seen,
                (unsigned long long)rec->pc, places, reason);
    }
    fprintf(file, "end fired=%d detected=%d\n", total, detected);
    return fclose(file) == 0 ? 0 : -1;
}
