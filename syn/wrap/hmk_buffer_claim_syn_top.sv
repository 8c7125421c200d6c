// =============================================================================
// hmk_buffer_claim_syn_top.sv
// Flat-port synthesis top for hmk_buffer_claim
// =============================================================================

module hmk_buffer_claim_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned NUM_COLUMNS = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned COLUMN_W    = (NUM_COLUMNS > 1) ? $clog2(NUM_COLUMNS) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [    NUM_VCS-1:0]               asking,
    input  logic [    NUM_VCS-1:0][COLUMN_W-1:0] asking_column,
    input  logic [NUM_COLUMNS-1:0][ NUM_VCS-1:0] empty,
    input  logic [    NUM_VCS-1:0]               grant,
    input  logic [    NUM_VCS-1:0][COLUMN_W-1:0] grant_column,
    input  logic [    NUM_VCS-1:0]               drop,
    input  logic [    NUM_VCS-1:0][COLUMN_W-1:0] drop_column,
    output logic [    NUM_VCS-1:0]               ready,
    output logic                                 corrected
);

  hmk_buffer_claim #(
      .NUM_COLUMNS(NUM_COLUMNS)
  ) u_claim (
      .clk          (clk),
      .rst_n        (rst_n),
      .asking       (asking),
      .asking_column(asking_column),
      .empty        (empty),
      .grant        (grant),
      .grant_column (grant_column),
      .drop         (drop),
      .drop_column  (drop_column),
      .ready        (ready),
      .corrected    (corrected)
  );

endmodule
