// =============================================================================
// hmk_mgmt_counter.sv
// SEC-DED coded statistics counter with write-back
// =============================================================================

module hmk_mgmt_counter #(
    parameter int unsigned COUNT_W  = 32,
    parameter int unsigned STEP_W   = 1,
    parameter bit          SATURATE = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic [ STEP_W-1:0] step,
    output logic [COUNT_W-1:0] count,
    output logic               corrected,
    output logic               uncorrectable
);

  // A step deferred by a correction cycle waits in the pending field, which
  // is coded together with the count.
  localparam int unsigned PENDING_W = STEP_W + 1;
  localparam int unsigned DATA_W = COUNT_W + PENDING_W;
  localparam int unsigned CHECK_W = hmk_pkg::secded_check_w(DATA_W);

  typedef struct packed {
    logic [PENDING_W-1:0] pending;
    logic [COUNT_W-1:0]   value;
  } counter_t;

  logic     [CHECK_W-1:0] check_q;
  counter_t               data_q;
  counter_t               fixed;
  counter_t               next;
  logic     [CHECK_W-1:0] next_check;
  logic     [CHECK_W-1:0] syndrome;
  logic     [  COUNT_W:0] sum;

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------

  hmk_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data          (data_q),
      .check         (check_q),
      .syndrome      (syndrome),
      .single_error  (corrected),
      .double_error  (uncorrectable),
      .data_corrected(fixed)
  );

  // ---------------------------------------------------------------------------
  // Next value
  // ---------------------------------------------------------------------------

  // The count is added as read and the syndrome is computed beside it. A
  // non-zero syndrome writes back the corrected value instead and defers the
  // step by one cycle, which keeps the decoder off the adder path.
  assign sum = {1'b0, data_q.value} + (COUNT_W + 1)'(step) + (COUNT_W + 1)'(data_q.pending);

  // A clearing write keeps the events of its own cycle
  always_comb begin
    next = '0;
    if (uncorrectable) begin
      next.value   = '1;
      next.pending = PENDING_W'(step);
    end else if (syndrome != '0) begin
      next.value   = clear ? '0 : fixed.value;
      next.pending = clear ? PENDING_W'(step) : fixed.pending + PENDING_W'(step);
    end else if (clear) begin
      next.value = COUNT_W'(step);
    end else if (SATURATE && sum[COUNT_W]) begin
      next.value = '1;
    end else begin
      next.value = sum[COUNT_W-1:0];
    end
  end

  hmk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (next),
      .check(next_check)
  );

  // The all-zero word is a valid codeword, so reset needs no encoder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= '0;
      data_q  <= '0;
    end else begin
      check_q <= next_check;
      data_q  <= next;
    end
  end

  // Reads take the corrected value, so a read in the cycle of an upset is right
  assign count = uncorrectable ? '1 : fixed.value;

endmodule
