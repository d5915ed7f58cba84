rtl/apron_watch_slots.v
sva/apron_watch_slots_sva.sv
sva/apron_watch_slots_props_sva.sv
tests/unit/watch_slots/tb_watch_slots.sv
--top-module tb_watch_slots
-Irtl
-GNUM_CMP=1
-GXLEN=32
