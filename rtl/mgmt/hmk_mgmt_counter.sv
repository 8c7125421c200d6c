// =============================================================================
// hmk_mgmt_counter.sv
// Statistics counter, saturating or wrapping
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
    output logic [COUNT_W-1:0] count
);

  logic [COUNT_W-1:0] count_q;
  logic [  COUNT_W:0] sum;

  assign sum = {1'b0, count_q} + (COUNT_W + 1)'(step);

  // A clearing write keeps the events of its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= COUNT_W'(step);
    end else if (SATURATE && sum[COUNT_W]) begin
      count_q <= '1;
    end else begin
      count_q <= sum[COUNT_W-1:0];
    end
  end

  assign count = count_q;

endmodule
