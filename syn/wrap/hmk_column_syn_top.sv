// =============================================================================
// hmk_column_syn_top.sv
// Flat-port synthesis top for hmk_column
// =============================================================================

module hmk_column_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned ROWS       = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned AGE_W      = 3,
    localparam int unsigned LANES      = 2,
    localparam int unsigned GRID_ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic       [   ROWS-1:0][     LANES-1:0]            head_valid,
    input  xbar_word_t [   ROWS-1:0][     LANES-1:0]            head_word,
    input  logic       [   ROWS-1:0][     LANES-1:0][ VC_W-1:0] head_vc,
    input  logic       [   ROWS-1:0][     LANES-1:0]            head_last,
    input  logic       [   ROWS-1:0][     LANES-1:0]            head_paid,
    input  logic       [   ROWS-1:0][     LANES-1:0][AGE_W-1:0] head_age,
    output logic       [   ROWS-1:0][     LANES-1:0]            take,
    input  logic       [  LANES-1:0]                            room,
    input  logic       [NUM_VCS-1:0]                            vc_busy,
    input  logic       [NUM_VCS-1:0][GRID_ROW_W-1:0]            vc_owner_row,
    output logic                                                out_valid,
    output xbar_word_t                                          out_word,
    output logic                                                out_paid,
    output logic                                                release_valid,
    output logic       [   VC_W-1:0]                            release_vc,
    output logic                                                corrected
);

  hmk_column #(
      .ROWS (ROWS),
      .AGE_W(AGE_W)
  ) u_column (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid),
      .head_word    (head_word),
      .head_vc      (head_vc),
      .head_last    (head_last),
      .head_paid    (head_paid),
      .head_age     (head_age),
      .take         (take),
      .room         (room),
      .vc_busy      (vc_busy),
      .vc_owner_row (vc_owner_row),
      .out_valid    (out_valid),
      .out_word     (out_word),
      .out_paid     (out_paid),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .corrected    (corrected)
  );

endmodule
