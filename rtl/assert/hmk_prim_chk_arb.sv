// =============================================================================
// hmk_prim_chk_arb.sv
// Arbiter grant checks
// =============================================================================

module hmk_prim_chk_arb #(
    parameter int unsigned N           = 4,
    parameter bit          ROUND_ROBIN = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    /* verilator lint_off UNUSEDSIGNAL */
    // A round-robin arbiter has no arrivals and an age arbiter no advance
    input logic         advance,
    input logic [N-1:0] arrive,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [N-1:0] gnt
);

  // Checks start after a reset of two cycles or more, because state is
  // random before it and the synchronizer output can glitch at power-up
  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(gnt))
  else $error("arbiter: more than one grant");

  grant_requested :
  assert property (@(posedge clk) disable iff (!checking) (gnt & ~req) == '0)
  else $error("arbiter: grant without request");

  grant_progress :
  assert property (@(posedge clk) disable iff (!checking) (|req) |-> (|gnt))
  else $error("arbiter: requests but no grant");

  // ---------------------------------------------------------------------------
  // Fairness and age order
  // ---------------------------------------------------------------------------

  // A testbench that forces the arbiter state clears this, because the
  // reference state below no longer follows the arbiter after that
  bit order_check = 1'b1;

  if (ROUND_ROBIN) begin : g_wait

    // Advancing cycles a held request has been passed over
    int unsigned waited[N];

    always_ff @(posedge clk) begin
      for (int i = 0; i < N; i++) begin
        if (!rst_n || !req[i] || gnt[i]) begin
          waited[i] <= 0;
        end else if (advance) begin
          waited[i] <= waited[i] + 1;
        end
      end
    end

    for (genvar i = 0; i < N; i++) begin : g_requester
      wait_bound :
      assert property (@(posedge clk) disable iff (!checking || !order_check)
          req[i] && waited[i] >= N - 1 |-> gnt[i])
      else $error("arbiter: requester %0d passed over %0d times", i, waited[i]);
    end

  end else begin : g_age

    // ahead[j][i] is set when i last arrived in a cycle before j last did
    logic [N-1:0][N-1:0] ahead;

    always_ff @(posedge clk) begin
      for (int j = 0; j < N; j++) begin
        for (int i = 0; i < N; i++) begin
          if (!rst_n || i == j || arrive[i]) begin
            ahead[j][i] <= 1'b0;
          end else if (arrive[j]) begin
            ahead[j][i] <= 1'b1;
          end
        end
      end
    end

    for (genvar j = 0; j < N; j++) begin : g_requester
      oldest_first :
      assert property (@(posedge clk) disable iff (!checking || !order_check)
          gnt[j] |-> (req & ahead[j]) == '0)
      else $error("arbiter: requester %0d granted ahead of an older one", j);
    end

  end

endmodule
