rtl/apron_rv_decode.v
tests/unit/rv_decode/rv_decode_ref_pkg.sv
tests/unit/rv_decode/tb_rv_decode.sv
--top-module tb_rv_decode
-GXLEN=32
-GNREGS=16
