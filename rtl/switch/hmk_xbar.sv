// =============================================================================
// hmk_xbar.sv
// Flat crossbar with input and output registers
// =============================================================================

module hmk_xbar #(
    parameter int unsigned NUM_INPUTS  = hmk_pkg::NUM_PORTS,
    parameter int unsigned NUM_OUTPUTS = hmk_pkg::NUM_PORTS
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                [ NUM_INPUTS-1:0]                 launch,
    input  hmk_pkg::xbar_word_t [ NUM_INPUTS-1:0]                 launch_word,
    input  logic                [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] select,
    output logic                [NUM_OUTPUTS-1:0]                 out_valid,
    output hmk_pkg::xbar_word_t [NUM_OUTPUTS-1:0]                 out_word
);

  import hmk_pkg::*;

  // Vote mismatches are repaired in place and not counted by this unit
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned SELECT_W = NUM_OUTPUTS * NUM_INPUTS;

  xbar_word_t [ NUM_INPUTS-1:0]                 in_word_q;
  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] select_q;
  xbar_word_t [NUM_OUTPUTS-1:0]                 out_word_d;
  xbar_word_t [NUM_OUTPUTS-1:0]                 out_word_q;
  logic       [NUM_OUTPUTS-1:0]                 out_valid_d;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Words are covered by their codeword and are not reset. The steering
  // state is voted, so an upset cannot misdeliver a flit.
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      if (launch[p]) begin
        in_word_q[p] <= launch_word[p];
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (SELECT_W),
      .RESET_VALUE('0)
  ) u_select (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (select),
      .q       (select_q),
      .mismatch()
  );

  // ---------------------------------------------------------------------------
  // Traversal
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      out_word_d[o]  = '0;
      out_valid_d[o] = |select_q[o];
      for (int p = 0; p < NUM_INPUTS; p++) begin
        out_word_d[o] |= in_word_q[p] & {$bits(xbar_word_t) {select_q[o][p]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      if (out_valid_d[o]) begin
        out_word_q[o] <= out_word_d[o];
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (NUM_OUTPUTS),
      .RESET_VALUE('0)
  ) u_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (out_valid_d),
      .q       (out_valid),
      .mismatch()
  );

  assign out_word = out_word_q;

endmodule
