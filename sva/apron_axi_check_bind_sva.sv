// Binds the apron_axi_check checkers into the design: the top's ports, every channel's
// handshake unit and both trackers' state, with each direction's quiet count from its
// quiet-run unit.
bind apron_axi_check apron_axi_check_sva u_axi_check_sva (.*);

bind apron_axi_check_hs apron_axi_check_hs_sva #(.PAYLOAD_W(PAYLOAD_W)) u_axi_check_hs_sva (.*);

bind apron_axi_check_wtrack apron_axi_check_wtrack_sva #(
    .ADDR_W    (ADDR_W),
    .ID_W      (ID_W),
    .MAX_WRITES(MAX_WRITES)
) u_axi_check_wtrack_sva (
    .*,
    .quiet_reg(u_quiet.quiet_reg)
);

bind apron_axi_check_rtrack apron_axi_check_rtrack_sva #(
    .ADDR_W   (ADDR_W),
    .MAX_READS(MAX_READS)
) u_axi_check_rtrack_sva (
    .*,
    .quiet_reg(u_quiet.quiet_reg)
);
