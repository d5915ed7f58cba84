/* DPI glue of the top-level testbench: the core model or a directed script drives the tap
   pins, the monitor reference steps beside the DUT, and the fault injection goes to the one
   scheduler of tb_inject.c. Comparisons and reports stay in the SystemVerilog testbench. */
#include "core_model.h"
#include "monitor_ref.h"
#include "tb_scripts.h"
#include "tb_inject.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum { SOURCE_IDLE = 0, SOURCE_CORE = 1, SOURCE_SCRIPT = 2 };

static struct {
    monref_params_t params;
    tap_pins_t      cur;         /* pins driven in the current cycle */
    tap_pins_t      prev;        /* pins of the previous cycle: the capture stage now */
    monref_out_t    out;
    monref_info_t   info;
    int             script_index;
    int             have_core;
    char            error[256];
} g;

static int script_length_request;

void tb_script_request_length(int cycles) { script_length_request = cycles; }

static const char *const fault_names[FAULT_KIND_COUNT] = {
    "none", "raw", "stale_reg", "stale_mem", "late_fetch", "misdirected_fetch",
    "skip_retire", "wrong_target", "spurious_wb", "misdirected_wb", "sb_overfill", "dup_retire",
    "lost_wb", "late_fetch_1", "deep_overfill"
};

/* ---- setup ------------------------------------------------------------------------------ */

int tb_setup(const char *elf, const char *script, int xlen, int nregs, int sb_size, int epoch_w,
             int bypass, int redirect_lat, int tdata_width, int fifo_depth, int ext_timebase,
             int sb_spare, int stages, int mem_lat, int seed)
{
    memset(&g, 0, sizeof g);
    g.params.xlen = xlen;
    g.params.nregs = nregs;
    g.params.sb_size = sb_size;
    g.params.epoch_w = epoch_w;
    g.params.bypass = bypass;
    g.params.redirect_lat = redirect_lat;
    g.params.tdata_width = tdata_width;
    g.params.fifo_depth = fifo_depth;
    g.params.ext_timebase = ext_timebase;
    g.params.sb_spare = sb_spare;
    if (monref_init(&g.params) != 0) {
        snprintf(g.error, sizeof g.error, "illegal parameter set for the reference");
        return -1;
    }
    if (elf != NULL && elf[0] != '\0') {
        core_config_t cfg;
        memset(&cfg, 0, sizeof cfg);
        cfg.xlen = xlen;
        cfg.stages = stages;
        cfg.bypass = bypass;
        cfg.redirect_lat = redirect_lat;
        cfg.sb_size = sb_size;
        cfg.sb_spare = sb_spare;
        cfg.epoch_w = epoch_w;
        cfg.mem_lat_max = mem_lat;
        cfg.seed = (uint32_t)seed;
        if (core_init(&cfg, elf) != 0) {
            const char *why = core_error();
            snprintf(g.error, sizeof g.error, "core model: %s", why ? why : "init failed");
            return -1;
        }
        g.have_core = 1;
    }
    if (script != NULL && script[0] != '\0') {
        script_config_t sc;
        sc.fifo_depth = fifo_depth;
        sc.sb_size = sb_size;
        sc.sb_spare = sb_spare;
        sc.redirect_lat = redirect_lat;
        sc.epoch_w = epoch_w;
        sc.xlen = xlen;
        sc.nregs = nregs;
        sc.seed = (uint32_t)seed;
        sc.length = script_length_request;
        if (script_build(script, &sc) != 0) {
            snprintf(g.error, sizeof g.error, "script '%s' unknown or not for this parameter set", script);
            return -1;
        }
    }
    inject_setup(&g.params, stages, mem_lat, seed);
    return 0;
}

const char *tb_setup_error(void) { return g.error; }

/* ---- pins ------------------------------------------------------------------------------- */

void tb_next_pins(int source)
{
    memset(&g.cur, 0, sizeof g.cur);
    if (source == SOURCE_CORE && g.have_core) {
        core_step(&g.cur);
    } else if (source == SOURCE_SCRIPT) {
        script_pins(g.script_index, &g.cur);
        g.script_index++;
    } else {
        g.cur.pipe_empty = 1;
    }
}

