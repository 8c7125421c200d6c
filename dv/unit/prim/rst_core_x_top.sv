// =============================================================================
// rst_core_x_top.sv
// Core reset synchronizer and two leaves for the X test
// =============================================================================

module rst_core_x_top #(
    parameter  int unsigned MIN_CYCLES = 0,
    localparam int unsigned LEAVES     = 2,
    localparam int unsigned COPIES     = 3
) (
    input  logic              clk,
    input  logic              rst_in_n,
    output logic              sync_rst_n,
    output logic [LEAVES-1:0] leaf_rst_n
);

  logic [COPIES-1:0] copy_rst_n;

  hmk_rst_sync_voted #(
      .MIN_CYCLES(MIN_CYCLES)
  ) u_sync (
      .clk       (clk),
      .rst_in_n  (rst_in_n),
      .copy_rst_n(copy_rst_n),
      .rst_n     (sync_rst_n)
  );

  hmk_rst_tree #(
      .LEAVES(LEAVES)
  ) u_tree (
      .clk     (clk),
      .rst_in_n(copy_rst_n),
      .rst_n   (leaf_rst_n)
  );

endmodule
