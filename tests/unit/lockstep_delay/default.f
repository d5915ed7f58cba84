rtl/apron_lockstep_delay.v
sva/apron_lockstep_delay_sva.sv
tests/unit/lockstep_delay/tb_lockstep_delay.sv
--top-module tb_lockstep_delay
-Irtl
