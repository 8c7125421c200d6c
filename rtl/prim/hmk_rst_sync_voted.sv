// =============================================================================
// hmk_rst_sync_voted.sv
// Triplicated, filtered reset synchronizer with voted output
// =============================================================================

module hmk_rst_sync_voted #(
    parameter  int unsigned MIN_CYCLES = 0,
    localparam int unsigned COPIES     = 3
) (
    input  logic              clk,
    input  logic              rst_in_n,
    output logic [COPIES-1:0] copy_rst_n,
    output logic              rst_n
);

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

    (* keep *)
    always_ff @(posedge clk) begin
      filter_q <= synced_n;
    end

    assign asserted[c] = !synced_n && !filter_q;
  end

  // ---------------------------------------------------------------------------
  // Minimum length
  // ---------------------------------------------------------------------------

  // Each copy has a hold of its own that votes the filtered copies and the
  // three counters, so the copies agree again one cycle after any single
  // upset and no one voted net feeds them all.
  if (MIN_CYCLES > 1) begin : g_stretch
    logic [COPIES-1:0][MIN_CYCLES-1:0] count;

    for (genvar c = 0; c < COPIES; c++) begin : g_hold
      hmk_rst_hold #(
          .MIN_CYCLES(MIN_CYCLES)
      ) u_hold (
          .clk     (clk),
          .asserted(asserted),
          .count   (count),
          .count_q (count[c]),
          .rst_n   (copy_rst_n[c])
      );
    end
  end else begin : g_plain
    assign copy_rst_n = ~asserted;
  end

  // ---------------------------------------------------------------------------
  // Vote
  // ---------------------------------------------------------------------------

  assign rst_n = (copy_rst_n[0] && copy_rst_n[1]) || (copy_rst_n[0] && copy_rst_n[2])
      || (copy_rst_n[1] && copy_rst_n[2]);

endmodule
