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

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("arbiter: more than one grant");

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else $error("arbiter: grant without request");

  grant_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> (|gnt))
  else $error("arbiter: requests but no grant");

endmodule
