// =============================================================================
// hmk_rr_arb_prop.sv
// Round-robin grant and wait bound proof
// =============================================================================

module hmk_rr_arb_prop #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [N-1:0] gnt;

  hmk_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .gnt    (gnt)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Advancing cycles each requester has waited through
  // ---------------------------------------------------------------------------

  logic [WAIT_W-1:0] waited[N];

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !req[i] || gnt[i]) begin
        waited[i] <= '0;
      end else if (advance && waited[i] < WAIT_W'(N)) begin
        waited[i] <= waited[i] + WAIT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A held request is passed over by at most N-1 advancing grants
  always_comb begin
    if (started && rst_n) begin
      assert ((gnt & (gnt - 1)) == '0);
      assert ((gnt & ~req) == '0);
      assert ((req == '0) || (gnt != '0));
      for (int i = 0; i < N; i++) begin
        if (req[i]) assert (waited[i] < WAIT_W'(N - 1) || gnt[i]);
      end
    end
  end

endmodule
