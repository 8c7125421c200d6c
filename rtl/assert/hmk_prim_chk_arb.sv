// =============================================================================
// hmk_prim_chk_arb.sv
// Arbiter grant checks
// =============================================================================

module hmk_prim_chk_arb #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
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

endmodule
