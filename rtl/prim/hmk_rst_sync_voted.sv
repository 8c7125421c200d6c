// =============================================================================
// hmk_rst_sync_voted.sv
// Triplicated reset synchronizer with voted, filtered output
// =============================================================================

module hmk_rst_sync_voted (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_n
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0] asserted;

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------

  // A copy asserts only after two low samples in a row, so a single-cycle
  // low on the pin or in one stage never reaches the vote. Release is not
  // filtered and keeps the two-cycle exit.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    logic synced_n;
    logic filter_q;

    hmk_rst_sync u_sync (
        .clk     (clk),
        .rst_in_n(rst_in_n),
        .rst_n   (synced_n)
    );

    always_ff @(posedge clk) begin
      filter_q <= synced_n;
    end

    assign asserted[c] = !synced_n && !filter_q;
  end

  // ---------------------------------------------------------------------------
  // Vote
  // ---------------------------------------------------------------------------

  assign rst_n = !((asserted[0] && asserted[1]) || (asserted[0] && asserted[2])
      || (asserted[1] && asserted[2]));

endmodule
