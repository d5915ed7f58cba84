// apron_axi_check RTL file list (paths relative to the repository root)
+incdir+rtl
rtl/apron_axil_slave.v
rtl/apron_axi_check_capture.v
rtl/apron_axi_check_hs.v
rtl/apron_axi_check_addr.v
rtl/apron_axi_check_lanes.v
rtl/apron_axi_check_quiet.v
rtl/apron_axi_check_wtrack.v
rtl/apron_axi_check_rtrack.v
rtl/apron_axi_check_stats.v
rtl/apron_axi_check_regs.v
rtl/apron_axi_check.v
