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

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------

  // A copy asserts only after two low samples in a row, so a single-cycle
  // low on the pin or in one stage never reaches its output. Release is not
  // filtered and keeps the two-cycle exit.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    logic synced_n;
    logic filter_q;
    logic asserted;

    hmk_rst_sync u_sync (
        .clk     (clk),
        .rst_in_n(rst_in_n),
        .rst_n   (synced_n)
    );

    (* keep *)
    always_ff @(posedge clk) begin
      filter_q <= synced_n;
    end

    assign asserted = !synced_n && !filter_q;

    // Minimum length
    if (MIN_CYCLES > 1) begin : g_stretch
      localparam int unsigned LAST = MIN_CYCLES - 1;

      logic [MIN_CYCLES-1:0] count_q;
      logic                  holding;

      // Each copy holds its own reset until its counter is full and clears
      // the counter in every cycle out of reset. The count is thermometer
      // code, one bit per reset cycle, so it is full after MIN_CYCLES reset
      // cycles whatever its start value. A binary count from an unknown start
      // stays unknown, and the pin gives no first reset cycle to clear it in
      // at power-up. The copies are not voted with each other, so a flipped
      // bit can hold one copy for up to MIN_CYCLES cycles, and the vote after
      // the leaves hides it.
      assign holding = asserted || (count_q[0] && !count_q[LAST]);

      (* keep *)
      always_ff @(posedge clk) begin
        count_q <= holding ? {count_q[LAST-1:0], 1'b1} : '0;
      end

      assign copy_rst_n[c] = !holding;
    end else begin : g_plain
      assign copy_rst_n[c] = !asserted;
    end
  end

  // ---------------------------------------------------------------------------
  // Vote
  // ---------------------------------------------------------------------------

  assign rst_n = (copy_rst_n[0] && copy_rst_n[1]) || (copy_rst_n[0] && copy_rst_n[2])
      || (copy_rst_n[1] && copy_rst_n[2]);

endmodule
