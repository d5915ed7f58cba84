rtl/apron_lockstep_cmp.v
tests/unit/lockstep_cmp/tb_lockstep_cmp.sv
--top-module tb_lockstep_cmp
-Irtl
-Itests/unit/lockstep_cmp
