-Irtl
tests/jtag/jtag_tb_pkg.sv
rtl/apron_sync_bit.v
rtl/apron_jtag_link_side.v
rtl/apron_jtag_link.v
sva/apron_jtag_link_side_sva.sv
sva/apron_jtag_link_sva.sv
sva/apron_jtag_link_cover.sv
tests/unit/jtag_link/tb_jtag_link.sv
--top-module tb_jtag_link
-GSEED=17
-GANY_RATIO=0
