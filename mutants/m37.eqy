# Equivalence of mutant m37 (the per-input read value defaulting to input 0's PASSED count
# instead of 0 before the input loop) with the RTL, at the unit with default parameters: every
# word address that selects the input block names an input below NUM_SOURCES, and the four
# counter offsets cover every value of the two offset bits, so the default is always replaced.
# Run where gold/ is the tree and gate/ the mutant's copy, as `make mutants` runs a proof.
[gold]
read_verilog -Igold/rtl gold/rtl/apron_funnel_regs.v
prep -top apron_funnel_regs

[gate]
read_verilog -Igate/rtl gate/rtl/apron_funnel_regs.v
prep -top apron_funnel_regs

# The input block's decode is left unmatched, so that the address range check and the index
# it selects are judged together with the read data in one partition rather than cut apart.
[match *]
gold-nomatch rd_in*
gate-nomatch rd_in*

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc yices
