// =============================================================================
// hmk_secded_prop.sv
// SEC-DED correction, detection and prefix proof
// =============================================================================

module hmk_secded_prop #(
    parameter int unsigned DATA_W = hmk_pkg::FLIT_BITS,
    parameter int unsigned LONG_W = hmk_pkg::XBAR_BITS
) (
    input logic        [DATA_W-1:0] data,
    input logic        [DATA_W-1:0] other,
    input logic        [LONG_W-1:0] upper,
    input int unsigned              first,
    input int unsigned              second
);

  localparam int unsigned CHECK_W = hmk_pkg::secded_check_w(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  // ---------------------------------------------------------------------------
  // Encoder and decoder around a channel with up to two flips
  // ---------------------------------------------------------------------------

  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] flips;
  logic [ CODE_W-1:0] received;
  logic [CHECK_W-1:0] syndrome;
  logic               single_error;
  logic               double_error;
  logic [ DATA_W-1:0] data_corrected;

  hmk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  always_comb begin
    flips = '0;
    if (first < CODE_W) flips[first] = 1'b1;
    if (second < CODE_W) flips[second] = 1'b1;
  end

  assign received = {check, data} ^ flips;

  hmk_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data          (received[DATA_W-1:0]),
      .check         (received[CODE_W-1:DATA_W]),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error),
      .data_corrected(data_corrected)
  );

  // ---------------------------------------------------------------------------
  // Linearity and prefix
  // ---------------------------------------------------------------------------

  // The crossbar code is derived from the buffer code by XOR, which needs a
  // linear code whose short columns are the first columns of the long one
  localparam int unsigned LONG_CHECK_W = hmk_pkg::secded_check_w(LONG_W);

  logic [     CHECK_W-1:0] other_check;
  logic [     CHECK_W-1:0] sum_check;
  logic [LONG_CHECK_W-1:0] long_check;
  logic [LONG_CHECK_W-1:0] upper_check;
  logic [      LONG_W-1:0] sum_long;

  assign sum_long = upper ^ LONG_W'(data);

  hmk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_other (
      .data (other),
      .check(other_check)
  );

  hmk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_sum (
      .data (data ^ other),
      .check(sum_check)
  );

  hmk_secded_enc #(
      .DATA_W (LONG_W),
      .CHECK_W(LONG_CHECK_W)
  ) u_long (
      .data (sum_long),
      .check(long_check)
  );

  hmk_secded_enc #(
      .DATA_W (LONG_W),
      .CHECK_W(LONG_CHECK_W)
  ) u_upper (
      .data (upper),
      .check(upper_check)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (flips == '0) begin
      assert (syndrome == '0);
      assert (!single_error && !double_error);
      assert (data_corrected == data);
    end else if ((flips & (flips - 1)) == '0) begin
      assert (single_error && !double_error);
      assert (data_corrected == data);
    end else begin
      assert (double_error && !single_error);
    end

    assert (sum_check == (check ^ other_check));
    if (LONG_CHECK_W == CHECK_W) assert (long_check == (upper_check ^ LONG_CHECK_W'(check)));
  end

endmodule
