// =============================================================================
// hmk_ecc_reg_prop.sv
// Coded register correction and write-back proof
// =============================================================================

module hmk_ecc_reg_prop #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned CHECK_W = hmk_pkg::secded_check_w(WIDTH)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     we,
    input logic [        WIDTH-1:0] d,
    input logic [        WIDTH-1:0] origin,
    input logic [CHECK_W+WIDTH-1:0] flips
);

  localparam int unsigned CODE_W = CHECK_W + WIDTH;
  localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'('h5A5A5A5A);

  logic [WIDTH-1:0] q;
  logic             mismatch;
  logic             corrected;
  logic             uncorrectable;

  hmk_ecc_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .we           (we),
      .d            (d),
      .q            (q),
      .mismatch     (mismatch),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Start state with two flipped bits at most
  // ---------------------------------------------------------------------------

  // The stored word starts unconstrained and is tied in the first cycle to a
  // codeword of origin with the flips applied, so the first cycle stands for
  // any clean state and any state left by one or two upsets.
  logic [CHECK_W-1:0] origin_check;
  logic [ CODE_W-1:0] stored;
  logic               started = 1'b0;
  logic               single;
  logic               double;

  hmk_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_origin_enc (
      .data (origin),
      .check(origin_check)
  );

  assign stored = u_dut.stored_q;
  assign single = !started && (flips != '0) && ((flips & (flips - 1'b1)) == '0);
  assign double = !started && (flips != '0) && !single;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (stored == ({origin_check, origin} ^ flips));
      assume (((flips & (flips - 1'b1)) & ((flips & (flips - 1'b1)) - 1'b1)) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Written value
  // ---------------------------------------------------------------------------

  // A double error loses the value, and the register keeps the data as read
  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] value_q;

  assign value = started ? value_q : origin;

  always_ff @(posedge clk) begin
    if (!rst_n) value_q <= RESET_VALUE;
    else if (we) value_q <= d;
    else if (double) value_q <= q;
    else value_q <= value;
  end

  logic [CHECK_W-1:0] value_check;

  hmk_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_value_enc (
      .data (value),
      .check(value_check)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (double) begin
      assert (uncorrectable && mismatch && !corrected);
    end else begin
      assert (q == value);
      assert (stored == ({value_check, value} ^ (started ? '0 : flips)));
      assert (mismatch == single);
      assert (corrected == single);
      assert (!uncorrectable);
    end
  end

endmodule
