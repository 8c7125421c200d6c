// =============================================================================
// hmk_costorder.sv
// Port cost and cost-order matrix
// =============================================================================

module hmk_costorder (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic           [hmk_pkg::NUM_PORTS-1:0][hmk_pkg::ESTIMATE_W-1:0] estimate,
    input  logic           [hmk_pkg::NUM_PORTS-1:0][    hmk_pkg::HINT_W-1:0] hint,
           hmk_cfg_if.unit                                                   cfg,
    output logic           [hmk_pkg::NUM_PORTS-1:0][ hmk_pkg::NUM_PORTS-1:0] order,
    output logic           [hmk_pkg::NUM_PORTS-1:0][    hmk_pkg::COST_W-1:0] cost
);

  import hmk_pkg::*;

  // Widest hint shifted by the largest cost_shift, plus the estimate and a carry
  localparam cfg_t CFG_ZERO = '0;
  localparam int unsigned SHIFT_MAX = (1 << $bits(CFG_ZERO.cost_shift)) - 1;
  localparam int unsigned SUM_W = HINT_W + SHIFT_MAX + 1;
  localparam logic [COST_W-1:0] COST_MAX = '1;

  logic [NUM_PORTS-1:0][SUM_W-1:0] sum;
  logic [NUM_PORTS-1:0][COST_W-1:0] cost_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order_reset;

  // ---------------------------------------------------------------------------
  // Saturating cost
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      sum[p] = SUM_W'(estimate[p]) + (SUM_W'(hint[p]) << cfg.cfg.cost_shift);
      cost_d[p] = (sum[p] > SUM_W'(COST_MAX)) ? COST_MAX : sum[p][COST_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Order matrix
  // ---------------------------------------------------------------------------

  // Only the upper triangle is compared. The lower one is its complement,
  // and equal costs put the lower index first.
  always_comb begin
    order_d = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = i + 1; j < NUM_PORTS; j++) begin
        order_d[i][j] = cost_d[i] <= cost_d[j];
        order_d[j][i] = !order_d[i][j];
      end
    end
  end

  always_comb begin
    order_reset = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = i + 1; j < NUM_PORTS; j++) begin
        order_reset[i][j] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost  <= '0;
      order <= order_reset;
    end else begin
      cost  <= cost_d;
      order <= order_d;
    end
  end

endmodule
