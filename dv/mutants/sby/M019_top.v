// =============================================================================
// M019_top.v
// Proof tops for the in-band age bit
// =============================================================================

// ---------------------------------------------------------------------------
// Engines compared with no in-band request just after reset
// ---------------------------------------------------------------------------

module hmk_miter_engine (
    input clk,
    input rst_n,
    input inband_req
);

  reg  first = 1'b1;
  reg  after_reset = 1'b0;
  wire reset_n = rst_n && !first;
  wire differ;

  always @(posedge clk) begin
    first       <= 1'b0;
    after_reset <= !reset_n;
  end

  miter u_miter (
      .in_clk       (clk),
      .in_rst_n     (reset_n),
      .in_inband_req(inband_req && !after_reset),
      .trigger      (differ)
  );

  always @* if (!first) assert (!differ);

endmodule

// ---------------------------------------------------------------------------
// In-band unit raises no request just after reset
// ---------------------------------------------------------------------------

module hmk_inband_after_reset (
    input clk,
    input rst_n
);

  reg  first = 1'b1;
  reg  after_reset = 1'b0;
  wire reset_n = rst_n && !first;
  wire access_req;

  always @(posedge clk) begin
    first       <= 1'b0;
    after_reset <= !reset_n;
  end

  inband u_inband (
      .clk       (clk),
      .rst_n     (reset_n),
      .access_req(access_req)
  );

  always @* if (after_reset) assert (!access_req);

endmodule
