// =============================================================================
// hmk_fault_timeout.sv
// Packet timers per input VC with shared prescaler
// =============================================================================

module hmk_fault_timeout (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                [hmk_pkg::TIMEOUT_W-1:0] packet_timeout,
          hmk_timeout_if.fault                          timeout       [hmk_pkg::NUM_PORTS]
);

  import hmk_pkg::*;

  // Timers advance once per 32 cycles. The limit is rounded up so that no
  // packet is truncated before the programmed value.
  localparam int unsigned PRESCALE_W = 5;
  localparam int unsigned TIMER_W = TIMEOUT_W - PRESCALE_W + 1;
  localparam int unsigned LIMIT_OFFSET = 29;

  logic [PRESCALE_W-1:0]              prescale_q;
  logic                               tick;
  logic [   TIMER_W-1:0]              limit_q;
  logic                               enable_q;

  logic [ NUM_PORTS-1:0][NUM_VCS-1:0] restart;
  logic [ NUM_PORTS-1:0][NUM_VCS-1:0] truncate;

  // ---------------------------------------------------------------------------
  // Shared prescaler and limit
  // ---------------------------------------------------------------------------

  assign tick = &prescale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q <= '0;
      limit_q    <= '0;
      enable_q   <= 1'b0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      limit_q <= TIMER_W'(({1'b0, packet_timeout} + (TIMEOUT_W + 1)'(LIMIT_OFFSET)) >> PRESCALE_W);
      enable_q <= (packet_timeout != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_VCS-1:0][TIMER_W-1:0] count_q;
    logic [NUM_VCS-1:0]              expire;
    logic [NUM_VCS-1:0]              truncate_q;

    assign restart[p] = ~{NUM_VCS{enable_q}} | ~timeout[p].busy | timeout[p].forward
        | timeout[p].hold;

    always_comb begin
      for (int v = 0; v < NUM_VCS; v++) begin
        expire[v] = !restart[p][v] && tick && (count_q[v] >= limit_q);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q    <= '0;
        truncate_q <= '0;
      end else begin
        truncate_q <= expire;
        for (int v = 0; v < NUM_VCS; v++) begin
          if (restart[p][v] || expire[v]) begin
            count_q[v] <= '0;
          end else if (tick) begin
            count_q[v] <= count_q[v] + 1'b1;
          end
        end
      end
    end

    assign truncate[p]         = truncate_q;
    assign timeout[p].truncate = truncate[p];
  end

endmodule
