# Unbounded proof of apron_funnel_input's four 32-bit counters (PASSED, DISCARDED, STALLED,
# MALFORMED) at saturation, started in any state (no reset at the start, so a counter starts
# anywhere, all ones included): one count per event, all ones held, never a wrap, the clear.
# One-cycle steps: k-induction (smtbmc yices, length 2), base case and induction step both pass.
# IN_DEPTH reaches only the FIFO and tready, TDATA_WIDTH only the payload above the type field,
# so IN_DEPTH 2 at 128 bits stands for all. Every input of the funnel has its own instance and
# apron_funnel_regs only reads the counters out. Plus a cover task. Paths relative to formal/.
[tasks]
prove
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
read_slang -I rtl apron_ram_1r1w.v apron_funnel_input.v apron_funnel_input_sat_fv.sv --top apron_funnel_input_sat_fv
prep -top apron_funnel_input_sat_fv

[files]
../rtl/apron_ram_1r1w.v
../rtl/apron_funnel_input.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
rtl/apron_funnel_defs.vh ../rtl/apron_funnel_defs.vh
apron_funnel_input_sat_fv.sv
