/* The fault scheduler of the top-level testbench. One schedule per run: fixed faults, each
   armed in the model once its cycle is due (a directed test is a schedule of fixed faults
   alone), and a random part, either a number of faults one at a time or fault sites over the
   whole run with the hard places among them. Beside it, the monitor reference's situation in
   every cycle and one detection file per run with each fault's detection, places and, for a
   miss, its reason. */
#include "tb_inject.h"
#include "core_model.h"
#include "core_decode.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define FIXED_LIMIT     64      /* fixed faults of one schedule */
#define ARMED_CAP       24      /* armed faults waiting for a place, at most */
#define FIRST_CYCLES    8       /* capture cycles after the arming cycle counted as its first cycles */
#define FOLLOW_OVERFILL 2       /* faults armed right after an overfill, to land on spare-slot entries
                                   (or, after a deep overfill, while its gap is open) */
#define MODE_FREEZE_EN  (1u << 10)
/* the random part of a fault count: one fault at a time, the next armed a gap after the last
   one fired, or another one once the armed one has had no chance for a while */
#define COUNT_GAP_LO    40
#define COUNT_GAP_HI    99
#define COUNT_STALE     150
/* the random part over the whole run: the gap runs from each arming and from each fired
   fault; two faults may wait for their first chance, and a third joins them once the last
   arming is this old */
#define PLAN_WAITING    2
#define PLAN_STALE      60

/* situation of a capture cycle, from the reference */
enum { H_ACTIVE = 1, H_ARMING = 2, H_UNTRACKED = 4, H_DROPS = 8, H_TREADY_LOW = 16, H_FREEZE_COUNT = 32,
       H_RAW_PAUSED = 64 };

typedef struct {
    uint8_t flags;
    uint8_t state;     /* STATE after the cycle */
    uint8_t raw;       /* class vector before the mask */
    uint8_t classes;   /* masked class vector */
} cycle_sit_t;

enum { HARD_BACK_TO_BACK, HARD_PAIR, HARD_SPARE, HARD_UNTRACKED, HARD_COUNT };

typedef struct {
    int      kind;
    uint64_t not_before;
    int      armed;
} fixed_fault_t;

/* The random part of a schedule. */
typedef struct {
    int      on;
    int      left;            /* faults still to arm; -1: no limit */
    int      gap_lo, gap_hi;  /* core cycles from a fired fault to the next arming */
    int      gap_after_arm;   /* the gap also runs from each arming */
    int      waiting_limit;   /* armed faults waiting for a chance that hold the next arming ... */
    int      stale;           /* ... until the last arming is older than this */
    int      hard_percent;    /* share of armings at a hard place; -1: none */
    int      situation;       /* also arm on the run's situation: untracked mode, drop episodes */
    int      kinds[FAULT_KIND_COUNT];
    int      nkinds;
} random_part_t;

