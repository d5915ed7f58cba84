-Irtl
tests/jtag/jtag_tb_pkg.sv
tests/jtag/jtag_ref_pkg.sv
rtl/apron_jtag_runctl.v
sva/apron_jtag_runctl_sva.sv
tests/unit/jtag_runctl/tb_jtag_runctl.sv
--top-module tb_jtag_runctl
-GNUM_TRIG=8
