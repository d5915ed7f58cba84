/* Directed tap scripts: pin sequences written by hand for the specification's corner cases
   (load-use after a misprediction, a scoreboard of stores and branches, x0, delta saturation
   with overflow, stream capacity, extension records, lost writebacks, the cross-trigger, the
   spare slots, their exhaustion and the gap, checking in FROZEN, arming beside an old-epoch
   instruction, after a monitor reset with no fetch since, unknown instructions' writebacks). */
#include "tb_scripts.h"

#include <stdlib.h>
#include <string.h>

#define PC0          0x80000000ull
#define MAX_EXPECT   64
#define MAX_CHECK    16
#define MAX_FIGURE   16
#define DELTA_MAX    65535
#define HOLD_CYCLES  40          /* long enough for an AXI4-Lite STATUS read with random delays */

enum {
    CL_RAW = 1 << CLASS_RAW, CL_STALE_REG = 1 << CLASS_STALE_REG, CL_STALE_MEM = 1 << CLASS_STALE_MEM,
    CL_PCSEQ = 1 << CLASS_PCSEQ, CL_ORPHAN = 1 << CLASS_ORPHAN, CL_OVERRUN = 1 << CLASS_OVERRUN,
    CL_LOST_WB = 1 << CLASS_LOST_WB
};

/* STATUS fields */
#define S_STATE       0x03u
#define S_WAIT_EMPTY  0x01u
#define S_ARMED       0x02u
#define S_FROZEN      0x03u
#define S_RAW_PAUSED  (1u << 2)
#define S_OVERRUN     (1u << 3)
#define S_CAPTURE     (1u << 5)
#define S_UNTRACKED   (1u << 7)
#define S_INFLIGHT(n) ((uint32_t)(n) << 16)
#define S_CHECKED     0x00ff00bfu     /* STATE to UNTRACKED and INFLIGHT; not TS_STEP nor the FIFO level */

/* Register offsets the checkpoints read. */
#define R_CTRL        0x010u
#define R_STATUS      0x018u
#define R_IRQ_STATUS  0x024u
#define R_CAP_PC_LO   0x038u
#define R_CAP_INSTR   0x040u
#define R_CAP_CLASS   0x044u
#define R_STICKY      0x050u
#define R_COUNT1      0x064u
#define R_COUNT4      0x070u
#define R_COUNT5      0x074u
#define R_COUNT7      0x07Cu
#define R_RETIRED_LO  0x088u

/* MODE fields */
#define M_CLASS_EN_ALL  0xFFu
#define M_VIOL_RECORDS  (1u << 9)
#define M_FREEZE_EN     (1u << 10)
#define M_TRIG_IN_EN    (1u << 11)
#define M_POST(n)       ((uint32_t)(n) << 16)

typedef struct {
    tap_pins_t pins;
    int        tready;
} script_cycle_t;

static struct {
    script_config_t cfg;
    script_cycle_t *cyc;
    int             len, cap;
    struct { int pin, classes; } expect[MAX_EXPECT];
    int             nexpect;
    struct { int pin, kind; uint32_t addr, mask, value; } check[MAX_CHECK];
    int             ncheck;
    struct { const char *name; long long value; } figure[MAX_FIGURE];
    int             nfigure;
    int             busy_until;     /* pipe_empty held low on the pins before this index */
    int             busy_from2, busy_until2;   /* ... and on the pins of this range */
} s;

/* ---- instruction encodings ------------------------------------------------------------ */

static uint32_t enc_i(unsigned opcode, int rd, unsigned funct3, int rs1, int imm)
{
    return opcode | (uint32_t)rd << 7 | funct3 << 12 | (uint32_t)rs1 << 15 | ((uint32_t)imm & 0xfff) << 20;
}
static uint32_t ADDI(int rd, int rs1, int imm) { return enc_i(0x13, rd, 0, rs1, imm); }
static uint32_t LW(int rd, int rs1, int imm)   { return enc_i(0x03, rd, 2, rs1, imm); }
static uint32_t ADD(int rd, int rs1, int rs2)
{
    return 0x33u | (uint32_t)rd << 7 | (uint32_t)rs1 << 15 | (uint32_t)rs2 << 20;
}
static uint32_t SW(int rs2, int rs1, int imm)
{
    uint32_t u = (uint32_t)imm & 0xfff;
    return 0x23u | (u & 31) << 7 | 2u << 12 | (uint32_t)rs1 << 15 | (uint32_t)rs2 << 20 | (u >> 5) << 25;
}
/* encodings outside the decoded base subset: kind UNKNOWN, no destination */
#define CSRRS_X5_MCYCLE  0xB00022F3u    /* CSRRS x5, mcycle, x0 */
#define CSRRS_X0_MCYCLE  0xB0002073u    /* CSRRS x0, mcycle, x0 */
#define MUL_X6_X1_X1     0x02108333u
#define MUL_X8_X1_X1     0x02108433u
#define FENCE_ALL        0x0FF0000Fu    /* FENCE iorw, iorw: known, no destination */
static uint32_t BEQ(int rs1, int rs2, int offset)
{
    uint32_t u = (uint32_t)offset & 0x1fff;
    return 0x63u | ((u >> 11) & 1) << 7 | ((u >> 1) & 0xf) << 8 | (uint32_t)rs1 << 15 |
           (uint32_t)rs2 << 20 | ((u >> 5) & 0x3f) << 25 | ((u >> 12) & 1) << 31;
}

/* ---- builder ---------------------------------------------------------------------------- */

static tap_pins_t *at(int i)
{
    if (i >= s.cap) {
        int cap = s.cap ? s.cap : 256;
        while (cap <= i)
            cap *= 2;
        s.cyc = realloc(s.cyc, (size_t)cap * sizeof *s.cyc);
        memset(s.cyc + s.cap, 0, (size_t)(cap - s.cap) * sizeof *s.cyc);
        for (int k = s.cap; k < cap; k++)
            s.cyc[k].tready = 1;
        s.cap = cap;
    }
    if (i >= s.len)
        s.len = i + 1;
    return &s.cyc[i].pins;
}

static void issue(int i, uint64_t pc, uint32_t instr, int epoch)
{
    tap_pins_t *p = at(i);
    p->decode_fire = 1;
    p->decode_pc = pc;
    p->decode_instr = instr;
    p->decode_epoch = (uint8_t)epoch;
}

static void fire(int i, int kill, int redirect, uint64_t target)
{
    tap_pins_t *p = at(i);
    p->exec_fire = 1;
    p->exec_kill = (uint8_t)kill;
    p->exec_redirect = (uint8_t)redirect;
    p->exec_target = target;
}

static void writeback(int i, int rd, uint64_t data)
{
    tap_pins_t *p = at(i);
    p->wb_en = 1;
    p->wb_rd = (uint8_t)rd;
    p->wb_data = data;
}

static void dmem(int i, int write)
{
    tap_pins_t *p = at(i);
    p->dmem_valid = 1;
    p->dmem_write = (uint8_t)write;
}

static void fetch(int i, uint64_t pc, int epoch)
{
    tap_pins_t *p = at(i);
    p->fetch_valid = 1;
    p->fetch_pc = pc;
    p->fetch_epoch = (uint8_t)epoch;
}

static void expect(int pin, int classes)
{
    if (s.nexpect < MAX_EXPECT) {
        s.expect[s.nexpect].pin = pin;
        s.expect[s.nexpect].classes = classes;
        s.nexpect++;
    }
}

static void check_add(int pin, int kind, uint32_t addr, uint32_t mask, uint32_t value)
{
    if (s.ncheck < MAX_CHECK) {
        s.check[s.ncheck].pin = pin;
        s.check[s.ncheck].kind = kind;
        s.check[s.ncheck].addr = addr;
        s.check[s.ncheck].mask = mask;
        s.check[s.ncheck].value = value;
        s.ncheck++;
    }
}

static void checkpoint_at(int pin, uint32_t addr, uint32_t mask, uint32_t value)
{
    check_add(pin, SCRIPT_CHECK_READ, addr, mask, value);
}

static void checkpoint(int pin, uint32_t mask, uint32_t value)
{
    checkpoint_at(pin, R_STATUS, mask, value);
}

/* A register write by the testbench from the pin on, in the checkpoint order. */
static void write_at(int pin, uint32_t addr, uint32_t value)
{
    check_add(pin, SCRIPT_CHECK_WRITE, addr, 0, value);
}

/* A monitor reset (rst_n low for the given cycles) from the pin on, in the checkpoint order. */
static void reset_at(int pin, int cycles)
{
    check_add(pin, SCRIPT_CHECK_RESET, 0, 0, (uint32_t)cycles);
}

static void figure(const char *name, long long value)
{
    if (s.nfigure < MAX_FIGURE) {
        s.figure[s.nfigure].name = name;
        s.figure[s.nfigure].value = value;
        s.nfigure++;
    }
}

static void tready_low(int first, int last)
{
    for (int i = first; i <= last; i++) {
        at(i);
        s.cyc[i].tready = 0;
    }
}

static void trig(int i)
{
    at(i)->trig_in = 1;
}

/* One instruction issued and completed in the same cycle, as on a two-stage core. */
static void retire_now_epoch(int i, uint64_t pc, int value, int epoch)
{
    issue(i, pc, ADDI(1, 1, 1), epoch);
    fire(i, 0, 0, 0);
    writeback(i, 1, (uint64_t)value);
}

static void retire_now(int i, uint64_t pc, int value)
{
    retire_now_epoch(i, pc, value, 0);
}

/* pipe_empty follows the tap contract: nothing in flight and no redirect pending at the start
   of the cycle; a redirect is pending until the first fetch of the new epoch. */
static void derive_pipe_empty(void)
{
    int inflight = 0, pending = 0;
    unsigned pending_epoch = 0, mask = (1u << s.cfg.epoch_w) - 1;
    unsigned epoch = 0;
    int epoch_known = 0;
    for (int i = 0; i < s.len; i++) {
        tap_pins_t *p = &s.cyc[i].pins;
        p->pipe_empty = (uint8_t)(inflight == 0 && !pending);
        if (p->decode_fire && !epoch_known) {
            epoch = p->decode_epoch;
            epoch_known = 1;
        }
        if (pending && p->fetch_valid && p->fetch_epoch == pending_epoch)
            pending = 0;
        inflight += p->decode_fire;
        inflight -= p->exec_fire;
        if (inflight < 0)
            inflight = 0;
        if (p->exec_fire && p->exec_redirect && !p->exec_kill) {
            epoch = (epoch + 1) & mask;
            pending_epoch = epoch;
            pending = !(p->fetch_valid && p->fetch_epoch == pending_epoch);
        }
    }
}

/* ---- scripts ------------------------------------------------------------------------------ */

/* A load-use hazard right after a misprediction while a wrong-path entry holds a slot; the
   legal stalled form; and a wrong-path entry that still blocks a right-path reader. */
static int build_loaduse_mispredict(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask, e2 = 2 & (int)mask, e3 = 3 & (int)mask;
    if (s.cfg.sb_size < 2)
        return -1;
    at(0);
    /* branch B taken to +0x40; wrong-path X (writes x6) issues behind it */
    issue(1, PC0, BEQ(0, 0, 0x40), e0);
    issue(2, PC0 + 4, ADDI(6, 0, 1), e0);
    fire(3, 0, 1, PC0 + 0x40);
    fetch(4, PC0 + 0x40, e1);
    /* load L at the target while X still holds a slot; U uses it at once: RAW */
    issue(5, PC0 + 0x40, LW(5, 1, 0), e1);
    fire(6, 1, 0, 0);                               /* X killed */
    issue(6, PC0 + 0x44, ADD(7, 5, 6), e1);
    expect(6, CL_RAW);
    dmem(7, 0);
    fire(8, 0, 0, 0);
    writeback(8, 5, 0x11);
    fire(9, 0, 0, 0);
    writeback(9, 7, 0x22);
    /* the same after a second misprediction, with the reader stalled until the load is done */
    issue(10, PC0 + 0x48, BEQ(0, 0, 0x38), e1);
    issue(11, PC0 + 0x4c, ADDI(8, 0, 1), e1);
    fire(12, 0, 1, PC0 + 0x80);
    fetch(13, PC0 + 0x80, e2);
    issue(14, PC0 + 0x80, LW(9, 1, 0), e2);
    fire(15, 1, 0, 0);
    dmem(16, 0);
    fire(17, 0, 0, 0);
    writeback(17, 9, 0x33);
    issue(18, PC0 + 0x84, ADD(10, 9, 8), e2);
    fire(19, 0, 0, 0);
    writeback(19, 10, 0x44);
    /* a wrong-path entry's destination blocks a right-path reader while it is in flight */
    issue(20, PC0 + 0x88, BEQ(0, 0, 0x38), e2);
    issue(21, PC0 + 0x8c, ADDI(11, 0, 3), e2);
    fire(22, 0, 1, PC0 + 0xc0);
    fetch(23, PC0 + 0xc0, e3);
    issue(24, PC0 + 0xc0, ADD(12, 11, 0), e3);
    expect(24, CL_RAW);
    fire(25, 1, 0, 0);
    fire(26, 0, 0, 0);
    writeback(26, 12, 0x55);
    at(40);
    figure("retire_records", 8);
    return 0;
}

