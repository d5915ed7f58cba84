rtl/apron_ram_1r1w.v
rtl/apron_funnel_input.v
sva/apron_funnel_input_sva.sv
sva/apron_funnel_input_props_sva.sv
tests/funnel/funnel_ref_pkg.sv
tests/unit/funnel_input/tb_funnel_input.sv
--top-module tb_funnel_input
-Irtl
-GTDATA_WIDTH=128
-GIN_DEPTH=2