/* The testbench's own bad input on pipe_empty, seen by the reference as by the DUT. */
void tb_override_pipe_empty(int value) { g.cur.pipe_empty = (uint8_t)(value != 0); }

/* The monitor's inputs beside the tap, driven by the testbench in the current cycle and
   registered in the same capture stage as the tap pins. A script's trig_in is ORed in. */
void tb_set_ts_value(long long value) { g.cur.ts_value = (uint64_t)value; }
void tb_set_trig_in(int value) { g.cur.trig_in = (uint8_t)(g.cur.trig_in || value != 0); }

long long tb_pin(int index)
{
    const tap_pins_t *p = &g.cur;
    switch (index) {
    case 0:  return p->fetch_valid;
    case 1:  return (long long)p->fetch_pc;
    case 2:  return p->fetch_epoch;
    case 3:  return p->decode_fire;
    case 4:  return (long long)p->decode_pc;
    case 5:  return p->decode_instr;
    case 6:  return p->decode_epoch;
    case 7:  return p->exec_fire;
    case 8:  return p->exec_kill;
    case 9:  return p->exec_redirect;
    case 10: return (long long)p->exec_target;
    case 11: return p->wb_en;
    case 12: return p->wb_rd;
    case 13: return (long long)p->wb_data;
    case 14: return p->dmem_valid;
    case 15: return p->dmem_write;
    case 16: return p->pipe_empty;
    case 17: return p->trig_in;
    case 18: return (long long)p->ts_value;
    default: return 0;
    }
}

int tb_script_index(void) { return g.script_index; }
int tb_script_len(void)   { return script_length(); }
int tb_script_tready(int index) { return script_tready(index); }
int tb_script_expect_count(void) { return script_expect_count(); }

int tb_script_expect(int i, int *pin_index)
{
    int classes = 0;
    script_expect(i, pin_index, &classes);
    return classes;
}

int tb_script_checkpoint_count(void) { return script_checkpoint_count(); }

int tb_script_checkpoint(int i, int *mask, int *value)
{
    uint32_t m = 0, v = 0;
    int pin = script_checkpoint(i, &m, &v);
    *mask = (int)m;
    *value = (int)v;
    return pin;
}

int tb_script_checkpoint_reg(int i, int *addr, int *mask, int *value)
{
    uint32_t a = 0, m = 0, v = 0;
    int pin = script_checkpoint_reg(i, &a, &m, &v);
    *addr = (int)a;
    *mask = (int)m;
    *value = (int)v;
    return pin;
}

int tb_script_checkpoint_kind(int i) { return script_checkpoint_kind(i); }

long long tb_script_figure(const char *name) { return script_figure(name); }

/* ---- reference ---------------------------------------------------------------------------- */

void tb_ref_reset_cycle(void)
{
    monref_reset();
    g.prev = g.cur;
    monref_capture(&g.prev);
}

void tb_ref_step(int tready, int first_after_reset)
{
    tap_pins_t cap = g.prev;
    if (first_after_reset) {
        /* the capture stage resets its valid, fire, enable and pipe_empty bits only */
        cap.fetch_valid = 0;
        cap.decode_fire = 0;
        cap.exec_fire = 0;
        cap.exec_kill = 0;
        cap.exec_redirect = 0;
        cap.wb_en = 0;
        cap.dmem_valid = 0;
        cap.dmem_write = 0;
        cap.pipe_empty = 0;
        cap.trig_in = 0;
    }
    monref_step(&cap, tready);
    monref_info(&g.info);
    inject_observe(&g.info, tready);
    g.prev = g.cur;
    monref_capture(&g.prev);
}

long long tb_ref_out(int index)
{
    monref_outputs(&g.out);
    switch (index) {
    case 0:  return g.out.violation_pulse;
    case 1:  return g.out.trigger;
    case 2:  return g.out.irq;
    case 3:  return g.out.tvalid;
    case 4:  return g.out.tlast;
    default: return 0;
    }
}

int tb_ref_tdata(int word)
{
    monref_outputs(&g.out);
    return (word >= 0 && word < 8) ? (int)g.out.tdata[word] : 0;
}

