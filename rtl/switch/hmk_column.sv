// =============================================================================
// hmk_column.sv
// Column stage of one output port
// =============================================================================

module hmk_column
  import hmk_pkg::*;
#(
    parameter  int unsigned ROWS  = NUM_PORTS / GROUP_SIZE,
    parameter  int unsigned AGE_W = 3,
    localparam int unsigned LANES = 2,
    localparam int unsigned GRID_ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Output registers of the subswitches in this column, lane 0 for VC0
    input  logic       [ROWS-1:0][LANES-1:0]            head_valid,
    input  xbar_word_t [ROWS-1:0][LANES-1:0]            head_word,
    input  logic       [ROWS-1:0][LANES-1:0][ VC_W-1:0] head_vc,
    input  logic       [ROWS-1:0][LANES-1:0]            head_last,
    input  logic       [ROWS-1:0][LANES-1:0]            head_paid,
    input  logic       [ROWS-1:0][LANES-1:0][AGE_W-1:0] head_age,
    output logic       [ROWS-1:0][LANES-1:0]            take,

    // Room in the VC0 lane and bulk FIFO of hmk_outq
    input logic [LANES-1:0] room,

    // Owner row of each output VC
    input logic [NUM_VCS-1:0]                 vc_busy,
    input logic [NUM_VCS-1:0][GRID_ROW_W-1:0] vc_owner_row,

    output logic                  out_valid,
    output xbar_word_t            out_word,
    output logic                  out_paid,
    output logic                  release_valid,
    output logic       [VC_W-1:0] release_vc,
    output logic                  corrected
);

  localparam int unsigned POINTER_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic       [    LANES-1:0][ROWS-1:0] candidate;
  logic       [     ROWS-1:0]           pick;
  logic                                 control_active;
  logic                                 lane;
  logic       [POINTER_W-1:0]           pointer_q;
  logic                                 winner_valid;
  xbar_word_t                           winner_word;
  logic       [     VC_W-1:0]           winner_vc;
  logic                                 winner_last;
  logic                                 winner_paid;
  logic                                 valid_mismatch;
  logic                                 paid_mismatch;

  // ---------------------------------------------------------------------------
  // Lane choice
  // ---------------------------------------------------------------------------

  // A flit leaves only from the row of its VC's owner. The next owner's
  // flits wait in their output register until the owner's tail has won here,
  // so two packets never interleave on one output VC.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int r = 0; r < ROWS; r++) begin
        candidate[k][r] = head_valid[r][k] && room[k] && vc_busy[head_vc[r][k]]
            && (vc_owner_row[head_vc[r][k]] == GRID_ROW_W'(r));
      end
    end
    control_active = |candidate[0];
    lane = !control_active;
  end

  // ---------------------------------------------------------------------------
  // Oldest row
  // ---------------------------------------------------------------------------

  // Rows of equal coarse age rank from the pointer upward
  function automatic logic beats(input logic [POINTER_W-1:0] rank_a,
                                 input logic [POINTER_W-1:0] rank_b, input logic [AGE_W-1:0] age_a,
                                 input logic [AGE_W-1:0] age_b);
    if (age_a != age_b) return age_a > age_b;
    return rank_a < rank_b;
  endfunction

  always_comb begin
    for (int a = 0; a < ROWS; a++) begin
      pick[a] = candidate[lane][a];
      for (int b = 0; b < ROWS; b++) begin
        if ((a != b) && candidate[lane][b] && !beats(
                POINTER_W'(a) - pointer_q,
                POINTER_W'(b) - pointer_q,
                head_age[a][lane],
                head_age[b][lane]
            )) begin
          pick[a] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    take         = '0;
    winner_valid = |pick;
    winner_word  = '0;
    winner_vc    = '0;
    winner_last  = 1'b0;
    winner_paid  = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      if (pick[r]) begin
        take[r][lane] = 1'b1;
        winner_word   = head_word[r][lane];
        winner_vc     = head_vc[r][lane];
        winner_last   = head_last[r][lane];
        winner_paid   = head_paid[r][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (winner_valid) begin
      pointer_q <= pointer_q + POINTER_W'(1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Column register and release
  // ---------------------------------------------------------------------------

  // A tail releases its output VC when it wins here, because nothing can
  // overtake it after this stage
  assign release_valid = winner_valid && winner_last;
  assign release_vc    = winner_vc;

  hmk_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE('0)
  ) u_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (winner_valid),
      .q       (out_valid),
      .mismatch(valid_mismatch)
  );

  always_ff @(posedge clk) begin
    if (winner_valid) begin
      out_word <= winner_word;
    end
  end

  hmk_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE('0)
  ) u_paid (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (winner_valid),
      .d       (winner_paid),
      .q       (out_paid),
      .mismatch(paid_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Repaired copies
  // ---------------------------------------------------------------------------

  assign corrected = valid_mismatch || paid_mismatch;

endmodule
