# Unbounded proofs of apron_funnel_input over apron_ram_1r1w: tready low in reset and from the
# level alone, the level is writes minus reads, no overflow or underflow, order and data kept
# (tagged record), the record-sequence check. Ports only, with abc pdr, at IN_DEPTH 2, 3 and 4
# (the smallest, odd, a power of two). At IN_DEPTH 32 (the largest) abc pdr does not finish in
# 150 s, so it is k-induction (smtbmc yices, induction length 3) with lemmas on the level, the
# pointers and the followed record's slot. Task counts: PASSED, DISCARDED, STALLED and MALFORMED by the
# specification's events (MALFORMED by its check table), one counter step each, k-induction of
# length 2. For every k-induction task base case and induction step both pass, so it is
# unbounded. TDATA_WIDTH 4: the type field, bits 3:0, is all the unit reads of a record, and
# every bit, tlast too, takes the same path through the storage; w128 repeats IN_DEPTH 2 at the
# record width. Plus a cover task. Paths are relative to formal/, where formal.mk runs sby.
[tasks]
depth2 prove pdr
depth3 prove pdr
depth4 prove pdr
depth32 prove kind
w128 prove pdr
counts prove counts
cover

[options]
prove: mode prove
kind: depth 3
counts: depth 2
cover: mode cover
cover: depth 10
timeout 300

[engines]
pdr: abc pdr
kind: smtbmc yices
counts: smtbmc yices
cover: smtbmc yices

[script]
pdr: read_verilog -formal -Irtl apron_ram_1r1w.v apron_funnel_input.v
pdr: read_verilog -formal -sv -Irtl apron_funnel_input_fv.sv
cover: read_verilog -formal -Irtl apron_ram_1r1w.v apron_funnel_input.v
cover: read_verilog -formal -sv -Irtl apron_funnel_input_fv.sv
depth2: chparam -set IN_DEPTH 2 apron_funnel_input_fv
depth3: chparam -set IN_DEPTH 3 apron_funnel_input_fv
depth4: chparam -set IN_DEPTH 4 apron_funnel_input_fv
depth32: read_slang -D FV_LEMMAS -G IN_DEPTH=32 -I rtl apron_ram_1r1w.v apron_funnel_input.v apron_funnel_input_fv.sv --top apron_funnel_input_fv
counts: read_verilog -formal -Irtl apron_ram_1r1w.v apron_funnel_input.v
counts: read_verilog -formal -sv -DFV_COUNTS -Irtl apron_funnel_input_fv.sv
counts: chparam -set IN_DEPTH 2 apron_funnel_input_fv
w128: chparam -set IN_DEPTH 2 -set TDATA_WIDTH 128 apron_funnel_input_fv
cover: chparam -set IN_DEPTH 3 apron_funnel_input_fv
prep -top apron_funnel_input_fv

[files]
../rtl/apron_ram_1r1w.v
../rtl/apron_funnel_input.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
rtl/apron_funnel_defs.vh ../rtl/apron_funnel_defs.vh
apron_funnel_input_fv.sv