/* A scoreboard filled by stores and branches (no destinations), two issues too many (each an
   overrun; RAW paused from the first; in the spare slots, or in the untracked mode once they
   are full), the end of the pause, and a full scoreboard that frees a slot in the same cycle
   as an issue. */
static int build_store_branch_fill(void)
{
    int size = s.cfg.sb_size, spare = s.cfg.sb_spare;
    int i = 1, hold_end, pin;
    uint64_t pc = PC0;
    at(0);
    for (int k = 0; k < size; k++, i++, pc += 4)
        issue(i, pc, (k & 1) ? BEQ(1, 2, 8) : SW(1, 2, 4 * k), 0);
    issue(i, pc, ADDI(3, 1, 1), 0);                 /* overrun: a spare slot, or untracked at SB_SPARE 0 */
    expect(i, CL_OVERRUN);
    i++; pc += 4;
    issue(i, pc, ADD(4, 3, 3), 0);                  /* overrun again; RAW paused: x3 not searched */
    expect(i, CL_OVERRUN);
    i++; pc += 4;
    /* both overruns find a slot with two spare slots; one spare slot leaves the second untracked */
    checkpoint(i + 5, S_CHECKED, S_ARMED | S_RAW_PAUSED | S_OVERRUN | S_CAPTURE |
                                     (spare < 2 ? S_UNTRACKED : 0u) | S_INFLIGHT(size + 2));
    hold_end = i + HOLD_CYCLES;
    i = hold_end;
    for (int k = 0; k < size; k++, i++) {
        fire(i, 0, 0, 0);
        if (!(k & 1))
            dmem(i, 1);
    }
    fire(i, 0, 0, 0);                               /* spare-slot or untracked completions, each with */
    writeback(i, 3, 1);                             /* its own write */
    i++;
    fire(i, 0, 0, 0);
    writeback(i, 4, 2);
    i++;
    checkpoint(i + 5, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    i += HOLD_CYCLES;
    /* RAW checking is back */
    issue(i, pc, LW(5, 1, 0), 0);
    pc += 4; i++;
    issue(i, pc, ADD(6, 5, 0), 0);
    expect(i, size == 1 ? CL_RAW | CL_OVERRUN : CL_RAW);   /* one slot: the reader also overruns */
    pc += 4; i++;
    dmem(i, 0);
    i++;
    fire(i, 0, 0, 0);
    writeback(i, 5, 7);
    i++;
    fire(i, 0, 0, 0);
    writeback(i, 6, 7);
    i += 3;
    /* full again; the oldest completes in the cycle of the next issue: no overrun */
    for (int k = 0; k < size; k++, i++, pc += 4)
        issue(i, pc, (k & 1) ? BEQ(1, 2, 8) : SW(1, 2, 4 * k), 0);
    pin = i;
    for (int k = 0; k < size; k++, pin++) {
        fire(pin, 0, 0, 0);
        if (!(k & 1))
            dmem(pin, 1);
    }
    issue(i, pc, ADDI(7, 0, 1), 0);
    fire(pin, 0, 0, 0);
    writeback(pin, 7, 1);
    at(pin + 10);
    figure("retire_records", 2 * size + 5);
    return 0;
}

/* x0 reads with an x0 write outstanding: destinations of x0 are no destinations and
   writebacks to x0 are ignored, so nothing is raised. */
static int build_x0_outstanding(void)
{
    if (s.cfg.sb_size < 2)
        return -1;
    at(0);
    issue(1, PC0, ADDI(0, 1, 5), 0);
    issue(2, PC0 + 4, LW(0, 1, 0), 0);
    fire(3, 0, 0, 0);
    writeback(3, 0, 5);                            /* a write of x0: not a register write */
    issue(3, PC0 + 8, ADD(2, 0, 0), 0);             /* reads x0 while the load of x0 waits */
    dmem(4, 0);
    fire(5, 0, 0, 0);
    writeback(5, 0, 9);
    fire(6, 0, 0, 0);
    writeback(6, 2, 0);
    issue(7, PC0 + 12, ADD(3, 0, 0), 0);
    fire(7, 0, 0, 0);
    writeback(7, 3, 0);
    writeback(9, 0, 1);                             /* x0 writeback with no completion */
    at(20);
    figure("retire_records", 4);
    return 0;
}

/* tready low while the delta saturates and the FIFO is full in the same cycle: the EXTENSION
   is dropped, a later retire too, and the marker counts both plus the record it displaces.
   Room comes from the registered level, so tready rises one cycle before the marker's. */
static int build_sat_overflow(void)
{
    int depth = s.cfg.fifo_depth;
    int drop_pin = depth + DELTA_MAX + 10;
    int marker_pin = drop_pin + 20;
    uint64_t pc = PC0;
    int value = 0;
    at(0);
    /* START at event cycle 1 sits in the output register; the FIFO takes exactly depth + 1
       retires (event cycles 2 .. depth + 2) */
    for (int i = 1; i <= depth + 1; i++, pc += 4)
        retire_now(i, pc, ++value);
    retire_now(drop_pin, pc, ++value);
    pc += 4;
    retire_now(marker_pin, pc, ++value);
    pc += 4;
    for (int i = marker_pin + 1; i <= marker_pin + 3; i++, pc += 4)
        retire_now(i, pc, ++value);
    tready_low(0, marker_pin);
    at(marker_pin + 40);
    figure("dropped", 3);
    figure("markers", 1);
    figure("marker_count", 3);
    figure("marker_elapsed", marker_pin - depth - 1);
    figure("extensions", 0);
    figure("retire_records", depth + 1 + 3);
    return 0;
}

/* The FIFO overflows first and the delta saturates later, tready low throughout: with drops
   waiting no EXTENSION is made, so the marker counts the dropped retire and the one it
   displaces, and its elapsed count runs past DELTA_MAX. */
static int build_sat_after_drop(void)
{
    int depth = s.cfg.fifo_depth;
    int marker_pin = depth + 2 + DELTA_MAX + 40;
    uint64_t pc = PC0;
    int value = 0;
    at(0);
    for (int i = 1; i <= depth + 2; i++, pc += 4)      /* the last one finds no room */
        retire_now(i, pc, ++value);
    retire_now(marker_pin, pc, ++value);
    pc += 4;
    retire_now(marker_pin + 1, pc, ++value);
    tready_low(0, marker_pin);
    at(marker_pin + 40);
    figure("dropped", 2);
    figure("markers", 1);
    figure("marker_count", 2);
    figure("marker_elapsed", marker_pin - depth - 1);
    figure("extensions", 0);
    figure("retire_records", depth + 2);
    return 0;
}

/* One record a cycle sustained with tready high; a tready-low burst of exactly FIFO_DEPTH
   cycles loses nothing (the level then stays at FIFO_DEPTH, one in one out); a burst one
   cycle longer fills all FIFO_DEPTH + 1 entries, and with records continuing the record of
   the cycle after it finds no room (room comes from the registered level), and the marker
   displaces the next. */
static int build_stream(void)
{
    int depth = s.cfg.fifo_depth;
    int burst1 = 220, burst2 = 450;
    uint64_t pc = PC0;
    int value = 0;
    at(0);
    for (int i = 1; i <= 300; i++, pc += 4)
        retire_now(i, pc, ++value);
    for (int i = 400; i <= 500; i++, pc += 4)
        retire_now(i, pc, ++value);
    tready_low(burst1, burst1 + depth - 1);
    tready_low(burst2, burst2 + depth);
    checkpoint(270, 0x3f10u, (uint32_t)depth << 8);   /* the FIFO stays exactly full, no drops waiting */
    at(620);
    figure("dropped", 2);
    figure("markers", 1);
    figure("marker_count", 2);
    figure("marker_elapsed", 2);
    figure("min_sustained", 200);
    figure("retire_records", 399);
    figure("max_level", depth + 1);
    return 0;
}

/* The exact capacity: FIFO_DEPTH + 1 entries plus the output register. A tready-low burst of
   FIFO_DEPTH + 1 cycles at one record a cycle, with no record in the cycle it ends, loses
   nothing; a burst of FIFO_DEPTH + 2 cycles drops exactly its last record (one record more
   than the capacity); and with the output register empty, FIFO_DEPTH + 2 records held behind
   tready low leave the FIFO exactly full with no drop. Write cycle = pin index + 2. */
static int build_stream_capacity(void)
{
    int depth = s.cfg.fifo_depth;
    int burst_a = 50, burst_b = 250, fill_c = 400;
    int gap_a = burst_a + depth + 1 - 2;      /* no record written in the cycle burst A ends */
    int gap_b = burst_b + depth + 2 - 2;      /* nor in the cycle burst B ends */
    int hold_c = fill_c + depth + 12;
    uint64_t pc = PC0;
    int value = 0, retires = 0;
    at(0);
    for (int i = 1; i <= 150; i++) {
        if (i == gap_a)
            continue;
        retire_now(i, pc, ++value);
        pc += 4;
        retires++;
    }
    tready_low(burst_a, burst_a + depth);
    for (int i = 200; i <= 330; i++) {
        if (i == gap_b)
            continue;
        retire_now(i, pc, ++value);
        pc += 4;
        retires++;
    }
    /* the record of write cycle burst_b + depth + 1 is the first drop; the next written
       record (write cycle burst_b + depth + 3) is displaced by the marker */
    tready_low(burst_b, burst_b + depth + 1);
    for (int i = fill_c; i <= fill_c + depth + 1; i++) {
        retire_now(i, pc, ++value);
        pc += 4;
        retires++;
    }
    tready_low(fill_c, hold_c + HOLD_CYCLES);
    checkpoint(hold_c, 0x3f10u, (uint32_t)(depth + 1) << 8);   /* full, nothing dropped */
    at(hold_c + HOLD_CYCLES + 60);
    figure("dropped", 2);
    figure("markers", 1);
    figure("marker_count", 2);
    figure("marker_elapsed", 3);
    figure("retire_records", retires - 2);
    figure("max_level", depth + 1);
    return 0;
}

/* LOST_WB, the dual of the orphan writeback: raised for a stored right-path completion with
   a destination, without kill and with no register write; together with RAW in one cycle the
   capture takes the RAW offender. A same-cycle insert counts as stored. Not raised for a
   write to another rd (ORPHAN), a killed completion (PCSEQ), a wrong-path completion
   (PCSEQ) or an untracked completion. */
static int build_lost_wb(void)
{
    int size = s.cfg.sb_size;
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e1 = 1 & (int)mask;
    uint64_t pc = PC0, target;
    int i;
    if (size < 2)
        return -1;
    at(0);
    /* a fetch before the first issue decides the session's path (the specification's
       "Arming"), so that the killed right-path completion below is judged as such */
    fetch(0, pc, 0);
    /* RAW and LOST_WB in one cycle: the first capture takes the issuing reader */
    issue(1, pc, ADDI(1, 0, 1), 0);
    issue(2, pc + 4, LW(5, 2, 0), 0);
    fire(3, 0, 0, 0);                                  /* ADDI x1 completes, no writeback */
    issue(3, pc + 8, ADD(6, 5, 0), 0);                 /* reads x5 of the waiting load */
    expect(3, CL_RAW | CL_LOST_WB);
    dmem(4, 0);
    fire(5, 0, 0, 0);
    writeback(5, 5, 0x55);
    fire(6, 0, 0, 0);
    writeback(6, 6, 0x66);
    pc += 12;
    /* a same-cycle insert that completes without its write */
    issue(8, pc, ADDI(1, 1, 1), 0);
    fire(8, 0, 0, 0);
    expect(8, CL_LOST_WB);
    pc += 4;
    /* a write to another rd: ORPHAN alone */
    issue(10, pc, ADDI(2, 0, 2), 0);
    fire(11, 0, 0, 0);
    writeback(11, 9, 0x99);
    expect(11, CL_ORPHAN);
    pc += 4;
    /* a killed right-path completion: a skipped retire, no LOST_WB */
    issue(13, pc, ADDI(3, 0, 3), 0);
    fire(14, 1, 0, 0);
    expect(14, CL_PCSEQ);
    pc += 4;
    /* a wrong-path completion without kill and without write: PCSEQ alone */
    issue(16, pc, BEQ(0, 0, 0x40), 0);
    issue(17, pc + 4, ADDI(4, 0, 4), 0);
    target = pc + 0x40;
    fire(18, 0, 1, target);
    fetch(19, target, e1);
    fire(19, 0, 0, 0);
    expect(19, CL_PCSEQ);
    pc = target;
    retire_now_epoch(21, pc, 0x21, e1);
    pc += 4;
    /* untracked completions are not checked: fill all SB_SIZE + SB_SPARE slots with stores
       (each beyond SB_SIZE an overrun), overrun into the untracked mode with a writer,
       complete everything without writes */
    i = 23;
    for (int k = 0; k < size + s.cfg.sb_spare; k++, i++, pc += 4) {
        issue(i, pc, SW(1, 2, 4 * k), e1);
        if (k >= size)
            expect(i, CL_OVERRUN);
    }
    issue(i, pc, ADDI(7, 0, 7), e1);
    expect(i, CL_OVERRUN);
    i++;
    pc += 4;
    for (int k = 0; k <= size + s.cfg.sb_spare; k++, i++)
        fire(i, 0, 0, 0);
    i += 2;
    retire_now_epoch(i, pc, 0x77, e1);
    i++;
    checkpoint_at(i + 4, R_CAP_CLASS, 0x1ffu, CL_RAW | CL_LOST_WB);
    checkpoint_at(i + 5, R_CAP_PC_LO, 0xffffffffu, (uint32_t)(PC0 + 8));
    checkpoint_at(i + 6, R_CAP_INSTR, 0xffffffffu, ADD(6, 5, 0));
    checkpoint_at(i + 7, R_STICKY, 0x1ffu, CL_RAW | CL_PCSEQ | CL_ORPHAN | CL_OVERRUN | CL_LOST_WB);
    checkpoint_at(i + 8, R_COUNT7, 0xffffffffu, 2);
    at(i + 8 + 6 * HOLD_CYCLES);
    /* completions without kill: ADDI x1, LW, ADD, ADDI x1, ADDI x2, BEQ, the wrong-path ADDI
       x4 (a RETIRE record too), ADDI, size + spare stores, the untracked ADDI x7, ADDI */
    figure("retire_records", 10 + size + s.cfg.sb_spare);
    return 0;
}

/* ---- the cross-trigger (trig_in): each script runs in its own session with its MODE ---- */

/* trig_in alone freezes: the count starts at its capture cycle, no capture, no trigger
   output, IRQ_STATUS TRIG_IN and FROZEN. */
static int build_trig_freeze(void)
{
    uint64_t pc = PC0;
    at(0);
    for (int i = 1; i <= 20; i++, pc += 4)
        retire_now(i, pc, i);
    trig(5);                                   /* capture cycle 6; POST_COUNT 6: FROZEN from 13 */
    trig(30);                                  /* FROZEN: TRIG_IN only (already set) */
    checkpoint_at(40, R_STATUS, 0x23u, 0x03u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0xcu);
    checkpoint_at(42, R_CAP_CLASS, 0x1ffu, 0);
    at(42 + 4 * HOLD_CYCLES);
    figure("mode", M_POST(6) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("triggers", 0);
    figure("freeze_end", 13);
    figure("retire_records", 11);              /* pins 1 .. 11: capture cycles 2 .. 12 */
    return 0;
}

/* trig_in and a violation in one cycle are one trigger; a second trig_in and a second
   violation while the count runs change nothing of it. */
static int build_trig_with_violation(void)
{
    uint64_t pc = PC0;
    at(0);
    for (int i = 1; i <= 20; i++) {
        if (i == 5 || i == 9)
            continue;
        retire_now(i, pc, i);
        pc += 4;
    }
    writeback(5, 3, 0x99);                     /* no completion: ORPHAN, expected PC reported */
    trig(5);
    trig(8);
    writeback(9, 3, 0x98);
    expect(5, CL_ORPHAN);
    expect(9, CL_ORPHAN);
    checkpoint_at(40, R_STATUS, 0x23u, 0x23u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0xdu);
    checkpoint_at(42, R_CAP_CLASS, 0x1ffu, CL_ORPHAN);
    checkpoint_at(43, R_CAP_PC_LO, 0xffffffffu, (uint32_t)(PC0 + 16));
    checkpoint_at(44, R_CAP_INSTR, 0xffffffffu, 0);
    at(44 + 6 * HOLD_CYCLES);
    figure("mode", M_POST(6) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("triggers", 1);
    figure("freeze_end", 13);
    figure("retire_records", 9);               /* pins 1..4, 6..8, 10, 11 */
    return 0;
}

/* trig_in in the end cycle of a freeze and while FROZEN sets IRQ_STATUS.TRIG_IN and nothing
   else: no second freeze, no record, no capture, no trigger. */
static int build_trig_frozen(void)
{
    uint64_t pc = PC0;
    at(0);
    for (int i = 1; i <= 20; i++) {
        if (i == 5)
            continue;
        retire_now(i, pc, i);
        pc += 4;
    }
    writeback(5, 3, 0x99);                     /* capture cycle 6; POST_COUNT 3: FROZEN from 10 */
    expect(5, CL_ORPHAN);
    trig(9);
    trig(12);
    trig(13);
    trig(20);
    checkpoint_at(40, R_STATUS, 0x23u, 0x23u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0xdu);
    checkpoint_at(42, R_CAP_CLASS, 0x1ffu, CL_ORPHAN);
    at(42 + 4 * HOLD_CYCLES);
    figure("mode", M_POST(3) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("triggers", 1);
    figure("freeze_end", 10);
    figure("retire_records", 7);               /* pins 1..4, 6..8 */
    return 0;
}

/* With TRIG_IN_EN = 0 trig_in is ignored completely; a later violation still freezes. */
static int build_trig_disabled(void)
{
    uint64_t pc = PC0;
    int viol = 20 + 2 * HOLD_CYCLES + 5;
    at(0);
    for (int i = 1; i <= viol + 15; i++) {
        if (i == viol)
            continue;
        retire_now(i, pc, i);
        pc += 4;
    }
    trig(3);
    trig(4);
    trig(10);
    checkpoint_at(15, R_STATUS, 0x23u, 0x02u);
    checkpoint_at(16, R_IRQ_STATUS, 0xfu, 0x0u);
    writeback(viol, 3, 0x99);                  /* capture cycle viol + 1; FROZEN from viol + 5 */
    expect(viol, CL_ORPHAN);
    trig(viol);
    checkpoint_at(viol + 30, R_STATUS, 0x23u, 0x23u);
    checkpoint_at(viol + 31, R_IRQ_STATUS, 0xfu, 0x5u);
    at(viol + 31 + 4 * HOLD_CYCLES);
    figure("mode", M_POST(3) | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("triggers", 1);
    figure("freeze_end", viol + 5);
    figure("retire_records", viol + 3 - 1);    /* pins 1 .. viol + 3 but viol */
    return 0;
}

/* trig_in while the monitor waits for pipe_empty (WAIT_EMPTY, not the arming cycle) is
   ignored: no freeze count, no TRIG_IN status. The script starts in WAIT_EMPTY. */
static int build_trig_wait_empty(void)
{
    uint64_t pc = PC0;
    at(0);
    s.busy_until = 10;                         /* arming cycle: capture cycle 11 */
    trig(2);
    trig(5);
    trig(9);                                   /* capture cycle 10: still WAIT_EMPTY */
    for (int i = 12; i <= 20; i++, pc += 4)
        retire_now(i, pc, i);
    checkpoint_at(40, R_STATUS, 0x23u, 0x02u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0x0u);
    at(41 + 4 * HOLD_CYCLES);
    figure("mode", M_POST(4) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("start_waiting", 1);
    figure("triggers", 0);
    figure("retire_records", 9);
    return 0;
}

/* trig_in in the arming cycle counts: the arming cycle is active. */
static int build_trig_arming(void)
{
    uint64_t pc = PC0;
    at(0);
    s.busy_until = 10;                         /* arming cycle: capture cycle 11 */
    trig(10);                                  /* POST_COUNT 4: FROZEN from 16 */
    for (int i = 11; i <= 20; i++, pc += 4)
        retire_now(i, pc, i);
    checkpoint_at(40, R_STATUS, 0x23u, 0x03u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0xcu);
    at(41 + 4 * HOLD_CYCLES);
    figure("mode", M_POST(4) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("start_waiting", 1);
    figure("triggers", 0);
    figure("freeze_end", 16);
    figure("retire_records", 4);               /* pins 11 .. 14: capture cycles 12 .. 15 */
    return 0;
}

/* ---- the spare slots ---------------------------------------------------------------------- */

/* SB_SIZE entries, the first with a destination and the rest stores; the next issues overrun
   into the spare slots. Returns the pc after the last. */
static uint64_t fill_behind(int *i, uint64_t pc, int dst, int epoch)
{
    issue((*i)++, pc, ADDI(dst, 0, dst), epoch);
    pc += 4;
    for (int k = 1; k < s.cfg.sb_size; k++, pc += 4)
        issue((*i)++, pc, SW(1, 2, 4 * k), epoch);
    return pc;
}

/* Completes the entries of fill_behind in order (the first with its write, the stores with
   their memory writes). */
static void drain_behind(int *i, int dst)
{
    fire(*i, 0, 0, 0);
    writeback((*i)++, dst, (uint64_t)dst);
    for (int k = 1; k < s.cfg.sb_size; k++) {
        fire(*i, 0, 0, 0);
        dmem((*i)++, 1);
    }
}

/* Overruns into the spare slots: each issue beyond SB_SIZE is an overrun, the first is still
   searched for RAW and pauses RAW for the next, and every other check runs on the entries in
   the spare slots: a lost writeback and a write to another rd; a branch with a wrong static
   target; a wrong-path spare entry (marked by the redirect of an older one) that writes a
   register; and one that writes memory. */
static int build_spare_slots(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int size = s.cfg.sb_size, epoch = 0, i = 1, retires = 0;
    uint64_t pc = PC0, branch_pc;
    if (s.cfg.sb_spare < 2)
        return -1;
    at(0);
    /* lost writeback and orphan on spare entries; RAW on the first overrun only */
    pc = fill_behind(&i, pc, 6, epoch);
    issue(i, pc, ADDI(3, 6, 1), epoch);                 /* reads x6 of the oldest: RAW too */
    expect(i++, CL_RAW | CL_OVERRUN);
    pc += 4;
    issue(i, pc, ADDI(4, 3, 1), epoch);                 /* reads x3 in a spare slot: RAW paused */
    expect(i++, CL_OVERRUN);
    pc += 4;
    checkpoint(i + 2, S_CHECKED, S_ARMED | S_RAW_PAUSED | S_OVERRUN | S_CAPTURE | S_INFLIGHT(size + 2));
    i += HOLD_CYCLES;
    drain_behind(&i, 6);
    fire(i, 0, 0, 0);                                   /* ADDI x3 without its write */
    expect(i++, CL_LOST_WB);
    fire(i, 0, 0, 0);                                   /* ADDI x4 writes x5 */
    writeback(i, 5, 0x55);
    expect(i++, CL_ORPHAN);
    retires += size + 2;
    checkpoint(i + 2, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    i += HOLD_CYCLES;
    /* a spare-slot branch redirects away from its static target; the spare entry behind it is
       wrong-path from then on and writes a register */
    pc = fill_behind(&i, pc, 8, epoch);
    branch_pc = pc;
    issue(i, pc, BEQ(0, 0, 16), epoch);
    expect(i++, CL_OVERRUN);
    issue(i, pc + 4, ADDI(9, 0, 9), epoch);
    expect(i++, CL_OVERRUN);
    i += 4;
    drain_behind(&i, 8);
    epoch = (epoch + 1) & (int)mask;
    fire(i, 0, 1, branch_pc + 24);                      /* static target branch_pc + 16 */
    fetch(i, branch_pc + 24, epoch);
    expect(i++, CL_PCSEQ);
    fire(i, 0, 0, 0);                                   /* a wrong-path retire with its write */
    writeback(i, 9, 0x99);
    expect(i++, CL_STALE_REG | CL_PCSEQ);
    retires += size + 2;
    pc = branch_pc + 24;
    i += 4;
    /* a wrong-path spare entry writes memory */
    pc = fill_behind(&i, pc, 10, epoch);
    branch_pc = pc;
    issue(i, pc, BEQ(0, 0, 16), epoch);
    expect(i++, CL_OVERRUN);
    issue(i, pc + 4, SW(1, 2, 0), epoch);
    expect(i++, CL_OVERRUN);
    i += 4;
    drain_behind(&i, 10);
    epoch = (epoch + 1) & (int)mask;
    fire(i, 0, 1, branch_pc + 16);
    fetch(i++, branch_pc + 16, epoch);
    fire(i, 0, 0, 0);
    dmem(i, 1);
    expect(i++, CL_STALE_MEM | CL_PCSEQ);
    retires += size + 2;
    checkpoint_at(i + 2, R_STICKY, 0x1ffu, CL_RAW | CL_STALE_REG | CL_STALE_MEM | CL_PCSEQ | CL_ORPHAN | CL_OVERRUN |
                                               CL_LOST_WB);
    checkpoint(i + 3, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    at(i + 3 + 3 * HOLD_CYCLES);
    figure("retire_records", retires);
    return 0;
}

/* All SB_SIZE + SB_SPARE slots full. An issue with a completion in its cycle is still stored
   (an overrun, as it leaves more than SB_SIZE in flight, unless SB_SPARE is 0); the next issue,
   with no completion, finds every slot full: an overrun that starts the untracked mode
   (STATUS.UNTRACKED beside RAW_PAUSED), and the one after it an overrun again. Their
   completions are untracked and not checked; everything ends when the count is zero and RAW is
   checked again. At SB_SPARE 0 the first issue beyond SB_SIZE starts the mode. */
static int build_spare_exhaust(void)
{
    int size = s.cfg.sb_size, spare = s.cfg.sb_spare, slots = s.cfg.sb_size + s.cfg.sb_spare;
    int i = 1;
    uint64_t pc = PC0;
    at(0);
    for (int k = 0; k < slots; k++, i++, pc += 4) {
        issue(i, pc, (k & 1) ? BEQ(1, 2, 8) : SW(1, 2, 4 * k), 0);
        if (k >= size)
            expect(i, CL_OVERRUN);
    }
    issue(i, pc, ADDI(8, 0, 8), 0);                     /* full, and the oldest store completes */
    fire(i, 0, 0, 0);
    dmem(i, 1);
    if (spare > 0)
        expect(i, CL_OVERRUN);
    i++;
    pc += 4;
    checkpoint(i + 2, S_CHECKED, S_ARMED | (spare > 0 ? S_RAW_PAUSED | S_OVERRUN | S_CAPTURE : 0u) |
                                     S_INFLIGHT(slots));
    i += HOLD_CYCLES;
    issue(i, pc, ADDI(3, 1, 1), 0);                     /* finds every slot full */
    expect(i++, CL_OVERRUN);
    pc += 4;
    issue(i, pc, ADD(4, 3, 3), 0);                      /* untracked, an overrun again, RAW paused */
    expect(i++, CL_OVERRUN);
    pc += 4;
    checkpoint(i + 2, S_CHECKED, S_ARMED | S_RAW_PAUSED | S_UNTRACKED | S_OVERRUN | S_CAPTURE |
                                     S_INFLIGHT(slots + 2));
    i += HOLD_CYCLES;
    for (int k = 1; k < slots; k++, i++) {
        fire(i, 0, 0, 0);
        if (!(k & 1))
            dmem(i, 1);
    }
    fire(i, 0, 0, 0);                                   /* the stored ADDI x8, with its write */
    writeback(i++, 8, 8);
    fire(i++, 0, 0, 0);                                 /* untracked ADDI x3 without its write */
    fire(i, 0, 0, 0);                                   /* untracked ADD x4 writes x9: accepted */
    writeback(i++, 9, 2);
    checkpoint(i + 2, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    i += HOLD_CYCLES;
    issue(i++, pc, LW(5, 1, 0), 0);
    pc += 4;
    issue(i, pc, ADD(6, 5, 0), 0);
    expect(i++, size == 1 ? CL_RAW | CL_OVERRUN : CL_RAW);
    dmem(i++, 0);
    fire(i, 0, 0, 0);
    writeback(i++, 5, 7);
    fire(i, 0, 0, 0);
    writeback(i++, 6, 7);
    at(i + 10);
    figure("retire_records", slots + 5);
    return 0;
}

/* ---- the gap ------------------------------------------------------------------------------ */

/* All SB_SIZE + SB_SPARE slots stored: an ADDI x6 and stores (each beyond SB_SIZE in flight an
   overrun). Returns the pc after the last. */
static uint64_t fill_slots(int *i, uint64_t pc, int epoch)
{
    for (int k = 0; k < s.cfg.sb_size + s.cfg.sb_spare; k++, (*i)++, pc += 4) {
        issue(*i, pc, k == 0 ? ADDI(6, 0, 6) : SW(1, 2, 4 * k), epoch);
        if (k >= s.cfg.sb_size)
            expect(*i, CL_OVERRUN);
    }
    return pc;
}

/* Completes the stores of fill_slots from the 'first' one on, each with its memory write. */
static void drain_stores(int *i, int first)
{
    for (int k = first; k < s.cfg.sb_size + s.cfg.sb_spare; k++, (*i)++) {
        fire(*i, 0, 0, 0);
        dmem(*i, 1);
    }
}

/* The gap. (1) Two issues that find every slot full form a gap (STATUS.UNTRACKED); two issues
   in the cycles whose completions free a slot are stored behind it, and once the gap has drained
   (its completions untracked: a missing write and one to another rd accepted) tracking is exact
   again: a lost writeback and an orphan on those two entries. (2) A gap, an entry stored behind
   it, then an issue into full slots: the fallback, in which an issue finding a freed slot is not
   stored either; UNTRACKED stays 1 after the gap count is zero, the entry behind the gap is
   still checked, the fallback's completions are not, and RAW is checked again after the drain.
   (3) The gap at the head: its branch redirects (followed, marking the entry behind the gap
   wrong-path), the next gap instruction's memory write is not checked, the stored wrong-path
   entry's is. */
static int build_spare_gap(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int size = s.cfg.sb_size, slots = s.cfg.sb_size + s.cfg.sb_spare;
    int i = 1, e1 = 1 & (int)mask;
    uint64_t pc = PC0, branch_pc, target;
    const uint32_t paused = S_ARMED | S_RAW_PAUSED | S_OVERRUN | S_CAPTURE;
    if (slots < 2)
        return -1;                                      /* an older store beside the ADDI */
    at(0);
    /* (1) a gap, two entries stored behind it, tracking resumed */
    pc = fill_slots(&i, pc, 0);
    issue(i, pc, ADDI(3, 0, 3), 0);                     /* every slot full, no gap: starts one */
    expect(i++, CL_OVERRUN);
    pc += 4;
    issue(i, pc, ADD(4, 3, 3), 0);                      /* no entry younger than the gap: joins it */
    expect(i++, CL_OVERRUN);
    pc += 4;
    checkpoint(i + 2, S_CHECKED, paused | S_UNTRACKED | S_INFLIGHT(slots + 2));
    i += HOLD_CYCLES;
    fire(i, 0, 0, 0);                                   /* ADDI x6 frees its slot first: */
    writeback(i, 6, 6);
    issue(i, pc, ADDI(5, 0, 5), 0);                     /* stored behind the gap */
    expect(i++, CL_OVERRUN);
    pc += 4;
    fire(i, 0, 0, 0);
    dmem(i, 1);
    issue(i, pc, ADDI(7, 0, 7), 0);                     /* stored behind the gap too */
    expect(i++, CL_OVERRUN);
    pc += 4;
    drain_stores(&i, 2);
    checkpoint(i + 2, S_CHECKED, paused | S_UNTRACKED | S_INFLIGHT(4));
    i += HOLD_CYCLES;
    fire(i++, 0, 0, 0);                                 /* untracked ADDI x3 without its write */
    fire(i, 0, 0, 0);                                   /* untracked ADD x4 writes x9: accepted */
    writeback(i++, 9, 9);
    checkpoint(i + 2, S_CHECKED, paused | S_INFLIGHT(2));
    i += HOLD_CYCLES;
    fire(i, 0, 0, 0);                                   /* ADDI x5 without its write */
    expect(i++, CL_LOST_WB);
    fire(i, 0, 0, 0);                                   /* ADDI x7 writes x8 */
    writeback(i, 8, 8);
    expect(i++, CL_ORPHAN);
    checkpoint(i + 2, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    i += HOLD_CYCLES;
    /* (2) a second exhaustion with an entry stored behind the gap: the fallback */
    pc = fill_slots(&i, pc, 0);
    issue(i, pc, ADDI(3, 0, 3), 0);                     /* starts a gap */
    expect(i++, CL_OVERRUN);
    pc += 4;
    fire(i, 0, 0, 0);
    writeback(i, 6, 6);
    issue(i, pc, ADDI(5, 0, 5), 0);                     /* stored behind the gap */
    expect(i++, CL_OVERRUN);
    pc += 4;
    issue(i, pc, ADDI(10, 0, 10), 0);                   /* slots full, ADDI x5 younger: the fallback */
    expect(i++, CL_OVERRUN);
    pc += 4;
    checkpoint(i + 2, S_CHECKED, paused | S_UNTRACKED | S_INFLIGHT(slots + 2));
    i += HOLD_CYCLES;
    fire(i, 0, 0, 0);
    dmem(i, 1);
    issue(i, pc, ADDI(11, 0, 11), 0);                   /* a slot freed, but nothing is stored */
    expect(i++, CL_OVERRUN);
    pc += 4;
    drain_stores(&i, 2);
    fire(i++, 0, 0, 0);                                 /* the gap's ADDI x3, untracked */
    checkpoint(i + 2, S_CHECKED, paused | S_UNTRACKED | S_INFLIGHT(3));
    i += HOLD_CYCLES;
    fire(i, 0, 0, 0);                                   /* ADDI x5 behind the gap, without its write */
    expect(i++, CL_LOST_WB);
    fire(i++, 0, 0, 0);                                 /* the fallback's ADDI x10 without its write */
    fire(i, 0, 0, 0);                                   /* the fallback's ADDI x11 writes x12: accepted */
    writeback(i++, 12, 12);
    checkpoint(i + 2, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    i += HOLD_CYCLES;
    issue(i++, pc, LW(5, 1, 0), 0);                     /* RAW is checked again */
    pc += 4;
    issue(i, pc, ADD(6, 5, 0), 0);
    expect(i++, size == 1 ? CL_RAW | CL_OVERRUN : CL_RAW);
    pc += 4;
    dmem(i++, 0);
    fire(i, 0, 0, 0);
    writeback(i++, 5, 7);
    fire(i, 0, 0, 0);
    writeback(i++, 6, 7);
    i += 3;
    /* (3) the gap at the head and a stale memory write */
    pc = fill_slots(&i, pc, 0);
    branch_pc = pc;
    target = branch_pc + 16;
    issue(i, pc, BEQ(0, 0, 16), 0);                     /* starts a gap */
    expect(i++, CL_OVERRUN);
    issue(i, pc + 4, SW(1, 2, 0), 0);                   /* joins it */
    expect(i++, CL_OVERRUN);
    fire(i, 0, 0, 0);
    writeback(i, 6, 6);
    issue(i, pc + 8, SW(1, 2, 8), 0);                   /* stored behind the gap */
    expect(i++, CL_OVERRUN);
    drain_stores(&i, 1);
    checkpoint(i + 2, S_CHECKED, paused | S_UNTRACKED | S_INFLIGHT(3));
    i += HOLD_CYCLES;
    fire(i, 0, 1, target);                              /* the untracked branch redirects: followed */
    fetch(i++, target, e1);
    fire(i, 0, 0, 0);                                   /* the gap at the head writes memory: */
    dmem(i++, 1);                                       /* not checked */
    fire(i, 0, 0, 0);                                   /* the stored store, wrong-path since the */
    dmem(i, 1);                                         /* redirect, writes memory */
    expect(i++, CL_STALE_MEM | CL_PCSEQ);
    checkpoint_at(i + 2, R_STICKY, 0x1ffu, CL_RAW | CL_STALE_MEM | CL_PCSEQ | CL_ORPHAN | CL_OVERRUN | CL_LOST_WB);
    checkpoint_at(i + 3, R_COUNT7, 0xffffffffu, 2);
    checkpoint(i + 4, S_CHECKED, S_ARMED | S_OVERRUN | S_CAPTURE);
    at(i + 4 + 4 * HOLD_CYCLES);
    /* RETIRE records: (1) the slots, ADDI x3, ADD x4, ADDI x5 and x7; (2) the slots, ADDI x3,
       x5, x10 and x11, LW and ADD; (3) the slots, the branch, both stores */
    figure("retire_records", 3 * slots + 13);
    return 0;
}

/* ---- checking in FROZEN ------------------------------------------------------------------- */

/* The freeze stops the trace, not the checker: after a violation freeze every check goes on in
   FROZEN (RAW, LOST_WB, ORPHAN, an underrun, a stale write after a redirect), with pulses,
   sticky bits and counters, RETIRED counting and a cross-trigger setting TRIG_IN; the capture
   keeps the first violation, no trigger pulses again and no record follows the END. */
static int build_frozen_checks(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    uint64_t pc = PC0;
    int retired = 0;
    if (s.cfg.sb_size + s.cfg.sb_spare < 2)
        return -1;                             /* the load and its reader both stored */
    at(0);
    for (int i = 1; i <= 8; i++) {
        if (i == 5)
            continue;
        retire_now(i, pc, i);
        pc += 4;
        retired++;
    }
    writeback(5, 3, 0x99);                     /* capture cycle 6; POST_COUNT 3: FROZEN from 10 */
    expect(5, CL_ORPHAN);
    retire_now(12, pc, 12);                    /* in FROZEN: counted, not traced */
    pc += 4;
    issue(13, pc, LW(5, 1, 0), 0);
    issue(14, pc + 4, ADD(6, 5, 0), 0);
    expect(14, s.cfg.sb_size == 1 ? CL_RAW | CL_OVERRUN : CL_RAW);   /* one slot: it also overruns */
    dmem(15, 0);
    fire(16, 0, 0, 0);
    writeback(16, 5, 0x5);
    fire(17, 0, 0, 0);                         /* ADD x6 without its write */
    expect(17, CL_LOST_WB);
    pc += 8;
    writeback(19, 7, 1);
    expect(19, CL_ORPHAN);
    trig(21);
    fire(23, 0, 0, 0);                         /* nothing in flight: an underrun */
    expect(23, CL_OVERRUN);
    issue(25, pc, BEQ(0, 0, 0x40), 0);
    issue(26, pc + 4, ADDI(11, 0, 11), 0);
    if (s.cfg.sb_size == 1)
        expect(26, CL_OVERRUN);
    fire(27, 0, 1, pc + 0x40);
    fetch(27, pc + 0x40, 1 & (int)mask);
    fire(28, 0, 0, 0);                         /* the wrong-path ADDI retires with its write */
    writeback(28, 11, 0xb);
    expect(28, CL_STALE_REG | CL_PCSEQ);
    retired += 1 + 2 + 2;                      /* pin 12, LW, ADD, BEQ, the wrong-path ADDI */
    checkpoint_at(40, R_STATUS, 0x23u, 0x23u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0xdu);
    checkpoint_at(42, R_CAP_CLASS, 0x1ffu, CL_ORPHAN);
    checkpoint_at(43, R_CAP_PC_LO, 0xffffffffu, (uint32_t)(PC0 + 16));
    checkpoint_at(44, R_STICKY, 0x1ffu, CL_RAW | CL_STALE_REG | CL_PCSEQ | CL_ORPHAN | CL_OVERRUN | CL_LOST_WB |
                                            0x100u);
    checkpoint_at(45, R_COUNT5, 0xffffffffu, 2);
    checkpoint_at(46, R_RETIRED_LO, 0xffffffffu, (uint32_t)retired);
    at(46 + 8 * HOLD_CYCLES);
    figure("mode", M_POST(3) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("triggers", 1);
    figure("freeze_end", 10);
    figure("retire_records", 7);               /* pins 1..4 and 6..8 */
    return 0;
}

/* A freeze from a cross-trigger leaves the capture empty: the first violation in FROZEN is
   captured, pulses trigger and sets IRQ_STATUS.VIOLATION; a second one changes nothing. */
static int build_frozen_capture(void)
{
    uint64_t pc = PC0;
    at(0);
    for (int i = 1; i <= 14; i++) {
        if (i == 10 || i == 12)
            continue;
        retire_now(i, pc, i);
        pc += 4;
    }
    trig(3);                                   /* capture cycle 4; POST_COUNT 2: FROZEN from 7 */
    writeback(10, 3, 0x99);                    /* no completion: ORPHAN at the expected PC */
    expect(10, CL_ORPHAN);
    writeback(12, 4, 0x98);
    expect(12, CL_ORPHAN);
    checkpoint_at(40, R_STATUS, 0x23u, 0x23u);
    checkpoint_at(41, R_IRQ_STATUS, 0xfu, 0xdu);
    checkpoint_at(42, R_CAP_CLASS, 0x1ffu, CL_ORPHAN);
    checkpoint_at(43, R_CAP_PC_LO, 0xffffffffu, (uint32_t)(PC0 + 36));
    checkpoint_at(44, R_CAP_INSTR, 0xffffffffu, 0);
    at(44 + 6 * HOLD_CYCLES);
    figure("mode", M_POST(2) | M_TRIG_IN_EN | M_FREEZE_EN | M_VIOL_RECORDS | M_CLASS_EN_ALL);
    figure("irq_enable", 0xf);
    figure("triggers", 1);
    figure("freeze_end", 7);
    figure("retire_records", 5);               /* pins 1..5: capture cycles 2..6 */
    return 0;
}

/* A core stalled for more than three saturations of the delta: three EXTENSION records. */
static int build_extension(void)
{
    int last = 1 + 3 * DELTA_MAX + 50;
    at(0);
    retire_now(1, PC0, 1);
    retire_now(last, PC0 + 4, 2);
    at(last + 20);
    figure("extensions", 3);
    figure("last_retire_delta", 50);
    figure("retire_records", 2);
    figure("dropped", 0);
    return 0;
}

/* ---- arming beside an old-epoch instruction ------------------------------------------------- */

/* One cycle of a three-stage core's flow: the instruction at pc issues, the one before it
   (destination prev_rd, 0 for none) completes with its write, and the next one is fetched.
   Independent ADDIs (source x0), so that no issue waits. Returns the issued destination. */
static int flow3_cycle(int i, uint64_t pc, int epoch, int prev_rd)
{
    int rd = 1 + i % 7;
    fetch(i, pc + 4, epoch);
    issue(i, pc, ADDI(rd, 0, i & 0x3ff), epoch);
    if (prev_rd != 0) {
        fire(i, 0, 0, 0);
        writeback(i, prev_rd, (uint64_t)((i - 1) & 0x3ff));
    }
    return rd;
}

/* A taken BEQ to pc + 0x40 on a correct three-stage core that drops the instruction behind it
   by its epoch: the branch issues at i with the completion of the one before, redirects at
   i + 1 while pc + 4 waits in decode, the target is fetched at i + 2 with the new epoch, pc + 4
   issues at i + 3 with the old one (pipe_empty is high there) and completes with kill at
   i + 4, where the caller issues the target. */
static void taken_branch3(int i, uint64_t pc, int epoch, int new_epoch, int prev_rd)
{
    fetch(i, pc + 4, epoch);
    issue(i, pc, BEQ(0, 0, 0x40), epoch);
    if (prev_rd != 0) {
        fire(i, 0, 0, 0);
        writeback(i, prev_rd, (uint64_t)((i - 1) & 0x3ff));
    }
    fire(i + 1, 0, 1, pc + 0x40);
    fetch(i + 2, pc + 0x40, new_epoch);
    issue(i + 3, pc + 4, ADDI(6, 0, 1), epoch);
    fire(i + 4, 1, 0, 0);
}

/* A correct three-stage core in one continuous flow (pipe_empty low) while software ends the
   session and enables again, or while the monitor is reset (rst_n low two cycles): the monitor
   waits in WAIT_EMPTY until a taken branch, and arms at the pipe_empty where the instruction
   fetched before the redirect issues with the old epoch. The first issue takes the epoch of the
   fetch side (the target's, fetched before it), so it is wrong-path and its kill is no retire;
   the target path is the right path, and its own later redirect is followed: no violation. */
static int build_arm_epoch(int by_reset)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask, e2 = 2 & (int)mask;
    int branch = 10 + 3 * HOLD_CYCLES, i, rd = 0;
    uint64_t pc = PC0;
    fetch(0, pc, e0);
    for (i = 1; i < branch; i++, pc += 4)
        rd = flow3_cycle(i, pc, e0, rd);
    if (by_reset) {
        reset_at(10, 2);
    } else {
        write_at(10, R_CTRL, 0);
        write_at(11, R_CTRL, 1);
    }
    checkpoint(12, S_STATE, S_WAIT_EMPTY);          /* waiting, with the flow running */
    taken_branch3(branch, pc, e0, e1, rd);          /* arming at branch + 3 */
    pc += 0x40;
    rd = 0;
    for (i = branch + 4; i < branch + 14; i++, pc += 4)
        rd = flow3_cycle(i, pc, e1, rd);
    checkpoint(branch + 8, S_STATE, S_ARMED);
    taken_branch3(i, pc, e1, e2, rd);               /* followed: the target path is checked */
    pc += 0x40;
    rd = 0;
    for (i += 4; i < branch + 28; i++, pc += 4)
        rd = flow3_cycle(i, pc, e2, rd);
    fire(i, 0, 0, 0);
    writeback(i, rd, (uint64_t)((i - 1) & 0x3ff));
    checkpoint_at(i + 4, R_STICKY, 0x1ffu, 0);
    checkpoint_at(i + 5, R_CAP_CLASS, 0x1ffu, 0);
    at(i + 5 + 3 * HOLD_CYCLES);
    figure("triggers", 0);
    figure("sessions", 2);
    return 0;
}

static int build_arm_reenable(void) { return build_arm_epoch(0); }
static int build_arm_reset(void)    { return build_arm_epoch(1); }

/* One cycle of a two-stage core: the instruction at pc issues and completes with its write,
   and the next one is fetched. Returns pc + 4. */
static uint64_t flow2_cycle(int i, uint64_t pc, int epoch)
{
    int rd = 1 + i % 7;
    fetch(i, pc + 4, epoch);
    issue(i, pc, ADDI(rd, 0, i & 0x3ff), epoch);
    fire(i, 0, 0, 0);
    writeback(i, rd, (uint64_t)(i & 0x3ff));
    return pc + 4;
}

/* A two-stage core. Arming in the cycle of a taken branch that also fetches its target with
   the new epoch: a fetch in the first issue's own cycle does not count, so the branch is
   right-path and its redirect is followed. Then, after a disable and enable with pipe_empty
   held low, arming where the instruction fetched before a redirect issues with the old epoch
   after the target's fetch: wrong-path, killed, no retire. No violation. */
static int build_arm_two_stage(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask, e2 = 2 & (int)mask;
    int i, branch;
    uint64_t pc = PC0;
    at(0);
    s.busy_until = 10;                              /* arming: capture of pin 10 */
    for (i = 1; i < 10; i++)
        pc = flow2_cycle(i, pc, e0);
    issue(10, pc, BEQ(0, 0, 0x40), e0);
    fire(10, 0, 1, pc + 0x40);
    fetch(10, pc + 0x40, e1);                       /* the target, in the branch's own cycle */
    pc += 0x40;
    branch = 40 + 3 * HOLD_CYCLES;
    for (i = 11; i < branch; i++)
        pc = flow2_cycle(i, pc, e1);
    write_at(40, R_CTRL, 0);
    write_at(41, R_CTRL, 1);
    checkpoint(42, S_STATE, S_WAIT_EMPTY);
    s.busy_from2 = 40;
    s.busy_until2 = branch + 2;                     /* arming: capture of pin branch + 2 */
    issue(branch, pc, BEQ(0, 0, 0x40), e1);
    fire(branch, 0, 1, pc + 0x40);
    fetch(branch, pc + 4, e1);
    fetch(branch + 1, pc + 0x40, e2);               /* pc + 4 waits in decode */
    issue(branch + 2, pc + 4, ADDI(6, 0, 1), e1);
    fire(branch + 2, 1, 0, 0);
    pc += 0x40;
    for (i = branch + 3; i < branch + 13; i++)
        pc = flow2_cycle(i, pc, e2);
    checkpoint_at(i + 4, R_STATUS, S_STATE, S_ARMED);
    checkpoint_at(i + 5, R_STICKY, 0x1ffu, 0);
    checkpoint_at(i + 6, R_CAP_CLASS, 0x1ffu, 0);
    at(i + 6 + 3 * HOLD_CYCLES);
    figure("mode", 0x000002FF);
    figure("irq_enable", 0);
    figure("start_waiting", 1);
    figure("triggers", 0);
    figure("sessions", 3);                          /* the first ends for the MODE write */
    return 0;
}

/* ---- arming after a monitor reset with no fetch since: the undecided path ------------------- */

/* One cycle of a three-stage core: pc issues, the one before it (destination prev_rd, 0 for
   none) completes with its write, and fetch_pc is fetched (0: no fetch). Returns the issued
   destination. */
static int flow3_fetching(int i, uint64_t pc, uint64_t fetch_pc, int epoch, int prev_rd)
{
    int rd = 1 + i % 7;
    if (fetch_pc != 0)
        fetch(i, fetch_pc, epoch);
    issue(i, pc, ADDI(rd, 0, i & 0x3ff), epoch);
    if (prev_rd != 0) {
        fire(i, 0, 0, 0);
        writeback(i, prev_rd, (uint64_t)((i - 1) & 0x3ff));
    }
    return rd;
}

/* A correct three-stage core's flow from PC0 in epoch e0 (pins 0 to 6; the front end runs the
   given number of instructions in front of the issue: each issue fetches pc + 4 * ahead), a
   taken BEQ to +0x40 at PC0 + 0x1C (pin 7, fetching PC0 + 0x1C + 4 * ahead), its redirect at
   pin 8 while the ahead instructions behind the branch wait (old epoch), the target's fetch in epoch e1 at pin 9, and
   the target path's next ones at the pins after it (extra_fetches of them); then the monitor
   reset, two cycles. The pins of the cycle before the reset are captured in a reset cycle, so no
   fetch is captured since the reset. pipe_empty is held low before the reset so that the monitor
   never arms there: the session after the reset is the run's only one. Returns the pin after
   the reset. */
static int reset_after_branch3_ahead(int e0, int e1, int ahead, int extra_fetches)
{
    uint64_t pc = PC0, run_ahead = 4 * (uint64_t)ahead;
    int i, rd = 0, after;
    for (i = 0; i < 7; i++, pc += 4)
        rd = flow3_fetching(i, pc, pc + run_ahead, e0, rd);
    fetch(7, pc + run_ahead, e0);
    issue(7, pc, BEQ(0, 0, 0x40), e0);
    fire(7, 0, 0, 0);
    writeback(7, rd, 6);
    fire(8, 0, 1, pc + 0x40);
    for (i = 0; i <= extra_fetches; i++)
        fetch(9 + i, pc + 0x40 + 4 * (uint64_t)i, e1);
    after = 10 + extra_fetches;
    reset_at(after, 2);
    s.busy_until = after;
    return after;
}

/* The same with the front end one ahead: PC0 + 0x20 alone waits behind the branch. */
static int reset_after_branch3(int e0, int e1, int extra_fetches)
{
    return reset_after_branch3_ahead(e0, e1, 1, extra_fetches);
}

/* The two-stage twin: a correct two-stage core's flow from PC0 in epoch e0 (pins 0 to 6, the
   front end the given number of instructions in front of the issue: each issue fetches
   pc + 4 * ahead), a taken BEQ to +0x40 at PC0 + 0x1C that issues and redirects at pin 7
   (fetching PC0 + 0x1C + 4 * ahead), the target's fetch in epoch e1 at pin 8 while the ahead
   instructions behind the branch wait in decode (old epoch), then the monitor reset, two
   cycles, with no fetch captured since it and pipe_empty held low before it (as for the
   three-stage core). Returns the pin after the reset. */
static int reset_after_branch2_ahead(int e0, int e1, int ahead)
{
    uint64_t pc = PC0, run_ahead = 4 * (uint64_t)ahead;
    int i, rd;
    for (i = 0; i < 7; i++, pc += 4) {
        rd = 1 + i % 7;
        fetch(i, pc + run_ahead, e0);
        issue(i, pc, ADDI(rd, 0, i & 0x3ff), e0);
        fire(i, 0, 0, 0);
        writeback(i, rd, (uint64_t)(i & 0x3ff));
    }
    issue(7, pc, BEQ(0, 0, 0x40), e0);
    fire(7, 0, 1, pc + 0x40);
    fetch(7, pc + run_ahead, e0);
    fetch(8, pc + 0x40, e1);
    reset_at(9, 2);
    s.busy_until = 9;
    return 9;
}

/* The same with the front end one ahead: PC0 + 0x20 alone waits behind the branch. */
static int reset_after_branch2(int e0, int e1)
{
    return reset_after_branch2_ahead(e0, e1, 1);
}

/* The target path's run on a correct three-stage core after the undecided start: count
   independent ADDIs from pc on, issuing one a pin from pin first on, each with the fetch of
   pc + 4 * ahead (the front end's lead) and the completion of the one before it (the first
   completes prev_rd's instruction); the last one completes alone with its write in the pin
   after them. Returns that pin, for the session's checkpoints. */
static int target_path3(int first, uint64_t pc, int count, int ahead, int epoch, int prev_rd)
{
    uint64_t run_ahead = 4 * (uint64_t)ahead;
    int i, rd = prev_rd;
    for (i = first; i < first + count; i++, pc += 4)
        rd = flow3_fetching(i, pc, pc + run_ahead, epoch, rd);
    fire(i, 0, 0, 0);
    writeback(i, rd, (uint64_t)((i - 1) & 0x3ff));
    return i;
}

/* The figures of a clean session after the reset: armed, nothing raised or captured, the given
   retire events (every completion without kill, each with its RETIRE record), no trigger. */
static void clean_after_reset(int last, int retires)
{
    checkpoint(last + 4, S_STATE, S_ARMED);
    checkpoint_at(last + 5, R_STICKY, 0x1ffu, 0);
    checkpoint_at(last + 6, R_CAP_CLASS, 0x1ffu, 0);
    checkpoint_at(last + 7, R_RETIRED_LO, 0xffffffffu, (uint32_t)retires);
    at(last + 7 + 5 * HOLD_CYCLES);
    figure("triggers", 0);
    figure("sessions", 1);
    figure("retire_records", retires);
}

/* The monitor reset while the three-stage core's front end waits behind a taken branch: after
   idle pipe_empty cycles, the instruction fetched before the redirect issues first with the old
   epoch, with no fetch captured since the reset but the target path's next fetch in its own
   cycle. That fetch decides the path (the table of the undecided path: its epoch, e1), so the
   old-epoch issue is wrong-path and its kill no retire; the target path is right. No violation;
   the retires are the target and the ten after it. */
static int build_arm_stall(int idle)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3(e0, e1, 0) + idle, last;
    uint64_t target = PC0 + 0x5C;
    /* pins after the reset up to first: idle, pipe_empty high */
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fetch(first, target + 4, e1);
    fire(first + 1, 1, 0, 0);
    issue(first + 1, target, ADDI(7, 0, 1), e1);
    fetch(first + 1, target + 8, e1);
    /* the front end runs two ahead of the issue from here: it fetched during the old issue */
    last = target_path3(first + 2, target + 4, 10, 2, e1, 7);
    clean_after_reset(last, 11);
    return 0;
}

static int build_arm_stall_0(void) { return build_arm_stall(0); }
static int build_arm_stall_2(void) { return build_arm_stall(2); }
static int build_arm_stall_9(void) { return build_arm_stall(9); }

/* As the stalled arming, but the front end had fetched the target and the one after it before
   the reset and fetches nothing again until the third issue: the old-epoch instruction issues
   with no evidence (taken as right-path for now), and in the next cycle the target issues with
   the new epoch while the old one completes with kill. A younger issue of another epoch sets
   the epoch in force to its own and marks every stored entry wrong-path, the completing one
   included: the kill is no skipped retire, and the target is right-path. The fetch with the
   third issue agrees with it. No violation; the retires are the target and the ten after it. */
static int build_arm_undecided_issue(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3(e0, e1, 1) + 2, last;
    uint64_t target = PC0 + 0x5C;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first + 1, 1, 0, 0);
    issue(first + 1, target, ADDI(7, 0, 1), e1);
    last = target_path3(first + 2, target + 4, 10, 1, e1, 7);
    clean_after_reset(last, 11);
    return 0;
}

/* A two-stage core's flow from PC0 in epoch 0 (pins 0 to 6), a taken BEQ to +0x40 at PC0 + 0x1C
   that issues and redirects at pin 7 while PC0 + 0x20 is fetched, the target's fetch in epoch
   e1 at pin 8 (PC0 + 0x20 waits in decode), then the monitor reset. After two idle cycles the
   old-epoch instruction issues and is killed in its own cycle, with no fetch captured since the
   reset: a killed completion of an entry not marked wrong-path moves the epoch in force to the
   working epoch + 1 and marks it wrong-path, so its kill is no skipped retire. The target
   (fetched before the reset) issues with e1 and retires; the front end fetches again two
   cycles later, in e1, and the target path runs on. No violation; the retires are the target
   and the ten after it. */
static int build_arm_undecided_kill(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int i, first = reset_after_branch2(e0, e1) + 2;
    uint64_t pc, target = PC0 + 0x5C;
    /* pins 9 and 10: idle, pipe_empty high */
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first, 1, 0, 0);
    issue(first + 1, target, ADDI(7, 0, 1), e1);
    fire(first + 1, 0, 0, 0);
    writeback(first + 1, 7, 1);
    fetch(first + 4, target + 4, e1);
    pc = target + 4;
    for (i = first + 5; i < first + 15; i++)
        pc = flow2_cycle(i, pc, e1);
    clean_after_reset(i - 1, 11);
    return 0;
}

/* A two-stage core fetches a taken BEQ to +0x40 (at PC0 + 0x1C, in the last cycle before the
   monitor reset, so that no fetch is captured since it); after three idle cycles the branch is
   the first issue and completes with its redirect in its own cycle, fetching its target with
   the new epoch there. The table does not apply in a cycle with a redirect without kill: the
   branch is judged against its own epoch, right-path, its redirect is followed (the epoch moves
   to e1, the window closes on the same-cycle fetch of the target) and it sets the expected PC to
   its target. No violation; the retires are the branch and the ten of the target path. */
static int build_arm_undecided_redirect(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int i, first = 10;
    uint64_t pc = PC0, target = PC0 + 0x5C;
    for (i = 0; i < 7; i++)
        pc = flow2_cycle(i, pc, e0);                /* pin 6 fetches the branch */
    reset_at(7, 2);
    s.busy_until = 7;
    /* pins 7 to 9: idle, pipe_empty high */
    issue(first, pc, BEQ(0, 0, 0x40), e0);
    fire(first, 0, 1, target);
    fetch(first, target, e1);
    pc = target;
    for (i = first + 1; i < first + 11; i++)
        pc = flow2_cycle(i, pc, e1);
    clean_after_reset(i - 1, 11);
    return 0;
}

/* The undecided path still finds a stale write. After the reset with no fetch since, the
   old-epoch instruction (ADDI x6) issues alone: taken as right-path for now. In the next cycle
   the fetch side fetches the target path's second instruction in e1, which decides the path
   and marks the stored entry wrong-path; in the cycle after, the faulty core kills it but still
   writes x6: STALE_REG (a writeback with the completion of a stored wrong-path entry), nothing
   else (killed: no retire, no PCSEQ; its destination is x6: no ORPHAN). The target issues in
   that cycle with e1, right-path, and the target path runs clean. */
static int build_arm_undecided_stale(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3(e0, e1, 0) + 2, last;
    uint64_t target = PC0 + 0x5C;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fetch(first + 1, target + 4, e1);
    fire(first + 2, 1, 0, 0);
    writeback(first + 2, 6, 1);
    expect(first + 2, CL_STALE_REG);
    issue(first + 2, target, ADDI(7, 0, 1), e1);
    fetch(first + 2, target + 8, e1);
    last = target_path3(first + 3, target + 4, 10, 2, e1, 7);
    checkpoint(last + 4, S_STATE | S_CAPTURE, S_ARMED | S_CAPTURE);
    checkpoint_at(last + 5, R_STICKY, 0x1ffu, CL_STALE_REG);
    checkpoint_at(last + 6, R_CAP_CLASS, 0x1ffu, CL_STALE_REG);
    checkpoint_at(last + 7, R_CAP_PC_LO, 0xffffffffu, (uint32_t)(PC0 + 0x20));
    checkpoint_at(last + 8, R_CAP_INSTR, 0xffffffffu, ADDI(6, 0, 1));
    checkpoint_at(last + 9, R_COUNT1, 0xffffffffu, 1);
    checkpoint_at(last + 10, R_RETIRED_LO, 0xffffffffu, 11);
    at(last + 10 + 8 * HOLD_CYCLES);
    figure("triggers", 1);
    figure("sessions", 1);
    figure("retire_records", 11);
    return 0;
}

/* A correct two-stage core whose front end runs two ahead of the issue: the flow from PC0 in
   epoch 0 (pins 0 to 6, each issue fetching pc + 8), a taken BEQ to +0x40 at PC0 + 0x1C that
   issues and redirects at pin 7 while PC0 + 0x24 is fetched, the target's fetch in epoch e1 at
   pin 8 (PC0 + 0x20 and PC0 + 0x24 wait, old epoch), then the monitor reset with no fetch since.
   The first old-epoch instruction issues and is killed in its own cycle: the kill row moves the
   epoch in force to the working epoch + 1, e1, and resynchronises the path (its kill is no
   skipped retire). The second issues and is killed in the next cycle: the issue row no longer
   applies, so it is judged wrong-path against e1 and its kill is no retire either. The target
   (fetched before the reset) issues with e1 and retires; the front end fetches again two cycles
   later, in e1, which decides, and the target path runs on. No violation; the retires are the
   target and the ten after it. */
static int build_arm_undecided_two_old(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int i, first = reset_after_branch2_ahead(e0, e1, 2) + 2;
    uint64_t pc, target = PC0 + 0x5C;
    /* pins 9 and 10: idle, pipe_empty high */
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first, 1, 0, 0);
    issue(first + 1, PC0 + 0x24, ADDI(5, 0, 1), e0);
    fire(first + 1, 1, 0, 0);
    issue(first + 2, target, ADDI(7, 0, 1), e1);
    fire(first + 2, 0, 0, 0);
    writeback(first + 2, 7, 1);
    fetch(first + 5, target + 4, e1);
    pc = target + 4;
    for (i = first + 6; i < first + 16; i++)
        pc = flow2_cycle(i, pc, e1);
    clean_after_reset(i - 1, 11);
    return 0;
}

/* A correct three-stage core whose front end runs three ahead of the issue, so that PC0 + 0x20,
   + 0x24 and + 0x28 wait behind the taken branch (old epoch); the target and the one after it
   are fetched in e1 before the monitor reset. After it, with no fetch, the first old one issues
   (no evidence: the working epoch, taken as right-path for now); in the next cycle its kill
   moves the epoch in force to e1 and resynchronises the path (it and the second old one, issuing
   there, are wrong-path); the second's kill with the third's issue and the third's kill with
   the target's issue change nothing more: both old ones are judged wrong-path against e1, the
   target right-path. The front end fetches again from the issue after the target, in e1. No
   violation; the retires are the target and the ten after it. */
static int build_arm_undecided_three_old(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3_ahead(e0, e1, 3, 1) + 2, last;
    uint64_t target = PC0 + 0x5C;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first + 1, 1, 0, 0);
    issue(first + 1, PC0 + 0x24, ADDI(5, 0, 1), e0);
    fire(first + 2, 1, 0, 0);
    issue(first + 2, PC0 + 0x28, ADDI(4, 0, 1), e0);
    fire(first + 3, 1, 0, 0);
    issue(first + 3, target, ADDI(7, 0, 1), e1);
    last = target_path3(first + 4, target + 4, 10, 1, e1, 7);
    clean_after_reset(last, 11);
    return 0;
}

/* A faulty three-stage core, for the misjudgement the undecided path accepts. No old-epoch
   instruction waits (the front end dropped it before the reset); the target and the next two
   were fetched in e1 before the monitor reset, and nothing is fetched since. The target issues
   first (working epoch e1, right) and is killed in the next cycle, where the next one (ADDI x5)
   issues: the kill row moves the epoch in force to e1 + 1 and resynchronises the path, so the
   kill is no skipped retire (no PCSEQ) and ADDI x5 is wrong-path. It retires with its write in
   the next cycle, where a load (LW x3) issues, wrong-path as well: STALE_REG and PCSEQ (rule (c),
   a wrong-path retire). In the cycle after, the fetch of the next one in e1 moves the epoch back
   to e1 and decides the path; the load, in flight, stays wrong-path and retires with its write
   two cycles later: STALE_REG and PCSEQ again. The instruction fetched there issues with that
   retire, right-path, sets the expected PC and the target path runs clean from it. */
static int build_arm_undecided_bad_kill(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3(e0, e1, 2) + 2, last;
    uint64_t target = PC0 + 0x5C;
    issue(first, target, ADDI(7, 0, 1), e1);
    fire(first + 1, 1, 0, 0);                       /* the fault: a right-path kill */
    issue(first + 1, target + 4, ADDI(5, 0, 2), e1);
    fire(first + 2, 0, 0, 0);
    writeback(first + 2, 5, 2);
    issue(first + 2, target + 8, LW(3, 0, 0), e1);
    expect(first + 2, CL_STALE_REG | CL_PCSEQ);
    fetch(first + 3, target + 12, e1);              /* decides: the epoch back to e1 */
    dmem(first + 4, 0);
    fire(first + 5, 0, 0, 0);
    writeback(first + 5, 3, 0x33);
    expect(first + 5, CL_STALE_REG | CL_PCSEQ);
    issue(first + 5, target + 12, ADDI(6, 0, 3), e1);
    fetch(first + 5, target + 16, e1);
    last = target_path3(first + 6, target + 16, 10, 1, e1, 6);
    checkpoint(last + 4, S_STATE | S_CAPTURE, S_ARMED | S_CAPTURE);
    checkpoint_at(last + 5, R_STICKY, 0x1ffu, CL_STALE_REG | CL_PCSEQ);
    checkpoint_at(last + 6, R_CAP_CLASS, 0x1ffu, CL_STALE_REG | CL_PCSEQ);
    checkpoint_at(last + 7, R_CAP_PC_LO, 0xffffffffu, (uint32_t)(target + 4));
    checkpoint_at(last + 8, R_CAP_INSTR, 0xffffffffu, ADDI(5, 0, 2));
    checkpoint_at(last + 9, R_COUNT1, 0xffffffffu, 2);
    checkpoint_at(last + 10, R_COUNT4, 0xffffffffu, 2);
    /* the two wrong-path retires, the instruction fetched at the decision and the ten after it */
    checkpoint_at(last + 11, R_RETIRED_LO, 0xffffffffu, 13);
    at(last + 11 + 9 * HOLD_CYCLES);
    figure("triggers", 1);
    figure("sessions", 1);
    figure("retire_records", 13);
    return 0;
}

/* ---- the undecided path beside redirects, loads, stores and a second reset ---------------- */

/* Two-stage: the first issue after the reset (no fetch since) is a taken BEQ that redirects
   in its own cycle while the front end fetches the old sequential pc + 4 there; the target is
   fetched one cycle later (within REDIRECT_LAT). */
static int build_arm_undecided_late_target(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int i, first = 10;
    uint64_t pc = PC0, target = PC0 + 0x5C;
    for (i = 0; i < 7; i++)
        pc = flow2_cycle(i, pc, e0);
    reset_at(7, 2);
    s.busy_until = 7;
    issue(first, pc, BEQ(0, 0, 0x40), e0);
    fire(first, 0, 1, target);
    fetch(first, pc + 4, e0);
    fetch(first + 1, target, e1);
    pc = target;
    for (i = first + 2; i < first + 12; i++)
        pc = flow2_cycle(i, pc, e1);
    clean_after_reset(i - 1, 11);
    return 0;
}

/* Two-stage: resync by the kill row (old W killed in its own cycle), then the target is a
   taken BEQ that redirects in its own cycle with the old sequential fetch there (epoch e1), the
   new target fetched one cycle later in e2 (= e0 at EPOCH_W 1). */
static int build_arm_undecided_resync_branch(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask, e2 = 2 & (int)mask;
    int i, first = reset_after_branch2(e0, e1) + 2;
    uint64_t pc, target = PC0 + 0x5C, target2;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first, 1, 0, 0);
    target2 = target + 0x40;
    issue(first + 1, target, BEQ(0, 0, 0x40), e1);
    fire(first + 1, 0, 1, target2);
    fetch(first + 1, target + 4, e1);
    fetch(first + 2, target2, e2);
    pc = target2;
    for (i = first + 3; i < first + 13; i++)
        pc = flow2_cycle(i, pc, e2);
    clean_after_reset(i - 1, 11);
    return 0;
}

/* Three-stage: the old-epoch first issue is a load that waits for memory (request one cycle
   after issue, kill two cycles after); nothing fetched; the target issues after the kill. */
static int build_arm_undecided_load_wait(int fetch_while_waiting)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3(e0, e1, 1) + 2, last;
    uint64_t target = PC0 + 0x5C;
    issue(first, PC0 + 0x20, LW(6, 0, 0), e0);
    dmem(first + 1, 0);
    if (fetch_while_waiting)
        fetch(first + 1, target + 8, e1);
    fire(first + 3, 1, 0, 0);
    issue(first + 4, target, ADDI(7, 0, 1), e1);
    last = target_path3(first + 5, target + 4, 10, 1, e1, 7);
    clean_after_reset(last, 11);
    return 0;
}
static int build_arm_undecided_load_wait_0(void) { return build_arm_undecided_load_wait(0); }
static int build_arm_undecided_load_wait_1(void) { return build_arm_undecided_load_wait(1); }

/* Three-stage: the old W is killed while the target, a store, issues (issue row); the store
   writes memory in its completion cycle the cycle after, with a fetch there. */
static int build_arm_undecided_resync_store(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3(e0, e1, 1) + 2, last;
    uint64_t target = PC0 + 0x5C;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first + 1, 1, 0, 0);
    issue(first + 1, target, SW(0, 0, 0x100), e1);
    dmem(first + 2, 1);
    fire(first + 2, 0, 0, 0);
    fetch(first + 2, target + 8, e1);
    issue(first + 2, target + 4, ADDI(7, 0, 1), e1);
    last = target_path3(first + 3, target + 8, 9, 1, e1, 7);
    clean_after_reset(last, 11);
    return 0;
}

/* Three-stage: two old W wait; resync by the kill row (W1 killed while W2 issues); the
   target is a taken BEQ issuing after W2's kill; its redirect (claim) with the next one issuing
   and the old sequential fetch in the same cycle; the new target fetched one cycle later. */
static int build_arm_undecided_resync_branch3(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask, e2 = 2 & (int)mask;
    int first = reset_after_branch3_ahead(e0, e1, 2, 1) + 2, last;
    uint64_t target = PC0 + 0x5C, x = PC0 + 0x5C + 0x40;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    fire(first + 1, 1, 0, 0);
    issue(first + 1, PC0 + 0x24, ADDI(5, 0, 1), e0);
    fire(first + 2, 1, 0, 0);
    issue(first + 2, target, BEQ(0, 0, 0x40), e1);
    fire(first + 3, 0, 1, x);
    issue(first + 3, target + 4, ADDI(4, 0, 1), e1);
    fetch(first + 3, target + 8, e1);
    fire(first + 4, 1, 0, 0);
    fetch(first + 4, x, e2);
    issue(first + 5, x, ADDI(7, 0, 1), e2);
    fetch(first + 5, x + 4, e2);
    last = target_path3(first + 6, x + 4, 10, 1, e2, 7);
    clean_after_reset(last, 12);
    return 0;
}

/* Three-stage: a second monitor reset (one cycle) lands while the old W1 of an undecided
   session is in flight; W1's kill falls in the reset cycle; after it W2 (old) issues first with
   no fetch since, then the target. */
static int build_arm_undecided_reset_twice(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e0 = 0, e1 = 1 & (int)mask;
    int first = reset_after_branch3_ahead(e0, e1, 2, 1) + 2, last, second;
    uint64_t target = PC0 + 0x5C;
    issue(first, PC0 + 0x20, ADDI(6, 0, 1), e0);
    reset_at(first + 1, 1);
    fire(first + 1, 1, 0, 0);
    second = first + 4;
    issue(second, PC0 + 0x24, ADDI(5, 0, 1), e0);
    fire(second + 1, 1, 0, 0);
    issue(second + 1, target, ADDI(7, 0, 1), e1);
    last = target_path3(second + 2, target + 4, 10, 1, e1, 7);
    checkpoint(last + 4, S_STATE, S_ARMED);
    checkpoint_at(last + 5, R_STICKY, 0x1ffu, 0);
    checkpoint_at(last + 7, R_RETIRED_LO, 0xffffffffu, 11);
    at(last + 7 + 5 * HOLD_CYCLES);
    figure("sessions", 2);
    return 0;
}

/* ---- unknown instructions' writebacks ------------------------------------------------------ */

/* A two-stage core (one cycle per instruction unless said). A CSR read and an M-extension
   result (kind UNKNOWN, destination not decoded) write their registers in their completion
   cycles, a same-cycle insert and a stored entry: accepted. A stored UNKNOWN completing
   without a write or with a write of x0: no LOST_WB (no destination). A known instruction
   without a destination that writes is still ORPHAN. Wrong-path UNKNOWN writers: killed, a
   stale write alone; retired, with PCSEQ; never ORPHAN. */
static int build_unknown_wb(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    int e1 = 1 & (int)mask, e2 = 2 & (int)mask;
    at(0);
    fetch(1, 0x100, 0);
    /* the sequence of a correct core: ADDI x1; CSRRS x5; MUL x6 over two cycles; ADD x7 */
    issue(2, 0x100, ADDI(1, 0, 3), 0);
    fire(2, 0, 0, 0);
    writeback(2, 1, 3);
    fetch(2, 0x104, 0);
    issue(3, 0x104, CSRRS_X5_MCYCLE, 0);
    fire(3, 0, 0, 0);
    writeback(3, 5, 12345);
    fetch(3, 0x108, 0);
    issue(4, 0x108, MUL_X6_X1_X1, 0);
    fetch(4, 0x10C, 0);
    fire(5, 0, 0, 0);
    writeback(5, 6, 9);
    issue(6, 0x10C, ADD(7, 5, 6), 0);
    fire(6, 0, 0, 0);
    writeback(6, 7, 12354);
    fetch(6, 0x110, 0);
    /* a stored UNKNOWN without a write, a same-cycle one writing x0: nothing */
    issue(7, 0x110, MUL_X8_X1_X1, 0);
    fetch(7, 0x114, 0);
    fire(8, 0, 0, 0);
    issue(9, 0x114, CSRRS_X0_MCYCLE, 0);
    fire(9, 0, 0, 0);
    writeback(9, 0, 777);
    fetch(9, 0x118, 0);
    /* a known instruction without a destination is no UNKNOWN: its write is ORPHAN */
    issue(10, 0x118, FENCE_ALL, 0);
    fire(10, 0, 0, 0);
    writeback(10, 9, 0x99);
    expect(10, CL_ORPHAN);
    fetch(10, 0x11C, 0);
    /* a taken branch; the CSRRS behind it completes with kill and still writes x5 */
    issue(12, 0x11C, BEQ(0, 0, 0x40), 0);
    fire(12, 0, 1, 0x15C);
    fetch(12, 0x120, 0);
    issue(13, 0x120, CSRRS_X5_MCYCLE, 0);
    fire(13, 1, 0, 0);
    writeback(13, 5, 4242);
    expect(13, CL_STALE_REG);
    fetch(13, 0x15C, e1);
    issue(14, 0x15C, ADDI(1, 0, 1), e1);
    fire(14, 0, 0, 0);
    writeback(14, 1, 1);
    fetch(14, 0x160, e1);
    /* a taken branch; the MUL behind it retires with its write */
    issue(15, 0x160, BEQ(0, 0, 0x40), e1);
    fire(15, 0, 1, 0x1A0);
    fetch(15, 0x164, e1);
    issue(16, 0x164, MUL_X6_X1_X1, e1);
    fire(16, 0, 0, 0);
    writeback(16, 6, 1);
    expect(16, CL_STALE_REG | CL_PCSEQ);
    fetch(16, 0x1A0, e2);
    issue(17, 0x1A0, ADDI(2, 0, 2), e2);
    fire(17, 0, 0, 0);
    writeback(17, 2, 2);
    checkpoint_at(24, R_CAP_CLASS, 0x1ffu, CL_ORPHAN);
    checkpoint_at(25, R_CAP_PC_LO, 0xffffffffu, 0x118u);
    checkpoint_at(26, R_CAP_INSTR, 0xffffffffu, FENCE_ALL);
    checkpoint_at(27, R_STICKY, 0x1ffu, CL_STALE_REG | CL_PCSEQ | CL_ORPHAN);
    checkpoint_at(28, R_COUNT5, 0xffffffffu, 1);
    checkpoint_at(29, R_COUNT1, 0xffffffffu, 2);
    at(29 + 7 * HOLD_CYCLES);
    /* completions without kill: pins 2, 3, 5, 6, 8, 9, 10, 12, 14, 15, 16 and 17 */
    figure("retire_records", 12);
    figure("triggers", 1);
    return 0;
}

/* ---- fuzz: bad input on the tap --------------------------------------------------------------- */

static uint32_t fuzz_state;

static uint32_t fuzz_next(void)
{
    uint32_t x = fuzz_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    fuzz_state = x;
    return x;
}

static int chance(int percent) { return (int)(fuzz_next() % 100) < percent; }

static int fuzz_reg(const int *recent, int nrecent)
{
    if (nrecent > 0 && chance(60))
        return recent[fuzz_next() % (uint32_t)nrecent];
    return (int)(fuzz_next() % 32);
}

/* Legal and illegal encodings of every opcode the decoder knows, and some it must not. */
static uint32_t fuzz_instr(const int *recent, int nrecent)
{
    int rd = fuzz_reg(recent, nrecent), rs1 = fuzz_reg(recent, nrecent), rs2 = fuzz_reg(recent, nrecent);
    int imm = (int)(fuzz_next() % 4096) - 2048;
    switch (fuzz_next() % 22) {
    case 0:  return ADDI(rd, rs1, imm);
    case 1:  return ADD(rd, rs1, rs2);
    case 2:  return ADD(rd, rs1, rs2) | 0x40000000u;                       /* SUB */
    case 3:  return ADD(rd, rs1, rs2) | 0x40000000u | 1u << 12;            /* illegal SLL */
    case 4:  return enc_i(0x13, rd, 1, rs1, (int)(fuzz_next() % 64) | (chance(70) ? 0 : 0x400));
    case 5:  return enc_i(0x13, rd, 5, rs1, (int)(fuzz_next() % 64) | (chance(50) ? 0x400 : 0x200));
    case 6:  return LW(rd, rs1, imm);
    case 7:  return enc_i(0x03, rd, fuzz_next() % 8, rs1, imm);            /* LD, LWU, illegal 7 */
    case 8:  return SW(rs2, rs1, imm);
    case 9:  return SW(rs2, rs1, imm) | (fuzz_next() % 8) << 12;
    case 10: return BEQ(rs1, rs2, (int)(fuzz_next() % 64) * 4 - 128);
    case 11: return BEQ(rs1, rs2, 16) | (fuzz_next() % 8) << 12;           /* incl. 010, 011 */
    case 12: {                                                             /* JAL, often +4 */
        uint32_t off = chance(30) ? 4u : (uint32_t)((fuzz_next() % 256) * 4);
        return 0x6fu | (uint32_t)rd << 7 | ((off >> 1) & 0x3ff) << 21 | ((off >> 11) & 1) << 20 |
               ((off >> 12) & 0xff) << 12;
    }
    case 13: return enc_i(0x67, rd, chance(80) ? 0 : 1, rs1, imm);         /* JALR */
    case 14: return 0x37u | (uint32_t)rd << 7 | (fuzz_next() & 0xfffff000u);  /* LUI */
    case 15: return 0x17u | (uint32_t)rd << 7 | (fuzz_next() & 0xfffff000u);  /* AUIPC */
    case 16: return chance(70) ? 0x0ff0000fu : 0x0000100fu;                 /* FENCE, FENCE.I */
    case 17: return chance(50) ? 0x00000073u : (chance(50) ? 0x00100073u : 0x30200073u);
    case 18: return enc_i(0x1b, rd, fuzz_next() % 8, rs1, imm);            /* OP-IMM-32 */
    case 19: return (ADD(rd, rs1, rs2) ^ 0x33u ^ 0x3bu) | (fuzz_next() % 8) << 12;  /* OP-32 */
    case 20: return 0x73u | (uint32_t)rd << 7 | 1u << 12 | (uint32_t)rs1 << 15;    /* CSRRW */
    default: return fuzz_next();                                            /* anything */
    }
}

/* Random pins every cycle: issues, completions, kills, redirects, writebacks, memory requests,
   fetches and pipe_empty with no pipeline behind them. The in-flight count is kept near the
   scoreboard's size and most pins follow the tap contract, so that every check is met as well
   as broken: overruns, underruns and orphans are occasional, not constant. */
static int build_fuzz(void)
{
    unsigned mask = (1u << s.cfg.epoch_w) - 1;
    unsigned epoch = 0;
    uint64_t issue_pc = PC0, fetch_pc = PC0;
    uint64_t targets[4] = { PC0, PC0 + 0x40, PC0 + 0x100, PC0 + 0x200 };
    int recent[6] = { 1, 2, 3, 4, 5, 6 };
    int dst[64], head = 0, inflight = 0;
    int nrecent = 6, length = s.cfg.length > 0 ? s.cfg.length : 20000;
    int low_left = 0, pending = 0;
    fuzz_state = s.cfg.seed * 2654435761u + 0x2545f491u;
    if (fuzz_state == 0)
        fuzz_state = 1;
    for (int i = 0; i < length; i++) {
        tap_pins_t *p = at(i);
        int issue = inflight < s.cfg.sb_size ? chance(50) :
                    inflight <= s.cfg.sb_size + s.cfg.sb_spare ? chance(12) : chance(4);
        int complete = inflight > 0 ? chance(55) : (issue ? chance(30) : chance(2));
        p->pipe_empty = (uint8_t)(chance(90) ? (inflight == 0 && !pending) : chance(50));
        if (chance(pending ? 70 : 50)) {
            p->fetch_valid = 1;
            p->fetch_pc = chance(85) ? fetch_pc : targets[fuzz_next() % 4] + 4 * (fuzz_next() % 4);
            p->fetch_epoch = (uint8_t)(chance(85) ? epoch : (fuzz_next() & mask));
            if (p->fetch_epoch == epoch)
                pending = 0;
            fetch_pc += 4;
        }
        if (issue) {
            uint32_t instr = fuzz_instr(recent, nrecent);
            p->decode_fire = 1;
            p->decode_pc = chance(95) ? issue_pc : targets[fuzz_next() % 4];
            p->decode_instr = instr;
            p->decode_epoch = (uint8_t)(chance(92) ? epoch : (fuzz_next() & mask));
            issue_pc = p->decode_pc + 4;
            recent[fuzz_next() % 6] = (int)((instr >> 7) & 31);
            dst[(head + inflight) % 64] = (int)((instr >> 7) & 31);
            inflight++;
        }
        if (complete) {
            int rd = inflight > 0 ? dst[head] : 0;
            p->exec_fire = 1;
            p->exec_kill = (uint8_t)chance(15);
            if (chance(12)) {
                uint64_t target = chance(70) ? targets[fuzz_next() % 4] : issue_pc + 4 * (fuzz_next() % 8);
                p->exec_redirect = 1;
                p->exec_target = target;
                if (chance(90)) {
                    epoch = (epoch + 1) & mask;
                    fetch_pc = target;
                    issue_pc = target;
                    pending = 1;
                }
            }
            if (!p->exec_kill && rd != 0 && chance(85)) {
                p->wb_en = 1;
                p->wb_rd = (uint8_t)(chance(95) ? rd : fuzz_reg(recent, nrecent));
                p->wb_data = ((uint64_t)fuzz_next() << 32) | fuzz_next();
            }
            if (inflight > 0) {
                head = (head + 1) % 64;
                inflight--;
            }
        } else if (chance(3)) {
            p->wb_en = 1;                                  /* orphan, or ignored for x0 */
            p->wb_rd = (uint8_t)fuzz_reg(recent, nrecent);
            p->wb_data = fuzz_next();
        }
        if (chance(15)) {
            p->dmem_valid = 1;
            p->dmem_write = (uint8_t)chance(50);
        }
        if (chance(2))
            p->trig_in = 1;                                /* the cross-trigger, any time */
        if (inflight > 60) {
            inflight = 0;                                  /* keep the model's queue bounded */
            head = 0;
        }
        /* tready: mostly high, with low bursts around the FIFO depth */
        if (low_left > 0) {
            low_left--;
            s.cyc[i].tready = 0;
        } else if (chance(3)) {
            low_left = (int)(fuzz_next() % (uint32_t)(2 * s.cfg.fifo_depth + 4));
            s.cyc[i].tready = 0;
        } else {
            s.cyc[i].tready = chance(85);
        }
    }
    at(length + 10);
    return 0;
}

int script_build(const char *name, const script_config_t *cfg)
{
    int rc;
    free(s.cyc);
    memset(&s, 0, sizeof s);
    s.cfg = *cfg;
    if (strcmp(name, "loaduse_mispredict") == 0)
        rc = build_loaduse_mispredict();
    else if (strcmp(name, "store_branch_fill") == 0)
        rc = build_store_branch_fill();
    else if (strcmp(name, "x0_outstanding") == 0)
        rc = build_x0_outstanding();
    else if (strcmp(name, "sat_overflow") == 0)
        rc = build_sat_overflow();
    else if (strcmp(name, "sat_after_drop") == 0)
        rc = build_sat_after_drop();
    else if (strcmp(name, "stream") == 0)
        rc = build_stream();
    else if (strcmp(name, "extension") == 0)
        rc = build_extension();
    else if (strcmp(name, "stream_capacity") == 0)
        rc = build_stream_capacity();
    else if (strcmp(name, "lost_wb") == 0)
        rc = build_lost_wb();
    else if (strcmp(name, "trig_freeze") == 0)
        rc = build_trig_freeze();
    else if (strcmp(name, "trig_with_violation") == 0)
        rc = build_trig_with_violation();
    else if (strcmp(name, "trig_frozen") == 0)
        rc = build_trig_frozen();
    else if (strcmp(name, "trig_disabled") == 0)
        rc = build_trig_disabled();
    else if (strcmp(name, "trig_wait_empty") == 0)
        rc = build_trig_wait_empty();
    else if (strcmp(name, "trig_arming") == 0)
        rc = build_trig_arming();
    else if (strcmp(name, "spare_slots") == 0)
        rc = build_spare_slots();
    else if (strcmp(name, "spare_exhaust") == 0)
        rc = build_spare_exhaust();
    else if (strcmp(name, "spare_gap") == 0)
        rc = build_spare_gap();
    else if (strcmp(name, "frozen_checks") == 0)
        rc = build_frozen_checks();
    else if (strcmp(name, "frozen_capture") == 0)
        rc = build_frozen_capture();
    else if (strcmp(name, "arm_reenable") == 0)
        rc = build_arm_reenable();
    else if (strcmp(name, "arm_reset") == 0)
        rc = build_arm_reset();
    else if (strcmp(name, "arm_two_stage") == 0)
        rc = build_arm_two_stage();
    else if (strcmp(name, "arm_stall_0") == 0)
        rc = build_arm_stall_0();
    else if (strcmp(name, "arm_stall_2") == 0)
        rc = build_arm_stall_2();
    else if (strcmp(name, "arm_stall_9") == 0)
        rc = build_arm_stall_9();
    else if (strcmp(name, "arm_undecided_issue") == 0)
        rc = build_arm_undecided_issue();
    else if (strcmp(name, "arm_undecided_kill") == 0)
        rc = build_arm_undecided_kill();
    else if (strcmp(name, "arm_undecided_redirect") == 0)
        rc = build_arm_undecided_redirect();
    else if (strcmp(name, "arm_undecided_stale") == 0)
        rc = build_arm_undecided_stale();
    else if (strcmp(name, "arm_undecided_two_old") == 0)
        rc = build_arm_undecided_two_old();
    else if (strcmp(name, "arm_undecided_three_old") == 0)
        rc = build_arm_undecided_three_old();
    else if (strcmp(name, "arm_undecided_bad_kill") == 0)
        rc = build_arm_undecided_bad_kill();
    else if (strcmp(name, "arm_undecided_late_target") == 0)
        rc = build_arm_undecided_late_target();
    else if (strcmp(name, "arm_undecided_resync_branch") == 0)
        rc = build_arm_undecided_resync_branch();
    else if (strcmp(name, "arm_undecided_load_wait_0") == 0)
        rc = build_arm_undecided_load_wait_0();
    else if (strcmp(name, "arm_undecided_load_wait_1") == 0)
        rc = build_arm_undecided_load_wait_1();
    else if (strcmp(name, "arm_undecided_resync_store") == 0)
        rc = build_arm_undecided_resync_store();
    else if (strcmp(name, "arm_undecided_resync_branch3") == 0)
        rc = build_arm_undecided_resync_branch3();
    else if (strcmp(name, "arm_undecided_reset_twice") == 0)
        rc = build_arm_undecided_reset_twice();
    else if (strcmp(name, "unknown_wb") == 0)
        rc = build_unknown_wb();
    else if (strcmp(name, "fuzz") == 0)
        rc = build_fuzz();
    else
        rc = -1;
    if (rc == 0 && strcmp(name, "fuzz") != 0)
        derive_pipe_empty();
    for (int i = 0; rc == 0 && i < s.busy_until && i < s.len; i++)
        s.cyc[i].pins.pipe_empty = 0;
    for (int i = s.busy_from2; rc == 0 && i < s.busy_until2 && i < s.len; i++)
        s.cyc[i].pins.pipe_empty = 0;
    return rc;
}

int script_length(void) { return s.len; }

void script_pins(int index, tap_pins_t *pins)
{
    if (index >= 0 && index < s.len) {
        *pins = s.cyc[index].pins;
    } else {
        memset(pins, 0, sizeof *pins);
        pins->pipe_empty = 1;
    }
}

int script_tready(int index)
{
    return (index >= 0 && index < s.len) ? s.cyc[index].tready : 1;
}

int script_expect_count(void) { return s.nexpect; }

void script_expect(int i, int *pin_index, int *classes)
{
    *pin_index = s.expect[i].pin;
    *classes = s.expect[i].classes;
}

int script_checkpoint_count(void) { return s.ncheck; }

int script_checkpoint(int i, uint32_t *status_mask, uint32_t *status_value)
{
    return script_checkpoint_reg(i, NULL, status_mask, status_value);
}

int script_checkpoint_reg(int i, uint32_t *addr, uint32_t *mask, uint32_t *value)
{
    if (addr != NULL)
        *addr = s.check[i].addr;
    *mask = s.check[i].mask;
    *value = s.check[i].value;
    return s.check[i].pin;
}

int script_checkpoint_kind(int i) { return s.check[i].kind; }

long long script_figure(const char *name)
{
    for (int i = 0; i < s.nfigure; i++)
        if (strcmp(s.figure[i].name, name) == 0)
            return s.figure[i].value;
    return -1;
}
