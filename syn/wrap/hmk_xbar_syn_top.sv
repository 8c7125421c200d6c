// =============================================================================
// hmk_xbar_syn_top.sv
// Flat-port synthesis top for hmk_xbar
// =============================================================================

module hmk_xbar_syn_top
  import hmk_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  xbar_word_t [NUM_PORTS-1:0]                launch_word,
    input  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] select,
    input  logic       [NUM_PORTS-1:0]                spend,
    output logic       [NUM_PORTS-1:0]                coming,
    output logic       [NUM_PORTS-1:0]                out_valid,
    output xbar_word_t [NUM_PORTS-1:0]                out_word,
    output logic       [NUM_PORTS-1:0]                out_paid,
    output logic                                      corrected
);

  hmk_xbar #(
      .NUM_INPUTS (NUM_PORTS),
      .NUM_OUTPUTS(NUM_PORTS)
  ) u_xbar (
      .clk        (clk),
      .rst_n      (rst_n),
      .launch_word(launch_word),
      .select     (select),
      .spend      (spend),
      .coming     (coming),
      .out_valid  (out_valid),
      .out_word   (out_word),
      .out_paid   (out_paid),
      .corrected  (corrected)
  );

endmodule
