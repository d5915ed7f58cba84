rtl/apron_epoch_check.v
sva/apron_epoch_check_sva.sv
tests/unit/epoch_check/tb_epoch_check.sv
--top-module tb_epoch_check
-GEPOCH_W=3
