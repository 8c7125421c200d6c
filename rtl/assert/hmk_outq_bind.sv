// =============================================================================
// hmk_outq_bind.sv
// Binds the output queue checker
// =============================================================================

bind hmk_outq hmk_outq_chk #(
    .RESERVED    (RESERVED),
    .SHARED      (SHARED),
    .FIFO_DEPTH  (FIFO_DEPTH),
    .LANE_DEPTH  (LANE_DEPTH),
    .TOTAL_W     (TOTAL_W)
) u_outq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dead        (dead),
    .tx_valid    (tx.valid),
    .spend       (credit.spend),
    .spend_vc    (credit.spend_vc),
    .available   (credit.available),
    .queue_push  (queue_push),
    .queue_pop   (queue_pop),
    .lane_count  (lane_count),
    .fifo_count  (fifo_count),
    .count       (mirror_q.count),
    .over        (over_q),
    .shared      (shared_sum),
    .pending_wrap(pending_wrap)
);
