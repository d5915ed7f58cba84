rtl/apron_timebase.v
sva/apron_timebase_sva.sv
tests/unit/timebase/tb_timebase.sv
--top-module tb_timebase
-GEXT_TIMEBASE=1
