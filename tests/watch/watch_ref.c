/* Reference model of apron_watch from doc/watch.rst, cycle by cycle. State is what the
   registers hold at the start of a cycle; wref_step evaluates the capture cycle and the bus
   access performed in it and moves to the state of the next cycle. */
#include "watch_ref.h"

#include <string.h>

#define WREF_MAX_CMP      8
#define WREF_MAX_INFLIGHT 8
#define SLOT_CFG_RESET    0x00000004u

enum {
    SRC_FETCH_PC = 0,
    SRC_ISSUE_PC = 1,
    SRC_RETIRE_PC = 2,
    SRC_REDIRECT_TARGET = 3,
    SRC_WB_DATA = 4,
    SRC_WB_ANY = 5,
    SRC_DMEM_WRITE = 6
};
enum { MODE_MASKED_EQ = 0, MODE_IN_RANGE = 1, MODE_OUT_RANGE = 2 };

typedef struct {
    wref_params_t p;
    uint64_t      xmask;
    tap_pins_t    cap;       /* capture-stage registers */
    uint64_t      counter;   /* own cycle counter */
    /* retire-PC queue */
    int           synced;
    int           paused;
    unsigned      inflight;
    uint64_t      stored[WREF_MAX_INFLIGHT + 1];
    int           nstored;
    /* registers */
    uint32_t      cmp_enable, slot_enable, irq_enable, irq_status, sticky;
    uint32_t      cmp_cfg[WREF_MAX_CMP];
    uint64_t      cmp_a[WREF_MAX_CMP], cmp_b[WREF_MAX_CMP];
    uint32_t      slot_cfg[WREF_MAX_CMP], slot_window[WREF_MAX_CMP];
    uint32_t      hit_count[WREF_MAX_CMP];
    uint32_t      since[WREF_MAX_CMP];
    int           armed[WREF_MAX_CMP];
    uint32_t      remaining[WREF_MAX_CMP];
    uint64_t      cap_cycle, cap_pc;
    uint32_t      cap_info;
    int           cap_pc_care;
    uint32_t      snap_cap_cycle, snap_cap_pc, snap_cycle;
    int           snap_cap_pc_care;
    /* outputs */
    uint32_t      trig_pulse;
    int           trig_out, irq;
    wref_events_t ev;
} wref_t;

static wref_t w;

static void reset_state(void)
{
    int i;
    w.counter = 0;
    w.synced = 0;
    w.paused = 0;
    w.inflight = 0;
    w.nstored = 0;
    w.cmp_enable = w.slot_enable = w.irq_enable = w.irq_status = w.sticky = 0;
    for (i = 0; i < WREF_MAX_CMP; i++) {
        w.cmp_cfg[i] = 0;
        w.cmp_a[i] = w.cmp_b[i] = 0;
        w.slot_cfg[i] = SLOT_CFG_RESET;
        w.slot_window[i] = 0;
        w.hit_count[i] = 0;
        w.since[i] = 0;
        w.armed[i] = 0;
        w.remaining[i] = 0;
    }
    w.cap_cycle = w.cap_pc = 0;
    w.cap_info = 0;
    w.cap_pc_care = 1;
    w.snap_cap_cycle = w.snap_cap_pc = w.snap_cycle = 0;
    w.snap_cap_pc_care = 1;
    w.trig_pulse = 0;
    w.trig_out = 0;
    w.irq = 0;
}

void wref_init(const wref_params_t *params)
{
    memset(&w, 0, sizeof w);
    w.p = *params;
    w.xmask = params->xlen == 64 ? ~0ull : 0xFFFFFFFFull;
    reset_state();
}

uint32_t wref_trig_pulse(void) { return w.trig_pulse; }
int      wref_trig_out(void) { return w.trig_out; }
int      wref_irq(void) { return w.irq; }
const wref_events_t *wref_events(void) { return &w.ev; }
uint64_t wref_cap_cycle(void) { return w.cap_cycle; }
uint32_t wref_cap_info(void) { return w.cap_info; }
uint64_t wref_time(void) { return w.p.ext_timebase ? w.cap.ts_value : w.counter; }

