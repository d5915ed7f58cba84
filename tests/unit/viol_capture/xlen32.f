rtl/apron_viol_capture.v
sva/apron_viol_capture_sva.sv
sva/apron_viol_capture_sat_props_sva.sv
tests/unit/viol_capture/tb_viol_capture.sv
--top-module tb_viol_capture
-GXLEN=32
