// =============================================================================
// hmk_xbar_hier.sv
// Hierarchical crossbar of the large build
// =============================================================================

module hmk_xbar_hier
  import hmk_pkg::*;
#(
    localparam int unsigned NUM_ROWS    = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned NUM_COLUMNS = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned ROW_W       = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1,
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
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0]            available,
    input  logic [NUM_PORTS-1:0]                         dead,
    input  logic [NUM_PORTS-1:0][  LANES-1:0]            room,
    output logic [NUM_PORTS-1:0]                         spend,
    output logic [NUM_PORTS-1:0][   VC_W-1:0]            spend_vc,

    // Output VC ownership from the VC allocators
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]            vc_busy,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][ROW_W-1:0] vc_owner_row,

    // Column registers and VC release
    output logic       [NUM_PORTS-1:0]           out_valid,
    output xbar_word_t [NUM_PORTS-1:0]           out_word,
    output logic       [NUM_PORTS-1:0]           release_valid,
    output logic       [NUM_PORTS-1:0][VC_W-1:0] release_vc
);

endmodule
