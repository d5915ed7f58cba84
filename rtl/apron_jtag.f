// apron_jtag RTL file list (paths relative to the repository root)
+incdir+rtl
rtl/apron_sync_bit.v
rtl/apron_sync_handshake.v
rtl/apron_jtag_link_side.v
rtl/apron_jtag_link.v
rtl/apron_jtag_tap.v
rtl/apron_jtag_dr.v
rtl/apron_jtag_axil_master.v
rtl/apron_jtag_runctl.v
rtl/apron_jtag.v
