# Unbounded proofs of apron_sync_fifo over apron_ram_1r1w: level is writes minus reads, no
# overflow or underflow, room from the level alone, order and data kept (tagged data).
# Ports only, with abc pdr, at DEPTH 2, 4 and 5 entries (the smallest, a power of two, odd).
# At 17 and 33 entries (the default FIFO_DEPTH 16 and the largest, 32, each plus one) abc pdr
# does not converge, so those are k-induction (smtbmc yices, induction length 3) with lemmas on
# the pointers and the followed word's storage slot; base case and induction step both pass,
# so they are unbounded too (depth5_kind checks the lemmas where pdr also proves the unit).
# The depth tasks use WIDTH 2: every data bit takes the same path, and two bits let a wrong
# word differ from the followed one. width129 and width257 repeat 5 and 33 entries at the full
# record widths plus tlast. Paths are relative to formal/, where formal.mk runs sby.
[tasks]
depth2 prove pdr
depth4 prove pdr
depth5 prove pdr
depth5_kind prove kind
depth17 prove kind
depth33 prove kind
width129 prove kind
width257 prove kind
cover

[options]
prove: mode prove
kind: depth 3
cover: mode cover
cover: depth 14
timeout 300

[engines]
pdr: abc pdr
kind: smtbmc yices
cover: smtbmc yices

[script]
pdr: read_verilog -formal -Irtl apron_ram_1r1w.v apron_sync_fifo.v
pdr: read_verilog -formal -sv apron_sync_fifo_fv.sv
cover: read_verilog -formal -Irtl apron_ram_1r1w.v apron_sync_fifo.v
cover: read_verilog -formal -sv apron_sync_fifo_fv.sv
depth2: chparam -set DEPTH 2 apron_sync_fifo_fv
depth4: chparam -set DEPTH 4 apron_sync_fifo_fv
depth5: chparam -set DEPTH 5 apron_sync_fifo_fv
depth5_kind: read_slang -D FV_LEMMAS -G DEPTH=5 -I rtl apron_ram_1r1w.v apron_sync_fifo.v apron_sync_fifo_fv.sv --top apron_sync_fifo_fv
depth17: read_slang -D FV_LEMMAS -G DEPTH=17 -I rtl apron_ram_1r1w.v apron_sync_fifo.v apron_sync_fifo_fv.sv --top apron_sync_fifo_fv
depth33: read_slang -D FV_LEMMAS -G DEPTH=33 -I rtl apron_ram_1r1w.v apron_sync_fifo.v apron_sync_fifo_fv.sv --top apron_sync_fifo_fv
width129: read_slang -D FV_LEMMAS -G DEPTH=5 -G WIDTH=129 -I rtl apron_ram_1r1w.v apron_sync_fifo.v apron_sync_fifo_fv.sv --top apron_sync_fifo_fv
width257: read_slang -D FV_LEMMAS -G DEPTH=33 -G WIDTH=257 -I rtl apron_ram_1r1w.v apron_sync_fifo.v apron_sync_fifo_fv.sv --top apron_sync_fifo_fv
cover: chparam -set DEPTH 5 apron_sync_fifo_fv
prep -top apron_sync_fifo_fv

[files]
../rtl/apron_ram_1r1w.v
../rtl/apron_sync_fifo.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_sync_fifo_fv.sv
