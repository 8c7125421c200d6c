// =============================================================================
// hmk_switch_large_bind.sv
// Binds the large-build switch core checker
// =============================================================================

bind hmk_switch_large hmk_switch_large_chk u_switch_large_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop           (pop),
    .front_valid   (front_valid),
    .pop_vc        (pop_vc),
    .is_end        (is_end),
    .release_valid (release_valid),
    .release_vc    (release_vc),
    .target_slots  (target_slots),
    .slots         (slots_q),
    .allocated     (allocated),
    .allocated_port(allocated_port),
    .allocated_vc  (allocated_vc),
    .va_busy       (va_busy),
    .va_owner      (va_owner),
    .va_next_valid (va_next_valid),
    .va_next       (va_next),
    .dead          (dead),
    .launch_valid  (launch_valid),
    .launch_port   (launch_port),
    .launch_error  (launch_error)
);