static struct {
    monref_params_t params;
    int          stages;
    int          mem_lat;
    int          seed;
    uint32_t     rng;
    int          freeze_en;
    uint32_t     post_count;
    /* reference history, indexed by monitor cycle */
    cycle_sit_t *hist;
    size_t       hist_size;
    long long    last_cycle;      /* the last cycle observed, -1 before the first */
    long long    freeze_last;     /* last cycle of the running freeze count, -1 if none */
    long long    trigger_at;
    /* the schedule */
    fixed_fault_t fixed[FIXED_LIMIT];
    int          nfixed;
    int          fixed_waiting;   /* fixed faults not armed yet */
    random_part_t rand;
    uint64_t     next_at;
    uint64_t     armed_at;
    int          seen_records;
    int          raw_held;        /* two-stage RAW faults drawn, waiting unarmed for their place */
    int          follow;
    int          follow_untracked;  /* the faults to follow wait for the untracked mode, not RAW paused */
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

/* Each random part draws from its own stream of the run's seed. */
static void seed_stream(uint32_t mul, uint32_t add)
{
    inj.rng = (uint32_t)inj.seed * mul + add;
    if (inj.rng == 0)
        inj.rng = 1;
}

static int class_of_kind(int kind)
{
    static const int classes[FAULT_KIND_COUNT] = {
        -1, CLASS_RAW, CLASS_STALE_REG, CLASS_STALE_MEM, CLASS_REDIRECT, CLASS_REDIRECT, CLASS_PCSEQ,
        CLASS_PCSEQ, CLASS_ORPHAN, CLASS_ORPHAN, CLASS_OVERRUN, CLASS_OVERRUN, CLASS_LOST_WB, CLASS_REDIRECT,
        CLASS_OVERRUN
    };
    return classes[kind];
}

/* The kinds a random part draws from. A two-stage core never fills its scoreboard, so it has no
   overfill, deep or not. Its RAW fault is an instruction reading a waiting load's destination that issues
   behind it, while the load is in flight and not completing: the model can do that only with a
   free slot (SB_SIZE >= 2) and load waits that can last two cycles (mem_lat >= 2). The load is
   then a stored entry that does not complete in the issue cycle, which blocks at every BYPASS
   (the bypass rule covers only a producer completing in that cycle), so it is a RAW violation
   on every BYPASS build; an issue in the load's completion cycle, legal at BYPASS 2, is never
   injected. The random part of a fault count (a few faults a run, some runs on programs with
   no load followed by its consumer) leaves it out on two stages. */
static void set_mix(random_part_t *part, int with_raw_s2)
{
    part->nkinds = 0;
    for (int k = 1; k < FAULT_KIND_COUNT; k++) {
        if (inj.stages == 2 && (k == FAULT_SB_OVERFILL || k == FAULT_SB_DEEP_OVERFILL))
            continue;
        if (inj.stages == 2 && k == FAULT_SKIP_RAW_STALL &&
            !(with_raw_s2 && inj.params.sb_size >= 2 && inj.mem_lat >= 2))
            continue;
        part->kinds[part->nkinds++] = k;
    }
}

void inject_setup(const monref_params_t *params, int stages, int mem_lat, int seed)
{
    free(inj.hist);
    free(inj.note_at);
    free(inj.note_seen);
    memset(&inj, 0, sizeof inj);
    inj.params = *params;
    inj.stages = stages;
    inj.mem_lat = mem_lat;
    inj.seed = seed;
    inj.freeze_last = -1;
    inj.trigger_at = -1;
    inj.last_cycle = -1;
}

/* ---- the schedule ---------------------------------------------------------------------------- */

int inject_fixed(int kind, uint64_t not_before)
{
    if (kind <= FAULT_NONE || kind >= FAULT_KIND_COUNT || inj.nfixed >= FIXED_LIMIT)
        return -1;
    inj.fixed[inj.nfixed].kind = kind;
    inj.fixed[inj.nfixed].not_before = not_before;
    inj.fixed[inj.nfixed].armed = 0;
    inj.nfixed++;
    inj.fixed_waiting++;
    return 0;
}

void inject_random(int count, uint64_t first_cycle)
{
    random_part_t *part = &inj.rand;
    memset(part, 0, sizeof *part);
    part->on = count > 0;
    part->left = count;
    part->gap_lo = COUNT_GAP_LO;
    part->gap_hi = COUNT_GAP_HI;
    part->waiting_limit = 1;
    part->stale = COUNT_STALE;
    part->hard_percent = -1;
    set_mix(part, 0);
    seed_stream(2654435761u, 0x6b43a9b5u);
    inj.next_at = first_cycle;
    inj.seen_records = core_fault_count();
}

static int random_kind(void) { return inj.rand.kinds[rnd() % (uint32_t)inj.rand.nkinds]; }

/* Arms a drawn kind now. A two-stage RAW has its place only where a load waits with its
   consumer fetched, so it waits unarmed and is armed in the cycle of its place, where it fires:
   an armed fault waiting for a rare place would hold the next armings back. */
static void arm_drawn(int kind, uint64_t now)
{
    if (kind == FAULT_SKIP_RAW_STALL && inj.stages == 2)
        inj.raw_held++;
    else
        core_arm_fault((fault_kind_t)kind, now);
}

int tb_inject_plan(const char *plan, int mode, const char *detect_path)
{
    random_part_t *part = &inj.rand;
    int passes = 1, first_kind, second_kind;
    uint64_t second_cycle;
    const char *p = plan;
    if (detect_path != NULL && detect_path[0] != '\0')
        remove(detect_path);
    memset(part, 0, sizeof *part);
    part->gap_lo = 10;
    part->gap_hi = 50;
    part->hard_percent = 20;
    while (p != NULL && *p != '\0') {
        int a = 0, b = 0;
        if (sscanf(p, "passes=%d", &a) == 1 && a >= 1)
            passes = a;
        else if (sscanf(p, "gap=%d:%d", &a, &b) == 2 && a >= 1 && b >= a)
            part->gap_lo = a, part->gap_hi = b;
        else if (sscanf(p, "hard=%d", &a) == 1 && a >= 0 && a <= 100)
            part->hard_percent = a;
        else
            return -1;
        p = strchr(p, ',');
        if (p != NULL)
            p++;
    }
    part->on = 1;
    part->left = -1;
    part->gap_after_arm = 1;
    part->waiting_limit = PLAN_WAITING;
    part->stale = PLAN_STALE;
    part->situation = 1;
    set_mix(part, 1);
    seed_stream(0x85ebca6bu, 0x27d4eb2fu);
    inj.freeze_en = ((uint32_t)mode & MODE_FREEZE_EN) != 0;
    inj.post_count = (uint32_t)mode >> 16;
    core_set_passes(passes);
    /* the arming cycle is the capture of the core's cycle 0; its first cycles follow */
    first_kind = rnd() % 2 ? FAULT_DUP_RETIRE : FAULT_SPURIOUS_WB;
    second_cycle = (uint64_t)rnd_range(1, 4);
    second_kind = random_kind();
    inject_fixed(first_kind, 0);
    inject_fixed(second_kind, second_cycle);
    inj.next_at = (uint64_t)rnd_range(part->gap_lo, part->gap_hi);
    inj.seen_records = core_fault_count();
    return 0;
}

static void arm_hard_place(uint64_t now)
{
    int place = (int)(rnd() % HARD_COUNT);
    if ((place == HARD_SPARE || place == HARD_UNTRACKED) && inj.stages == 2)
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
        /* on two stages nothing fires before the issue behind a waiting load in its cycle, so
           RAW is never the second of a pair there */
        int first = random_kind(), second = random_kind();
        while (class_of_kind(second) == class_of_kind(first) || (inj.stages == 2 && second == FAULT_SKIP_RAW_STALL))
            second = random_kind();
        arm_drawn(first, now);
        core_arm_fault_at((fault_kind_t)second, now, FAULT_PLACE_WITH_OTHER);
        break;
    }
    case HARD_SPARE:
        core_arm_fault(FAULT_SB_OVERFILL, now);
        break;
    default:
        core_arm_fault(FAULT_SB_DEEP_OVERFILL, now);
        break;
    }
}

