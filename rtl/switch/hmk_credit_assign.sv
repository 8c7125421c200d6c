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
    localparam int unsigned HOLD_W = $clog2(HOLD + 1)
) (
    input logic clk,
    input logic rst_n,

    // Credits of hmk_outq
    input  logic [NUM_VCS-1:0] available,
    output logic               spend,
    output logic [   VC_W-1:0] spend_vc,

    // Output VC ownership
    input logic [NUM_VCS-1:0]                 vc_busy,
    input logic [NUM_VCS-1:0][GRID_ROW_W-1:0] vc_owner_row,

    // Holders of this output in the subswitches of the column
    input  logic [ROWS-1:0][NUM_VCS-1:0]             spent,
    input  logic [ROWS-1:0][NUM_VCS-1:0]             tail_passed,
    input  logic [ROWS-1:0][NUM_VCS-1:0][HOLD_W-1:0] returned,
    output logic [ROWS-1:0][NUM_VCS-1:0]             assign_credit,
    output logic [ROWS-1:0][NUM_VCS-1:0]             recall
);

  // Vote mismatches are repaired in place and not counted by this unit
  /* verilator lint_off PINCONNECTEMPTY */

  // Returned credits of one VC never exceed twice the holder size
  localparam int unsigned BANK_W = HOLD_W + 1;

  typedef struct packed {
    logic [HOLD_W-1:0]     assigned;
    logic [BANK_W-1:0]     bank;
    logic                  tail_seen;
    logic                  active;
    logic [GRID_ROW_W-1:0] row;
  } vc_state_t;

  vc_state_t [NUM_VCS-1:0]              state_q;
  vc_state_t [NUM_VCS-1:0]              state_next;
  logic      [NUM_VCS-1:0]              active;
  logic      [NUM_VCS-1:0]              spent_any;
  logic      [NUM_VCS-1:0]              tail_any;
  logic      [NUM_VCS-1:0][ BANK_W-1:0] returned_sum;
  logic      [NUM_VCS-1:0]              want;
  logic      [NUM_VCS-1:0]              from_bank;
  logic      [NUM_VCS-1:0]              draw_request;
  logic      [NUM_VCS-1:0]              draw_bulk;
  logic      [NUM_VCS-1:0]              draw;
  logic      [NUM_VCS-1:0]              give;
  logic      [   ROWS-1:0][NUM_VCS-1:0] assign_d;
  logic      [   ROWS-1:0][NUM_VCS-1:0] recall_d;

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
  // Assignment
  // ---------------------------------------------------------------------------

  // A VC takes credits from its busy cycle until its tail passes the
  // subswitch. Returned credits go out before new ones are drawn.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      active[v] = vc_busy[v] && !state_q[v].tail_seen && !tail_any[v];
      want[v] = active[v] && ((state_q[v].assigned < HOLD_W'(HOLD)) || spent_any[v]);
      from_bank[v] = want[v] && (state_q[v].bank != '0);
      draw_request[v] = want[v] && (state_q[v].bank == '0) && available[v];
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

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      state_next[v] = state_q[v];
      state_next[v].tail_seen = vc_busy[v] && (state_q[v].tail_seen || tail_any[v]);
      state_next[v].active = active[v];
      if (active[v]) begin
        state_next[v].row = vc_owner_row[v];
      end
      if (state_q[v].active && !active[v]) begin
        state_next[v].assigned = '0;
      end else begin
        state_next[v].assigned = state_q[v].assigned + HOLD_W'(give[v]) - HOLD_W'(spent_any[v]);
      end
      state_next[v].bank = state_q[v].bank + returned_sum[v] - BANK_W'(from_bank[v]);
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
      .mismatch()
  );

  // ---------------------------------------------------------------------------
  // Assign and recall wires
  // ---------------------------------------------------------------------------

  // The recall goes to the row that held the VC, on the same registered wire
  // as the assignments, so it arrives after all of them.
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        assign_d[r][v] = give[v] && (vc_owner_row[v] == GRID_ROW_W'(r));
        recall_d[r][v] = state_q[v].active && !active[v] && (state_q[v].row == GRID_ROW_W'(r));
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (2 * ROWS * NUM_VCS),
      .RESET_VALUE('0)
  ) u_wire (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       ({assign_d, recall_d}),
      .q       ({assign_credit, recall}),
      .mismatch()
  );

endmodule
