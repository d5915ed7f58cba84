// apron-trace RTL file list (paths relative to the repository root)
+incdir+rtl
rtl/apron_tap_capture.v
rtl/apron_arm_ctrl.v
rtl/apron_rv_decode.v
rtl/apron_scoreboard.v
rtl/apron_epoch_check.v
rtl/apron_redirect_check.v
rtl/apron_retire.v
rtl/apron_viol_capture.v
rtl/apron_timebase.v
rtl/apron_packer.v
rtl/apron_ram_1r1w.v
rtl/apron_sync_fifo.v
rtl/apron_axis_master.v
rtl/apron_axil_slave.v
rtl/apron_csr_regs.v
rtl/apron_trace.v
