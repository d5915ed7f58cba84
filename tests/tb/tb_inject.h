/* The fault scheduler of the top-level testbench: one schedule per run, of fixed faults (a
   directed test) and a random part, the monitor reference's situation per cycle, and the
   detection file. */
#ifndef APRON_TB_INJECT_H
#define APRON_TB_INJECT_H
#include "monitor_ref.h"
#include <stdint.h>

void inject_setup(const monref_params_t *params, int stages, int mem_lat, int seed);
int  inject_fixed(int kind, uint64_t not_before);            /* a fixed fault of the schedule; 0 on success */
void inject_random(int count, uint64_t first_cycle);         /* random part: count faults, one at a time */
void inject_tick(void);                                      /* before each core step: arms what is due */
void inject_observe(const monref_info_t *info, int tready);  /* after each reference step */

/* DPI: the random part over the whole run ("passes=N,gap=LO:HI,hard=PERCENT"; 0 on success;
   it removes an old detection file at detect_path), each fault's detection
   (monitor cycle of its pins, cycle of the pulse or -1), and the file (0 on success). */
int  tb_inject_plan(const char *plan, int mode, const char *detect_path);
void tb_detect_note(int index, long long at, long long seen);
int  tb_detect_write(const char *path);

#endif
