rtl/apron_timebase.v
rtl/apron_packer.v
rtl/apron_ram_1r1w.v
rtl/apron_sync_fifo.v
rtl/apron_axis_master.v
sva/apron_timebase_sva.sv
sva/apron_packer_sva.sv
sva/apron_sync_fifo_sva.sv
sva/apron_axis_master_sva.sv
sva/apron_packer_props_sva.sv
sva/apron_packer_sat_props_sva.sv
sva/apron_sync_fifo_props_sva.sv
sva/apron_axis_master_props_sva.sv
tests/unit/trace_path/tb_trace_path.sv
--top-module tb_trace_path
-GXLEN=64
-GTDATA_WIDTH=256
-GFIFO_DEPTH=32
-GEPOCH_W=4
-GEXT_TIMEBASE=1
