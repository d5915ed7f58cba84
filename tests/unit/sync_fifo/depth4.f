rtl/apron_ram_1r1w.v
rtl/apron_sync_fifo.v
sva/apron_sync_fifo_sva.sv
sva/apron_sync_fifo_props_sva.sv
tests/unit/sync_fifo/tb_sync_fifo.sv
--top-module tb_sync_fifo
-GWIDTH=129
-GDEPTH=4
