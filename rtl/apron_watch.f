// apron_watch RTL file list (paths relative to the repository root)
+incdir+rtl
rtl/apron_axil_slave.v
rtl/apron_watch_capture.v
rtl/apron_watch_queue.v
rtl/apron_watch_cmp.v
rtl/apron_watch_slots.v
rtl/apron_watch_regs.v
rtl/apron_watch.v
