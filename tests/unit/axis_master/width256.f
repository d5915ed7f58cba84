rtl/apron_axis_master.v
sva/apron_axis_master_sva.sv
sva/apron_axis_master_props_sva.sv
tests/unit/axis_master/tb_axis_master.sv
--top-module tb_axis_master
-GWIDTH=256