/* Fixed faults whose cycle is due, in the order of the schedule. */
static void arm_fixed(uint64_t now)
{
    for (int i = 0; i < inj.nfixed && inj.fixed_waiting > 0; i++)
        if (!inj.fixed[i].armed && inj.fixed[i].not_before <= now) {
            core_arm_fault((fault_kind_t)inj.fixed[i].kind, inj.fixed[i].not_before);
            inj.fixed[i].armed = 1;
            inj.fixed_waiting--;
        }
}

/* The random part's arming in this cycle, in the model's armed list or held (a two-stage RAW). */
static void arm_random(random_part_t *part, uint64_t now)
{
    int waiting = core_armed_count(-1) - core_armed_count(FAULT_PLACE_WITH_OTHER);
    const cycle_sit_t *last;
    if (part->left == 0)
        return;
    if (part->situation) {
        /* hard places that come from the situation: right after an overfill (entries in the
           spare slots with RAW paused) or a deep overfill (its gap open), and once in each
           stretch with drops waiting and tready low */
        if (inj.follow > 0 && (inj.follow_untracked ? core_untracked() : core_raw_paused())) {
            while (inj.follow > 0) {
                arm_drawn(random_kind(), now);
                inj.follow--;
            }
            inj.armed_at = now;
            return;
        }
        last = inj.last_cycle >= 0 ? &inj.hist[inj.last_cycle] : NULL;
        if (last != NULL && (last->flags & H_DROPS) && (last->flags & H_TREADY_LOW)) {
            if (!inj.drop_episode && waiting < part->waiting_limit) {
                arm_drawn(random_kind(), now);
                inj.drop_episode = 1;
                inj.armed_at = now;
                return;
            }
        } else if (last != NULL && !(last->flags & H_DROPS)) {
            inj.drop_episode = 0;
        }
    }
    if (now < inj.next_at || core_armed_count(-1) >= ARMED_CAP)
        return;
    if (waiting >= part->waiting_limit && now - inj.armed_at <= (uint64_t)part->stale)
        return;
    if (part->hard_percent >= 0 && (int)(rnd() % 100) < part->hard_percent)
        arm_hard_place(now);
    else
        arm_drawn(random_kind(), now);
    inj.armed_at = now;
    if (part->left > 0)
        part->left--;
    if (part->gap_after_arm)
        inj.next_at = now + (uint64_t)rnd_range(part->gap_lo, part->gap_hi);
}

