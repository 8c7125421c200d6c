// =============================================================================
// hmk_fault_timeout.sv
// Packet timers per input VC with shared prescaler
// =============================================================================

module hmk_fault_timeout (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                [hmk_pkg::TIMEOUT_W-1:0] packet_timeout,
           hmk_timeout_if.fault                          timeout        [hmk_pkg::NUM_PORTS],
    output logic                                         upset_corrected
);

  import hmk_pkg::*;

  // Timers advance once per 32 cycles. The limit is rounded up so that no
  // packet is truncated before the programmed value.
  localparam int unsigned PRESCALE_W = 5;
  localparam int unsigned TIMER_W = TIMEOUT_W - PRESCALE_W + 1;
  localparam int unsigned LIMIT_OFFSET = 29;

  typedef struct packed {
    logic [PRESCALE_W-1:0] prescale;
    logic [TIMER_W-1:0]    limit;
    logic                  enable;
  } shared_t;

  typedef struct packed {
    logic [NUM_VCS-1:0][TIMER_W-1:0] count;
    logic [NUM_VCS-1:0]              truncate;
  } timer_t;

  shared_t                               shared_q;
  shared_t                               shared_d;
  logic                                  shared_mismatch;
  logic    [ NUM_PORTS-1:0]              timer_mismatch;
  logic    [PRESCALE_W-1:0]              prescale_q;
  logic                                  tick;
  logic    [   TIMER_W-1:0]              limit_q;
  logic                                  enable_q;

  logic    [ NUM_PORTS-1:0][NUM_VCS-1:0] restart;
  logic    [ NUM_PORTS-1:0][NUM_VCS-1:0] truncate;

  // ---------------------------------------------------------------------------
  // Shared prescaler and limit
  // ---------------------------------------------------------------------------

  assign tick = &prescale_q;

  assign shared_d.prescale = prescale_q + 1'b1;
  assign shared_d.limit = TIMER_W'(({1'b0, packet_timeout} + (TIMEOUT_W + 1)'(LIMIT_OFFSET))
      >> PRESCALE_W);
  assign shared_d.enable = (packet_timeout != '0);

  hmk_tmr_reg #(
      .WIDTH      ($bits(shared_t)),
      .RESET_VALUE('0)
  ) u_shared (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (shared_d),
      .q       (shared_q),
      .mismatch(shared_mismatch)
  );

  assign prescale_q = shared_q.prescale;
  assign limit_q    = shared_q.limit;
  assign enable_q   = shared_q.enable;

  // ---------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    timer_t                            timer_q;
    timer_t                            timer_d;
    logic   [NUM_VCS-1:0][TIMER_W-1:0] count_q;
    logic   [NUM_VCS-1:0]              expire;
    logic   [NUM_VCS-1:0]              truncate_q;

    assign count_q = timer_q.count;
    assign truncate_q = timer_q.truncate;

    assign restart[p] = ~{NUM_VCS{enable_q}} | ~timeout[p].busy | timeout[p].forward
        | timeout[p].hold;

    always_comb begin
      for (int v = 0; v < NUM_VCS; v++) begin
        expire[v] = !restart[p][v] && tick && (count_q[v] >= limit_q);
      end
    end

    always_comb begin
      timer_d.truncate = expire;
      for (int v = 0; v < NUM_VCS; v++) begin
        timer_d.count[v] = count_q[v];
        if (restart[p][v] || expire[v]) begin
          timer_d.count[v] = '0;
        end else if (tick) begin
          timer_d.count[v] = count_q[v] + 1'b1;
        end
      end
    end

    hmk_tmr_reg #(
        .WIDTH      ($bits(timer_t)),
        .RESET_VALUE('0)
    ) u_timer (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (timer_d),
        .q       (timer_q),
        .mismatch(timer_mismatch[p])
    );

    assign truncate[p]         = truncate_q;
    assign timeout[p].truncate = truncate[p];
  end

  assign upset_corrected = shared_mismatch || (|timer_mismatch);

endmodule
