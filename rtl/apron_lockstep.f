// apron_lockstep RTL file list (paths relative to the repository root)
+incdir+rtl
rtl/apron_axil_slave.v
rtl/apron_lockstep_pack.v
rtl/apron_lockstep_delay.v
rtl/apron_lockstep_cmp.v
rtl/apron_lockstep_regs.v
rtl/apron_lockstep.v