static uint32_t low_mask(int bits) { return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u); }

/* ------------------------------------------------------------------ register decode */
enum {
    R_NONE, R_ID, R_VERSION, R_PARAM, R_CTRL, R_CMP_ENABLE, R_SLOT_ENABLE, R_STATUS, R_IRQ_ENABLE,
    R_IRQ_STATUS, R_STICKY, R_CAP_CYCLE_LO, R_CAP_CYCLE_HI, R_CAP_PC_LO, R_CAP_PC_HI, R_CAP_INFO,
    R_CYCLE_LO, R_CYCLE_HI, R_CMP_CFG, R_CMP_A_LO, R_CMP_A_HI, R_CMP_B_LO, R_CMP_B_HI,
    R_SLOT_CFG, R_SLOT_WINDOW, R_HIT_COUNT, R_SLOT_STATE
};

static int decode(uint32_t addr, int *index)
{
    uint32_t a = addr & 0xFFCu;
    *index = 0;
    switch (a) {
    case 0x000: return R_ID;
    case 0x004: return R_VERSION;
    case 0x008: return R_PARAM;
    case 0x010: return R_CTRL;
    case 0x014: return R_CMP_ENABLE;
    case 0x018: return R_SLOT_ENABLE;
    case 0x01C: return R_STATUS;
    case 0x020: return R_IRQ_ENABLE;
    case 0x024: return R_IRQ_STATUS;
    case 0x028: return R_STICKY;
    case 0x030: return R_CAP_CYCLE_LO;
    case 0x034: return R_CAP_CYCLE_HI;
    case 0x038: return R_CAP_PC_LO;
    case 0x03C: return R_CAP_PC_HI;
    case 0x040: return R_CAP_INFO;
    case 0x050: return R_CYCLE_LO;
    case 0x054: return R_CYCLE_HI;
    default: break;
    }
    if (a >= 0x100 && a < 0x100 + 0x20u * (uint32_t)w.p.num_cmp) {
        uint32_t off = (a - 0x100) & 0x1F;
        *index = (int)((a - 0x100) >> 5);
        switch (off) {
        case 0x00: return R_CMP_CFG;
        case 0x04: return R_CMP_A_LO;
        case 0x08: return w.p.xlen == 64 ? R_CMP_A_HI : R_NONE;
        case 0x0C: return R_CMP_B_LO;
        case 0x10: return w.p.xlen == 64 ? R_CMP_B_HI : R_NONE;
        default: return R_NONE;
        }
    }
    if (a >= 0x200 && a < 0x200 + 0x10u * (uint32_t)w.p.num_cmp) {
        uint32_t off = (a - 0x200) & 0xF;
        *index = (int)((a - 0x200) >> 4);
        switch (off) {
        case 0x0: return R_SLOT_CFG;
        case 0x4: return R_SLOT_WINDOW;
        case 0x8: return R_HIT_COUNT;
        default: return R_SLOT_STATE;
        }
    }
    return R_NONE;
}

static uint32_t param_word(void)
{
    return (uint32_t)(w.p.xlen == 64) | ((uint32_t)w.p.num_cmp << 1) | ((uint32_t)w.p.inflight_max << 5) |
           ((uint32_t)(w.p.ext_timebase != 0) << 9);
}

static uint32_t armed_vector(void)
{
    uint32_t v = 0;
    int      i;
    for (i = 0; i < w.p.num_cmp; i++)
        if (w.armed[i]) v |= 1u << i;
    return v;
}