int tb_ref_read(int addr, int *data)
{
    uint32_t d = 0;
    int resp = monref_read((uint32_t)addr, &d);
    *data = (int)d;
    return resp;
}

int tb_ref_write(int addr, int data, int strb)
{
    return monref_write((uint32_t)addr, (uint32_t)data, (uint32_t)strb);
}

long long tb_ref_info(int index)
{
    const monref_info_t *i = &g.info;
    switch (index) {
    case 0:  return i->active;
    case 1:  return i->arming;
    case 2:  return i->raw_classes;
    case 3:  return i->classes;
    case 4:  return i->wrote;
    case 5:  return i->wrote_type;
    case 6:  return i->dropped;
    case 7:  return i->state;
    case 8:  return i->fifo_level;
    case 9:  return i->out_valid;
    case 10: return i->untracked;
    case 11: return i->inflight;
    case 12: return i->drops_waiting;
    case 13: return (long long)i->records;
    case 14: return (long long)i->dropped_total;
    case 15: return (long long)i->retired;
    case 16: return i->underrun;
    case 17: return i->epoch_valid;
    case 18: return i->window_open;
    case 19: return i->expected_pc_valid;
    case 20: return i->end_waiting;
    case 21: return i->dropped_type;
    case 22: return i->cross_trigger;
    case 23: return i->ts_step_err;
    case 24: return (long long)i->cycle_count;
    case 25: return i->ts_clear_kept;
    case 26: return i->tracing;
    case 27: return i->raw_paused;
    default: return 0;
    }
}

/* ---- core model and faults ---------------------------------------------------------------- */

int       tb_core_done(void)    { return g.have_core ? core_done() : 1; }
long long tb_core_retired(void) { return g.have_core ? (long long)core_retired() : 0; }
long long tb_core_cycle(void)   { return g.have_core ? (long long)core_cycle() : 0; }

const char *tb_core_error(void)
{
    const char *e = g.have_core ? core_error() : NULL;
    return e ? e : "";
}

int tb_fault_kind(const char *name)
{
    for (int k = 1; k < FAULT_KIND_COUNT; k++)
        if (strcmp(name, fault_names[k]) == 0)
            return k;
    return -1;
}

const char *tb_fault_name(int kind)
{
    return (kind >= 0 && kind < FAULT_KIND_COUNT) ? fault_names[kind] : "?";
}

/* "kind@cycle+kind@cycle" (or with commas): a schedule of fixed faults, each to fire at the first
   chance at or after its cycle. */
int tb_arm_faults(const char *spec)
{
    char token[64];
    int armed = 0;
    const char *p = spec;
    if (spec == NULL || spec[0] == '\0' || !g.have_core)
        return 0;
    while (*p != '\0') {
        size_t len = strcspn(p, ",+");
        char *at;
        unsigned long long cycle = 0;
        int kind;
        if (len == 0 || len >= sizeof token)
            return -1;
        memcpy(token, p, len);
        token[len] = '\0';
        p += len;
        if (*p == ',' || *p == '+')
            p++;
        at = strchr(token, '@');
        if (at != NULL) {
            *at = '\0';
            cycle = strtoull(at + 1, NULL, 0);
        }
        kind = tb_fault_kind(token);
        if (kind < 0 || inject_fixed(kind, cycle) != 0)
            return -1;
        armed++;
    }
    return armed;
}

/* Random injection: a random part of the schedule, one fault at a time from first_cycle on. */
void tb_random_faults(int count, long long first_cycle)
{
    if (g.have_core)
        inject_random(count, (uint64_t)(first_cycle < 0 ? 0 : first_cycle));
}

/* Before each core step: the scheduler arms what is due. */
void tb_random_tick(void)
{
    if (g.have_core)
        inject_tick();
}

int tb_fault_count(void) { return g.have_core ? core_fault_count() : 0; }

long long tb_fault_field(int index, int field)
{
    const fault_record_t *f = g.have_core ? core_fault(index) : NULL;
    if (f == NULL)
        return -1;
    switch (field) {
    case 0:  return f->kind;
    case 1:  return f->class_bit;
    case 3:  return (long long)f->pc;
    case 4:  return f->situation;
    default: return (long long)f->pin_cycle;
    }
}
