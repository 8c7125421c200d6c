// =============================================================================
// hmk_fault_bind.sv
// Binds the hmk_fault checker
// =============================================================================

bind hmk_fault hmk_fault_chk u_fault_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_we         (cfg_we),
    .config_q       (config_q),
    .link_up        (link_up),
    .link_dead      (link_dead),
    .port_restart   (port_restart),
    .port_reenable  (port_reenable),
    .port_masked    (port_masked),
    .port_restarting(port_restarting),
    .live_q         (live_q),
    .vc0_closing    (cfg.vc0_closing),
    .restart        (u_timeout.restart),
    .truncate       (u_timeout.truncate)
);
