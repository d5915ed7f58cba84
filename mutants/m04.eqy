# Equivalence of mutant m04 (redirect target register zeroed vs loaded while inactive) with
# the RTL: run from the repository root after `make mutants` has made build/mutants/m04/.
[gold]
read_verilog -Irtl rtl/apron_redirect_check.v
prep -top apron_redirect_check

[gate]
read_verilog -Ibuild/mutants/m04/rtl build/mutants/m04/rtl/apron_redirect_check.v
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
