// =============================================================================
// hmk_cover_bind.sv
// Binds the cover points into the units
// =============================================================================

bind hmk_link hmk_link_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);

bind hmk_inbuf hmk_inbuf_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);

bind hmk_route hmk_route_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);

bind hmk_outq hmk_outq_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .events        (events),
    .vote_corrected(vote_corrected)
);

bind hmk_fault hmk_fault_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_masked    (port_masked),
    .port_dead      (port_dead),
    .port_up        (port_up),
    .port_restarting(port_restarting),
    .vote_corrected (vote_corrected)
);
