// =============================================================================
// hmk_table_row.sv
// Row check and write-back coding of one table bank
// =============================================================================

module hmk_table_row (
    input  logic                               clk,
    input  hmk_pkg::table_row_t                row,
    input  logic                               capture,
    input  logic                               overwrite,
    input  logic                               overwrite_epoch,
    input  logic                               clone,
    input  logic                               clone_target,
    input  hmk_pkg::route_entry_t              wdata,
    output hmk_pkg::route_entry_t [       1:0] half_corrected,
    output logic                  [       1:0] half_single,
    output logic                  [       1:0] half_double,
    output logic                  [       1:0] half_error,
    output hmk_pkg::table_row_t                write_row
);

  import hmk_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned WORD_BITS = $bits(entry_word_t);

  // ---------------------------------------------------------------------------
  // Row as read
  // ---------------------------------------------------------------------------

  logic [HALVES-1:0][WORD_BITS-1:0] half_raw;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    entry_word_t                     word;
    logic        [ENTRY_CHECK_W-1:0] syndrome;

    assign word = (h == 0) ? row.epoch0 : row.epoch1;
    assign half_raw[h] = word;

    hmk_secded_dec #(
        .DATA_W (ENTRY_W),
        .CHECK_W(ENTRY_CHECK_W)
    ) u_dec (
        .data          (word.entry),
        .check         (word.check),
        .syndrome      (syndrome),
        .single_error  (half_single[h]),
        .double_error  (half_double[h]),
        .data_corrected(half_corrected[h])
    );

    assign half_error[h] = |syndrome;
  end

  // ---------------------------------------------------------------------------
  // Held row
  // ---------------------------------------------------------------------------

  logic         [HALVES-1:0]                held_double_q;
  route_entry_t [HALVES-1:0]                held_corrected_q;
  logic         [HALVES-1:0][WORD_BITS-1:0] held_raw_q;

  // The row under write-back is held as read with its check bits and
  // decoded again on the way out, so an upset while it waits is corrected
  // and never re-encoded into the table.
  always_ff @(posedge clk) begin
    if (capture) begin
      held_raw_q <= half_raw;
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_held
    entry_word_t                     held_word;
    // Only the corrected data and the double-error flag are used
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [ENTRY_CHECK_W-1:0] held_syndrome;
    logic                            held_single;
    /* verilator lint_on UNUSEDSIGNAL */

    assign held_word = entry_word_t'(held_raw_q[h]);

    hmk_secded_dec #(
        .DATA_W (ENTRY_W),
        .CHECK_W(ENTRY_CHECK_W)
    ) u_held_dec (
        .data          (held_word.entry),
        .check         (held_word.check),
        .syndrome      (held_syndrome),
        .single_error  (held_single),
        .double_error  (held_double_q[h]),
        .data_corrected(held_corrected_q[h])
    );
  end

  // ---------------------------------------------------------------------------
  // Write-back row
  // ---------------------------------------------------------------------------

  // A half with a double error is written back as read, so it stays
  // detectable instead of being re-encoded around wrong data.
  entry_word_t [HALVES-1:0] write_word;

  for (genvar h = 0; h < HALVES; h++) begin : g_write
    logic                             replace;
    logic                             source;
    route_entry_t                     data;
    logic         [ENTRY_CHECK_W-1:0] check;
    logic                             keep_raw;

    assign replace = overwrite && overwrite_epoch == 1'(h);
    assign source = (clone && clone_target == 1'(h)) ? !1'(h) : 1'(h);
    assign data = replace ? wdata : held_corrected_q[source];
    assign keep_raw = !replace && held_double_q[source];

    hmk_secded_enc #(
        .DATA_W (ENTRY_W),
        .CHECK_W(ENTRY_CHECK_W)
    ) u_enc (
        .data (data),
        .check(check)
    );

    assign write_word[h] = keep_raw ? entry_word_t'(held_raw_q[source]) : {check, data};
  end

  assign write_row = '{epoch1: write_word[1], epoch0: write_word[0]};

endmodule
