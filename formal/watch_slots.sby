# Unbounded proofs of apron_watch_slots: a disabled slot never fires, is not armed and counts
# nothing; a second step fires only after its first step and inside its window; the Kth-hit
# rule with the 16-bit hit count since enable and its saturation at 65535 (no fire after it);
# trig_pulse and trig_out; the capture candidate. NUM_CMP 1 (the slot its own neighbour and
# ARM_SLOT), 2 (each slot the other's) and 3 (a three-step chain, the AND neighbour wrapping).
# XLEN 32: the pcs are only passed through. abc pdr did not finish at NUM_CMP 2 in 300 s, so
# the tasks are k-induction (smtbmc yices, induction length 3) with lemmas tying the unit's
# hit counts, armed bits and windows to the model; base case and induction step both pass, so
# the proofs are unbounded. The cover task reaches a counted fire, an AND pair, a three-step
# chain, a window closing and a re-arm in the own fire's cycle. The per-slot assertions sit in
# a generate loop, so the harness is read by read_slang. Paths are relative to formal/.
[tasks]
n1 prove
n2 prove
n3 prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
n1: read_slang -G NUM_CMP=1 -I rtl apron_watch_slots.v apron_watch_slots_fv.sv --top apron_watch_slots_fv
n2: read_slang -G NUM_CMP=2 -I rtl apron_watch_slots.v apron_watch_slots_fv.sv --top apron_watch_slots_fv
n3: read_slang -G NUM_CMP=3 -I rtl apron_watch_slots.v apron_watch_slots_fv.sv --top apron_watch_slots_fv
cover: read_slang -G NUM_CMP=3 -I rtl apron_watch_slots.v apron_watch_slots_fv.sv --top apron_watch_slots_fv
prep -top apron_watch_slots_fv

[files]
../rtl/apron_watch_slots.v
rtl/apron_watch_defs.vh ../rtl/apron_watch_defs.vh
apron_watch_slots_fv.sv
