/* Tap pin values for one core cycle, shared by the core model, the monitor reference and the
   testbench, with the monitor's two other capture-stage inputs (the testbench drives those). */
#ifndef APRON_TAP_H
#define APRON_TAP_H
#include <stdint.h>

typedef struct {
    uint8_t  fetch_valid;
    uint64_t fetch_pc;
    uint8_t  fetch_epoch;
    uint8_t  decode_fire;
    uint64_t decode_pc;
    uint32_t decode_instr;
    uint8_t  decode_epoch;
    uint8_t  exec_fire;
    uint8_t  exec_kill;
    uint8_t  exec_redirect;
    uint64_t exec_target;
    uint8_t  wb_en;
    uint8_t  wb_rd;
    uint64_t wb_data;
    uint8_t  dmem_valid;
    uint8_t  dmem_write;
    uint8_t  pipe_empty;
    /* not core pins: the shared timebase and the cross-trigger input, registered in the same
       capture stage (the core model leaves them zero) */
    uint64_t ts_value;
    uint8_t  trig_in;
} tap_pins_t;

/* Violation class bit positions (the specification's class vector). */
enum {
    CLASS_RAW       = 0,
    CLASS_STALE_REG = 1,
    CLASS_STALE_MEM = 2,
    CLASS_REDIRECT  = 3,
    CLASS_PCSEQ     = 4,
    CLASS_ORPHAN    = 5,
    CLASS_OVERRUN   = 6,
    CLASS_LOST_WB   = 7
};

#endif
