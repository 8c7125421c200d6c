// =============================================================================
// hmk_age_arb.sv
// Order-matrix arbiter granting the oldest requester
// =============================================================================

module hmk_age_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] arrive,
    input  logic [N-1:0] req,
    output logic [N-1:0] gnt
);

  localparam int unsigned PAIRS = (N > 1) ? N * (N - 1) / 2 : 1;
  localparam int unsigned TIE_W = (N > 1) ? $clog2(N) : 1;
  localparam logic [TIE_W-1:0] LAST = TIE_W'(N - 1);

  // older_q holds one bit per pair i < j, set when i is older than j
  logic [PAIRS-1:0]        older_q;
  logic [PAIRS-1:0]        older_next;
  logic [TIE_W-1:0]        tie_q;
  logic [    N-1:0][N-1:0] older;
  logic [    N-1:0]        oldest;

  // ---------------------------------------------------------------------------
  // Full matrix
  // ---------------------------------------------------------------------------

  always_comb begin
    int unsigned k;
    k     = 0;
    older = '1;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        older[i][j] = older_q[k];
        older[j][i] = !older_q[k];
        k++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // The matrix is antisymmetric by construction, so at most one requester can
  // beat all others. An upset that breaks transitivity can leave none, and the
  // lowest-index requester is granted then.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      oldest[i] = req[i] && (&(older[i] | ~req));
    end
  end

  assign gnt = (|oldest) ? oldest : (req & ~(req - N'(1'b1)));

  // ---------------------------------------------------------------------------
  // Order update
  // ---------------------------------------------------------------------------

  // Arrivals become the youngest. Arrivals in one cycle rank from the tie
  // pointer upward, wrapping at N, so i < j keeps i older unless the pointer
  // lies in (i, j].
  always_comb begin
    int unsigned k;
    k          = 0;
    older_next = older_q;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (arrive[i] && arrive[j]) begin
          older_next[k] = !((tie_q > TIE_W'(i)) && (tie_q <= TIE_W'(j)));
        end else if (arrive[i]) begin
          older_next[k] = 1'b0;
        end else if (arrive[j]) begin
          older_next[k] = 1'b1;
        end
        k++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '1;
      tie_q   <= '0;
    end else begin
      older_q <= older_next;
      if (|arrive) begin
        tie_q <= (tie_q == LAST) ? '0 : tie_q + TIE_W'(1'b1);
      end
    end
  end

endmodule
