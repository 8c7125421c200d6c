// =============================================================================
// hmk_mgmt_pkg.sv
// Register map constants and types of management
// =============================================================================

package hmk_mgmt_pkg;

  import hmk_pkg::NUM_PORTS;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WORD_W = 32;
  localparam int unsigned ADDRESS_W = 16;
  localparam int unsigned PORT_WORDS = 32;
  localparam int unsigned TABLE_COUNTERS = 4;
  localparam int unsigned GLOBAL_COUNTERS = 3;
  localparam int unsigned EPOCH_COUNTERS = 4;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned READ_GROUPS = (NUM_PORTS + 7) / 8;
  localparam int unsigned READ_GROUP_W = (READ_GROUPS > 1) ? $clog2(READ_GROUPS) : 1;

  // ---------------------------------------------------------------------------
  // Core reset leaves
  // ---------------------------------------------------------------------------

  // Shared counters first, then one leaf per port block
  localparam int unsigned LEAF_ENGINE = 0;
  localparam int unsigned LEAF_REGS = 1;
  localparam int unsigned LEAF_TABLE = 2;
  localparam int unsigned LEAF_INBAND = 3;
  localparam int unsigned LEAF_COUNTERS = 4;
  localparam int unsigned COUNTER_LEAVES = 1 + NUM_PORTS;
  localparam int unsigned MGMT_LEAVES = LEAF_COUNTERS + COUNTER_LEAVES;

  // ---------------------------------------------------------------------------
  // Port block words
  // ---------------------------------------------------------------------------

  localparam logic [4:0] W_CTRL = 5'd0;
  localparam logic [4:0] W_STATUS = 5'd1;
  localparam logic [4:0] W_REPLAY_UNKNOWN = 5'd30;

  // ---------------------------------------------------------------------------
  // Interrupt causes and global counters
  // ---------------------------------------------------------------------------

  localparam int unsigned IRQ_LINK_DEATH = 0;
  localparam int unsigned IRQ_PORT_MASKED = 1;
  localparam int unsigned IRQ_FLUSH = 2;
  localparam int unsigned IRQ_UNCORRECTABLE = 3;
  localparam int unsigned IRQ_TRUNCATION = 4;
  localparam int unsigned IRQ_TABLE_DONE = 5;
  localparam int unsigned IRQ_CLONE_DONE = 6;

  localparam int unsigned G_VOTE_CORRECTED = 0;
  localparam int unsigned G_INBAND_REQUESTS = 1;
  localparam int unsigned G_INBAND_DISCARDS = 2;

  // ---------------------------------------------------------------------------
  // Decoded access
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_VOTE_CORRECTED,
    REG_INBAND_STATUS,
    REG_INBAND_REQUESTS,
    REG_INBAND_DISCARDS,
    REG_PORT_ENABLE,
    REG_EDGE_PORT,
    REG_PACKET_TIMEOUT,
    REG_HEARTBEAT_PERIOD,
    REG_ESCAPE_WAIT,
    REG_COST_SHIFT,
    REG_NONMINIMAL_BIAS,
    REG_SCRUB_INTERVAL,
    REG_MAINT_WAIT,
    REG_ACTIVE_EPOCH,
    REG_VC0_HOLD,
    REG_LINK_GROUP,
    REG_TABLE_ROW,
    REG_TABLE_ENTRY,
    REG_TABLE_MINIMAL,
    REG_TABLE_NONMINIMAL,
    REG_TABLE_CMD,
    REG_TABLE_STATUS,
    REG_TABLE_COUNTER,
    REG_EPOCH_COUNTER,
    REG_PORT
  } register_e;

  typedef struct packed {
    register_e  target;
    logic [4:0] index;
    logic [4:0] port;
    logic [4:0] word;
    logic       error;
  } decode_t;

endpackage
