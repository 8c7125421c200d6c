// =============================================================================
// hmk_rst_leaf.sv
// Reset leaf voted from three synchronizer copies
// =============================================================================

module hmk_rst_leaf #(
    localparam int unsigned COPIES = 3
) (
    input  logic              clk,
    input  logic [COPIES-1:0] rst_in_n,
    output logic              rst_n
);

  logic [0:0] copy_q[COPIES];

  // Copy c registers synchronizer copy c alone, so a fault on one copy
  // reaches one flop of each leaf and is outvoted here. The copies are
  // written as one array and the process is kept, because synthesis
  // otherwise merges the flops of every leaf that share an input.
  (* keep *)
  always_ff @(posedge clk) begin
    copy_q <= '{rst_in_n[0], rst_in_n[1], rst_in_n[2]};
  end

  assign rst_n = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);

endmodule
