// =============================================================================
// hmk_rst_sync.sv
// Two-flop reset synchronizer
// =============================================================================

module hmk_rst_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_n
);

  logic [1:0] stage_q;

  // Assertion is asynchronous so the core is held from power-up while the
  // pin is low; release is synchronous to clk through both flops.
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_n = stage_q[1];

endmodule
