rtl/apron_redirect_check.v
sva/apron_redirect_check_sva.sv
tests/unit/redirect_check/tb_redirect_check.sv
--top-module tb_redirect_check
-GXLEN=32
-GEPOCH_W=2
-GREDIRECT_LAT=2