/* The value a read returns, without its side effect. */
static uint32_t read_value(int reg, int i, uint64_t now, uint32_t *care)
{
    *care = 0xFFFFFFFFu;
    switch (reg) {
    case R_ID: return 0x41505457u;
    case R_VERSION: return 0x00010100u;
    case R_PARAM: return param_word();
    case R_CTRL: return 0;
    case R_CMP_ENABLE: return w.cmp_enable;
    case R_SLOT_ENABLE: return w.slot_enable;
    case R_STATUS:
        return (uint32_t)w.synced | ((uint32_t)w.paused << 1) | ((w.inflight & 0xFFu) << 8) | (armed_vector() << 16);
    case R_IRQ_ENABLE: return w.irq_enable;
    case R_IRQ_STATUS: return w.irq_status;
    case R_STICKY: return w.sticky;
    case R_CAP_CYCLE_LO: return (uint32_t)w.cap_cycle;
    case R_CAP_CYCLE_HI: return w.snap_cap_cycle;
    case R_CAP_PC_LO:
        if (!w.cap_pc_care) *care = 0;
        return (uint32_t)w.cap_pc;
    case R_CAP_PC_HI:
        if (!w.snap_cap_pc_care) *care = 0;
        return w.snap_cap_pc;
    case R_CAP_INFO: return w.cap_info;
    case R_CYCLE_LO: return (uint32_t)now;
    case R_CYCLE_HI: return w.snap_cycle;
    case R_CMP_CFG: return w.cmp_cfg[i];
    case R_CMP_A_LO: return (uint32_t)w.cmp_a[i];
    case R_CMP_A_HI: return (uint32_t)(w.cmp_a[i] >> 32);
    case R_CMP_B_LO: return (uint32_t)w.cmp_b[i];
    case R_CMP_B_HI: return (uint32_t)(w.cmp_b[i] >> 32);
    case R_SLOT_CFG: return w.slot_cfg[i];
    case R_SLOT_WINDOW: return w.slot_window[i];
    case R_HIT_COUNT: return w.hit_count[i];
    case R_SLOT_STATE: return (w.since[i] & 0xFFFFu) | ((uint32_t)w.armed[i] << 16);
    default: return 0;
    }
}

uint32_t wref_peek(uint32_t addr)
{
    int      i;
    uint32_t care;
    int      reg = decode(addr, &i);
    return reg == R_NONE ? 0 : read_value(reg, i, wref_time(), &care);
}

static uint32_t strobe_mask(uint32_t strb)
{
    uint32_t m = 0;
    int      b;
    for (b = 0; b < 4; b++)
        if (strb & (1u << b)) m |= 0xFFu << (8 * b);
    return m;
}

