# Unbounded proofs of apron_watch_queue (abc pdr, ports only) at XLEN 32: sync, the in-flight
# count with its saturation at 255, the stored count never over INFLIGHT_MAX, the overflow
# and paused rule, head, retire and underrun exactly as specified, and order by a followed entry.
# INFLIGHT_MAX 1 (the paused mode from the first extra issue), 2 (the smallest queue that
# shifts) and 8 (the largest legal). The pc width takes no decision, so XLEN 32 stands for 64.
# Paths are relative to formal/, where formal.mk runs sby.
[tasks]
im1 prove
im2 prove
im8 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -Irtl apron_watch_queue.v
read_verilog -formal -sv -Irtl apron_watch_queue_fv.sv
im1: chparam -set INFLIGHT_MAX 1 apron_watch_queue_fv
im2: chparam -set INFLIGHT_MAX 2 apron_watch_queue_fv
im8: chparam -set INFLIGHT_MAX 8 apron_watch_queue_fv
cover: chparam -set INFLIGHT_MAX 2 apron_watch_queue_fv
prep -top apron_watch_queue_fv

[files]
../rtl/apron_watch_queue.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
rtl/apron_watch_defs.vh ../rtl/apron_watch_defs.vh
apron_watch_queue_fv.sv
