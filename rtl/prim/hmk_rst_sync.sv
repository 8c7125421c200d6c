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

  // The process is kept, because synthesis otherwise merges the flops of
  // synchronizers that sample the same pin.
  (* keep *)
  always_ff @(posedge clk) begin
    stage_q <= {stage_q[0], rst_in_n};
  end

  assign rst_n = stage_q[1];

endmodule
