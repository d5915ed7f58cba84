# Equivalence of mutant m04 (redirect target register zeroed vs loaded while inactive) with
# the RTL, at the unit. `make mutants` runs it where gold/ is the tree and gate/ the mutant's
# copy (mutants/mutants.mk).
[gold]
read_verilog -Igold/rtl gold/rtl/apron_redirect_check.v
prep -top apron_redirect_check

[gate]
read_verilog -Igate/rtl gate/rtl/apron_redirect_check.v
prep -top apron_redirect_check

[match *]
gold-nomatch win_*
gate-nomatch win_*
gold-nomatch open_*
gate-nomatch open_*
gold-nomatch new_*
gate-nomatch new_*

[strategy sby]
use sby
depth 10
engine smtbmc yices
