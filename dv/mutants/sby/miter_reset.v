// =============================================================================
// miter_reset.v
// Miter top with the core reset held first
// =============================================================================

// Both designs are reset in the first cycle, and their outputs are compared
// from the second on, so the unknown power-up state is never compared. Every
// other input of the miter is left open and made free.
module hmk_miter_reset (
    input clk,
    input rst_n
);

  reg  first = 1'b1;
  wire differ;

  always @(posedge clk) first <= 1'b0;

  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n && !first),
      .trigger (differ)
  );

  always @* if (!first) assert (!differ);

endmodule
