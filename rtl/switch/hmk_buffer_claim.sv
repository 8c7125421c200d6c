// =============================================================================
// hmk_buffer_claim.sv
// Control and escape buffer claims of one input
// =============================================================================

module hmk_buffer_claim
  import hmk_pkg::*;
#(
    parameter  int unsigned NUM_COLUMNS = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned COLUMN_W    = (NUM_COLUMNS > 1) ? $clog2(NUM_COLUMNS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Heads asking for VC0 or VC1 this cycle, and the column they target
    input logic [NUM_VCS-1:0]               asking,
    input logic [NUM_VCS-1:0][COLUMN_W-1:0] asking_column,

    // Buffers that hold all their credits, by column and buffer
    input logic [NUM_COLUMNS-1:0][NUM_VCS-1:0] empty,

    // Claims granted by the VC allocators and claims dropped
    input logic [NUM_VCS-1:0]               grant,
    input logic [NUM_VCS-1:0][COLUMN_W-1:0] grant_column,
    input logic [NUM_VCS-1:0]               drop,
    input logic [NUM_VCS-1:0][COLUMN_W-1:0] drop_column,

    // A head may request its output VC
    output logic [NUM_VCS-1:0] ready,

    // A voted copy was repaired in this cycle
    output logic corrected
);

  typedef struct packed {
    logic [NUM_COLUMNS-1:0][NUM_VCS-1:0] claimed;
    logic [VC_W-1:0]                     first;
  } state_t;

  state_t                                state_q;
  state_t                                state_next;
  logic   [NUM_COLUMNS-1:0][NUM_VCS-1:0] taken;
  logic   [NUM_COLUMNS-1:0][NUM_VCS-1:0] claim_now;

  // Control packets use buffer 0 and escape packets buffer 1, whatever
  // their input VC
  function automatic logic [VC_W-1:0] strict_buffer(input logic [VC_W-1:0] vc);
    return (vc == VC_W'(VC_CONTROL)) ? VC_W'(VC_CONTROL) : VC_W'(VC_ESCAPE);
  endfunction

  // ---------------------------------------------------------------------------
  // One request per buffer
  // ---------------------------------------------------------------------------

  // The search starts at a rotating VC, so a head that fell to the escape VC
  // cannot be passed for ever by a stream of VC1 packets of its own input
  always_comb begin
    taken = state_q.claimed | claim_now;
    ready = '0;
    for (int k = 0; k < NUM_VCS; k++) begin
      logic [VC_W-1:0] vc;
      logic [VC_W-1:0] buffer;
      vc = state_q.first + VC_W'(k);
      buffer = strict_buffer(vc);
      if (asking[vc] && empty[asking_column[vc]][buffer] && !taken[asking_column[vc]][buffer]) begin
        ready[vc] = 1'b1;
        taken[asking_column[vc]][buffer] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Claims
  // ---------------------------------------------------------------------------

  // A claim is taken at the grant and dropped when the packet's last flit
  // leaves the input or the packet is aborted. The search moves past the
  // first escape claim granted in its order.
  always_comb begin
    logic moved;
    claim_now  = '0;
    state_next = state_q;
    moved      = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (drop[v]) begin
        state_next.claimed[drop_column[v]][strict_buffer(VC_W'(v))] = 1'b0;
      end
      if (grant[v]) begin
        claim_now[grant_column[v]][strict_buffer(VC_W'(v))] = 1'b1;
      end
    end
    for (int k = 0; k < NUM_VCS; k++) begin
      logic [VC_W-1:0] vc;
      vc = state_q.first + VC_W'(k);
      if (!moved && grant[vc] && (vc != VC_W'(VC_CONTROL))) begin
        state_next.first = vc + VC_W'(1);
        moved = 1'b1;
      end
    end
    state_next.claimed = state_next.claimed | claim_now;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(state_t)),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_next),
      .q       (state_q),
      .mismatch(corrected)
  );

endmodule
