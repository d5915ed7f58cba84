/* DPI glue of the apron_watch testbenches: the core model (tests/model/core_model.c, used as a
   library) runs the program once at setup and its tap pins are kept per core cycle for replay;
   values seen on the tap feed the random configurations; the watch reference is stepped with
   the same pins the testbench drives. */
#include "core_model.h"
#include "watch_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define WDPI_CYCLES_MAX 400000
#define WDPI_VALUES_MAX 4096

static tap_pins_t *trace;
static long        trace_length;
static uint64_t    trace_retired;
static tap_pins_t  cur;
static char        error_text[300];

/* values seen on the tap, per kind (see wdpi_pick) */
enum { PICK_DECODE_PC, PICK_TARGET, PICK_WB_DATA, PICK_WB_RD, PICK_FETCH_PC, PICK_KINDS };
static uint64_t values[PICK_KINDS][WDPI_VALUES_MAX];
static int      value_count[PICK_KINDS];

static void note_value(int kind, uint64_t value)
{
    int i;
    for (i = 0; i < value_count[kind]; i++)
        if (values[kind][i] == value) return;
    if (value_count[kind] < WDPI_VALUES_MAX) values[kind][value_count[kind]++] = value;
}

const char *wdpi_error(void) { return error_text; }

static fault_kind_t fault_by_name(const char *name, size_t length)
{
    static const struct {
        const char  *name;
        fault_kind_t kind;
    } table[] = {{"dup_retire", FAULT_DUP_RETIRE},   {"spurious_wb", FAULT_SPURIOUS_WB},
                 {"skip_retire", FAULT_SKIP_RETIRE}, {"misdirected_wb", FAULT_MISDIRECTED_WB},
                 {"sb_overfill", FAULT_SB_OVERFILL}, {"lost_wb", FAULT_LOST_WB}};
    size_t i;
    for (i = 0; i < sizeof table / sizeof table[0]; i++)
        if (strlen(table[i].name) == length && strncmp(table[i].name, name, length) == 0) return table[i].kind;
    return FAULT_NONE;
}

/* Loads and runs the program ("" for none: the tap stays idle with pipe_empty high) and sets
   up the reference. faults: "kind@cycle+kind@cycle" or "". Returns the trace length or -1. */
int wdpi_setup(const char *elf, int xlen, int stages, int sb_size, int mem_lat, int seed, int passes,
               const char *faults, int num_cmp, int inflight_max, int ext_timebase)
{
    wref_params_t params;
    core_config_t cfg;
    params.xlen = xlen;
    params.num_cmp = num_cmp;
    params.inflight_max = inflight_max;
    params.ext_timebase = ext_timebase;
    wref_init(&params);
    memset(&cur, 0, sizeof cur);
    cur.pipe_empty = 1;
    free(trace);
    trace = NULL;
    trace_length = 0;
    memset(value_count, 0, sizeof value_count);
    if (elf == NULL || elf[0] == '\0') return 0;
    memset(&cfg, 0, sizeof cfg);
    cfg.xlen = xlen;
    cfg.stages = stages;
    cfg.bypass = 0;
    cfg.redirect_lat = 1;
    cfg.sb_size = sb_size;
    cfg.epoch_w = 1;
    cfg.mem_lat_max = mem_lat;
    cfg.seed = (uint32_t)seed;
    if (core_init(&cfg, elf) != 0) {
        const char *why = core_error();
        snprintf(error_text, sizeof error_text, "%s: %s", elf, why ? why : "init failed");
        return -1;
    }
    core_set_passes(passes);
    while (faults != NULL && *faults) {
        const char *at = strchr(faults, '@');
        const char *end = strchr(faults, '+');
        fault_kind_t kind;
        if (at == NULL) break;
        kind = fault_by_name(faults, (size_t)(at - faults));
        if (kind == FAULT_NONE) {
            snprintf(error_text, sizeof error_text, "unknown fault in '%s'", faults);
            return -1;
        }
        core_arm_fault(kind, strtoull(at + 1, NULL, 10));
        faults = end ? end + 1 : at + strlen(at);
    }
    trace = calloc(WDPI_CYCLES_MAX, sizeof *trace);
    if (trace == NULL) {
        snprintf(error_text, sizeof error_text, "out of memory");
        return -1;
    }
    while (!core_done() && trace_length < WDPI_CYCLES_MAX) {
        tap_pins_t *p = &trace[trace_length++];
        core_step(p);
        if (core_error() != NULL) {
            snprintf(error_text, sizeof error_text, "%s: %s", elf, core_error());
            return -1;
        }
        if (p->fetch_valid) note_value(PICK_FETCH_PC, p->fetch_pc);
        if (p->decode_fire) note_value(PICK_DECODE_PC, p->decode_pc);
        if (p->exec_fire && p->exec_redirect) note_value(PICK_TARGET, p->exec_target);
        if (p->wb_en && p->wb_rd != 0) {
            note_value(PICK_WB_DATA, p->wb_data);
            note_value(PICK_WB_RD, p->wb_rd);
        }
    }
    if (!core_done()) {
        snprintf(error_text, sizeof error_text, "%s: not done after %d cycles", elf, WDPI_CYCLES_MAX);
        return -1;
    }
    trace_retired = core_retired();
    return (int)trace_length;
}

long long wdpi_retired(void) { return (long long)trace_retired; }

