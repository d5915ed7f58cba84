/* Monitor reference: an independent cycle-level C model of the apron-trace specification.
   One call of monref_step per clock cycle predicts every pulse, register and stream beat. */
#ifndef APRON_MONITOR_REF_H
#define APRON_MONITOR_REF_H
#include <stdint.h>
#include "tap.h"

typedef struct {
    int xlen;          /* 32 or 64 */
    int nregs;         /* 32 or 16 */
    int sb_size;       /* 1..8 */
    int epoch_w;       /* 1..4 */
    int bypass;        /* 0, 1, 2 */
    int redirect_lat;  /* 1..3 */
    int tdata_width;   /* 128 or 256 */
    int fifo_depth;    /* 4..32 */
    int ext_timebase;  /* 0: own cycle counter; 1: cycle_count follows the capture-stage ts_value */
    int sb_spare;      /* 0..8: spare scoreboard slots beyond SB_SIZE */
} monref_params_t;

/* Registered outputs of the current cycle. tdata is meaningful while tvalid is high. */
typedef struct {
    uint8_t  violation_pulse;
    uint8_t  trigger;
    uint8_t  irq;
    uint8_t  tvalid;
    uint8_t  tlast;
    uint32_t tdata[8];     /* bit 32*i + j of the record is bit j of tdata[i] */
} monref_out_t;

/* What the last monref_step did, and the state it left, for test reports. */
typedef struct {
    uint64_t cycle;            /* cycle number of the step just taken */
    int      active;           /* that capture cycle was checking-active (ARMED, FROZEN, arming) */
    int      tracing;          /* ... and tracing-active (ARMED, arming) */
    int      arming;           /* it was the arming cycle */
    uint8_t  raw_classes;      /* class vector before the mask */
    uint8_t  classes;          /* masked class vector */
    int      underrun;
    int      wrote;            /* a record went into the FIFO */
    int      wrote_type;
    int      dropped;          /* a record was dropped */
    int      dropped_type;     /* the type of that record */
    int      state;            /* STATE after the step */
    int      fifo_level;       /* FIFO level after the step */
    int      out_valid;        /* tvalid after the step */
    int      untracked;        /* the untracked mode after the step */
    int      raw_paused;       /* RAW paused after the step */
    int      inflight;
    int      drops_waiting;
    int      end_waiting;
    int      epoch_valid;
    int      window_open;
    int      expected_pc_valid;
    int      cross_trigger;    /* an accepted cross-trigger in that capture cycle */
    int      ts_step_err;      /* STATUS.TS_STEP after the step */
    int      ts_clear_kept;    /* a step error in the cycle of CLEAR_TS_STEP kept the bit */
    uint64_t cycle_count;      /* the timebase's cycle_count in that cycle (the START's axis) */
    uint64_t records;          /* RECORDS counter */
    uint64_t dropped_total;    /* DROPPED counter */
    uint64_t retired;          /* RETIRED counter */
} monref_info_t;

int  monref_init(const monref_params_t *params);   /* 0 on success, -1 for an illegal set */
void monref_reset(void);                            /* a cycle with rst_n low */
void monref_outputs(monref_out_t *out);

/* The capture-stage pins of the current cycle, given before the bus accesses of the cycle
   (with EXT_TIMEBASE = 1 the CYCLE registers read the capture-stage ts_value); monref_step
   of the cycle takes the same pins. */
void monref_capture(const tap_pins_t *cap);

/* Bus accesses performed in the current cycle, before monref_step of that cycle.
   A read is the AR handshake cycle and returns the data of that cycle; a write is the
   cycle with address and data both held, and takes effect at the end of the cycle.
   Both return the response: 0 OKAY, 2 SLVERR. */
int  monref_read(uint32_t addr, uint32_t *data);
int  monref_write(uint32_t addr, uint32_t data, uint32_t strb);

/* Completes the cycle. cap holds the capture-stage pins (the core's pins of the previous
   cycle; valid, fire, enable, pipe_empty and trig_in bits zero in the first cycle after
   reset; ts_value is the value of the last reset cycle then). */
void monref_step(const tap_pins_t *cap, int tready);

void monref_info(monref_info_t *info);
uint32_t monref_param_word(void);

#endif
