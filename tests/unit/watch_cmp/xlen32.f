rtl/apron_watch_cmp.v
tests/unit/watch_cmp/tb_watch_cmp.sv
--top-module tb_watch_cmp
-Irtl
-GXLEN=32
