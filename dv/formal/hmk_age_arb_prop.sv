// =============================================================================
// hmk_age_arb_prop.sv
// Oldest-first grant proof
// =============================================================================

module hmk_age_arb_prop #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] arrive,
    input logic [N-1:0] req
);

  logic [N-1:0] gnt;

  hmk_age_arb #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .arrive(arrive),
      .req   (req),
      .gnt   (gnt)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Arrival order
  // ---------------------------------------------------------------------------

  // earlier[i][j] is set when i last arrived in a cycle before j last
  // arrived. Arrivals in one cycle and the order at reset are left open.
  logic [N-1:0][N-1:0] earlier;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (!rst_n || i == j) begin
          earlier[i][j] <= 1'b0;
        end else if (arrive[i]) begin
          earlier[i][j] <= 1'b0;
        end else if (arrive[j]) begin
          earlier[i][j] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      assert ((gnt & (gnt - 1)) == '0);
      assert ((gnt & ~req) == '0);
      assert ((req == '0) || (gnt != '0));
      for (int i = 0; i < N; i++) begin
        for (int j = 0; j < N; j++) begin
          if (req[i] && earlier[i][j]) assert (!gnt[j]);
        end
      end
    end
  end

endmodule
