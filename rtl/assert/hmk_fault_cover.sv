// =============================================================================
// hmk_fault_cover.sv
// Fault handling cover points
// =============================================================================

module hmk_fault_cover #(
    parameter int unsigned NUM_PORTS = hmk_pkg::NUM_PORTS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] port_masked,
    input logic [NUM_PORTS-1:0] port_dead,
    input logic [NUM_PORTS-1:0] port_up,
    input logic [NUM_PORTS-1:0] port_restarting,
    input logic                 vote_corrected
);

  // A masked port beside a live one is the case where VC0 and escape
  // traffic move to the rest of a link group
  fault_masked_beside_live:
  cover property (@(posedge clk) disable iff (!rst_n) (|port_masked) && (|(port_up & ~port_masked)));
  fault_dead:           cover property (@(posedge clk) disable iff (!rst_n) |port_dead);
  fault_restart:        cover property (@(posedge clk) disable iff (!rst_n) |port_restarting);
  fault_vote_corrected: cover property (@(posedge clk) disable iff (!rst_n) vote_corrected);

endmodule
