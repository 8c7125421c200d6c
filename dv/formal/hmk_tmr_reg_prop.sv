// =============================================================================
// hmk_tmr_reg_prop.sv
// Voted register repair proof
// =============================================================================

module hmk_tmr_reg_prop #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             we,
    input logic [WIDTH-1:0] d
);

  localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'('h5A5A5A5A);

  logic [WIDTH-1:0] q;
  logic             mismatch;

  hmk_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (d),
      .q       (q),
      .mismatch(mismatch)
  );

  // ---------------------------------------------------------------------------
  // Start state with one upset copy at most
  // ---------------------------------------------------------------------------

  // The copies start unconstrained, so the first cycle stands for any clean
  // state and any state a single upset can leave behind.
  logic [WIDTH-1:0] copy           [3];
  logic             started = 1'b0;
  logic             agree_01;
  logic             agree_12;
  logic             agree_02;
  logic [WIDTH-1:0] majority;

  assign copy[0]  = u_dut.copy_q[0];
  assign copy[1]  = u_dut.copy_q[1];
  assign copy[2]  = u_dut.copy_q[2];
  assign agree_01 = copy[0] == copy[1];
  assign agree_12 = copy[1] == copy[2];
  assign agree_02 = copy[0] == copy[2];
  assign majority = agree_12 ? copy[1] : copy[0];

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (agree_01 || agree_12 || agree_02);

  // ---------------------------------------------------------------------------
  // Written value
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] value_q;

  assign value = started ? value_q : majority;

  always_ff @(posedge clk) begin
    if (!rst_n) value_q <= RESET_VALUE;
    else if (we) value_q <= d;
    else value_q <= value;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    assert (q == value);
    assert (mismatch == !(agree_01 && agree_12));
    if (started) assert (agree_01 && agree_12);
  end

endmodule
