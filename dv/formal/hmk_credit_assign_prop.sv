// =============================================================================
// hmk_credit_assign_prop.sv
// Downstream credit assignment and conservation proof
// =============================================================================

module hmk_credit_assign_prop #(
    parameter  int unsigned ROWS       = 2,
    parameter  int unsigned HOLD       = 4,
    localparam int unsigned NUM_VCS    = hmk_pkg::NUM_VCS,
    localparam int unsigned VC_W       = hmk_pkg::VC_W,
    localparam int unsigned GRID_ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned HOLD_W     = $clog2(HOLD + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_VCS-1:0]                 available,
    input logic [NUM_VCS-1:0]                 vc_busy,
    input logic [NUM_VCS-1:0][GRID_ROW_W-1:0] vc_owner_row,
    input logic [   ROWS-1:0][   NUM_VCS-1:0] use_credit,
    input logic [   ROWS-1:0][   NUM_VCS-1:0] use_tail
);

  localparam int unsigned KEPT_LIMIT = 8;

  logic                                     spend;
  logic [VC_W-1:0]                          spend_vc;
  logic [ROWS-1:0][NUM_VCS-1:0]             spent;
  logic [ROWS-1:0][NUM_VCS-1:0]             tail_passed;
  logic [ROWS-1:0][NUM_VCS-1:0][HOLD_W-1:0] returned;
  logic [ROWS-1:0][NUM_VCS-1:0]             assign_credit;
  logic [ROWS-1:0][NUM_VCS-1:0]             recall;

  hmk_credit_assign #(
      .ROWS(ROWS),
      .HOLD(HOLD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .available    (available),
      .spend        (spend),
      .spend_vc     (spend_vc),
      .vc_busy      (vc_busy),
      .vc_owner_row (vc_owner_row),
      .spent        (spent),
      .tail_passed  (tail_passed),
      .returned     (returned),
      .assign_credit(assign_credit),
      .recall       (recall)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Holders at the subswitches
  // ---------------------------------------------------------------------------

  // A credit can be used in the cycle it arrives. The spend and the tail are
  // reported a cycle after the grant, and a recall returns everything held,
  // this cycle's credit and grant included, in the next cycle.
  logic [ROWS-1:0][NUM_VCS-1:0][3:0] held;
  logic [ROWS-1:0][NUM_VCS-1:0][3:0] level;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        level[r][v] = held[r][v] + 4'(assign_credit[r][v]) - 4'(use_credit[r][v]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!rst_n) begin
          held[r][v]        <= '0;
          returned[r][v]    <= '0;
          spent[r][v]       <= 1'b0;
          tail_passed[r][v] <= 1'b0;
        end else begin
          held[r][v]        <= recall[r][v] ? '0 : level[r][v];
          returned[r][v]    <= recall[r][v] ? HOLD_W'(level[r][v]) : '0;
          spent[r][v]       <= use_credit[r][v];
          tail_passed[r][v] <= use_tail[r][v];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Owners
  // ---------------------------------------------------------------------------

  logic [NUM_VCS-1:0]                 busy_q;
  logic [NUM_VCS-1:0]                 settled;
  logic [NUM_VCS-1:0][GRID_ROW_W-1:0] owner_row_q;
  logic [   ROWS-1:0][   NUM_VCS-1:0] passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= '0;
      settled <= '0;
      passed  <= '0;
    end else begin
      busy_q  <= vc_busy;
      settled <= vc_busy & busy_q;
      for (int r = 0; r < ROWS; r++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (!vc_busy[v]) passed[r][v] <= 1'b0;
          else if (use_tail[r][v]) passed[r][v] <= 1'b1;
        end
      end
    end
    owner_row_q <= vc_owner_row;
  end

  // ---------------------------------------------------------------------------
  // Legal use
  // ---------------------------------------------------------------------------

  // An output VC keeps its owner while busy and is idle for a cycle between
  // owners. Only the owner row spends, only from credits it holds and before
  // its tail has passed, and its tail passes once. A holder waiting on a
  // recall spends nothing.
  always_comb begin
    if (rst_n && started) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (busy_q[v] && vc_busy[v]) assume (vc_owner_row[v] == owner_row_q[v]);
        for (int r = 0; r < ROWS; r++) begin
          if (use_credit[r][v]) begin
            assume (vc_busy[v] && settled[v] && vc_owner_row[v] == GRID_ROW_W'(r) && !passed[r][v]);
            assume (held[r][v] != '0 || assign_credit[r][v]);
          end
          if (use_tail[r][v]) assume (use_credit[r][v]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credits kept at the assigner
  // ---------------------------------------------------------------------------

  // Drawn and returned credits less those assigned, per VC
  logic signed [7:0] kept[NUM_VCS];

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!rst_n) begin
        kept[v] <= '0;
      end else begin
        logic signed [7:0] change;
        change = (spend && spend_vc == VC_W'(v)) ? 8'sd1 : 8'sd0;
        for (int r = 0; r < ROWS; r++) begin
          change = change + 8'(returned[r][v]) - 8'(assign_credit[r][v]);
        end
        kept[v] <= kept[v] + change;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      if (spend) assert (available[spend_vc]);
      for (int v = 0; v < NUM_VCS; v++) begin
        assert (kept[v] >= 0);
        assert (kept[v] <= 8'(KEPT_LIMIT));
        for (int r = 0; r < ROWS; r++) begin
          assert (held[r][v] <= 4'(HOLD));
          if (assign_credit[r][v]) assert (busy_q[v] && owner_row_q[v] == GRID_ROW_W'(r));
          for (int q = r + 1; q < ROWS; q++) begin
            assert (!(assign_credit[r][v] && assign_credit[q][v]));
          end
        end
      end
    end
  end

endmodule
