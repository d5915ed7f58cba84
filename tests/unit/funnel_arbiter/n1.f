rtl/apron_funnel_arbiter.v
sva/apron_funnel_arbiter_sva.sv
sva/apron_funnel_arbiter_props_sva.sv
tests/funnel/funnel_ref_pkg.sv
tests/unit/funnel_arbiter/tb_funnel_arbiter.sv
--top-module tb_funnel_arbiter
-Irtl
-GNUM_SOURCES=1
-GTDATA_WIDTH=128
