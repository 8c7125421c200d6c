// =============================================================================
// hmk_subswitch_bind.sv
// Binds the subswitch checker
// =============================================================================

bind hmk_subswitch hmk_subswitch_chk #(
    .DEPTH(DEPTH),
    .HOLD (HOLD)
) u_subswitch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .write        (write),
    .buffer_count (buffer_count),
    .pop          (pop),
    .front_valid  (front_valid),
    .front_error  (front_error),
    .front_last   (front_last),
    .hold         (hold_q),
    .assign_credit(assign_credit),
    .assign_tag   (assign_tag),
    .tag          (tag_q),
    .recall       (recall),
    .spent        (spent_d),
    .out_count    (out_count),
    .take         (take),
    .out_push     (out_push),
    .grant        (grant)
);