void inject_tick(void)
{
    random_part_t *part = &inj.rand;
    uint64_t now = core_cycle();
    int records;
    arm_fixed(now);
    if (!part->on || core_done())
        return;
    records = core_fault_count();
    for (int i = inj.seen_records; i < records; i++) {
        if (part->situation && (core_fault(i)->kind == FAULT_SB_OVERFILL ||
                                core_fault(i)->kind == FAULT_SB_DEEP_OVERFILL)) {
            inj.follow = FOLLOW_OVERFILL;
            inj.follow_untracked = core_fault(i)->kind == FAULT_SB_DEEP_OVERFILL;
        }
        inj.next_at = now + (uint64_t)rnd_range(part->gap_lo, part->gap_hi);
    }
    inj.seen_records = records;
    arm_random(part, now);
    /* a held RAW at its place: armed now, it fires in this step */
    if (inj.raw_held > 0 && core_raw_place()) {
        core_arm_fault(FAULT_SKIP_RAW_STALL, now);
        inj.raw_held--;
    }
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
        inj.trigger_at = -1;
    }
    sit->flags = (uint8_t)((info->active ? H_ACTIVE : 0) | (info->arming ? H_ARMING : 0) |
                           (info->untracked ? H_UNTRACKED : 0) | (info->drops_waiting ? H_DROPS : 0) |
                           (tready ? 0 : H_TREADY_LOW) | (info->raw_paused ? H_RAW_PAUSED : 0));
    if (info->active && inj.freeze_last >= 0 && (long long)cycle <= inj.freeze_last)
        sit->flags |= H_FREEZE_COUNT;
    sit->state = (uint8_t)info->state;
    sit->raw = info->raw_classes;
    sit->classes = info->classes;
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
    const cycle_sit_t *sit = sit_at(capture), *before = sit_at(capture - 1);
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
        /* the state in the capture cycle is the one the previous cycle left */
        if (before != NULL && before->state == 3)
            PLACE("frozen");
        else if (!(sit->flags & H_ACTIVE))
            PLACE("inactive");
        if ((sit->flags & H_DROPS) && (sit->flags & H_TREADY_LOW))
            PLACE("drops_tready_low");
        if (sit->flags & H_FREEZE_COUNT)
            PLACE("freeze_count");
    }
    if (rec->situation & (FAULT_AT_UNTRACKED_MODE | FAULT_AT_UNTRACKED_INSTR))
        PLACE("untracked");
    else if (rec->situation & FAULT_AT_SPARE_INSTR)
        PLACE("spare_slot");
    else if (rec->situation & FAULT_AT_RAW_PAUSED)
        PLACE("raw_paused");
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

/* Why the specification leaves a fault unseen, from the ground truth (the model's state at the
   fault) and the reference's situation in the capture cycle, with the blind window it falls in:
   untracked_mode, raw_paused, frozen, inactive, masked, unknown_instr, or unexplained (the reason
   then starts with UNEXPLAINED). */
