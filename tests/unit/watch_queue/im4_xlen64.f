rtl/apron_watch_queue.v
sva/apron_watch_queue_sva.sv
sva/apron_watch_queue_props_sva.sv
tests/unit/watch_queue/tb_watch_queue.sv
--top-module tb_watch_queue
-Irtl
-GXLEN=64
-GINFLIGHT_MAX=4
