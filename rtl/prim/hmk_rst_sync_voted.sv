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
    localparam int unsigned COUNT_W = $clog2(MIN_CYCLES + 1);
    localparam logic [COUNT_W-1:0] FULL = COUNT_W'(MIN_CYCLES);

    logic [COUNT_W-1:0] count_q;
    logic [COUNT_W-1:0] count_d;
    logic               holding;
    // Repairs of the counter are not counted, as for the synchronizer flops
    /* verilator lint_off UNUSEDSIGNAL */
    logic               count_mismatch;
    /* verilator lint_on UNUSEDSIGNAL */

    // The counter runs from the first reset cycle and holds the reset until
    // it is full. It has no reset of its own and is cleared in every cycle
    // out of reset. At power-up it may start full, so the pin must then be
    // held low for the whole minimum.
    assign holding = voted || ((count_q != '0) && (count_q < FULL));
    assign count_d = !holding ? '0 : (count_q >= FULL) ? FULL : count_q + COUNT_W'(1);

    hmk_tmr_reg #(
        .WIDTH      (COUNT_W),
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
