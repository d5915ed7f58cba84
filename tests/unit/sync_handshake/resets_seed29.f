-Irtl
tests/jtag/jtag_tb_pkg.sv
rtl/apron_sync_bit.v
rtl/apron_sync_handshake.v
sva/apron_sync_handshake_sva.sv
tests/unit/sync_handshake/tb_sync_handshake_resets.sv
--top-module tb_sync_handshake_resets
-GSEED=29