/* ------------------------------------------------------------------ one cycle */
void wref_step(int rst_n, const tap_pins_t *pins, const wref_bus_t *bus, wref_bus_result_t *res)
{
    const int  n = w.p.num_cmp;
    tap_pins_t c = w.cap;
    uint64_t   now = wref_time();
    int        i;
    uint32_t   hit = 0, fire = 0, slot_hit = 0, qual = 0;
    uint64_t   epc[WREF_MAX_CMP];
    int        epcv[WREF_MAX_CMP];
    int        head_valid = 0, retire_valid = 0, overflow_ev = 0, underrun_ev = 0;
    uint64_t   head_pc = 0;
    /* register-bus write decisions */
    uint32_t   w1c_irq = 0, w1c_sticky = 0, clear_capture = 0, clear_counters = 0;
    uint32_t   cmp_enable_next = w.cmp_enable, slot_enable_next = w.slot_enable;
    uint32_t   irq_enable_next = w.irq_enable;

    memset(res, 0, sizeof *res);
    memset(&w.ev, 0, sizeof w.ev);

    if (!rst_n) {
        reset_state();
        w.cap = *pins;
        w.cap.fetch_valid = w.cap.decode_fire = w.cap.exec_fire = 0;
        w.cap.wb_en = w.cap.dmem_valid = w.cap.pipe_empty = 0;
        return;
    }

    /* ---- bus read: the state at the start of the cycle */
    if (bus->rd_en) {
        int      ri;
        int      reg = decode(bus->rd_addr, &ri);
        uint32_t care;
        if (reg == R_NONE) {
            res->rd_err = 1;
            res->rd_data = 0;
            res->rd_care = 0xFFFFFFFFu;
        } else {
            res->rd_data = read_value(reg, ri, now, &care);
            res->rd_care = care;
        }
    }

    /* ---- retire-PC queue (issue first, then the completion) */
    {
        int      follow = w.synced || c.pipe_empty;
        unsigned nin = w.inflight;
        int      ns = w.nstored;
        uint64_t st[WREF_MAX_INFLIGHT + 1];
        int      paused = w.paused;
        memcpy(st, w.stored, sizeof st);
        /* a sync cycle starts from the empty state, whatever the queue held */
        if (c.pipe_empty) {
            nin = 0;
            ns = 0;
            paused = 0;
        }
        if (follow) {
            if (c.decode_fire) {
                if (!paused && nin == (unsigned)w.p.inflight_max && !c.exec_fire) {
                    overflow_ev = 1;
                    paused = 1;
                } else if (!paused) {
                    st[ns++] = c.decode_pc & w.xmask;
                }
            }
            if (ns > 0) {
                head_valid = 1;
                head_pc = st[0];
            }
            if (c.exec_fire) {
                if (nin == 0 && !c.decode_fire) {
                    underrun_ev = 1;
                } else {
                    if (ns > 0) {
                        memmove(st, st + 1, sizeof st[0] * (size_t)(ns - 1));
                        ns--;
                    }
                    retire_valid = head_valid && !c.exec_kill;
                }
            }
            /* an issue and a completion together leave the count as it is, also at 255 */
            if (c.decode_fire && !c.exec_fire)
                nin = nin < 255 ? nin + 1 : 255;
            else if (c.exec_fire && !c.decode_fire && nin > 0)
                nin--;
            if (nin == 0) paused = 0;
            w.synced = 1;
            w.inflight = nin;
            w.nstored = ns;
            memcpy(w.stored, st, sizeof st);
            w.paused = paused;
        }
    }

    /* ---- comparators */
    for (i = 0; i < n; i++) {
        uint32_t cfg = w.cmp_cfg[i];
        int      src = (int)(cfg & 7u), mode = (int)((cfg >> 4) & 3u), rd = (int)((cfg >> 8) & 31u);
        int      event = 0, always = 0, match = 0;
        uint64_t value = 0;
        uint64_t a = w.cmp_a[i] & w.xmask, b = w.cmp_b[i] & w.xmask;
        epc[i] = head_pc;
        epcv[i] = head_valid;
        switch (src) {
        case SRC_FETCH_PC:
            event = c.fetch_valid;
            value = c.fetch_pc;
            epc[i] = c.fetch_pc;
            epcv[i] = 1;
            break;
        case SRC_ISSUE_PC:
            event = c.decode_fire;
            value = c.decode_pc;
            epc[i] = c.decode_pc;
            epcv[i] = 1;
            break;
        case SRC_RETIRE_PC:
            event = retire_valid;
            value = head_pc;
            epcv[i] = 1;
            break;
        case SRC_REDIRECT_TARGET:
            event = c.exec_fire && c.exec_redirect && !c.exec_kill;
            value = c.exec_target;
            break;
        case SRC_WB_DATA:
        case SRC_WB_ANY:
            event = c.wb_en && c.wb_rd == rd && rd != 0;
            value = c.wb_data;
            always = src == SRC_WB_ANY;
            epcv[i] = c.exec_fire && !c.exec_kill && head_valid;
            break;
        case SRC_DMEM_WRITE:
            event = c.dmem_valid && c.dmem_write && head_valid;
            value = head_pc;
            epcv[i] = 1;
            break;
        default: event = 0; break;
        }
        /* the event pc is valid when the event happens and its pc is known; 0 otherwise */
        epcv[i] = epcv[i] && event;
        value &= w.xmask;
        epc[i] = epcv[i] ? epc[i] & w.xmask : 0;
        if (always) match = 1;
        else if (mode == MODE_MASKED_EQ) match = ((value ^ a) & b) == 0;
        else if (mode == MODE_IN_RANGE) match = a <= value && value < b;
        else if (mode == MODE_OUT_RANGE) match = value < a || value >= b;
        else match = 0; /* MODE 3 never matches */
        if (((w.cmp_enable >> i) & 1u) && event && match) hit |= 1u << i;
    }

    /* ---- slots */
    for (i = 0; i < n; i++) {
        uint32_t cfg = w.slot_cfg[i];
        int      en = (w.slot_enable >> i) & 1u;
        int      and_next = cfg & 1u, seq_en = (cfg >> 1) & 1u;
        uint32_t count = cfg >> 16;
        int      q = en && ((hit >> i) & 1u) && (!and_next || ((hit >> ((i + 1) % n)) & 1u)) && (!seq_en || w.armed[i]);
        if (q) {
            qual |= 1u << i;
            if (count == 0 || w.since[i] == count - 1) {
                fire |= 1u << i;
                if (seq_en) w.ev.seq_fires++;
            }
        }
    }
    for (i = 0; i < n; i++)
        if (((fire >> i) & 1u) && ((w.slot_cfg[i] >> 2) & 1u)) slot_hit |= 1u << i;

    /* ---- bus write: decisions on the state at the start of the cycle */
    if (bus->wr_en) {
        int      wi;
        int      reg = decode(bus->wr_addr, &wi);
        uint32_t m = strobe_mask(bus->wr_strb);
        uint32_t d = bus->wr_data & m;
        int      err = 0;
#define MERGE(old) (((old) & ~m) | d)
        switch (reg) {
        case R_NONE: err = 1; break;
        case R_CTRL:
            clear_capture = d & 1u;
            clear_counters = (d >> 1) & 1u;
            break;
        case R_CMP_ENABLE: cmp_enable_next = MERGE(w.cmp_enable) & low_mask(n); break;
        case R_SLOT_ENABLE: slot_enable_next = MERGE(w.slot_enable) & low_mask(n); break;
        case R_IRQ_ENABLE: irq_enable_next = MERGE(w.irq_enable) & 3u; break;
        case R_IRQ_STATUS: w1c_irq = d & 3u; break;
        case R_STICKY: w1c_sticky = d & 3u; break;
        case R_CMP_CFG: {
            uint32_t v = MERGE(w.cmp_cfg[wi]) & 0x1F37u;
            if ((w.cmp_enable >> wi) & 1u) err = 1;
            else if ((v & 7u) == 7u || ((v >> 4) & 3u) == 3u) err = 1;
            else w.cmp_cfg[wi] = v;
            break;
        }
        case R_CMP_A_LO:
        case R_CMP_A_HI:
        case R_CMP_B_LO:
        case R_CMP_B_HI: {
            uint64_t *reg64 = (reg == R_CMP_A_LO || reg == R_CMP_A_HI) ? &w.cmp_a[wi] : &w.cmp_b[wi];
            int       hi = reg == R_CMP_A_HI || reg == R_CMP_B_HI;
            if ((w.cmp_enable >> wi) & 1u) err = 1;
            else if (hi) *reg64 = (*reg64 & 0xFFFFFFFFull) | ((uint64_t)MERGE((uint32_t)(*reg64 >> 32)) << 32);
            else *reg64 = (*reg64 & ~0xFFFFFFFFull) | MERGE((uint32_t)*reg64);
            break;
        }
        case R_SLOT_CFG: {
            uint32_t v = MERGE(w.slot_cfg[wi]) & 0xFFFF0077u;
            if ((w.slot_enable >> wi) & 1u) err = 1;
            else if ((int)((v >> 4) & 7u) >= n) err = 1;
            else w.slot_cfg[wi] = v;
            break;
        }
        case R_SLOT_WINDOW:
            if ((w.slot_enable >> wi) & 1u) err = 1;
            else w.slot_window[wi] = MERGE(w.slot_window[wi]) & 0xFFFFu;
            break;
        default: err = 1; break; /* read-only */
        }
#undef MERGE
        res->wr_err = err;
    }

    /* ---- read side effects: the 64-bit snapshots */
    if (bus->rd_en && !res->rd_err) {
        int ri;
        int reg = decode(bus->rd_addr, &ri);
        if (reg == R_CAP_CYCLE_LO) w.snap_cap_cycle = (uint32_t)(w.cap_cycle >> 32);
        if (reg == R_CAP_PC_LO) {
            w.snap_cap_pc = (uint32_t)(w.cap_pc >> 32);
            w.snap_cap_pc_care = w.cap_pc_care;
        }
        if (reg == R_CYCLE_LO) w.snap_cycle = (uint32_t)(now >> 32);
    }

    /* ---- outputs of the next cycle, irq from the present registers */
    w.irq = (w.irq_status & w.irq_enable) != 0;
    w.trig_pulse = fire;
    w.trig_out = slot_hit != 0;

    /* ---- status, sticky bits and capture (an event in the cycle of its clear is kept) */
    w.irq_status = (w.irq_status & ~w1c_irq) | (slot_hit ? 1u : 0u) | (overflow_ev ? 2u : 0u);
    w.sticky = (w.sticky & ~w1c_sticky) | (overflow_ev ? 1u : 0u) | (underrun_ev ? 2u : 0u);
    if (clear_capture) {
        w.cap_cycle = 0;
        w.cap_pc = 0;
        w.cap_info = 0;
        w.cap_pc_care = 1;
    } else if (slot_hit && !(w.cap_info >> 31)) {
        int lowest = 0;
        while (!((slot_hit >> lowest) & 1u)) lowest++;
        w.cap_cycle = now;
        w.cap_pc = epc[lowest];
        w.cap_pc_care = 1;
        w.cap_info = (slot_hit & 0xFFu) | ((uint32_t)lowest << 8) | ((uint32_t)(epcv[lowest] != 0) << 11) | (1u << 31);
        w.ev.captured = 1;
    }

    /* ---- counters, hits since enable and the sequencer */
    for (i = 0; i < n; i++) {
        int      q = (qual >> i) & 1u;
        int      en = (w.slot_enable >> i) & 1u;
        int      en_next = (slot_enable_next >> i) & 1u;
        uint32_t cfg = w.slot_cfg[i];
        int      seq_en = (cfg >> 1) & 1u;
        int      arm_src = (int)((cfg >> 4) & 7u);
        uint32_t window = w.slot_window[i];
        if (clear_counters) w.hit_count[i] = q ? 1u : 0u;
        else if (q && w.hit_count[i] != 0xFFFFFFFFu) w.hit_count[i]++;
        if (!en_next) {
            w.since[i] = 0;
            w.armed[i] = 0;
            w.remaining[i] = 0;
            continue;
        }
        if (q && w.since[i] < 0xFFFFu) w.since[i]++;
        if (en && seq_en && arm_src < n && ((fire >> arm_src) & 1u)) {
            w.armed[i] = 1;
            w.remaining[i] = window;
        } else if (w.armed[i] && ((fire >> i) & 1u)) {
            w.armed[i] = 0;
        } else if (w.armed[i] && window != 0) {
            w.remaining[i]--;
            if (w.remaining[i] == 0) {
                w.armed[i] = 0;
                w.ev.expiries++;
            }
        }
    }
    w.cmp_enable = cmp_enable_next;
    w.slot_enable = slot_enable_next;
    w.irq_enable = irq_enable_next;

    /* ---- capture stage and time */
    w.cap = *pins;
    w.counter++;

    w.ev.cmp_hit = hit;
    w.ev.slot_fire = fire;
    w.ev.slot_hit = slot_hit;
    w.ev.retire_valid = retire_valid;
    w.ev.head_valid = head_valid;
    w.ev.overflow_event = overflow_ev;
    w.ev.underrun_event = underrun_ev;
}
