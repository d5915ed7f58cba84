rtl/apron_tap_capture.v
sva/apron_tap_capture_sva.sv
tests/unit/tap_capture/tb_tap_capture.sv
--top-module tb_tap_capture
-GXLEN=32
-GEPOCH_W=1
