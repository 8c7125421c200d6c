// =============================================================================
// hmk_credit_assign.sv
// Downstream credit assigner of one output port
// =============================================================================

module hmk_credit_assign
  import hmk_pkg::*;
#(
    parameter int unsigned ROWS = NUM_PORTS / GROUP_SIZE,
    parameter int unsigned HOLD = 4,
    localparam int unsigned GRID_ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE),
    localparam int unsigned HOLD_W = $clog2(HOLD + 1)
) (
    input logic clk,
    input logic rst_n,

    // Credits of hmk_outq
    input  logic [NUM_VCS-1:0] available,
    output logic               spend,
    output logic [   VC_W-1:0] spend_vc,
    output logic [NUM_VCS-1:0] banked,
    output logic               give_back,
    output logic [   VC_W-1:0] give_back_vc,

    // Output VC owner and next owner, and releases at the column stage
    input logic [NUM_VCS-1:0]             vc_busy,
    input logic [NUM_VCS-1:0][PORT_W-1:0] vc_owner,
    input logic [NUM_VCS-1:0]             vc_next_valid,
    input logic [NUM_VCS-1:0][PORT_W-1:0] vc_next,
    input logic                           release_valid,
    input logic [   VC_W-1:0]             release_vc,

    // Holders of this output in the subswitches of the column
    input  logic [ROWS-1:0][NUM_VCS-1:0]              spent,
    input  logic [ROWS-1:0][NUM_VCS-1:0]              tail_passed,
    input  logic [ROWS-1:0][NUM_VCS-1:0][ HOLD_W-1:0] returned,
    output logic [ROWS-1:0][NUM_VCS-1:0]              assign_credit,
    output logic [NUM_VCS-1:0][LOCAL_W-1:0]           assign_tag,
    output logic [ROWS-1:0][NUM_VCS-1:0]              recall,

    // A voted copy was repaired in this cycle
    output logic corrected
);

  // Returned credits of one VC never exceed twice the holder size
  localparam int unsigned BANK_W = HOLD_W + 1;

  typedef struct packed {
    logic [HOLD_W-1:0] assigned;
    logic [BANK_W-1:0] bank;
    logic              owner_done;
    logic              next_done;
    logic              active;
    logic [PORT_W-1:0] port;
    logic              busy;
    logic [PORT_W-1:0] owner;
    logic              released;
  } vc_state_t;

  vc_state_t [NUM_VCS-1:0]                          state_q;
  vc_state_t [NUM_VCS-1:0]                          state_next;
  logic      [NUM_VCS-1:0]                          spent_any;
  logic      [NUM_VCS-1:0]                          tail_any;
  logic      [NUM_VCS-1:0][ BANK_W-1:0]             returned_sum;
  logic      [NUM_VCS-1:0]                          owner_changed;
  logic      [NUM_VCS-1:0]                          owner_done;
  logic      [NUM_VCS-1:0]                          next_done;
  logic      [NUM_VCS-1:0]                          target_valid;
  logic      [NUM_VCS-1:0][ PORT_W-1:0]             target;
  logic      [NUM_VCS-1:0]                          ended;
  logic      [NUM_VCS-1:0]                          want;
  logic      [NUM_VCS-1:0]                          from_bank;
  logic      [NUM_VCS-1:0]                          draw_request;
  logic      [NUM_VCS-1:0]                          draw_bulk;
  logic      [NUM_VCS-1:0]                          draw;
  logic      [NUM_VCS-1:0]                          give;
  logic      [NUM_VCS-1:0]                          idle_bank;
  logic      [NUM_VCS-1:0]                          bank_out;
  logic      [   ROWS-1:0][NUM_VCS-1:0]             assign_d;
  logic      [   ROWS-1:0][NUM_VCS-1:0]             recall_d;
  logic      [NUM_VCS-1:0][LOCAL_W-1:0]             tag_d;
  logic                                             state_mismatch;
  logic                                             wire_mismatch;

  // ---------------------------------------------------------------------------
  // Reports from the holders
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      spent_any[v]    = 1'b0;
      tail_any[v]     = 1'b0;
      returned_sum[v] = '0;
      for (int r = 0; r < ROWS; r++) begin
        spent_any[v]    = spent_any[v] | spent[r][v];
        tail_any[v]     = tail_any[v] | tail_passed[r][v];
        returned_sum[v] = returned_sum[v] + BANK_W'(returned[r][v]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packet served
  // ---------------------------------------------------------------------------

  // The owner is served until its tail passes the subswitch, then the next
  // owner. A release at the column or an owner abort moves the next owner's
  // state into the owner's place. Only the packet served can pass a tail,
  // because no other packet holds credits of the VC.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      owner_changed[v] = state_q[v].released
          || (state_q[v].busy && (!vc_busy[v] || (vc_owner[v] != state_q[v].owner)));
      owner_done[v] = owner_changed[v] ? state_q[v].next_done : state_q[v].owner_done;
      next_done[v] = !owner_changed[v] && state_q[v].next_done;
      if (tail_any[v]) begin
        next_done[v]  = next_done[v] | owner_done[v];
        owner_done[v] = 1'b1;
      end

      if (vc_busy[v] && !owner_done[v]) begin
        target_valid[v] = 1'b1;
        target[v]       = vc_owner[v];
      end else begin
        target_valid[v] = vc_busy[v] && vc_next_valid[v] && !next_done[v];
        target[v]       = vc_next[v];
      end

      ended[v] = state_q[v].active
          && (tail_any[v] || !target_valid[v] || (target[v] != state_q[v].port));
    end
  end

  // ---------------------------------------------------------------------------
  // Assignment
  // ---------------------------------------------------------------------------

  // Returned credits go out before new ones are drawn
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      want[v] = target_valid[v] && (!state_q[v].active || ended[v]
          || (state_q[v].assigned < HOLD_W'(HOLD)) || spent_any[v]);
      from_bank[v] = want[v] && (state_q[v].bank != '0);
      draw_request[v] = want[v] && (state_q[v].bank == '0) && available[v];
      banked[v] = state_q[v].bank != '0;
    end
  end

  hmk_rr_arb #(
      .N(NUM_VCS)
  ) u_draw (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (draw_request & ~NUM_VCS'(1 << VC_CONTROL)),
      .advance(|draw_bulk),
      .gnt    (draw_bulk)
  );

  // VC0 draws first
  always_comb begin
    draw = draw_request[VC_CONTROL] ? NUM_VCS'(1 << VC_CONTROL) : draw_bulk;
    spend = |draw;
    spend_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (draw[v]) begin
        spend_vc = VC_W'(v);
      end
    end
    give = from_bank | draw;
  end

  // A VC that serves no packet hands one banked credit per cycle back to
  // hmk_outq. Pool credits parked at an idle VC would otherwise be lost to
  // the other VCs of the port.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      idle_bank[v] = !target_valid[v] && (state_q[v].bank != '0);
    end
    bank_out     = idle_bank & ~(idle_bank - NUM_VCS'(1));
    give_back    = |bank_out;
    give_back_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (bank_out[v]) begin
        give_back_vc = VC_W'(v);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      state_next[v]            = state_q[v];
      state_next[v].owner_done = vc_busy[v] && owner_done[v];
      state_next[v].next_done  = vc_busy[v] && next_done[v];
      state_next[v].active     = target_valid[v];
      state_next[v].port       = target[v];
      state_next[v].busy       = vc_busy[v];
      state_next[v].owner      = vc_owner[v];
      state_next[v].released   = release_valid && (release_vc == VC_W'(v));
      if (!state_q[v].active || ended[v]) begin
        state_next[v].assigned = HOLD_W'(give[v]);
      end else begin
        state_next[v].assigned = state_q[v].assigned + HOLD_W'(give[v]) - HOLD_W'(spent_any[v]);
      end
      state_next[v].bank = state_q[v].bank + returned_sum[v] - BANK_W'(from_bank[v])
          - BANK_W'(bank_out[v]);
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(state_q)),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_next),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Assign and recall wires
  // ---------------------------------------------------------------------------

  // The recall goes to the row that held the VC, on the same registered wire
  // as the assignments, so it arrives after all of them. The first credit of
  // the next packet may leave with it, and a holder that gets both returns
  // its old credits and keeps the new one under the new tag.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      tag_d[v] = target[v][LOCAL_W-1:0];
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        assign_d[r][v] = give[v] && (GRID_ROW_W'(target[v] >> LOCAL_W) == GRID_ROW_W'(r));
        recall_d[r][v] = ended[v] && (GRID_ROW_W'(state_q[v].port >> LOCAL_W) == GRID_ROW_W'(r));
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (2 * ROWS * NUM_VCS + NUM_VCS * LOCAL_W),
      .RESET_VALUE('0)
  ) u_wire (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       ({assign_d, recall_d, tag_d}),
      .q       ({assign_credit, recall, assign_tag}),
      .mismatch(wire_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Repaired copies
  // ---------------------------------------------------------------------------

  assign corrected = state_mismatch || wire_mismatch;

endmodule
