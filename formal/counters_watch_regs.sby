# Unbounded proof of apron_watch_regs's 32-bit HIT_COUNT counters at saturation, started in any
# state (no reset at the start, so a counter starts anywhere, all ones included): one count per
# qualified hit, all ones held, never a wrap, CTRL.CLEAR_COUNTERS, and the HIT_COUNT read.
# One-cycle steps: k-induction (smtbmc yices, length 2), base case and induction step both pass.
# Each slot's counter is the same generate block: NUM_CMP 2 (two slots, one clear) and 8 (every
# slot address); XLEN reaches only the comparators and the capture. The 16-bit hit count since
# enable lives in apron_watch_slots and is not proved here. Plus a cover task. Paths relative
# to formal/.
[tasks]
n2 prove
n8 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
n2: read_slang -I rtl -G NUM_CMP=2 apron_watch_regs.v apron_watch_regs_sat_fv.sv --top apron_watch_regs_sat_fv
n8: read_slang -I rtl -G NUM_CMP=8 apron_watch_regs.v apron_watch_regs_sat_fv.sv --top apron_watch_regs_sat_fv
cover: read_slang -I rtl -G NUM_CMP=2 apron_watch_regs.v apron_watch_regs_sat_fv.sv --top apron_watch_regs_sat_fv
prep -top apron_watch_regs_sat_fv

[files]
../rtl/apron_watch_regs.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
rtl/apron_watch_defs.vh ../rtl/apron_watch_defs.vh
apron_watch_regs_sat_fv.sv
