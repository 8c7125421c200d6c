// =============================================================================
// hmk_tmr_reg.sv
// Triplicated register with majority vote
// =============================================================================

module hmk_tmr_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             mismatch
);

  localparam int unsigned COPIES = 3;

  logic [WIDTH-1:0] copy_q[COPIES];
  logic [WIDTH-1:0] next;

  // ---------------------------------------------------------------------------
  // Vote
  // ---------------------------------------------------------------------------

  assign q        = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign mismatch = (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]);

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------

  // Every copy is rewritten with the voted value each cycle, so an upset in
  // one copy lasts one cycle at most.
  assign next     = we ? d : q;

  // The copies are written as one array and the process is kept, because
  // synthesis otherwise infers a memory and merges the three identical flops.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_q <= '{default: RESET_VALUE};
    end else begin
      copy_q <= '{default: next};
    end
  end

endmodule
