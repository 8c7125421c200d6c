// =============================================================================
// hmk_switch_large_chk.sv
// Large-build switch core invariants
// =============================================================================

module hmk_switch_large_chk #(
    localparam int unsigned NUM_PORTS    = hmk_pkg::NUM_PORTS,
    localparam int unsigned NUM_VCS      = hmk_pkg::NUM_VCS,
    localparam int unsigned COLUMNS      = NUM_PORTS / hmk_pkg::GROUP_SIZE,
    localparam int unsigned REQUESTERS   = NUM_PORTS * NUM_VCS,
    localparam int unsigned REQUESTER_W  = $clog2(REQUESTERS),
    localparam int unsigned SLOT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] pop,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] front_valid,
    input logic [NUM_PORTS-1:0][hmk_pkg::VC_W-1:0] pop_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] target_slots,
    input logic [NUM_PORTS-1:0][COLUMNS-1:0][NUM_VCS-1:0][SLOT_COUNT_W-1:0] slots,
    input logic [REQUESTERS-1:0] allocated,
    input logic [REQUESTERS-1:0][hmk_pkg::PORT_W-1:0] allocated_port,
    input logic [REQUESTERS-1:0][hmk_pkg::VC_W-1:0] allocated_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] va_busy,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] va_owner,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] va_next_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][REQUESTER_W-1:0] va_next
);

  // Checks start after a reset of two cycles or more, because state is
  // random before it and the synchronizer output can glitch at power-up
  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // ---------------------------------------------------------------------------
  // Output VC ownership
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_record
    assert property (@(posedge clk) disable iff (!checking)
        allocated[r] |-> va_busy[allocated_port[r]][allocated_vc[r]]
                      && ((va_owner[allocated_port[r]][allocated_vc[r]] == REQUESTER_W'(r))
                          || (va_next_valid[allocated_port[r]][allocated_vc[r]]
                              && (va_next[allocated_port[r]][allocated_vc[r]] == REQUESTER_W'(r)))))
    else $error("hmk_switch_large_chk: requester %0d holds an output VC it neither owns nor follows",
                r);
  end

  // ---------------------------------------------------------------------------
  // Input stage and subswitch credits
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    assert property (@(posedge clk) disable iff (!checking)
        pop[p] |-> front_valid[p][pop_vc[p]] && (target_slots[p][pop_vc[p]] != '0))
    else $error("hmk_switch_large_chk: input %0d launched without a subswitch credit", p);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assert property (@(posedge clk) disable iff (!checking) slots[p][c][v] <= 3'd4)
        else $error("hmk_switch_large_chk: input %0d holds more than four credits", p);
      end
    end
  end

endmodule
