// =============================================================================
// hmk_rr_arb.sv
// Round-robin arbiter
// =============================================================================

module hmk_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] gnt
);

  localparam int unsigned POINTER_W = (N > 1) ? $clog2(N) : 1;
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(N - 1);

  logic [POINTER_W-1:0] pointer_q;
  logic [        N-1:0] upper_req;
  logic [        N-1:0] candidates;
  logic [POINTER_W-1:0] winner;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // A pointer value past N-1 masks every request and falls back to the plain
  // lowest-index pick, so no pointer state can stall the arbiter.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_req[i] = req[i] && (POINTER_W'(i) >= pointer_q);
    end
  end

  assign candidates = (|upper_req) ? upper_req : req;
  assign gnt        = candidates & ~(candidates - N'(1'b1));

  // ---------------------------------------------------------------------------
  // Pointer
  // ---------------------------------------------------------------------------

  always_comb begin
    winner = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) begin
        winner = POINTER_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance && (|req)) begin
      pointer_q <= (winner == LAST) ? '0 : winner + POINTER_W'(1'b1);
    end
  end

endmodule
