rtl/apron_retire.v
sva/apron_retire_sva.sv
tests/unit/retire/tb_retire.sv
--top-module tb_retire
-GXLEN=32
