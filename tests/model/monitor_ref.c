/* Monitor reference: the apron-trace specification (doc/spec.rst) as a cycle-level C model.
   Written from the specification alone; it steps once per clock and predicts pulses,
   capture, counters, registers and every stream beat. */
#include "monitor_ref.h"

#include <string.h>

enum { ST_OFF = 0, ST_WAIT_EMPTY = 1, ST_ARMED = 2, ST_FROZEN = 3 };
enum { KIND_OTHER = 0, KIND_LOAD, KIND_STORE, KIND_BRANCH, KIND_JAL, KIND_JALR, KIND_SYSTEM, KIND_UNKNOWN };
enum { REC_START = 1, REC_RETIRE, REC_KILLED, REC_VIOLATION, REC_EXTENSION, REC_MARKER, REC_END };
enum { END_DISABLE = 1, END_FREEZE = 2 };

#define DELTA_MAX      65535u
#define INFLIGHT_MAX   255
#define MODE_RESET     0x000002FFu
#define MODE_MASK      0xFFFFFFFFu      /* every bit is a field */
#define NCLASSES       8
#define FIFO_SLOTS_MAX 33               /* FIFO_DEPTH + 1 storage entries */
#define SB_SLOTS_MAX   16               /* SB_SIZE + SB_SPARE */
#define VERSION_WORD   0x00010100u      /* 1.1.0 */
#define RESP_OKAY      0
#define RESP_SLVERR    2

typedef struct {
    int      known;
    int      kind;
    int      rs1, rs1_used;
    int      rs2, rs2_used;
    int      rd, rd_used;       /* rd_used is 0 for x0 */
    int64_t  offset;            /* B-type for BRANCH, J-type for JAL, else 0 */
} decoded_t;

typedef struct {
    uint64_t pc;
    uint32_t instr;
    int      dst;
    int      dst_valid;
    int      kind;
    int      wrong;
} entry_t;

typedef struct {
    uint32_t w[8];
    int      last;
} record_t;

/* The capture-stage event as the packer registers it. */
typedef struct {
    int      active;
    int      ev_valid;
    int      ev_killed;
    uint64_t ev_pc;
    uint32_t ev_instr;
    int      ev_wb;
    uint64_t ev_wb_data;
    int      ev_redirect;
    int      ev_untracked;
    unsigned cls;
    int      underrun;
    uint64_t cpc;
    uint32_t cinstr;
    int      session_end;
    int      end_is_freeze;
} packer_stage_t;

static struct {
    monref_params_t p;
    uint64_t xmask;
    unsigned emask;
    uint32_t param_word;

    /* registers (apron_csr_regs) */
    int      ctrl_enable;
    uint32_t mode;
    unsigned irq_enable;
    uint64_t retired, dropped, records;
    uint32_t snap_cap_cycle, snap_cap_pc, snap_cycle, snap_retired, snap_dropped, snap_records;

    /* a write performed in this cycle: its strobes act now, its values at the end */
    int      wr_ctrl, wr_ctrl_enable;
    int      wr_mode;
    uint32_t wr_mode_value;
    int      wr_irq_enable;
    unsigned wr_irq_enable_value;
    int      st_clear_capture, st_clear_counters, st_clear_ts_step;
    unsigned st_sticky_clear, st_sticky_underrun_clear, st_irq_clear;

    /* arming */
    int      state;
    int      freeze_counting;
    uint32_t freeze_left;
    int      session_end, end_is_freeze, frozen_event;

    /* shadow scoreboard: SB_SIZE + SB_SPARE slots in issue order; the gap of untracked
       instructions sits behind the first 'ahead' of them while its count is nonzero */
    entry_t  sb[SB_SLOTS_MAX];
    int      n;
    int      inflight;
    int      raw_paused;
    int      gap;
    int      ahead;
    int      fallback;

    /* epoch, redirect window, expected PC */
    unsigned mon_epoch;
    int      mon_epoch_valid;
    /* the epoch of the latest captured fetch, followed in every cycle since reset, whatever
       the state: the right-path epoch that the first issue of a session adopts */
    unsigned fetch_epoch;
    int      fetch_seen;
    /* no fetch had been seen since reset at the first issue, and neither a fetch nor a
       right-path redirect has decided the path since: the monitor epoch is only the working
       epoch, which later evidence may move */
    int      undecided;
    /* the undecided path is resynchronised: an issue of another epoch or a kill has moved the
       epoch, which is the right one from then on; only a fetch or a right-path redirect may
       still move it */
    int      resynced;
    int      win_open;
    uint64_t win_target;
    unsigned win_epoch;
    uint64_t win_last;
    uint64_t win_pc;
    uint32_t win_instr;
    uint64_t exp_pc;
    int      exp_valid;

    /* violation capture */
    uint8_t  vpulse;
    int      trigger;
    int      irq;
    int      cap_valid;
    uint64_t cap_cycle;
    uint64_t cap_pc;
    uint32_t cap_instr;
    unsigned cap_class;
    int      cap_underrun;
    unsigned sticky;
    int      sticky_underrun;
    uint32_t counts[NCLASSES];
    unsigned irq_status;

    /* timebase: own cycles; with EXT_TIMEBASE the capture-stage ts_value and its step check */
    uint64_t cycle;
    uint64_t elapsed;
    uint64_t cap_ts;
    uint64_t ts_prev;
    int      ts_prev_valid;
    int      ts_step_err;

    /* packer */
    packer_stage_t pk;
    int      drops_waiting;
    uint32_t drops;
    int      end_waiting;
    int      end_reason;
    uint32_t rec_number;

    /* FIFO and the output register */
    record_t fifo[FIFO_SLOTS_MAX];
    int      head;
    int      level;
    int      tvalid;
    record_t out;

    monref_info_t info;
} m;

/* ---- bit and field utilities ------------------------------------------------------------ */

static int64_t sext(uint64_t value, int bits)
{
    uint64_t sign = 1ull << (bits - 1);
    value &= (sign << 1) - 1;
    return (int64_t)((value ^ sign) - sign);
}

