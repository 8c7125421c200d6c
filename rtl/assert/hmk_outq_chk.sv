// =============================================================================
// hmk_outq_chk.sv
// Output queue invariants
// =============================================================================

module hmk_outq_chk #(
    parameter int unsigned RESERVED   = hmk_pkg::VC_RESERVED,
    parameter int unsigned SHARED     = hmk_pkg::SHARED_POOL,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned LANE_DEPTH = 4,
    parameter int unsigned TOTAL_W    = hmk_pkg::CREDIT_W + 2
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   dead,
    input logic                                                   tx_valid,
    input logic                                                   spend,
    input logic [       hmk_pkg::VC_W-1:0]                        spend_vc,
    input logic [    hmk_pkg::NUM_VCS-1:0]                        available,
    input logic [                     1:0]                        queue_push,
    input logic [                     1:0]                        queue_pop,
    input logic [$clog2(LANE_DEPTH+1)-1:0]                        lane_count,
    input logic [$clog2(FIFO_DEPTH+1)-1:0]                        fifo_count,
    input logic [    hmk_pkg::NUM_VCS-1:0][hmk_pkg::CREDIT_W-1:0] count,
    input logic [    hmk_pkg::NUM_VCS-1:0][hmk_pkg::CREDIT_W-1:0] over,
    input logic [             TOTAL_W-1:0]                        shared,
    input logic [    hmk_pkg::NUM_VCS-1:0]                        pending_wrap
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

  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk) disable iff (!checking) queue_push[0] |-> (lane_count < ($bits(
      lane_count
  ))'(LANE_DEPTH)) || queue_pop[0])
  else $error("hmk_outq_chk: push into a full VC0 lane");

  assert property (@(posedge clk) disable iff (!checking) queue_push[1] |-> (fifo_count < ($bits(
      fifo_count
  ))'(FIFO_DEPTH)) || queue_pop[1])
  else $error("hmk_outq_chk: push into a full bulk FIFO");

  assert property (@(posedge clk) disable iff (!checking) tx_valid |-> !dead)
  else $error("hmk_outq_chk: flit offered on a dead port");

  // ---------------------------------------------------------------------------
  // Credit mirror
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk) disable iff (!checking) spend |-> available[spend_vc])
  else $error("hmk_outq_chk: spend without a credit");

  // A dropping output grants without a credit and refunds each flit when it
  // drops it, so its counts may run ahead by the flits still in flight
  localparam int unsigned DROP_SLACK = FIFO_DEPTH + LANE_DEPTH + 4;

  logic [1:0] dead_past;

  always @(posedge clk) dead_past <= {dead_past[0], dead};

  logic dropping;
  assign dropping = dead || (|dead_past);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    assert property (@(posedge clk) disable iff (!checking)
        count[v] <= CREDIT_W'(RESERVED + SHARED + (dropping ? DROP_SLACK : 0)))
    else $error("hmk_outq_chk: VC %0d mirror beyond the buffer", v);

    // The registered pool share must match the count it is summed with
    assert property (@(posedge clk) disable iff (!checking)
        over[v] == ((count[v] > CREDIT_W'(RESERVED)) ? count[v] - CREDIT_W'(RESERVED) : '0))
    else $error("hmk_outq_chk: VC %0d pool share out of step with its count", v);
  end

  assert property (@(posedge clk) disable iff (!checking)
      shared <= TOTAL_W'(SHARED + (dropping ? NUM_VCS * DROP_SLACK : 0)))
  else $error("hmk_outq_chk: shared pool overdrawn");

  // Credits drawn and not yet retired must fit their count, or a reload
  // would miss them
  assert property (@(posedge clk) disable iff (!checking) pending_wrap == '0)
  else $error("hmk_outq_chk: pending count of VC mask %b wrapped", pending_wrap);

endmodule