static const char *reason_of(const fault_record_t *rec, long long capture, char *out, size_t size)
{
    const cycle_sit_t *sit = sit_at(capture), *before;
    int untracked_mode = (rec->situation & FAULT_AT_UNTRACKED_MODE) != 0;
    int untracked_instr = (rec->situation & FAULT_AT_UNTRACKED_INSTR) != 0;
    int raw_paused = (rec->situation & FAULT_AT_RAW_PAUSED) != 0;
    core_decoded_t dec;
    char raised[64];
    core_decode(rec->instr, inj.params.xlen, &dec);
    if (sit == NULL) {
        snprintf(out, size, "UNEXPLAINED: capture cycle %lld outside the recorded run", capture);
        return "unexplained";
    }
    class_list(raised, sizeof raised, sit->raw);
    before = sit_at(capture - 1);
    if (!(sit->flags & H_ACTIVE)) {
        if (before != NULL && before->state == 3) {
            snprintf(out, size, "monitor frozen and not checking in the capture cycle (trigger of cycle %lld)",
                     inj.trigger_at);
            return "frozen";
        }
        if (before != NULL && before->state == 1)
            snprintf(out, size, "monitor not armed yet (waiting for pipe_empty)");
        else
            snprintf(out, size, "monitor off in the capture cycle");
        return "inactive";
    }
    if (sit->raw & ~sit->classes & (1u << rec->class_bit)) {
        snprintf(out, size, "class masked by MODE.CLASS_EN");
        return "masked";
    }
    /* the untracked mode and the RAW pause end only at the end of a cycle: the reference must
       show them on at the start of the capture cycle too */
    if ((untracked_mode || untracked_instr) && (before == NULL || !(before->flags & H_UNTRACKED))) {
        snprintf(out, size, "UNEXPLAINED: the model counts the untracked mode on, the reference does not (raised %s)",
                 raised);
        return "unexplained";
    }
    if (raw_paused && (before == NULL || !(before->flags & H_RAW_PAUSED))) {
        snprintf(out, size, "UNEXPLAINED: the model counts RAW paused, the reference does not (raised %s)", raised);
        return "unexplained";
    }
    switch (rec->kind) {
    case FAULT_SKIP_RAW_STALL:
        if (untracked_mode) {
            snprintf(out, size, "RAW search paused: a gap open or the fallback at the start of the cycle");
            return "untracked_mode";
        }
        if (raw_paused) {
            snprintf(out, size, "RAW search paused: an overrun not yet drained at the start of the cycle");
            return "raw_paused";
        }
        break;
    case FAULT_SB_OVERFILL:
    case FAULT_SB_DEEP_OVERFILL:
        if (untracked_mode) {
            snprintf(out, size, "issue into a full scoreboard while the untracked mode is on: no new overrun");
            return "untracked_mode";
        }
        break;
    case FAULT_LOST_WB:
        if (untracked_instr) {
            snprintf(out, size, "lost write of an untracked completion (gap or fallback): its destination is unknown");
            return "untracked_mode";
        }
        break;
    case FAULT_MISDIRECTED_WB:
        if (untracked_instr) {
            snprintf(out, size, "writeback with an untracked completion is accepted");
            return "untracked_mode";
        }
        break;
    case FAULT_WRONG_PATH_WB:
        if (untracked_instr) {
            snprintf(out, size, "wrong-path completion is untracked: taken as right-path, stale write not checked");
            return "untracked_mode";
        }
        break;
    case FAULT_WRONG_PATH_STORE:
        if (untracked_instr) {
            snprintf(out, size, "oldest in-flight instruction untracked (the gap at the head, or the fallback's): "
                                "stale memory write not checked");
            return "untracked_mode";
        }
        break;
    case FAULT_SKIP_RETIRE:
        if (untracked_instr) {
            snprintf(out, size, "killed untracked completion: not a retire, the PC sequence does not see it");
            return "untracked_mode";
        }
        break;
    case FAULT_WRONG_TARGET:
        if (untracked_instr) {
            snprintf(out, size, "untracked redirect: its static target is not checked (raised %s)", raised);
            return "untracked_mode";
        }
        break;
    default:
        break;
    }
    if ((rec->kind == FAULT_LOST_WB || rec->kind == FAULT_MISDIRECTED_WB || rec->kind == FAULT_SKIP_RAW_STALL) &&
        (dec.rd >= inj.params.nregs || dec.rs1 >= inj.params.nregs || dec.rs2 >= inj.params.nregs)) {
        snprintf(out, size, "register index at or above NREGS %d: the instruction is unknown to the monitor",
                 inj.params.nregs);
        return "unknown_instr";
    }
    snprintf(out, size, "UNEXPLAINED: the situation leaves %s to be raised (reference raised %s)",
             class_name(rec->class_bit), raised);
    return "unexplained";
}

int tb_detect_write(const char *path)
{
    FILE *file = fopen(path, "w");
    int total = core_fault_count(), detected = 0;
    if (file == NULL)
        return -1;
    fprintf(file, "detect v3 faults=%d stages=%d sb_size=%d sb_spare=%d\n", total, inj.stages, inj.params.sb_size,
            inj.params.sb_spare);
    for (int i = 0; i < total; i++) {
        const fault_record_t *rec = core_fault(i);
        long long at = i < inj.note_room ? inj.note_at[i] : -2;
        long long seen = i < inj.note_room ? inj.note_seen[i] : -2;
        char places[160], reason[200];
        const char *blind = "-";
        if (at == -2) {
            fclose(file);
            return -1;
        }
        places_of(rec, at + 1, places, sizeof places);
        if (seen >= 0) {
            detected++;
            snprintf(reason, sizeof reason, "-");
        } else {
            blind = reason_of(rec, at + 1, reason, sizeof reason);
        }
        fprintf(file, "fault %d kind=%s class=%s pin=%llu cycle=%lld detected=%lld pc=0x%llx places=%s blind=%s reason=%s\n",
                i, tb_fault_name(rec->kind), class_name(rec->class_bit), (unsigned long long)rec->pin_cycle, at, seen,
                (unsigned long long)rec->pc, places, blind, reason);
    }
    fprintf(file, "end fired=%d detected=%d\n", total, detected);
    return fclose(file) == 0 ? 0 : -1;
}
