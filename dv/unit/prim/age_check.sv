// =============================================================================
// age_check.sv
// Order-matrix arbiter against an age list model
// =============================================================================

module age_check #(
    parameter int unsigned N     = 6,
    parameter int unsigned STEPS = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned PAIRS = N * (N - 1) / 2;
  localparam int unsigned TIE_W = $clog2(N);
  localparam int unsigned CORRUPTIONS = 2000;

  logic [N-1:0] arrive;
  logic [N-1:0] req;
  logic [N-1:0] gnt;

  hmk_age_arb #(
      .N(N)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .arrive(arrive),
      .req   (req),
      .gnt   (gnt)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // Requesters oldest first, and the tie pointer
  int order[$];
  int tie;

  function automatic logic [N-1:0] expected_grant();
    foreach (order[k]) if (req[order[k]]) return N'(1) << order[k];
    return '0;
  endfunction

  // Arrivals go to the back, ranked among themselves from the tie pointer
  task automatic apply_arrivals();
    int kept[$];
    foreach (order[k]) if (!arrive[order[k]]) kept.push_back(order[k]);
    for (int r = 0; r < N; r++) begin
      int i = (tie + r) % N;
      if (arrive[i]) kept.push_back(i);
    end
    order = kept;
    if (|arrive) tie = (tie + 1) % N;
  endtask

  function automatic void fail(input string what);
    if (errors < 10) $display("ERROR age N=%0d: %s", N, what);
    errors++;
  endfunction

  // Expected grant for an arbitrary pair matrix
  function automatic logic [N-1:0] matrix_grant(input logic [PAIRS-1:0] older);
    logic [N-1:0][N-1:0] beats;
    int k = 0;
    beats = '1;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        beats[i][j] = older[k];
        beats[j][i] = !older[k];
        k++;
      end
    end
    for (int i = 0; i < N; i++) begin
      if (req[i]) begin
        bit wins = 1'b1;
        for (int j = 0; j < N; j++) if (j != i && req[j] && !beats[i][j]) wins = 1'b0;
        if (wins) return N'(1) << i;
      end
    end
    for (int i = 0; i < N; i++) if (req[i]) return N'(1) << i;
    return '0;
  endfunction

  task automatic step(input logic [N-1:0] arrivals, input logic [N-1:0] request);
    @(negedge clk);
    arrive = arrivals;
    req    = request;
    #1;
    if (gnt != expected_grant())
      fail($sformatf("req %b: gnt %b, expected %b", req, gnt, expected_grant()));
    @(posedge clk);
    apply_arrivals();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    logic [PAIRS-1:0] matrix;
    logic [N-1:0] arrivals;
    done   = 1'b0;
    errors = 0;
    arrive = '0;
    req    = '0;
    order.delete();
    for (int i = 0; i < N; i++) order.push_back(i);
    tie = 0;
    wait (rst_n);

    // Random arrivals, single and several per cycle
    for (int n = 0; n < STEPS; n++) begin
      case ($urandom % 4)
        0: arrivals = '0;
        1: arrivals = N'(1) << ($urandom % N);
        default: arrivals = N'($urandom) & N'($urandom);
      endcase
      step(arrivals, N'($urandom));
    end

    // Corrupted matrix: at most one grant, exactly one when any request
    @(negedge clk);
    arrive = '0;
    u_arb.u_chk.order_check = 1'b0;
    for (int n = 0; n < CORRUPTIONS; n++) begin
      for (int b = 0; b < PAIRS; b++) matrix[b] = 1'($urandom);
      force u_arb.older_q = matrix;
      req = N'($urandom);
      #1;
      if (gnt != matrix_grant(matrix))
        fail($sformatf("matrix %b req %b: gnt %b", matrix, req, gnt));
      if (!$onehot0(gnt)) fail("corrupted matrix: two grants");
      if ((|req) && (gnt == '0)) fail("corrupted matrix: no grant");
    end
    release u_arb.older_q;

    // The tie pointer is walked to N - 1 by single arrivals with no request,
    // rather than forced, so no released flop is read before its next write.
    while (tie != N - 1) step(N'(1) << ($urandom % N), '0);

    // All arriving at once rewrites the whole matrix from the tie pointer
    step('1, '0);
    for (int n = 0; n < STEPS / 4; n++) begin
      step(N'(1) << ($urandom % N), N'($urandom));
    end
    done = 1'b1;
  end

endmodule
