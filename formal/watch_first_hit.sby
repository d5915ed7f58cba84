# Unbounded proofs of the first-hit capture of apron_watch_regs: the first hit while
# CAP_INFO.VALID is 0 is taken with its time, mask, lowest slot and event pc, held until
# CTRL.CLEAR_CAPTURE zeroes it, not taken in the cycle of the clear; CAP_INFO, CAP_PC and
# CAP_CYCLE with their snapshot halves read it. Tasks: the own cycle counter and the shared
# time at XLEN 32, and XLEN 64 for the pc's high half. NUM_CMP 2: the capture takes the
# candidate whole, so two slots show mask bits and slot numbers apart from zero; the candidates
# come from apron_watch_slots, whose proof covers their choice. abc pdr needs 85 s on the own
# counter's 64-bit time through the ports, so the tasks are k-induction (smtbmc yices,
# induction length 2) with lemmas tying the capture, snapshot and time registers to the model;
# base case and induction step both pass, so the proofs are unbounded.
# Paths are relative to formal/, where formal.mk runs sby.
[tasks]
own prove
ext prove
xlen64 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
timeout 300

[engines]
smtbmc yices

[script]
own: read_slang -D FV_LEMMAS -G EXT_TIMEBASE=0 -I rtl apron_watch_regs.v apron_watch_first_hit_fv.sv --top apron_watch_first_hit_fv
ext: read_slang -D FV_LEMMAS -G EXT_TIMEBASE=1 -I rtl apron_watch_regs.v apron_watch_first_hit_fv.sv --top apron_watch_first_hit_fv
xlen64: read_slang -D FV_LEMMAS -G XLEN=64 -G EXT_TIMEBASE=1 -I rtl apron_watch_regs.v apron_watch_first_hit_fv.sv --top apron_watch_first_hit_fv
cover: read_slang -G EXT_TIMEBASE=0 -I rtl apron_watch_regs.v apron_watch_first_hit_fv.sv --top apron_watch_first_hit_fv
prep -top apron_watch_first_hit_fv

[files]
../rtl/apron_watch_regs.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
rtl/apron_watch_defs.vh ../rtl/apron_watch_defs.vh
apron_watch_first_hit_fv.sv
