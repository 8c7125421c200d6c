// =============================================================================
// hmk_rst_tree.sv
// Registered, voted copies of a synchronized reset
// =============================================================================

module hmk_rst_tree #(
    parameter int unsigned LEAVES = 1
) (
    input  logic              clk,
    input  logic              rst_in_n,
    output logic [LEAVES-1:0] rst_n
);

  // Each leaf drives the reset of one group of units and is a voted register
  // of its own, so that synthesis keeps the leaves apart instead of merging
  // flops with equal inputs.
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    // Repairs of a leaf are not counted, as for the synchronizer flops
    /* verilator lint_off UNUSEDSIGNAL */
    logic leaf_mismatch;
    /* verilator lint_on UNUSEDSIGNAL */

    hmk_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_leaf (
        .clk     (clk),
        .rst_n   (1'b1),
        .we      (1'b1),
        .d       (rst_in_n),
        .q       (rst_n[leaf]),
        .mismatch(leaf_mismatch)
    );
  end

endmodule
