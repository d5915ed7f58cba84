/* Fault injection at scale for the top-level testbench: random fault sites over the whole run
   with the hard places, the monitor reference's situation per cycle, and the detection file. */
#ifndef APRON_TB_INJECT_H
#define APRON_TB_INJECT_H
#include "monitor_ref.h"

void inject_setup(const monref_params_t *params, int stages, int seed, const int *kinds, int nkinds);
void inject_tick(void);                                      /* before each core step */
void inject_observe(const monref_info_t *info, int tready);  /* after each reference step */

/* DPI: the plan ("passes=N,gap=LO:HI,hard=PERCENT"; 0 on success; it removes an old
   detection file at detect_path), each fault's detection
   (monitor cycle of its pins, cycle of the pulse or -1), and the file (0 on success). */
int  tb_inject_plan(const char *plan, int mode, const char *detect_path);
void tb_detect_note(int index, long long at, long long seen);
int  tb_detect_write(const char *path);

#endif
