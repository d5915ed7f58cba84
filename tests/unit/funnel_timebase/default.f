rtl/apron_funnel_timebase.v
sva/apron_funnel_timebase_sva.sv
tests/unit/funnel_timebase/tb_funnel_timebase.sv
--top-module tb_funnel_timebase
-Irtl
