// =============================================================================
// hmk_switch_bind.sv
// Binds the switch core checker
// =============================================================================

bind hmk_switch hmk_switch_chk u_switch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop           (pop),
    .front_valid   (front_valid),
    .pop_vc        (pop_vc),
    .spend         (spend),
    .available     (available),
    .grant_vc      (grant_vc),
    .select        (select),
    .release_valid (release_valid),
    .front_word    (front_word),
    .allocated     (allocated),
    .allocated_port(allocated_port),
    .allocated_vc  (allocated_vc),
    .va_busy       (va_busy),
    .va_owner      (va_owner),
    .va_next_valid (va_next_valid),
    .va_next_owner (va_next_owner)
);