static void rec_set(record_t *r, int lsb, int width, uint64_t value)
{
    for (int i = 0; i < width; i++) {
        int bit = lsb + i;
        if (bit >= 256)
            break;
        if ((value >> i) & 1)
            r->w[bit / 32] |= 1u << (bit % 32);
        else
            r->w[bit / 32] &= ~(1u << (bit % 32));
    }
}

static uint32_t sat_add32(uint32_t a, uint32_t b)
{
    uint64_t s = (uint64_t)a + b;
    return s > 0xffffffffull ? 0xffffffffu : (uint32_t)s;
}

static unsigned mode_class_en(void)     { return m.mode & 0xff; }
static int      mode_trace_killed(void) { return (m.mode >> 8) & 1; }
static int      mode_viol_records(void) { return (m.mode >> 9) & 1; }
static int      mode_freeze_en(void)    { return (m.mode >> 10) & 1; }
static unsigned mode_packet_log2(void)  { return (m.mode >> 12) & 0xf; }
static uint32_t mode_post_count(void)   { return (m.mode >> 16) & 0xffff; }
static int      mode_trig_in_en(void)   { return (m.mode >> 11) & 1; }

/* The timebase's cycle_count: own cycles, or the capture-stage ts_value (shared axis). */
static uint64_t cycle_count(void)       { return m.p.ext_timebase ? m.cap_ts : m.cycle; }

/* ---- decode (the specification's decode table) -------------------------------------------- */

