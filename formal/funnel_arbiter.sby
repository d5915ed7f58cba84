# Unbounded proofs of apron_funnel_arbiter with its output slice apron_axis_master, each input an
# abstract FIFO of up to 32 records (every legal IN_DEPTH). Tasks n1, n2, n3 (abc pdr): the run
# rule (the beat, tid, tlast and pop of every cycle), every run on m_axis opening with a SOURCE
# record and keeping its tid to tlast, the stream held while tready is low. Tasks order_n1 to
# order_n3: no record lost or duplicated (per-input counts) and order kept (a followed record),
# k-induction (smtbmc yices, induction length 2) with lemmas, each of which holds from one cycle
# to the next; abc pdr took 100 s on them at NUM_SOURCES 1 and did not finish in 300 s at 3.
# Base case and induction step both pass, so these are unbounded too. NUM_SOURCES 1 (one run
# until disable), 2 and 3 (round-robin over a count that is not a power of two); TDATA_WIDTH
# 128, the smallest legal width, as the SOURCE record's fields reach bit 127. The RTL's
# round-robin search indexes q_valid with a computed index: an index out of range reads a free
# value (setundef), a superset of the design's behaviour. Paths are relative to formal/.
[tasks]
n1 prove pdr
n2 prove pdr
n3 prove pdr
order_n1 prove order
order_n2 prove order
order_n3 prove order
cover

[options]
prove: mode prove
order: depth 2
cover: mode cover
cover: depth 10
timeout 300

[engines]
pdr: abc pdr
order: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal -Irtl apron_axis_master.v apron_funnel_arbiter.v
pdr: read_verilog -formal -sv -Irtl apron_funnel_arbiter_fv.sv
cover: read_verilog -formal -sv -Irtl apron_funnel_arbiter_fv.sv
order: read_verilog -formal -sv -DFV_ORDER -Irtl apron_funnel_arbiter_fv.sv
n1: chparam -set NUM_SOURCES 1 apron_funnel_arbiter_fv
n2: chparam -set NUM_SOURCES 2 apron_funnel_arbiter_fv
n3: chparam -set NUM_SOURCES 3 apron_funnel_arbiter_fv
order_n1: chparam -set NUM_SOURCES 1 apron_funnel_arbiter_fv
order_n2: chparam -set NUM_SOURCES 2 apron_funnel_arbiter_fv
order_n3: chparam -set NUM_SOURCES 3 apron_funnel_arbiter_fv
cover: chparam -set NUM_SOURCES 3 apron_funnel_arbiter_fv
prep -top apron_funnel_arbiter_fv
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/apron_axis_master.v
../rtl/apron_funnel_arbiter.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
rtl/apron_funnel_defs.vh ../rtl/apron_funnel_defs.vh
apron_funnel_arbiter_fv.sv
