// =============================================================================
// hmk_reset_syn_top.sv
// Flat-port layout top of the router reset logic
// =============================================================================

module hmk_reset_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned CORE_LEAVES  = NUM_PORTS + NUM_GROUPS + 3 + hmk_mgmt_pkg::MGMT_LEAVES,
    localparam int unsigned RESET_COPIES = 3
) (
    input  logic                    clk,
    input  logic                    rst_core_n,
    input  logic                    rst_apb_n,
    output logic [RESET_COPIES-1:0] core_copy_rst_n,
    output logic                    core_next_rst_n,
    output logic [ CORE_LEAVES-1:0] rst_n,
    output logic [RESET_COPIES-1:0] apb_copy_rst_n,
    output logic                    apb_rst_n
);

  // Core synchronizer, leaf tree and APB synchronizer as in hmk_router
  hmk_rst_sync_voted #(
      .MIN_CYCLES(CORE_RESET_CYCLES)
  ) u_core_rst_sync (
      .clk       (clk),
      .rst_in_n  (rst_core_n),
      .copy_rst_n(core_copy_rst_n),
      .rst_n     (core_next_rst_n)
  );

  hmk_rst_tree #(
      .LEAVES(CORE_LEAVES)
  ) u_core_rst_tree (
      .clk     (clk),
      .rst_in_n(core_copy_rst_n),
      .rst_n   (rst_n)
  );

  hmk_rst_sync_voted u_apb_rst_sync (
      .clk       (clk),
      .rst_in_n  (rst_apb_n),
      .copy_rst_n(apb_copy_rst_n),
      .rst_n     (apb_rst_n)
  );

endmodule
