/* System test glue: each core model runs its program once at setup and its tap pins are kept
   per core cycle, so that several cores share one simulation although the core model holds a
   single instance; the testbench replays them, each from its own start cycle. */
#include "core_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SYS_CORES_MAX  8
#define SYS_CYCLES_MAX 400000

static struct {
    tap_pins_t *pins;
    long        length;
    uint64_t    retired;
    int         xlen;
} cores[SYS_CORES_MAX];

static char sys_error_text[300];

const char *sys_error(void) { return sys_error_text; }

/* Runs the program to its end (ecall, pipe drained); returns the number of cycles or -1. */
int sys_load_core(int index, const char *elf, int xlen, int stages, int sb_size, int mem_lat, int seed)
{
    core_config_t cfg;
    tap_pins_t   *trace;
    long          length = 0;
    if (index < 0 || index >= SYS_CORES_MAX) {
        snprintf(sys_error_text, sizeof sys_error_text, "core index %d out of range", index);
        return -1;
    }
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
        snprintf(sys_error_text, sizeof sys_error_text, "core %d (%s): %s", index, elf, why ? why : "init failed");
        return -1;
    }
    trace = calloc(SYS_CYCLES_MAX, sizeof *trace);
    if (trace == NULL) {
        snprintf(sys_error_text, sizeof sys_error_text, "out of memory");
        return -1;
    }
    while (!core_done() && length < SYS_CYCLES_MAX) {
        core_step(&trace[length]);
        length++;
        if (core_error() != NULL) {
            snprintf(sys_error_text, sizeof sys_error_text, "core %d (%s): %s", index, elf, core_error());
            free(trace);
            return -1;
        }
    }
    if (!core_done()) {
        snprintf(sys_error_text, sizeof sys_error_text, "core %d (%s): not done after %d cycles",
                 index, elf, SYS_CYCLES_MAX);
        free(trace);
        return -1;
    }
    free(cores[index].pins);
    cores[index].pins = trace;
    cores[index].length = length;
    cores[index].retired = core_retired();
    cores[index].xlen = xlen;
    return (int)length;
}

long long sys_core_retired(int index)
{
    return (index >= 0 && index < SYS_CORES_MAX) ? (long long)cores[index].retired : 0;
}

/* Pin 'pin' (numbered as in the top-level testbench) of core 'index' in its own cycle 'cycle';
   outside its program the core is idle with pipe_empty high. */
long long sys_pin(int index, int cycle, int pin)
{
    const tap_pins_t *p;
    if (index < 0 || index >= SYS_CORES_MAX || cycle < 0 || cycle >= cores[index].length)
        return pin == 16 ? 1 : 0;
    p = &cores[index].pins[cycle];
    switch (pin) {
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
    default: return 0;
    }
}
