rtl/apron_retire.v
tests/unit/retire/tb_retire.sv
--top-module tb_retire
-GXLEN=32