/* The pins of core cycle 'cycle' become the current pins (idle outside the program). */
void wdpi_load_pins(int cycle)
{
    if (trace != NULL && cycle >= 0 && cycle < trace_length) {
        cur = trace[cycle];
    } else {
        memset(&cur, 0, sizeof cur);
        cur.pipe_empty = 1;
    }
}

/* The testbench's own tap stimulus (bad input, idle): replaces the current pins. */
void wdpi_set_pin(int pin, long long value)
{
    switch (pin) {
    case 0: cur.fetch_valid = (uint8_t)value; break;
    case 1: cur.fetch_pc = (uint64_t)value; break;
    case 3: cur.decode_fire = (uint8_t)value; break;
    case 4: cur.decode_pc = (uint64_t)value; break;
    case 7: cur.exec_fire = (uint8_t)value; break;
    case 8: cur.exec_kill = (uint8_t)value; break;
    case 9: cur.exec_redirect = (uint8_t)value; break;
    case 10: cur.exec_target = (uint64_t)value; break;
    case 11: cur.wb_en = (uint8_t)value; break;
    case 12: cur.wb_rd = (uint8_t)value; break;
    case 13: cur.wb_data = (uint64_t)value; break;
    case 14: cur.dmem_valid = (uint8_t)value; break;
    case 15: cur.dmem_write = (uint8_t)value; break;
    case 16: cur.pipe_empty = (uint8_t)value; break;
    default: break;
    }
}

/* Current pin by the numbering of the monitor's testbenches. */
long long wdpi_pin(int pin)
{
    switch (pin) {
    case 0: return cur.fetch_valid;
    case 1: return (long long)cur.fetch_pc;
    case 2: return cur.fetch_epoch;
    case 3: return cur.decode_fire;
    case 4: return (long long)cur.decode_pc;
    case 5: return cur.decode_instr;
    case 6: return cur.decode_epoch;
    case 7: return cur.exec_fire;
    case 8: return cur.exec_kill;
    case 9: return cur.exec_redirect;
    case 10: return (long long)cur.exec_target;
    case 11: return cur.wb_en;
    case 12: return cur.wb_rd;
    case 13: return (long long)cur.wb_data;
    case 14: return cur.dmem_valid;
    case 15: return cur.dmem_write;
    case 16: return cur.pipe_empty;
    default: return 0;
    }
}

/* A value seen on the tap: kind 0 decode pc, 1 redirect target, 2 write data, 3 written rd,
   4 fetch pc; 'r' chooses among them. */
long long wdpi_pick(int kind, int r)
{
    unsigned index;
    if (kind < 0 || kind >= PICK_KINDS || value_count[kind] == 0) return kind == PICK_WB_RD ? 1 : 0x1000;
    index = (unsigned)r % (unsigned)value_count[kind];
    return (long long)values[kind][index];
}

int wdpi_pick_count(int kind) { return (kind < 0 || kind >= PICK_KINDS) ? 0 : value_count[kind]; }

/* One cycle of the reference with the current pins and ts_value. */
void wdpi_step(int rst_n, long long ts_value, int wr_en, int wr_addr, int wr_data, int wr_strb, int rd_en,
               int rd_addr, int *wr_err, int *rd_err, int *rd_data, int *rd_care)
{
    wref_bus_t        bus;
    wref_bus_result_t res;
    tap_pins_t        pins = cur;
    pins.ts_value = (uint64_t)ts_value;
    bus.wr_en = wr_en;
    bus.wr_addr = (uint32_t)wr_addr;
    bus.wr_data = (uint32_t)wr_data;
    bus.wr_strb = (uint32_t)wr_strb;
    bus.rd_en = rd_en;
    bus.rd_addr = (uint32_t)rd_addr;
    wref_step(rst_n, &pins, &bus, &res);
    *wr_err = res.wr_err;
    *rd_err = res.rd_err;
    *rd_data = (int)res.rd_data;
    *rd_care = (int)res.rd_care;
}

int       wdpi_trig_pulse(void) { return (int)wref_trig_pulse(); }
int       wdpi_trig_out(void) { return wref_trig_out(); }
int       wdpi_irq(void) { return wref_irq(); }
int       wdpi_peek(int addr) { return (int)wref_peek((uint32_t)addr); }
long long wdpi_cap_cycle(void) { return (long long)wref_cap_cycle(); }

/* Events of the last stepped cycle: 0 cmp hits, 1 slot fires, 2 slot hits, 3 retire,
   4 head valid, 5 overflow, 6 underrun, 7 captured, 8 second-step fires, 9 windows run out. */
int wdpi_event(int what)
{
    const wref_events_t *e = wref_events();
    switch (what) {
    case 0: return (int)e->cmp_hit;
    case 1: return (int)e->slot_fire;
    case 2: return (int)e->slot_hit;
    case 3: return e->retire_valid;
    case 4: return e->head_valid;
    case 5: return e->overflow_event;
    case 6: return e->underrun_event;
    case 7: return e->captured;
    case 8: return e->seq_fires;
    case 9: return e->expiries;
    default: return 0;
    }
}

/* How many times the program issues the instruction at pc (for counted configurations). */
int wdpi_issue_count(long long pc)
{
    long i;
    int  count = 0;
    for (i = 0; trace != NULL && i < trace_length; i++)
        if (trace[i].decode_fire && trace[i].decode_pc == (uint64_t)pc) count++;
    return count;
}
