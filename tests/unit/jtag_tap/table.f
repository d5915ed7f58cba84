-Irtl
tests/jtag/jtag_tb_pkg.sv
tests/jtag/jtag_ref_pkg.sv
rtl/apron_jtag_tap.v
sva/apron_jtag_tap_sva.sv
tests/unit/jtag_tap/tb_jtag_tap.sv
--top-module tb_jtag_tap
