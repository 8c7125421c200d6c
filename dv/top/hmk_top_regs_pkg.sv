// =============================================================================
// hmk_top_regs_pkg.sv
// Register offsets for the top-level testbench
// =============================================================================

package hmk_top_regs_pkg;

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------

  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] BUILD = 16'h0008;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] VOTE_CORRECTED = 16'h0018;
  localparam logic [15:0] INBAND_STATUS = 16'h0020;
  localparam logic [15:0] INBAND_REQUESTS = 16'h0024;
  localparam logic [15:0] INBAND_DISCARDS = 16'h0028;

  localparam logic [31:0] ID_VALUE = 32'h484D_4B52;
  localparam logic [31:0] BUILD_SMALL = 32'h0100_1408;
  localparam logic [31:0] BUILD_LARGE = 32'h1000_4420;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  localparam logic [15:0] PORT_ENABLE = 16'h0100;
  localparam logic [15:0] EDGE_PORT = 16'h0104;
  localparam logic [15:0] PACKET_TIMEOUT = 16'h0108;
  localparam logic [15:0] HEARTBEAT_PERIOD = 16'h010C;
  localparam logic [15:0] ESCAPE_WAIT = 16'h0110;
  localparam logic [15:0] COST_SHIFT = 16'h0114;
  localparam logic [15:0] NONMINIMAL_BIAS = 16'h0118;
  localparam logic [15:0] SCRUB_INTERVAL = 16'h011C;
  localparam logic [15:0] MAINT_WAIT = 16'h0120;
  localparam logic [15:0] ACTIVE_EPOCH = 16'h0124;
  localparam logic [15:0] VC0_HOLD = 16'h0128;
  localparam logic [15:0] LINK_GROUP_BASE = 16'h0180;

  localparam logic [31:0] NONMINIMAL_BIAS_RESET = 32'd8;

  function automatic logic [15:0] link_group(input int unsigned port);
    return LINK_GROUP_BASE + 16'(4 * port);
  endfunction

  // ---------------------------------------------------------------------------
  // Route table access
  // ---------------------------------------------------------------------------

  localparam logic [15:0] TABLE_ROW = 16'h0200;
  localparam logic [15:0] TABLE_ENTRY = 16'h0204;
  localparam logic [15:0] TABLE_MINIMAL = 16'h0208;
  localparam logic [15:0] TABLE_NONMINIMAL = 16'h020C;
  localparam logic [15:0] TABLE_CMD = 16'h0210;
  localparam logic [15:0] TABLE_STATUS = 16'h0214;

  localparam int unsigned TABLE_ROW_EPOCH_BIT = 16;
  localparam int unsigned TABLE_ROW_COPY_LSB = 24;
  localparam int unsigned TABLE_ENTRY_VALID_BIT = 31;
  localparam int unsigned TABLE_ENTRY_ESCAPE_LSB = 8;

  localparam logic [31:0] TABLE_CMD_READ = 32'd1;
  localparam logic [31:0] TABLE_CMD_WRITE = 32'd2;
  localparam logic [31:0] TABLE_CMD_CLONE = 32'd3;

  localparam int unsigned TABLE_STATUS_BUSY = 0;
  localparam int unsigned TABLE_STATUS_DONE = 1;
  localparam int unsigned TABLE_STATUS_CORRECTED = 2;
  localparam int unsigned TABLE_STATUS_UNCORRECTABLE = 3;
  localparam int unsigned TABLE_STATUS_REJECTED = 4;
  localparam int unsigned TABLE_STATUS_CLONE_ACTIVE = 8;

  // ---------------------------------------------------------------------------
  // Epoch counters
  // ---------------------------------------------------------------------------

  localparam logic [15:0] EPOCH_COUNTERS_BASE = 16'h0300;
  localparam logic [15:0] EC_STAMPED_VC0 = 16'h0;
  localparam logic [15:0] EC_STAMPED_ALL = 16'h4;
  localparam logic [15:0] EC_LEFT_VC0 = 16'h8;
  localparam logic [15:0] EC_LEFT_ALL = 16'hC;

  function automatic logic [15:0] epoch_counter(input int unsigned epoch,
                                                input logic [15:0] offset);
    return EPOCH_COUNTERS_BASE + 16'(16 * epoch) + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------

  localparam logic [15:0] PORT_BASE = 16'h1000;
  localparam int unsigned PORT_STRIDE = 128;

  localparam logic [15:0] PORT_CTRL = 16'h00;
  localparam logic [15:0] PORT_STATUS = 16'h04;
  localparam logic [15:0] LINK_CRC_ERROR = 16'h08;
  localparam logic [15:0] LINK_REPLAY = 16'h0C;
  localparam logic [15:0] LINK_DEATH = 16'h10;
  localparam logic [15:0] LINK_RETRAIN = 16'h14;
  localparam logic [15:0] LINK_REPLAY_TRUNCATED = 16'h18;
  localparam logic [15:0] LINK_ECC_CORRECTED = 16'h1C;
  localparam logic [15:0] LINK_ECC_UNCORRECTABLE = 16'h20;
  localparam logic [15:0] LINK_PROTOCOL_ERROR = 16'h24;
  localparam logic [15:0] IN_ECC_CORRECTED = 16'h28;
  localparam logic [15:0] IN_HEAD_DISCARD = 16'h2C;
  localparam logic [15:0] IN_BODY_ERROR = 16'h30;
  localparam logic [15:0] IN_FLUSH = 16'h34;
  localparam logic [15:0] IN_CREDIT_VIOLATION = 16'h38;
  localparam logic [15:0] IN_PROTOCOL_ERROR = 16'h3C;
  localparam logic [15:0] IN_LINK_CLOSE = 16'h40;
  localparam logic [15:0] IN_TRUNCATION = 16'h44;
  localparam logic [15:0] IN_FLITS = 16'h48;
  localparam logic [15:0] IN_PACKETS = 16'h4C;
  localparam logic [15:0] DROP_RANGE = 16'h50;
  localparam logic [15:0] DROP_INVALID = 16'h54;
  localparam logic [15:0] DROP_UNCORRECTABLE = 16'h58;
  localparam logic [15:0] DROP_NO_PORT = 16'h5C;
  localparam logic [15:0] OUT_ECC_CORRECTED = 16'h60;
  localparam logic [15:0] OUT_XBAR_ERROR = 16'h64;
  localparam logic [15:0] OUT_ERROR_END = 16'h68;
  localparam logic [15:0] OUT_FLITS = 16'h6C;
  localparam logic [15:0] OUT_PACKETS = 16'h70;
  localparam logic [15:0] OUT_LEAVE = 16'h74;
  localparam logic [15:0] LINK_REPLAY_UNKNOWN = 16'h78;
  localparam logic [15:0] LINK_REPLAY_UNRESOLVED = 16'h7C;

  localparam logic [31:0] PORT_CTRL_RESTART = 32'h1;
  localparam logic [31:0] PORT_CTRL_REENABLE = 32'h2;

  localparam int unsigned PORT_STATUS_LIVE = 0;
  localparam int unsigned PORT_STATUS_LINK_UP = 1;
  localparam int unsigned PORT_STATUS_MASKED = 2;
  localparam int unsigned PORT_STATUS_DEAD = 3;
  localparam int unsigned PORT_STATUS_RESTARTING = 4;

  function automatic logic [15:0] port_reg(input int unsigned port, input logic [15:0] offset);
    return PORT_BASE + 16'(PORT_STRIDE * port) + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // In-band requests
  // ---------------------------------------------------------------------------

  localparam logic [3:0] MSG_OP_READ = 4'd1;
  localparam logic [3:0] MSG_OP_WRITE = 4'd2;
  localparam logic [1:0] MSG_STATUS_DONE = 2'd0;
  localparam logic [1:0] MSG_STATUS_SLVERR = 2'd1;
  localparam logic [1:0] MSG_STATUS_BAD_OP = 2'd2;

  // ---------------------------------------------------------------------------
  // APB timing
  // ---------------------------------------------------------------------------

  localparam int unsigned APB_WAIT_STATES = 4;

endpackage
