// =============================================================================
// hmk_rst_hold.sv
// Minimum-length hold of one core reset copy
// =============================================================================

// The hierarchy is kept, because synthesis otherwise merges the three copies
// of this voter and next-state logic into one, and a transient on that one
// net would again reach every leaf.
(* keep_hierarchy *)
module hmk_rst_hold #(
    parameter  int unsigned MIN_CYCLES = 2,
    localparam int unsigned COPIES     = 3
) (
    input  logic                                  clk,
    input  logic [    COPIES-1:0]                 asserted,
    input  logic [    COPIES-1:0][MIN_CYCLES-1:0] count,
    output logic [MIN_CYCLES-1:0]                 count_q,
    output logic                                  rst_n
);

  localparam int unsigned LAST = MIN_CYCLES - 1;

  logic                  asserted_vote;
  logic [MIN_CYCLES-1:0] count_vote;
  logic                  holding;

  // Vote
  assign asserted_vote = (asserted[0] && asserted[1]) || (asserted[0] && asserted[2])
      || (asserted[1] && asserted[2]);
  assign count_vote = (count[0] & count[1]) | (count[0] & count[2]) | (count[1] & count[2]);

  // The counter runs from the first reset cycle and holds the reset until it
  // is full. It is cleared in every cycle out of reset. It counts in
  // thermometer code, one bit per reset cycle, so it is full after MIN_CYCLES
  // reset cycles whatever its start value. A binary count from an unknown
  // start stays unknown, and the pin gives no first reset cycle to clear it
  // in at power-up.
  assign holding = asserted_vote || (count_vote[0] && !count_vote[LAST]);

  (* keep *)
  always_ff @(posedge clk) begin
    count_q <= holding ? {count_vote[LAST-1:0], 1'b1} : '0;
  end

  assign rst_n = !holding;

endmodule
