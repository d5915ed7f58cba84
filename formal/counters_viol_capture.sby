# Unbounded proof of apron_viol_capture's eight 32-bit per-class counters at saturation, started
# in any state (no reset at the start, so a counter starts anywhere, all ones included): one
# count per enabled violation, all ones held, never a wrap, the clear. Each property is a
# one-cycle step, so k-induction (smtbmc yices, length 2) closes it; base case and induction step
# both pass. The counters are 32 bits at every XLEN, which reaches only the offender fields, so
# XLEN 32 stands for both. Plus a cover task. Paths are relative to formal/, where formal.mk runs.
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
read_slang -I rtl apron_viol_capture.v apron_viol_capture_sat_fv.sv --top apron_viol_capture_sat_fv
prep -top apron_viol_capture_sat_fv

[files]
../rtl/apron_viol_capture.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_viol_capture_sat_fv.sv
