// =============================================================================
// hmk_xbar_hier.sv
// Hierarchical crossbar of the large build
// =============================================================================

module hmk_xbar_hier
  import hmk_pkg::*;
#(
    localparam int unsigned NUM_ROWS    = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned NUM_COLUMNS = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned GRID_ROW_W  = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1,
    localparam int unsigned LANES       = 2
) (
    input logic clk,
    input logic rst_n,

    // Row buses, driven from the launch registers of the input stage
    input logic       [NUM_PORTS-1:0]             launch_valid,
    input xbar_word_t [NUM_PORTS-1:0]             launch_word,
    input logic       [NUM_PORTS-1:0][  VC_W-1:0] launch_in_vc,
    input logic       [NUM_PORTS-1:0][PORT_W-1:0] launch_port,
    input logic       [NUM_PORTS-1:0][  VC_W-1:0] launch_out_vc,
    input logic       [NUM_PORTS-1:0]             launch_start,
    input logic       [NUM_PORTS-1:0]             launch_end,
    input logic       [NUM_PORTS-1:0]             launch_error,

    // Subswitch buffer slots freed, per input port, column and input VC
    output logic [NUM_PORTS-1:0][NUM_COLUMNS-1:0][NUM_VCS-1:0] slot_free,

    // Downstream credits of each output port
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] available,
    input  logic [NUM_PORTS-1:0]              dead,
    input  logic [NUM_PORTS-1:0][  LANES-1:0] room,
    output logic [NUM_PORTS-1:0]              spend,
    output logic [NUM_PORTS-1:0][   VC_W-1:0] spend_vc,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] banked,
    output logic [NUM_PORTS-1:0]              give_back,
    output logic [NUM_PORTS-1:0][   VC_W-1:0] give_back_vc,

    // Output VC owners and next owners from the VC allocators, by input port
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]             vc_busy,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] vc_owner,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]             vc_next_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] vc_next,

    // Column registers and VC release
    output logic       [NUM_PORTS-1:0]           coming,
    output logic       [NUM_PORTS-1:0]           out_valid,
    output xbar_word_t [NUM_PORTS-1:0]           out_word,
    output logic       [NUM_PORTS-1:0]           out_paid,
    output logic       [NUM_PORTS-1:0]           release_valid,
    output logic       [NUM_PORTS-1:0][VC_W-1:0] release_vc,

    // A voted copy was repaired in this cycle
    output logic corrected
);

  localparam int unsigned HOLD = 4;
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);
  localparam int unsigned AGE_W = 3;
  localparam int unsigned AGE_UNIT_W = 3;
  localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE);
  localparam int unsigned COLUMN_W = (NUM_COLUMNS > 1) ? $clog2(NUM_COLUMNS) : 1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic [AGE_UNIT_W-1:0] age_count_q;
  logic age_tick;

  // Subswitch side, indexed [row][column][local output]
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0] sub_assign;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0][LOCAL_W-1:0] sub_tag;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0] sub_owner_here;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0][LOCAL_W-1:0] sub_owner_local;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0] sub_recall;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0] sub_spent;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0] sub_tail;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][NUM_VCS-1:0][HOLD_W-1:0] sub_returned;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0] sub_take;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0] sub_valid;
  xbar_word_t [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0] sub_word;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0][VC_W-1:0] sub_vc;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0] sub_last;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0] sub_paid;
  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0][GROUP_SIZE-1:0][LANES-1:0][AGE_W-1:0] sub_age;

  logic [NUM_ROWS-1:0][NUM_COLUMNS-1:0] sub_corrected;
  logic [NUM_PORTS-1:0] column_corrected;
  logic [NUM_PORTS-1:0] assign_corrected;

  // ---------------------------------------------------------------------------
  // Coarse age clock
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_count_q <= '0;
    end else begin
      age_count_q <= age_count_q + AGE_UNIT_W'(1'b1);
    end
  end

  assign age_tick = age_count_q == '1;

  // ---------------------------------------------------------------------------
  // Subswitches
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    for (genvar c = 0; c < NUM_COLUMNS; c++) begin : g_column
      logic [GROUP_SIZE-1:0]              bus_valid;
      logic [GROUP_SIZE-1:0][LOCAL_W-1:0] bus_target;
      logic [GROUP_SIZE-1:0][NUM_VCS-1:0] freed;

      for (genvar i = 0; i < GROUP_SIZE; i++) begin : g_input
        localparam int unsigned PORT = r * GROUP_SIZE + i;
        assign bus_valid[i] = launch_valid[PORT]
            && (COLUMN_W'(launch_port[PORT] >> LOCAL_W) == COLUMN_W'(c));
        assign bus_target[i] = launch_port[PORT][LOCAL_W-1:0];
        assign slot_free[PORT][c] = freed[i];
      end

      hmk_subswitch #(
          .HOLD (HOLD),
          .AGE_W(AGE_W)
      ) u_subswitch (
          .clk          (clk),
          .rst_n        (rst_n),
          .bus_valid    (bus_valid),
          .bus_word     (launch_word[r*GROUP_SIZE+:GROUP_SIZE]),
          .bus_in_vc    (launch_in_vc[r*GROUP_SIZE+:GROUP_SIZE]),
          .bus_target   (bus_target),
          .bus_out_vc   (launch_out_vc[r*GROUP_SIZE+:GROUP_SIZE]),
          .bus_first    (launch_start[r*GROUP_SIZE+:GROUP_SIZE]),
          .bus_last     (launch_end[r*GROUP_SIZE+:GROUP_SIZE]),
          .bus_error    (launch_error[r*GROUP_SIZE+:GROUP_SIZE]),
          .slot_free    (freed),
          .dead         (dead[c*GROUP_SIZE+:GROUP_SIZE]),
          .owner_here   (sub_owner_here[r][c]),
          .owner_local  (sub_owner_local[r][c]),
          .assign_credit(sub_assign[r][c]),
          .assign_tag   (sub_tag[r][c]),
          .recall       (sub_recall[r][c]),
          .spent        (sub_spent[r][c]),
          .tail_passed  (sub_tail[r][c]),
          .returned     (sub_returned[r][c]),
          .age_tick     (age_tick),
          .take         (sub_take[r][c]),
          .head_valid   (sub_valid[r][c]),
          .head_word    (sub_word[r][c]),
          .head_vc      (sub_vc[r][c]),
          .head_last    (sub_last[r][c]),
          .head_paid    (sub_paid[r][c]),
          .head_age     (sub_age[r][c]),
          .corrected    (sub_corrected[r][c])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Column stages and credit assigners
  // ---------------------------------------------------------------------------

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    localparam int unsigned COLUMN = o / GROUP_SIZE;
    localparam int unsigned LOCAL = o % GROUP_SIZE;

    logic       [NUM_ROWS-1:0][  LANES-1:0]             valid;
    xbar_word_t [NUM_ROWS-1:0][  LANES-1:0]             word;
    logic       [NUM_ROWS-1:0][  LANES-1:0][  VC_W-1:0] vc;
    logic       [NUM_ROWS-1:0][  LANES-1:0]             last;
    logic       [NUM_ROWS-1:0][  LANES-1:0]             paid;
    logic       [ NUM_VCS-1:0][GRID_ROW_W-1:0]          owner_row;
    logic       [ NUM_VCS-1:0][ LOCAL_W-1:0]            tag;
    logic       [NUM_ROWS-1:0][  LANES-1:0][ AGE_W-1:0] age;
    logic       [NUM_ROWS-1:0][  LANES-1:0]             take;
    logic       [NUM_ROWS-1:0][NUM_VCS-1:0]             spent;
    logic       [NUM_ROWS-1:0][NUM_VCS-1:0]             tail;
    logic       [NUM_ROWS-1:0][NUM_VCS-1:0][HOLD_W-1:0] returned;
    logic       [NUM_ROWS-1:0][NUM_VCS-1:0]             assign_credit;
    logic       [NUM_ROWS-1:0][NUM_VCS-1:0]             recall;

    // A flit in any output register of the column can be in the column
    // register in the next cycle, so the transmitter gets its warning here
    assign coming[o] = |valid;

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign owner_row[v] = GRID_ROW_W'(vc_owner[o][v] >> LOCAL_W);
    end

    for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign sub_owner_here[r][COLUMN][LOCAL][v] = vc_busy[o][v]
            && (owner_row[v] == GRID_ROW_W'(r));
        assign sub_owner_local[r][COLUMN][LOCAL][v] = vc_owner[o][v][LOCAL_W-1:0];
      end
      assign sub_tag[r][COLUMN][LOCAL]    = tag;
      assign valid[r]                     = sub_valid[r][COLUMN][LOCAL];
      assign word[r]                      = sub_word[r][COLUMN][LOCAL];
      assign vc[r]                        = sub_vc[r][COLUMN][LOCAL];
      assign last[r]                      = sub_last[r][COLUMN][LOCAL];
      assign paid[r]                      = sub_paid[r][COLUMN][LOCAL];
      assign age[r]                       = sub_age[r][COLUMN][LOCAL];
      assign sub_take[r][COLUMN][LOCAL]   = take[r];
      assign spent[r]                     = sub_spent[r][COLUMN][LOCAL];
      assign tail[r]                      = sub_tail[r][COLUMN][LOCAL];
      assign returned[r]                  = sub_returned[r][COLUMN][LOCAL];
      assign sub_assign[r][COLUMN][LOCAL] = assign_credit[r];
      assign sub_recall[r][COLUMN][LOCAL] = recall[r];
    end

    hmk_column #(
        .ROWS (NUM_ROWS),
        .AGE_W(AGE_W)
    ) u_column (
        .clk          (clk),
        .rst_n        (rst_n),
        .head_valid   (valid),
        .head_word    (word),
        .head_vc      (vc),
        .head_last    (last),
        .head_paid    (paid),
        .head_age     (age),
        .take         (take),
        .room         (room[o]),
        .vc_busy      (vc_busy[o]),
        .vc_owner_row (owner_row),
        .out_valid    (out_valid[o]),
        .out_word     (out_word[o]),
        .out_paid     (out_paid[o]),
        .release_valid(release_valid[o]),
        .release_vc   (release_vc[o]),
        .corrected    (column_corrected[o])
    );

    hmk_credit_assign #(
        .ROWS(NUM_ROWS),
        .HOLD(HOLD)
    ) u_assign (
        .clk          (clk),
        .rst_n        (rst_n),
        .available    (available[o]),
        .spend        (spend[o]),
        .spend_vc     (spend_vc[o]),
        .banked       (banked[o]),
        .give_back    (give_back[o]),
        .give_back_vc (give_back_vc[o]),
        .vc_busy      (vc_busy[o]),
        .vc_owner     (vc_owner[o]),
        .vc_next_valid(vc_next_valid[o]),
        .vc_next      (vc_next[o]),
        .release_valid(release_valid[o]),
        .release_vc   (release_vc[o]),
        .spent        (spent),
        .tail_passed  (tail),
        .returned     (returned),
        .assign_credit(assign_credit),
        .assign_tag   (tag),
        .recall       (recall),
        .corrected    (assign_corrected[o])
    );
  end

  // ---------------------------------------------------------------------------
  // Repaired copies
  // ---------------------------------------------------------------------------

  assign corrected = (|sub_corrected) || (|column_corrected) || (|assign_corrected);

endmodule
