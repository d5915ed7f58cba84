/* Directed tap scripts for the top-level testbench: hand-written pin sequences for the
   corner cases and stream scenarios, with their hand-derived expectations. */
#ifndef TB_SCRIPTS_H
#define TB_SCRIPTS_H
#include <stdint.h>
#include "tap.h"

typedef struct {
    int fifo_depth;
    int sb_size;
    int sb_spare;
    int redirect_lat;
    int epoch_w;
    int xlen;
    int nregs;
    uint32_t seed;     /* for the fuzz script */
    int length;        /* fuzz cycles; 0 for the default */
} script_config_t;

/* Builds the named script; returns 0, or -1 for an unknown name or a configuration the
   script's hand-derived expectations do not cover. */
int  script_build(const char *name, const script_config_t *cfg);
int  script_length(void);
void script_pins(int index, tap_pins_t *pins);     /* idle pins past the end */
int  script_tready(int index);                     /* 1 past the end */

/* Expected violation pulse of a pin cycle (two cycles later); classes -1 means none given. */
int  script_expect_count(void);
void script_expect(int i, int *pin_index, int *classes);

/* Pin indices at which the testbench reads a register, STATUS unless named (the script
   holds its state there), with the expected value under a mask, or an action (below), in
   pin order. */
int  script_checkpoint_count(void);
int  script_checkpoint(int i, uint32_t *status_mask, uint32_t *status_value);
int  script_checkpoint_reg(int i, uint32_t *addr, uint32_t *mask, uint32_t *value);
/* What the testbench does at a checkpoint: read and compare (the value under the mask), write
   the value to the register (OKAY expected), or hold the monitor's rst_n low for value cycles
   with the bus idle (the pins pause in the reset cycles; those of the cycle before it are
   captured but never checked). */
enum { SCRIPT_CHECK_READ = 0, SCRIPT_CHECK_WRITE = 1, SCRIPT_CHECK_RESET = 2 };
int  script_checkpoint_kind(int i);

/* Hand-derived figures of the stream, and the MODE and IRQ_ENABLE the script runs with
   ("mode", "irq_enable"; "start_waiting" 1: it starts in WAIT_EMPTY rather than armed), by
   name; -1 when the script sets none. */
long long script_figure(const char *name);

#endif
