// =============================================================================
// hmk_xbar.sv
// Flat crossbar into the output registers
// =============================================================================

module hmk_xbar #(
    parameter int unsigned NUM_INPUTS  = hmk_pkg::NUM_PORTS,
    parameter int unsigned NUM_OUTPUTS = hmk_pkg::NUM_PORTS
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  hmk_pkg::xbar_word_t [ NUM_INPUTS-1:0]                 launch_word,
    input  logic                [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] select,
    input  logic                [NUM_OUTPUTS-1:0]                 spend,
    output logic                [NUM_OUTPUTS-1:0]                 coming,
    output logic                [NUM_OUTPUTS-1:0]                 out_valid,
    output hmk_pkg::xbar_word_t [NUM_OUTPUTS-1:0]                 out_word,
    output logic                [NUM_OUTPUTS-1:0]                 out_paid,
    output logic                                                  corrected
);

  import hmk_pkg::*;

  xbar_word_t [ NUM_INPUTS-1:0]                 launch_q;
  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] select_q;
  logic                                         select_mismatch;
  logic                                         valid_mismatch;
  xbar_word_t [NUM_OUTPUTS-1:0]                 out_word_d;
  xbar_word_t [NUM_OUTPUTS-1:0]                 out_word_q;
  logic       [NUM_OUTPUTS-1:0]                 out_valid_d;
  logic       [NUM_OUTPUTS-1:0]                 spend_q;
  logic                                         paid_mismatch;
  logic                                         spend_mismatch;

  // ---------------------------------------------------------------------------
  // Launch registers
  // ---------------------------------------------------------------------------

  // Every input registers the word of its picked VC whether or not it wins,
  // and the grant of the output stage is registered beside it. The words are
  // covered by their codeword and are not reset. The select is voted.
  always_ff @(posedge clk) begin
    launch_q <= launch_word;
  end

  hmk_tmr_reg #(
      .WIDTH      (NUM_OUTPUTS * NUM_INPUTS),
      .RESET_VALUE('0)
  ) u_select (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (select),
      .q       (select_q),
      .mismatch(select_mismatch)
  );

  // The spend of each grant travels beside it to the output queue
  hmk_tmr_reg #(
      .WIDTH      (NUM_OUTPUTS),
      .RESET_VALUE('0)
  ) u_spend (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (spend),
      .q       (spend_q),
      .mismatch(spend_mismatch)
  );

  // A registered grant lands in the output register in the next cycle
  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      coming[o] = |select_q[o];
    end
  end

  // ---------------------------------------------------------------------------
  // Traversal
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      out_word_d[o]  = '0;
      out_valid_d[o] = |select_q[o];
      for (int p = 0; p < NUM_INPUTS; p++) begin
        out_word_d[o] |= launch_q[p] & {$bits(xbar_word_t) {select_q[o][p]}};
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
      .mismatch(valid_mismatch)
  );

  hmk_tmr_reg #(
      .WIDTH      (NUM_OUTPUTS),
      .RESET_VALUE('0)
  ) u_paid (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (spend_q),
      .q       (out_paid),
      .mismatch(paid_mismatch)
  );

  assign out_word  = out_word_q;
  assign corrected = select_mismatch || valid_mismatch || spend_mismatch || paid_mismatch;

endmodule
