// =============================================================================
// hmk_prim_bind_regs.sv
// Checker binds for the voted and coded registers
// =============================================================================

bind hmk_tmr_reg hmk_prim_chk_tmr #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (we),
    .d       (d),
    .q       (q),
    .mismatch(mismatch),
    .copy_0  (copy_q[0]),
    .copy_1  (copy_q[1]),
    .copy_2  (copy_q[2])
);

bind hmk_ecc_reg hmk_prim_chk_ecc #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE),
    .CHECK_W    (CHECK_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .we           (we),
    .d            (d),
    .q            (q),
    .mismatch     (mismatch),
    .corrected    (corrected),
    .uncorrectable(uncorrectable),
    .stored       (stored_q)
);
