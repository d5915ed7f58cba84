/* Reference model of apron_watch written from doc/watch.rst: capture stage, retire-PC queue,
   comparators, trigger slots and sequencer, register map, capture, counters and irq, one call
   per clock cycle. */
#ifndef APRON_WATCH_REF_H
#define APRON_WATCH_REF_H
#include <stdint.h>

#include "tap.h"

typedef struct {
    int xlen;          /* 32 or 64 */
    int num_cmp;       /* 1 .. 8 */
    int inflight_max;  /* 1 .. 8 */
    int ext_timebase;  /* 0 or 1 */
} wref_params_t;

/* Bus activity performed in one cycle (the register bus behind the AXI4-Lite slave). */
typedef struct {
    int      wr_en;
    uint32_t wr_addr;
    uint32_t wr_data;
    uint32_t wr_strb;
    int      rd_en;
    uint32_t rd_addr;
} wref_bus_t;

typedef struct {
    int      wr_err;
    int      rd_err;
    uint32_t rd_data;
    uint32_t rd_care;  /* bits of rd_data the document defines (a captured pc without its
                          valid bit is not defined) */
} wref_bus_result_t;

/* What the capture stage decided in the last stepped cycle (for coverage and diagnostics). */
typedef struct {
    uint32_t cmp_hit;
    uint32_t slot_fire;
    uint32_t slot_hit;
    int      retire_valid;
    int      head_valid;
    int      overflow_event;
    int      underrun_event;
    int      captured;
    int      seq_fires;     /* fires of slots with SEQ_EN */
    int      expiries;      /* windows that ran out */
} wref_events_t;

void     wref_init(const wref_params_t *params);
/* One clock cycle: rst_n, the pins driven in it, the bus activity performed in it. The
   outputs returned by wref_trig_pulse/_out/_irq afterwards are those of the next cycle. */
void     wref_step(int rst_n, const tap_pins_t *pins, const wref_bus_t *bus, wref_bus_result_t *result);
uint32_t wref_trig_pulse(void);
int      wref_trig_out(void);
int      wref_irq(void);
/* A register's value without side effects, for the testbench's own decisions. */
uint32_t wref_peek(uint32_t addr);
const wref_events_t *wref_events(void);
uint64_t wref_cap_cycle(void);
uint32_t wref_cap_info(void);
uint64_t wref_time(void);  /* the time of the current (next stepped) cycle */

#endif
