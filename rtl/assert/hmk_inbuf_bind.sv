// =============================================================================
// hmk_inbuf_bind.sv
// Checker bind for the input buffer
// =============================================================================

bind hmk_inbuf hmk_inbuf_chk #(
    .SLOTS   (SLOTS),
    .RESERVED(RESERVED),
    .SHARED  (SHARED)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .to_ram      (to_ram),
    .write_slot  (alloc_slot),
    .slot_ready  (slot_ready),
    .free_lost   (alloc_uncorrectable),
    .accept      (accept),
    .release_slot(release_slot),
    .choose      (choose),
    .charge      (charge),
    .charged     (port_q.charged),
    .shared_used (port_q.shared_used),
    .held        (held),
    .restart     (ctrl.restart),
    .restart_next(ctrl.restart_next),
    .flush       (port_q.flush),
    .credit_valid(credit.valid),
    .credit_vc   (credit.vc),
    .pop         (pop),
    .front_valid (front.valid)
);
