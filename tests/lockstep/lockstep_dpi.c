/* DPI glue of the lockstep testbench: the core model (tests/model/core_model.c, used as a
   library) runs the program once at setup and its tap pins are kept per core cycle, so that the
   primary and the shadow, two identical cores on the same program, replay the same trace. */
#include "core_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LDPI_CYCLES_MAX 400000

static tap_pins_t *trace;
static long        trace_length;
static char        error_text[300];

const char *ldpi_error(void) { return error_text; }

/* Loads and runs the program; returns the trace length or -1 (ldpi_error says why). */
int ldpi_setup(const char *elf, int xlen, int stages, int epoch_w, int mem_lat, int seed, int passes)
{
    core_config_t cfg;
    free(trace);
    trace = NULL;
    trace_length = 0;
    memset(&cfg, 0, sizeof cfg);
    cfg.xlen = xlen;
    cfg.stages = stages;
    cfg.bypass = 0;
    cfg.redirect_lat = 1;
    cfg.sb_size = 2;
    cfg.epoch_w = epoch_w;
    cfg.mem_lat_max = mem_lat;
    cfg.seed = (uint32_t)seed;
    if (elf == NULL || elf[0] == '\0') {
        snprintf(error_text, sizeof error_text, "no program (+elf=)");
        return -1;
    }
    if (core_init(&cfg, elf) != 0) {
        const char *why = core_error();
        snprintf(error_text, sizeof error_text, "%s: %s", elf, why ? why : "init failed");
        return -1;
    }
    core_set_passes(passes);
    trace = calloc(LDPI_CYCLES_MAX, sizeof *trace);
    if (trace == NULL) {
        snprintf(error_text, sizeof error_text, "out of memory");
        return -1;
    }
    while (!core_done() && trace_length < LDPI_CYCLES_MAX) {
        core_step(&trace[trace_length++]);
        if (core_error() != NULL) {
            snprintf(error_text, sizeof error_text, "%s: %s", elf, core_error());
            return -1;
        }
    }
    if (!core_done()) {
        snprintf(error_text, sizeof error_text, "%s: not done after %d cycles", elf, LDPI_CYCLES_MAX);
        return -1;
    }
    return (int)trace_length;
}

/* Pin 'pin' of program point 'point' (the monitor testbenches' numbering, 0 fetch_valid to 16
   pipe_empty); outside the trace the core is idle: valids 0, pipe_empty 1. */
long long ldpi_pin(int point, int pin)
{
    tap_pins_t idle;
    const tap_pins_t *p;
    if (trace != NULL && point >= 0 && point < trace_length) {
        p = &trace[point];
    } else {
        memset(&idle, 0, sizeof idle);
        idle.pipe_empty = 1;
        p = &idle;
    }
    switch (pin) {
    case 0: return p->fetch_valid;
    case 1: return (long long)p->fetch_pc;
    case 2: return p->fetch_epoch;
    case 3: return p->decode_fire;
    case 4: return (long long)p->decode_pc;
    case 5: return p->decode_instr;
    case 6: return p->decode_epoch;
    case 7: return p->exec_fire;
    case 8: return p->exec_kill;
    case 9: return p->exec_redirect;
    case 10: return (long long)p->exec_target;
    case 11: return p->wb_en;
    case 12: return p->wb_rd;
    case 13: return (long long)p->wb_data;
    case 14: return p->dmem_valid;
    case 15: return p->dmem_write;
    case 16: return p->pipe_empty;
    default: return 0;
    }
}
