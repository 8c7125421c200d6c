// =============================================================================
// hmk_mgmt_bind.sv
// Binds the hmk_mgmt checker
// =============================================================================

bind hmk_mgmt hmk_mgmt_chk u_mgmt_chk (
    .clk           (clk),
    .rst_n         (&rst_n),
    .apb_rst_n     (apb_rst_n),
    .psel          (psel),
    .penable       (penable),
    .pready        (pready),
    .grant_apb     (u_engine.grant_apb),
    .grant_inband  (u_engine.grant_inband),
    .accept_valid  (u_engine.accept_valid_q),
    .decode_valid  (u_engine.decode_valid_q),
    .read_valid    (u_engine.read_valid_q),
    .irq           (irq),
    .irq_pending   (|(u_regs.irq_status_q & u_regs.irq_enable_q)),
    .response_valid(response.valid),
    .response_kind (response.flit.kind),
    .response_sent (u_inband.sent_q),
    .request_valid (request.valid),
    .request_ready (request.ready),
    .request_credit(request_credit.valid),
    .table_req     (u_table.req_q),
    .table_busy    (u_table.copy_busy)
);