static void decode(uint32_t in, decoded_t *d)
{
    unsigned opcode = in & 0x7f;
    unsigned rd     = (in >> 7) & 31;
    unsigned funct3 = (in >> 12) & 7;
    unsigned rs1    = (in >> 15) & 31;
    unsigned rs2    = (in >> 20) & 31;
    unsigned funct7 = in >> 25;
    unsigned imm_11_6 = in >> 26;
    int is64 = m.p.xlen == 64;
    int known = 0, kind = KIND_UNKNOWN, u1 = 0, u2 = 0, ud = 0;
    int64_t offset = 0;

    switch (opcode) {
    case 0x37: case 0x17:
        known = 1; kind = KIND_OTHER; ud = 1;
        break;
    case 0x6f:
        known = 1; kind = KIND_JAL; ud = 1;
        offset = sext(((uint64_t)(in >> 31) & 1) << 20 | (uint64_t)((in >> 12) & 0xff) << 12 |
                      (uint64_t)((in >> 20) & 1) << 11 | (uint64_t)((in >> 21) & 0x3ff) << 1, 21);
        break;
    case 0x67:
        if (funct3 == 0) { known = 1; kind = KIND_JALR; u1 = 1; ud = 1; }
        break;
    case 0x63:
        if (funct3 != 2 && funct3 != 3) {
            known = 1; kind = KIND_BRANCH; u1 = 1; u2 = 1;
            offset = sext(((uint64_t)(in >> 31) & 1) << 12 | (uint64_t)((in >> 7) & 1) << 11 |
                          (uint64_t)((in >> 25) & 0x3f) << 5 | (uint64_t)((in >> 8) & 0xf) << 1, 13);
        }
        break;
    case 0x03:
        if (funct3 == 0 || funct3 == 1 || funct3 == 2 || funct3 == 4 || funct3 == 5 ||
            (is64 && (funct3 == 3 || funct3 == 6))) {
            known = 1; kind = KIND_LOAD; u1 = 1; ud = 1;
        }
        break;
    case 0x23:
        if (funct3 <= 2 || (is64 && funct3 == 3)) { known = 1; kind = KIND_STORE; u1 = 1; u2 = 1; }
        break;
    case 0x13:
        if (funct3 == 1)
            known = is64 ? imm_11_6 == 0 : funct7 == 0;
        else if (funct3 == 5)
            known = is64 ? (imm_11_6 == 0 || imm_11_6 == 0x10) : (funct7 == 0 || funct7 == 0x20);
        else
            known = 1;
        if (known) { kind = KIND_OTHER; u1 = 1; ud = 1; }
        break;
    case 0x33:
        if (funct7 == 0 || (funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) {
            known = 1; kind = KIND_OTHER; u1 = 1; u2 = 1; ud = 1;
        }
        break;
    case 0x1b:
        if (is64 && (funct3 == 0 || (funct3 == 1 && funct7 == 0) ||
                     (funct3 == 5 && (funct7 == 0 || funct7 == 0x20)))) {
            known = 1; kind = KIND_OTHER; u1 = 1; ud = 1;
        }
        break;
    case 0x3b:
        if (is64 && (((funct3 == 0 || funct3 == 5) && (funct7 == 0 || funct7 == 0x20)) ||
                     (funct3 == 1 && funct7 == 0))) {
            known = 1; kind = KIND_OTHER; u1 = 1; u2 = 1; ud = 1;
        }
        break;
    case 0x0f:
        if (funct3 == 0) { known = 1; kind = KIND_OTHER; }
        break;
    case 0x73:
        if (in == 0x00000073u || in == 0x00100073u) { known = 1; kind = KIND_SYSTEM; }
        break;
    default:
        break;
    }
    /* Every register index the format uses must exist (NREGS = 16 leaves x16..x31 out). */
    if (known && ((u1 && (int)rs1 >= m.p.nregs) || (u2 && (int)rs2 >= m.p.nregs) ||
                  (ud && (int)rd >= m.p.nregs)))
        known = 0;
    memset(d, 0, sizeof *d);
    d->known = known;
    if (!known) {
        d->kind = KIND_UNKNOWN;
        return;
    }
    d->kind = kind;
    d->rs1 = (int)rs1; d->rs1_used = u1;
    d->rs2 = (int)rs2; d->rs2_used = u2;
    d->rd  = (int)rd;  d->rd_used  = ud && rd != 0;
    d->offset = offset;
}

/* ---- reset and init ------------------------------------------------------------------------ */

void monref_reset(void)
{
    monref_params_t p = m.p;
    uint64_t xmask = m.xmask;
    unsigned emask = m.emask;
    uint32_t param_word = m.param_word;
    record_t fifo[FIFO_SLOTS_MAX], out = m.out;

    /* FIFO storage and the output payload are not reset; everything else is. */
    memcpy(fifo, m.fifo, sizeof fifo);
    memset(&m, 0, sizeof m);
    memcpy(m.fifo, fifo, sizeof fifo);
    m.out = out;
    m.p = p;
    m.xmask = xmask;
    m.emask = emask;
    m.param_word = param_word;
    m.ctrl_enable = 1;
    m.mode = MODE_RESET;
    m.state = ST_OFF;
}

int monref_init(const monref_params_t *params)
{
    const monref_params_t *p = params;
    if ((p->xlen != 32 && p->xlen != 64) || (p->nregs != 32 && p->nregs != 16) ||
        p->sb_size < 1 || p->sb_size > 8 || p->epoch_w < 1 || p->epoch_w > 4 ||
        p->bypass < 0 || p->bypass > 2 || p->redirect_lat < 1 || p->redirect_lat > 3 ||
        (p->tdata_width != 128 && p->tdata_width != 256) ||
        (p->xlen == 64 && p->tdata_width != 256) || p->fifo_depth < 4 || p->fifo_depth > 32 ||
        (p->ext_timebase != 0 && p->ext_timebase != 1) || p->sb_spare < 0 || p->sb_spare > 8)
        return -1;
    memset(&m, 0, sizeof m);
    m.p = *p;
    m.xmask = p->xlen == 64 ? ~0ull : 0xffffffffull;
    m.emask = (1u << p->epoch_w) - 1;
    m.param_word = (uint32_t)(p->xlen == 64) | (uint32_t)(p->nregs == 16) << 1 |
                   (uint32_t)p->sb_size << 2 | (uint32_t)p->epoch_w << 6 |
                   (uint32_t)p->bypass << 9 | (uint32_t)p->redirect_lat << 11 |
                   (uint32_t)(p->tdata_width == 256) << 13 | (uint32_t)p->fifo_depth << 14 |
                   (uint32_t)p->ext_timebase << 20 | (uint32_t)p->sb_spare << 21;
    monref_reset();
    return 0;
}

uint32_t monref_param_word(void) { return m.param_word; }

void monref_capture(const tap_pins_t *cap) { m.cap_ts = cap->ts_value; }

void monref_outputs(monref_out_t *o)
{
    memset(o, 0, sizeof *o);
    o->violation_pulse = m.vpulse;
    o->trigger = (uint8_t)m.trigger;
    o->irq = (uint8_t)m.irq;
    o->tvalid = (uint8_t)m.tvalid;
    o->tlast = (uint8_t)m.out.last;
    memcpy(o->tdata, m.out.w, sizeof o->tdata);
    if (m.p.tdata_width == 128)
        for (int i = 4; i < 8; i++)
            o->tdata[i] = 0;
}

void monref_info(monref_info_t *info) { *info = m.info; }

/* ---- register map ------------------------------------------------------------------------- */

static uint32_t status_word(void)
{
    return (uint32_t)m.state | (uint32_t)m.raw_paused << 2 | (uint32_t)((m.sticky >> 6) & 1) << 3 |
           (uint32_t)m.drops_waiting << 4 | (uint32_t)m.cap_valid << 5 |
           (uint32_t)m.ts_step_err << 6 | (uint32_t)(m.gap != 0 || m.fallback) << 7 | (uint32_t)(m.level & 0x3f) << 8 |
           (uint32_t)(m.inflight & 0xff) << 16;
}

int monref_read(uint32_t addr, uint32_t *data)
{
    uint32_t a = addr & 0xffc;
    uint32_t v = 0;
    if (a >= 0x060 && a <= 0x07c) {
        *data = m.counts[(a - 0x060) / 4];
        return RESP_OKAY;
    }
    switch (a) {
    case 0x000: v = 0x41505254u; break;
    case 0x004: v = VERSION_WORD; break;
    case 0x008: v = m.param_word; break;
    case 0x010: v = (uint32_t)m.ctrl_enable; break;
    case 0x014: v = m.mode; break;
    case 0x018: v = status_word(); break;
    case 0x020: v = m.irq_enable; break;
    case 0x024: v = m.irq_status; break;
    case 0x030: v = (uint32_t)m.cap_cycle; m.snap_cap_cycle = (uint32_t)(m.cap_cycle >> 32); break;
    case 0x034: v = m.snap_cap_cycle; break;
    case 0x038:
        v = (uint32_t)m.cap_pc;
        m.snap_cap_pc = m.p.xlen == 64 ? (uint32_t)(m.cap_pc >> 32) : 0;
        break;
    case 0x03c: v = m.snap_cap_pc; break;
    case 0x040: v = m.cap_instr; break;
    case 0x044: v = m.cap_class | (uint32_t)m.cap_underrun << 8; break;
    case 0x050: v = m.sticky | (uint32_t)m.sticky_underrun << 8; break;
    case 0x080: v = (uint32_t)cycle_count(); m.snap_cycle = (uint32_t)(cycle_count() >> 32); break;
    case 0x084: v = m.snap_cycle; break;
    case 0x088: v = (uint32_t)m.retired; m.snap_retired = (uint32_t)(m.retired >> 32); break;
    case 0x08c: v = m.snap_retired; break;
    case 0x090: v = (uint32_t)m.dropped; m.snap_dropped = (uint32_t)(m.dropped >> 32); break;
    case 0x094: v = m.snap_dropped; break;
    case 0x098: v = (uint32_t)m.records; m.snap_records = (uint32_t)(m.records >> 32); break;
    case 0x09c: v = m.snap_records; break;
    default:
        *data = 0;
        return RESP_SLVERR;
    }
    *data = v;
    return RESP_OKAY;
}

static uint32_t strb_mask(uint32_t strb)
{
    uint32_t mask = 0;
    for (int i = 0; i < 4; i++)
        if ((strb >> i) & 1)
            mask |= 0xffu << (8 * i);
    return mask;
}

int monref_write(uint32_t addr, uint32_t data, uint32_t strb)
{
    uint32_t a = addr & 0xffc;
    uint32_t bytes = strb_mask(strb);
    uint32_t d = data & bytes;
    switch (a) {
    case 0x010:
        if (bytes & 0xff) {
            m.wr_ctrl = 1;
            m.wr_ctrl_enable = (int)(d & 1);
            m.st_clear_capture = (int)((d >> 1) & 1);
            m.st_clear_counters = (int)((d >> 2) & 1);
            m.st_clear_ts_step = (int)((d >> 3) & 1);
        }
        return RESP_OKAY;
    case 0x014:
        if (m.ctrl_enable)
            return RESP_SLVERR;
        m.wr_mode = 1;
        m.wr_mode_value = ((m.mode & ~bytes) | d) & MODE_MASK;
        return RESP_OKAY;
    case 0x020:
        m.wr_irq_enable = 1;
        m.wr_irq_enable_value = ((m.irq_enable & ~bytes) | d) & 0xf;
        return RESP_OKAY;
    case 0x024:
        m.st_irq_clear = d & 0xf;
        return RESP_OKAY;
    case 0x050:
        m.st_sticky_clear = d & 0xff;
        m.st_sticky_underrun_clear = (d >> 8) & 1;
        return RESP_OKAY;
    default:
        /* read-only or unmapped: no side effect */
        return RESP_SLVERR;
    }
}

/* ---- FIFO and output register ------------------------------------------------------------ */

static void fifo_cycle(int wr_en, const record_t *wr, int tready)
{
    int rd_ready = !m.tvalid || tready;
    int rd_valid = m.level > 0 || wr_en;
    int rd = rd_valid && rd_ready;
    int through = rd && m.level == 0;      /* empty FIFO: the record goes straight out */

    if (rd) {
        if (through) {
            m.out = *wr;
        } else {
            m.out = m.fifo[m.head];
            m.head = (m.head + 1) % (m.p.fifo_depth + 1);
            m.level--;
        }
        m.tvalid = 1;
    } else if (rd_ready) {
        m.tvalid = 0;
    }
    if (wr_en && !through) {
        m.fifo[(m.head + m.level) % (m.p.fifo_depth + 1)] = *wr;
        m.level++;
    }
}

/* ---- records ------------------------------------------------------------------------------- */

static void make_event_record(record_t *r, int type, const packer_stage_t *pk, uint64_t delta)
{
    memset(r, 0, sizeof *r);
    rec_set(r, 0, 4, (uint64_t)type);
    rec_set(r, 16, 16, delta);
    if (type == REC_RETIRE || type == REC_KILLED) {
        rec_set(r, 4, 8, pk->cls);
        rec_set(r, 12, 1, (uint64_t)pk->underrun);
        rec_set(r, 13, 1, (uint64_t)pk->ev_wb);
        rec_set(r, 14, 1, (uint64_t)pk->ev_redirect);
        rec_set(r, 15, 1, (uint64_t)pk->ev_untracked);
        rec_set(r, 32, 32, pk->ev_instr);
        rec_set(r, 64, m.p.xlen, pk->ev_pc & m.xmask);
        if (pk->ev_wb)
            rec_set(r, 64 + m.p.xlen, m.p.xlen, pk->ev_wb_data & m.xmask);
    } else if (type == REC_VIOLATION) {
        rec_set(r, 4, 8, pk->cls);
        rec_set(r, 12, 1, (uint64_t)pk->underrun);
        rec_set(r, 32, 32, pk->cinstr);
        rec_set(r, 64, m.p.xlen, pk->cpc & m.xmask);
    }
}

/* tlast: packet boundaries by MODE.PACKET_LOG2, and always on END. */
static void number_record(record_t *r, int is_end)
{
    unsigned n = mode_packet_log2();
    int last = is_end;
    if (n > 0 && ((m.rec_number + 1) & ((1u << n) - 1)) == 0)
        last = 1;
    r->last = last;
    m.rec_number++;
}

/* ---- one cycle ------------------------------------------------------------------------------ */

void monref_step(const tap_pins_t *cap_in, int tready)
{
    tap_pins_t c = *cap_in;
    monref_info_t *info = &m.info;
    /* FIFO_DEPTH + 1 storage entries; room comes from the registered level alone */
    const int slots = m.p.fifo_depth + 1;
    int room = m.level < slots;
    int wr_en = 0, wr_type = 0, pack_write = 0, start_write = 0, drop_event = 0;
    int trace_start_ok = 0;
    /* arm_ctrl's registered outputs of this cycle, before the state update below */
    const int session_end_now = m.session_end, end_is_freeze_now = m.end_is_freeze;
    const int frozen_event_now = m.frozen_event;
    /* irq is a register loaded with the OR of IRQ_STATUS and IRQ_ENABLE as they stand now */
    const int irq_next = (m.irq_status & m.irq_enable) != 0;
    record_t wr;

    memset(info, 0, sizeof *info);
    memset(&wr, 0, sizeof wr);
    info->cycle = m.cycle;
    const uint64_t info_cycle_count = m.p.ext_timebase ? c.ts_value : m.cycle;
    c.fetch_pc &= m.xmask;
    c.fetch_epoch &= (uint8_t)m.emask;
    c.decode_pc &= m.xmask;
    c.decode_epoch &= (uint8_t)m.emask;
    c.exec_target &= m.xmask;
    c.wb_rd &= 31;
    c.wb_data &= m.xmask;
    m.cap_ts = c.ts_value;

    /* ---- packer stage: the event cycle before this one -------------------------------- */
    {
        const packer_stage_t *pk = &m.pk;
        int have = 0, type = 0;
        int waiting_at_start = m.drops_waiting || m.end_waiting || pk->session_end;
        if (pk->active) {
            if (pk->ev_valid && !pk->ev_killed)
                type = REC_RETIRE;
            else if (pk->ev_valid && pk->ev_killed && mode_trace_killed())
                type = REC_KILLED;
            else if (mode_viol_records() && pk->cls != 0)
                type = REC_VIOLATION;
            else if (m.elapsed == DELTA_MAX && !m.drops_waiting)
                type = REC_EXTENSION;
            have = type != 0;
        }
        if (pk->session_end) {
            m.end_waiting = 1;
            m.end_reason = pk->end_is_freeze ? END_FREEZE : END_DISABLE;
        }
        if (m.drops_waiting) {
            if (room) {
                uint32_t count = have ? sat_add32(m.drops, 1) : m.drops;
                if (have) {
                    drop_event = 1;          /* the displaced record is counted as dropped */
                    info->dropped_type = type;
                }
                memset(&wr, 0, sizeof wr);
                rec_set(&wr, 0, 4, REC_MARKER);
                rec_set(&wr, 32, 32, count);
                rec_set(&wr, 64, 64, m.elapsed);
                number_record(&wr, 0);
                wr_en = 1; wr_type = REC_MARKER; pack_write = 1;
                m.drops_waiting = 0;
                m.drops = 0;
            } else if (have) {
                m.drops = sat_add32(m.drops, 1);
                drop_event = 1;
                info->dropped_type = type;
            }
        } else if (have) {
            if (room) {
                make_event_record(&wr, type, pk, m.elapsed & 0xffff);
                number_record(&wr, 0);
                wr_en = 1; wr_type = type; pack_write = 1;
            } else {
                m.drops_waiting = 1;
                m.drops = 1;
                drop_event = 1;
                info->dropped_type = type;
            }
        } else if (m.end_waiting && room) {
            memset(&wr, 0, sizeof wr);
            rec_set(&wr, 0, 4, REC_END);
            rec_set(&wr, 4, 4, (uint64_t)m.end_reason);
            rec_set(&wr, 64, 64, m.elapsed);
            number_record(&wr, 1);
            wr_en = 1; wr_type = REC_END; pack_write = 1;
            m.end_waiting = 0;
        }
        /* trace_start_ok: nothing waiting, nothing of the packer written now, and the FIFO
           not full (its level alone, never tready) */
        trace_start_ok = !waiting_at_start && !m.drops_waiting && !wr_en && m.level < slots;
    }

    /* ---- arming --------------------------------------------------------------------------- */
    int arming = m.state == ST_WAIT_EMPTY && m.ctrl_enable && c.pipe_empty && trace_start_ok;
    /* checking-active: ARMED, FROZEN and the arming cycle; tracing-active: ARMED and arming */
    int tracing = m.state == ST_ARMED || arming;
    int active = tracing || m.state == ST_FROZEN;

    if (arming) {
        memset(&wr, 0, sizeof wr);
        rec_set(&wr, 0, 4, REC_START);
        rec_set(&wr, 4, 4, c.fetch_epoch);
        rec_set(&wr, 32, 32, m.param_word);
        rec_set(&wr, 64, 64, cycle_count());
        m.rec_number = 0;
        number_record(&wr, 0);
        wr_en = 1; wr_type = REC_START; start_write = 1;
    }

    /* ---- capture stage checks ------------------------------------------------------------ */
    unsigned raw_vec = 0;
    int underrun = 0;
    uint64_t off_pc[NCLASSES] = {0};
    uint32_t off_instr[NCLASSES] = {0};
    int ev_valid = 0, ev_killed = 0, ev_wb = 0, ev_redirect = 0, ev_untracked = 0;
    uint64_t ev_pc = 0, ev_wb_data = 0;
    uint32_t ev_instr = 0;

    if (active) {
        const int n = m.n, inflight = m.inflight, raw_paused = m.raw_paused;
        const int gap = m.gap, ahead = gap > 0 ? m.ahead : 0, fallback = m.fallback;
        const int sb_slots = m.p.sb_size + m.p.sb_spare;
        const uint64_t exp_start = m.exp_pc;
        decoded_t di;
        int df = c.decode_fire != 0;
        int xf = c.exec_fire != 0;
        int kill = c.exec_kill != 0, redir = c.exec_redirect != 0;
        int raw = 0, overrun = 0, stale_reg = 0, stale_mem = 0, redirect = 0, pcseq = 0, orphan = 0;
        int lost_wb = 0;
        entry_t newe, comp, old;
        int comp_valid = 0, comp_tracked = 0, comp_is_new = 0, old_valid = 0;
        /* the gap ahead of every stored entry: the oldest in flight is untracked */
        const int gap_at_head = gap > 0 && ahead == 0;
        int comp_stored = 0, comp_gap = 0;

        memset(&di, 0, sizeof di);
        memset(&comp, 0, sizeof comp);
        memset(&old, 0, sizeof old);
        if (df)
            decode(c.decode_instr, &di);

        /* RAW search over the entries stored at the start of the cycle, spare slots included,
           unless RAW is paused */
        if (df && !raw_paused) {
            int srcs[2] = { di.rs1_used ? di.rs1 : 0, di.rs2_used ? di.rs2 : 0 };
            for (int k = 0; k < 2; k++) {
                if (srcs[k] == 0)
                    continue;
                for (int i = 0; i < n; i++) {
                    if (!m.sb[i].dst_valid || m.sb[i].dst != srcs[k])
                        continue;
                    int completing = i == 0 && xf && !gap_at_head;
                    int blocks = !completing || m.p.bypass == 0 ||
                                 (m.p.bypass == 1 && m.sb[0].kind == KIND_LOAD);
                    if (blocks)
                        raw = 1;
                }
            }
        }
        /* overrun: every issue that leaves more than SB_SIZE in flight */
        if (df && inflight + 1 - xf > m.p.sb_size)
            overrun = 1;
        /* the completion applies to the oldest in flight, counting a same-cycle insert: the
           stored entries older than the gap, the gap, the stored entries younger than it, the
           fallback's instructions */
        if (xf) {
            if (gap_at_head) {
                comp_valid = 1; comp_gap = 1;
            } else if (n > 0) {
                comp_valid = 1; comp_tracked = 1; comp_stored = 1;
            } else if (inflight > 0) {
                comp_valid = 1;
            } else if (df) {
                /* nothing in flight: the issue is stored (no slot full, no fallback) and completes */
                comp_valid = 1; comp_tracked = 1; comp_is_new = 1;
            } else {
                underrun = 1;
            }
        }
        /* the completion's stored wrong-path bit is still 0 (or it is the same-cycle insert);
           taken before the epoch, which depends on it in an undecided cycle */
        const int comp_unmarked = comp_is_new || (comp_stored && !m.sb[0].wrong);

        /* the epoch in force. A first issue with a fetch seen since reset takes the fetch
           side's epoch (fetches of earlier cycles only, as a two-stage core may fetch the
           target of that issue's own redirect in its cycle). Without one the path is
           undecided: the working epoch is the first issue's own decode epoch, then the
           register, and the cycle's evidence in priority order may move it. The issue and
           kill evidence count only until the path is resynchronised: after that the epoch is
           the right one, and an old-epoch instruction still waiting is wrong-path against it.
           A cycle with an execute fire with redirect and without kill takes no evidence,
           since its fetch may be that redirect's target. */
        const int first_issue = df && !m.mon_epoch_valid;
        const int undecided_cycle = (first_issue && !m.fetch_seen) || m.undecided;
        const unsigned working_epoch = first_issue ? (unsigned)c.decode_epoch : m.mon_epoch;
        const int exec_redirect_no_kill = xf && redir && !kill;
        unsigned epoch_now = m.mon_epoch;
        int fetch_decides = 0, path_resync = 0;
        if (undecided_cycle) {
            epoch_now = working_epoch;
            if (!exec_redirect_no_kill) {
                if (c.fetch_valid) {
                    epoch_now = c.fetch_epoch;               /* the fetch side is right-path */
                    fetch_decides = 1;
                } else if (!m.resynced && df && c.decode_epoch != working_epoch) {
                    epoch_now = c.decode_epoch;              /* a younger issue of another epoch */
                } else if (!m.resynced && xf && kill && comp_unmarked) {
                    epoch_now = (working_epoch + 1) & m.emask;   /* only wrong-path is killed */
                }
            }
            /* a moved epoch makes every stored entry wrong-path, as every unmarked one has the
               working epoch */
            path_resync = epoch_now != working_epoch;
        } else if (first_issue) {
            epoch_now = m.fetch_epoch;
        }
        newe.pc = c.decode_pc;
        newe.instr = c.decode_instr;
        newe.dst = di.rd;
        newe.dst_valid = di.rd_used;
        newe.kind = di.kind;
        newe.wrong = c.decode_epoch != epoch_now;
        if (comp_stored) {
            comp = m.sb[0];
            comp.wrong = comp.wrong || path_resync;
        } else if (comp_is_new) {
            comp = newe;
        }
        /* the issue is judged against the scoreboard as the completion leaves it */
        const int n_left = n - comp_stored;
        const int gap_left = gap - comp_gap;
        const int ahead_left = gap_left > 0 ? ahead - (comp_stored && ahead > 0) : 0;
        const int counted = comp_valid || inflight < INFLIGHT_MAX;   /* saturated: not counted */
        int store_issue = 0, gap_next = gap_left, ahead_next = ahead_left, fallback_start = 0;
        if (df && !fallback && !comp_is_new) {
            if (n_left < sb_slots) {
                store_issue = 1;                       /* behind the gap if one is open */
            } else if (gap_left == 0) {
                gap_next = counted ? 1 : 0;            /* starts a gap, every stored entry older */
                ahead_next = n_left;
            } else if (ahead_left == n_left) {
                gap_next = gap_left + counted;         /* joins the gap */
            } else {
                fallback_start = 1;                    /* it would start a second gap */
            }
        }
        if (n > 0 && !gap_at_head) {
            old_valid = 1; old = m.sb[0];
            old.wrong = old.wrong || path_resync;
        } else if (inflight == 0 && df) {
            old_valid = 1; old = newe;
        }

        int rp_redirect = xf && redir && !kill && comp_valid && (!comp_tracked || !comp.wrong);
        int wb = c.wb_en && c.wb_rd != 0;

        if (wb && xf && comp_tracked && comp.wrong)
            stale_reg = 1;
        if (c.dmem_valid && c.dmem_write && old_valid && old.wrong)
            stale_mem = 1;
        /* an untracked completion or a stored UNKNOWN one (destination not decoded) accepts
           any register write */
        if (wb && (!xf || underrun ||
                   (comp_tracked && comp.kind != KIND_UNKNOWN &&
                    (!comp.dst_valid || comp.dst != c.wb_rd))))
            orphan = 1;
        /* the dual of the orphan: a stored right-path entry with a destination completes
           without kill and no register write is on the tap (a write to another rd is ORPHAN) */
        if (xf && comp_tracked && !comp.wrong && comp.dst_valid && !kill && !wb)
            lost_wb = 1;

        /* PC sequence and static targets */
        uint64_t exp = m.exp_pc;
        int expv = m.exp_valid;
        if (xf && comp_valid) {
            if (comp_tracked) {
                if (!comp.wrong) {
                    if (!kill) {
                        decoded_t cd;
                        decode(comp.instr, &cd);
                        if (expv && comp.pc != exp)
                            pcseq = 1;                                           /* (a) */
                        if (redir && (cd.kind == KIND_BRANCH || cd.kind == KIND_JAL) &&
                            c.exec_target != ((comp.pc + (uint64_t)cd.offset) & m.xmask))
                            pcseq = 1;                                           /* (d) */
                        if (cd.kind == KIND_JAL && !redir && cd.offset != 4)
                            pcseq = 1;                                           /* (e) */
                        exp = redir ? c.exec_target : ((comp.pc + 4) & m.xmask);
                        expv = 1;
                    } else {
                        pcseq = 1;                                               /* (b) */
                        exp = (comp.pc + 4) & m.xmask;
                        expv = 1;
                    }
                } else if (!kill) {
                    pcseq = 1;                                                   /* (c) */
                }
            } else if (!kill) {
                exp = redir ? c.exec_target : ((exp + 4) & m.xmask);
                expv = 1;
            }
        }

        /* epoch: the register takes the epoch in force, + 1 past a right-path redirect; the
           path stays undecided until a fetch counted above or a right-path redirect, and
           resynchronised from its first cycle with path_resync while it stays undecided */
        unsigned ep = epoch_now;
        int epv = m.mon_epoch_valid || df;
        if (rp_redirect)
            ep = (ep + 1) & m.emask;
        const int undecided_next = undecided_cycle && !fetch_decides && !rp_redirect;
        const int resynced_next = undecided_next && (m.resynced || path_resync);

        /* redirect window */
        uint64_t miss_pc = 0;
        uint32_t miss_instr = 0;
        int fv = c.fetch_valid != 0;
        if (m.win_open) {
            int closed = 0, miss = 0;
            if (fv && c.fetch_epoch == m.win_epoch) {
                closed = 1;
                miss = c.fetch_pc != m.win_target;
            } else if (m.cycle == m.win_last || rp_redirect) {
                closed = 1;
                miss = 1;
            }
            if (closed)
                m.win_open = 0;
            if (miss) {
                redirect = 1;
                miss_pc = m.win_pc;
                miss_instr = m.win_instr;
            }
        }
        if (rp_redirect) {
            m.win_open = 1;
            m.win_target = c.exec_target;
            m.win_epoch = ep;
            m.win_last = m.cycle + (uint64_t)m.p.redirect_lat;
            m.win_pc = comp_tracked ? comp.pc : exp_start;
            m.win_instr = comp_tracked ? comp.instr : 0;
            if (fv && c.fetch_epoch == m.win_epoch) {
                m.win_open = 0;
                if (c.fetch_pc != m.win_target && !redirect) {
                    redirect = 1;
                    miss_pc = m.win_pc;
                    miss_instr = m.win_instr;
                }
            }
        }

        /* scoreboard update */
        {
            entry_t next[SB_SLOTS_MAX + 1];
            int nn = 0;
            for (int i = comp_stored; i < n; i++)
                next[nn++] = m.sb[i];
            /* path_resync marks the remaining entries as a right-path redirect does; the
               issuing instruction keeps its own judgement against the epoch in force */
            if (rp_redirect || path_resync)
                for (int i = 0; i < nn; i++)
                    next[i].wrong = 1;
            if (store_issue) {
                entry_t e = newe;
                if (rp_redirect)
                    e.wrong = 1;
                next[nn++] = e;
            }
            for (int i = 0; i < nn && i < SB_SLOTS_MAX; i++)
                m.sb[i] = next[i];
            m.n = nn > SB_SLOTS_MAX ? SB_SLOTS_MAX : nn;
            /* saturating at 255; an issue and a completion in one cycle leave it unchanged */
            if (df && !comp_valid && inflight < INFLIGHT_MAX)
                m.inflight = inflight + 1;
            else if (!df && comp_valid && inflight > 0)
                m.inflight = inflight - 1;
            m.gap = gap_next;
            m.ahead = gap_next > 0 ? ahead_next : 0;
            if (overrun)
                m.raw_paused = 1;
            if (fallback_start)
                m.fallback = 1;
            if (m.inflight == 0) {
                m.raw_paused = 0;
                m.fallback = 0;
            }
        }
        m.mon_epoch = ep;
        m.mon_epoch_valid = epv;
        m.undecided = undecided_next;
        m.resynced = resynced_next;
        m.exp_pc = exp;
        m.exp_valid = expv;

        raw_vec = (unsigned)raw | (unsigned)stale_reg << 1 | (unsigned)stale_mem << 2 |
                  (unsigned)redirect << 3 | (unsigned)pcseq << 4 | (unsigned)orphan << 5 |
                  (unsigned)(overrun || underrun) << 6 | (unsigned)lost_wb << 7;
        off_pc[0] = c.decode_pc;            off_instr[0] = c.decode_instr;
        off_pc[1] = comp.pc;                off_instr[1] = comp.instr;
        off_pc[2] = old.pc;                 off_instr[2] = old.instr;
        off_pc[3] = miss_pc;                off_instr[3] = miss_instr;
        off_pc[4] = comp.pc;                off_instr[4] = comp.instr;
        off_pc[5] = comp_valid ? comp.pc : exp_start;
        off_instr[5] = comp_valid ? comp.instr : 0;
        off_pc[6] = overrun ? c.decode_pc : exp_start;
        off_instr[6] = overrun ? c.decode_instr : 0;
        off_pc[7] = comp.pc;                off_instr[7] = comp.instr;

        ev_valid = xf && comp_valid;
        ev_killed = kill;
        ev_pc = comp_tracked ? comp.pc : exp_start;
        ev_instr = comp_tracked ? comp.instr : 0;
        ev_wb = wb;
        ev_wb_data = c.wb_data;
        ev_redirect = redir && !kill;
        ev_untracked = !comp_tracked;
    } else {
        /* every checker starts afresh in a cycle that is not checking-active */
        m.n = 0;
        m.inflight = 0;
        m.raw_paused = 0;
        m.gap = 0;
        m.ahead = 0;
        m.fallback = 0;
        m.mon_epoch = 0;
        m.mon_epoch_valid = 0;
        m.undecided = 0;
        m.resynced = 0;
        m.win_open = 0;
        m.exp_pc = 0;
        m.exp_valid = 0;
    }

    /* ---- violation capture ---------------------------------------------------------------- */
    unsigned masked = raw_vec & mode_class_en();
    int underrun_m = underrun && ((mode_class_en() >> 6) & 1);
    uint64_t cyc_pc = 0;
    uint32_t cyc_instr = 0;
    for (int b = 0; b < NCLASSES; b++)
        if ((masked >> b) & 1) {
            cyc_pc = off_pc[b];
            cyc_instr = off_instr[b];
            break;
        }
    int trigger_now = masked != 0 && !m.cap_valid;
    /* a cross-trigger: trig_in in an active cycle with TRIG_IN_EN; it starts the freeze count
       and sets IRQ_STATUS.TRIG_IN, never the capture or the trigger output */
    int cross_trigger = active && c.trig_in && mode_trig_in_en();
    int freeze_trigger = trigger_now || cross_trigger;
    int retire_inc = ev_valid && !ev_killed;

    m.vpulse = (uint8_t)masked;
    m.trigger = trigger_now;
    if (trigger_now) {
        m.cap_valid = 1;
        m.cap_cycle = cycle_count();
        m.cap_pc = cyc_pc & m.xmask;
        m.cap_instr = cyc_instr;
        m.cap_class = masked;
        m.cap_underrun = underrun_m;
    } else if (m.st_clear_capture) {
        m.cap_valid = 0;
        m.cap_cycle = 0;
        m.cap_pc = 0;
        m.cap_instr = 0;
        m.cap_class = 0;
        m.cap_underrun = 0;
    }
    m.sticky = (m.sticky & ~m.st_sticky_clear) | masked;
    m.sticky_underrun = (m.sticky_underrun && !m.st_sticky_underrun_clear) || underrun_m;
    for (int b = 0; b < NCLASSES; b++) {
        uint32_t base = m.st_clear_counters ? 0 : m.counts[b];
        m.counts[b] = sat_add32(base, (masked >> b) & 1);
    }
    {
        unsigned events = (unsigned)trigger_now | (unsigned)drop_event << 1 |
                          (unsigned)frozen_event_now << 2 | (unsigned)cross_trigger << 3;
        m.irq_status = (m.irq_status & ~m.st_irq_clear) | events;
    }

    /* ---- counters --------------------------------------------------------------------------- */
    if (m.st_clear_counters) {
        m.retired = 0;
        m.dropped = 0;
        m.records = 0;
    }
    m.retired += (uint64_t)retire_inc;
    m.dropped += (uint64_t)drop_event;
    m.records += (uint64_t)wr_en;

    /* ---- arming state ----------------------------------------------------------------------- */
    {
        int next = m.state, se = 0, eif = 0, fe = 0;
        if (!m.ctrl_enable) {
            if (m.state == ST_ARMED)
                se = 1;          /* the first inactive cycle after the session is its end cycle */
            next = ST_OFF;
            m.freeze_counting = 0;
        } else if (m.state == ST_OFF) {
            next = ST_WAIT_EMPTY;
        } else if (m.state == ST_WAIT_EMPTY || m.state == ST_ARMED) {
            if (active) {
                next = ST_ARMED;
                if (freeze_trigger && mode_freeze_en() && !m.freeze_counting) {
                    m.freeze_counting = 1;
                    m.freeze_left = mode_post_count();
                }
                if (m.freeze_counting) {
                    if (m.freeze_left == 0) {
                        next = ST_FROZEN;
                        se = 1; eif = 1; fe = 1;
                        m.freeze_counting = 0;
                    } else {
                        m.freeze_left--;
                    }
                }
            }
        }
        m.state = next;
        m.session_end = se;
        m.end_is_freeze = eif;
        m.frozen_event = fe;
    }

    /* ---- packer stage register -------------------------------------------------------------- */
    m.pk.session_end = session_end_now;
    m.pk.end_is_freeze = end_is_freeze_now;
    m.pk.active = tracing;         /* FROZEN is checked, not traced */
    m.pk.ev_valid = ev_valid;
    m.pk.ev_killed = ev_killed;
    m.pk.ev_pc = ev_pc & m.xmask;
    m.pk.ev_instr = ev_instr;
    m.pk.ev_wb = ev_wb;
    m.pk.ev_wb_data = ev_wb_data;
    m.pk.ev_redirect = ev_redirect;
    m.pk.ev_untracked = ev_untracked;
    m.pk.cls = masked;
    m.pk.underrun = underrun_m;
    m.pk.cpc = cyc_pc & m.xmask;
    m.pk.cinstr = cyc_instr;

    /* ---- FIFO, timebase ------------------------------------------------------------------- */
    fifo_cycle(wr_en, &wr, tready);
    m.elapsed = start_write ? 0 : pack_write ? 1 : m.elapsed + 1;
    {
        /* step check: every cycle after the first out of reset, whatever the arming state */
        int step_err = m.p.ext_timebase && m.ts_prev_valid && c.ts_value != m.ts_prev + 1;
        m.ts_step_err = (m.ts_step_err && !m.st_clear_ts_step) || step_err;
        info->ts_clear_kept = step_err && m.st_clear_ts_step;
        m.ts_prev = c.ts_value;
        m.ts_prev_valid = 1;
    }
    /* the fetch epoch: loaded by every captured fetch, in any state; it counts from the
       next cycle on (a decided first issue ignores a fetch in its own cycle; the undecided
       path reads the cycle's fetch pins directly) */
    if (c.fetch_valid) {
        m.fetch_epoch = c.fetch_epoch;
        m.fetch_seen = 1;
    }

    /* ---- register writes take effect --------------------------------------------------------- */
    if (m.wr_ctrl)
        m.ctrl_enable = m.wr_ctrl_enable;
    if (m.wr_mode)
        m.mode = m.wr_mode_value;
    if (m.wr_irq_enable)
        m.irq_enable = m.wr_irq_enable_value;
    m.wr_ctrl = m.wr_mode = m.wr_irq_enable = 0;
    m.st_clear_capture = m.st_clear_counters = m.st_clear_ts_step = 0;
    m.st_sticky_clear = m.st_sticky_underrun_clear = m.st_irq_clear = 0;

    m.irq = irq_next;

    info->active = active;
    info->tracing = tracing;
    info->arming = arming;
    info->raw_classes = (uint8_t)raw_vec;
    info->classes = (uint8_t)masked;
    info->underrun = underrun_m;
    info->wrote = wr_en;
    info->wrote_type = wr_type;
    info->dropped = drop_event;
    info->state = m.state;
    info->fifo_level = m.level;
    info->out_valid = m.tvalid;
    info->untracked = m.gap != 0 || m.fallback;
    info->raw_paused = m.raw_paused;
    info->inflight = m.inflight;
    info->drops_waiting = m.drops_waiting;
    info->end_waiting = m.end_waiting;
    info->epoch_valid = m.mon_epoch_valid;
    info->window_open = m.win_open;
    info->expected_pc_valid = m.exp_valid;
    info->cross_trigger = cross_trigger;
    info->ts_step_err = m.ts_step_err;
    info->cycle_count = info_cycle_count;
    info->records = m.records;
    info->dropped_total = m.dropped;
    info->retired = m.retired;
    m.cycle++;
}
