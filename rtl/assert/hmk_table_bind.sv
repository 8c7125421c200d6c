// =============================================================================
// hmk_table_bind.sv
// Checker bind for the route table
// =============================================================================

bind hmk_table hmk_table_chk #(
    .GROUP(GROUP),
    .PORTS(hmk_pkg::GROUP_SIZE)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_req    (port_req),
    .port_gnt    (port_gnt),
    .granted_q   (granted_q),
    .rsp_valid   (port_rsp_valid),
    .rsp_cancel  (port_rsp_cancel),
    .bank_grants (2'($countones(bank_gnt))),
    .access_req  (access.req),
    .access_busy (access.busy),
    .access_done (access.done),
    .clone_active(access.clone_active),
    .clone_done  (events.clone_done)
);
