// apron_funnel RTL file list (paths relative to the repository root)
+incdir+rtl
rtl/apron_ram_1r1w.v
rtl/apron_axis_master.v
rtl/apron_axil_slave.v
rtl/apron_funnel_timebase.v
rtl/apron_funnel_input.v
rtl/apron_funnel_arbiter.v
rtl/apron_funnel_regs.v
rtl/apron_funnel.v
