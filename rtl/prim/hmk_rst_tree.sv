// =============================================================================
// hmk_rst_tree.sv
// Registered, voted leaves of a synchronized reset
// =============================================================================

module hmk_rst_tree #(
    parameter  int unsigned LEAVES = 1,
    localparam int unsigned COPIES = 3
) (
    input  logic              clk,
    input  logic [COPIES-1:0] rst_in_n,
    output logic [LEAVES-1:0] rst_n
);

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    hmk_rst_leaf u_leaf (
        .clk     (clk),
        .rst_in_n(rst_in_n),
        .rst_n   (rst_n[leaf])
    );
  end

endmodule
