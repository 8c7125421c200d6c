// =============================================================================
// hmk_rst_sync_voted.sv
// Triplicated reset synchronizer with voted, filtered output
// =============================================================================

module hmk_rst_sync_voted #(
    parameter int unsigned MIN_CYCLES = 0
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_n
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0] asserted;
  logic              voted;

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

  assign voted = (asserted[0] && asserted[1]) || (asserted[0] && asserted[2])
      || (asserted[1] && asserted[2]);

  // ---------------------------------------------------------------------------
  // Minimum length
  // ---------------------------------------------------------------------------

  if (MIN_CYCLES > 1) begin : g_stretch
    localparam int unsigned LAST = MIN_CYCLES - 1;

    logic [MIN_CYCLES-1:0] count_q;
    logic [MIN_CYCLES-1:0] count_d;
    logic                  holding;
    // Repairs of the counter are not counted, as for the synchronizer flops
    /* verilator lint_off UNUSEDSIGNAL */
    logic                  count_mismatch;
    /* verilator lint_on UNUSEDSIGNAL */

    // The counter runs from the first reset cycle and holds the reset until
    // it is full. It is cleared in every cycle out of reset. It counts in
    // thermometer code, one bit per reset cycle, so it is full after
    // MIN_CYCLES reset cycles whatever its start value. A binary count from
    // an unknown start stays unknown, and the pin gives no first reset cycle
    // to clear it in at power-up.
    assign holding = voted || (count_q[0] && !count_q[LAST]);
    assign count_d = holding ? {count_q[LAST-1:0], 1'b1} : '0;

    hmk_tmr_reg #(
        .WIDTH      (MIN_CYCLES),
        .RESET_VALUE('0)
    ) u_count (
        .clk     (clk),
        .rst_n   (1'b1),
        .we      (1'b1),
        .d       (count_d),
        .q       (count_q),
        .mismatch(count_mismatch)
    );

    assign rst_n = !holding;
  end else begin : g_plain
    assign rst_n = !voted;
  end

endmodule
