// =============================================================================
// hmk_pkg.sv
// Build parameters, link, flit and table types
// =============================================================================

package hmk_pkg;

  // ---------------------------------------------------------------------------
  // Build size
  // ---------------------------------------------------------------------------

`ifdef HMK_LARGE
  localparam int unsigned NUM_PORTS = 32;
  localparam int unsigned TABLE_ROWS = 4096;
`else
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned TABLE_ROWS = 256;
`endif

  // Grants that can reach an output queue before its count shows them
`ifdef HMK_LARGE
  localparam int unsigned OUTQ_IN_FLIGHT = 3;
`else
  localparam int unsigned OUTQ_IN_FLIGHT = 4;
`endif

  // The VC0 lane keeps IN_FLIGHT slots above its room mark for grants the
  // count does not show yet, and IN_FLIGHT flits below it. A flit picked on a
  // rising credit flag lands IN_FLIGHT cycles after the flag was computed, and
  // the link must not run dry in that loop between two VC0 packets.
  localparam int unsigned OUTQ_LANE_DEPTH = 2 * OUTQ_IN_FLIGHT;

  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned NUM_GROUPS = NUM_PORTS / GROUP_SIZE;
  localparam int unsigned GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned NUM_LINKS = NUM_PORTS - 1;
  localparam int unsigned MGMT_PORT = 0;

  localparam int unsigned NUM_VCS = 4;
  localparam int unsigned VC_W = 2;
  localparam int unsigned VC_CONTROL = 0;
  localparam int unsigned VC_ESCAPE = 1;
  localparam int unsigned VC_ADAPTIVE_A = 2;
  localparam int unsigned VC_ADAPTIVE_B = 3;

  // ---------------------------------------------------------------------------
  // SEC-DED widths
  // ---------------------------------------------------------------------------

  // Smallest r with 2^(r-1) >= k + r, which is the Hsiao bound for SEC-DED
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned r;
    r = 2;
    while ((1 << (r - 1)) < (data_w + r)) r++;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Flits and packets
  // ---------------------------------------------------------------------------

  localparam int unsigned FLIT_W = 64;
  localparam int unsigned MAX_PACKET_FLITS = 32;
  localparam int unsigned INDEX_W = 5;

  typedef enum logic [2:0] {
    KIND_NULL     = 3'd0,
    KIND_BODY     = 3'd1,
    KIND_HEAD     = 3'd2,
    KIND_TAIL     = 3'd3,
    KIND_SINGLE   = 3'd4,
    KIND_ERROR    = 3'd5,
    KIND_CONTROL  = 3'd6,
    KIND_RESERVED = 3'd7
  } kind_e;

  localparam int unsigned KIND_W = 3;

  // Flit as stored and switched; data above kind so the buffer code is a
  // prefix of the crossbar code
  typedef struct packed {
    logic [FLIT_W-1:0] data;
    kind_e             kind;
  } flit_t;

  localparam int unsigned FLIT_BITS = $bits(flit_t);
  localparam int unsigned FLIT_CHECK_W = secded_check_w(FLIT_BITS);

  typedef struct packed {
    logic [FLIT_CHECK_W-1:0] check;
    flit_t                   flit;
  } flit_word_t;

  // Head flit, logical addressing
  localparam int unsigned DEST_W = 12;

  typedef struct packed {
    logic              path_mode;
    logic              epoch;
    logic              misroute;
    logic              reserved;
    logic [DEST_W-1:0] dest;
    logic [15:0]       user;
    logic [31:0]       payload;
  } head_logical_t;

  // Head flit, path addressing; hop0 is routed on and stripped first
  localparam int unsigned HOP_W = 5;
  localparam int unsigned PATH_HOPS = 5;
  localparam int unsigned HOP_COUNT_W = 3;

  typedef struct packed {
    logic                   path_mode;
    logic                   epoch;
    logic                   misroute;
    logic                   reserved;
    logic [HOP_COUNT_W-1:0] count;
    logic [HOP_W-1:0]       hop0;
    logic [HOP_W-1:0]       hop1;
    logic [HOP_W-1:0]       hop2;
    logic [HOP_W-1:0]       hop3;
    logic [HOP_W-1:0]       hop4;
    logic [31:0]            payload;
  } head_path_t;

  // ---------------------------------------------------------------------------
  // Link word
  // ---------------------------------------------------------------------------

  localparam int unsigned LINK_W = 80;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned WINDOW_GEN_W = 4;
  localparam int unsigned CRC_W = 8;
  localparam logic [CRC_W-1:0] CRC_POLY = 8'h2F;
  localparam int unsigned CRC16_W = 16;
  localparam logic [CRC16_W-1:0] CRC16_POLY = 16'h1021;
  localparam logic [CRC16_W-1:0] CRC16_INIT = 16'hFFFF;
  localparam int unsigned REPLAY_DEPTH = 128;
  localparam int unsigned HINT_W = 4;

  // Shortest core reset. It outlasts the round trip of the longest supported
  // link, which the 160-cycle NAK timer also covers, so that no answer to an
  // INIT sent before the reset arrives after it.
  localparam int unsigned CORE_RESET_CYCLES = 160;

  typedef struct packed {
    logic [CRC_W-1:0]  crc;
    kind_e             kind;
    logic [VC_W-1:0]   vc;
    logic              credit_valid;
    logic [VC_W-1:0]   credit_vc;
    logic [FLIT_W-1:0] payload;
  } link_word_t;

  localparam int unsigned LINK_BODY_W = LINK_W - CRC_W;

  typedef enum logic [2:0] {
    CTRL_ACK      = 3'd0,
    CTRL_NAK      = 3'd1,
    CTRL_REPLAY   = 3'd2,
    CTRL_INIT     = 3'd3,
    CTRL_INIT_ACK = 3'd4
  } ctrl_type_e;

  // Payload of an ACK, NAK or REPLAY control word
  typedef struct packed {
    logic [CRC16_W-1:0] crc16;
    ctrl_type_e         ctype;
    logic [SEQ_W-1:0]   ack;
    logic [SEQ_W-1:0]   seq;
    logic [HINT_W-1:0]  hint;
    logic [24:0]        reserved;
  } ctrl_msg_t;

  // Payload of an INIT or INIT_ACK control word
  localparam int unsigned HELD_W = 9;

  typedef struct packed {
    logic [CRC16_W-1:0]             crc16;
    ctrl_type_e                     ctype;
    logic [SEQ_W-1:0]               expected;
    logic                           lost_state;
    logic [NUM_VCS-1:0][HELD_W-1:0] held;
  } init_msg_t;

  localparam int unsigned CTRL_BODY_W = FLIT_W - CRC16_W;

  // ---------------------------------------------------------------------------
  // Input buffer and credits
  // ---------------------------------------------------------------------------

  localparam int unsigned INBUF_SLOTS = 512;
  localparam int unsigned SLOT_W = 9;
  localparam int unsigned VC_RESERVED = 32;
  localparam int unsigned SHARED_POOL = 384;
  localparam int unsigned CREDIT_W = 10;
  localparam int unsigned POINTER_CHECK_W = secded_check_w(SLOT_W);

  // Port 0 buffer, filled by management responses
  localparam int unsigned MGMT_INBUF_SLOTS = 64;
  localparam int unsigned MGMT_VC_RESERVED = 8;
  localparam int unsigned MGMT_SHARED_POOL = 32;

  // ---------------------------------------------------------------------------
  // Route table
  // ---------------------------------------------------------------------------

  localparam int unsigned ROW_W = $clog2(TABLE_ROWS);
  localparam int unsigned BANK_ROWS = TABLE_ROWS / 2;
  localparam int unsigned BANK_ROW_W = ROW_W - 1;

  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    vc0_port;
    logic [PORT_W-1:0]    escape_port;
    logic [NUM_PORTS-1:0] minimal;
    logic [NUM_PORTS-1:0] nonminimal;
  } route_entry_t;

  localparam int unsigned ENTRY_W = $bits(route_entry_t);
  localparam int unsigned ENTRY_CHECK_W = secded_check_w(ENTRY_W);

  typedef struct packed {
    logic [ENTRY_CHECK_W-1:0] check;
    route_entry_t             entry;
  } entry_word_t;

  // One row holds both epoch halves
  typedef struct packed {
    entry_word_t epoch1;
    entry_word_t epoch0;
  } table_row_t;

  typedef enum logic [1:0] {
    LOOKUP_OK        = 2'd0,
    LOOKUP_INVALID   = 2'd1,
    LOOKUP_RANGE     = 2'd2,
    LOOKUP_UNCORRECT = 2'd3
  } lookup_status_e;

  // ---------------------------------------------------------------------------
  // Crossbar codeword
  // ---------------------------------------------------------------------------

  // Head rewrite applied by the output queue
  typedef struct packed {
    logic strip;
    logic set_misroute;
    logic stamp;
    logic epoch;
  } rewrite_t;

  typedef struct packed {
    rewrite_t           rewrite;
    logic [VC_W-1:0]    vc;
    logic [PORT_W-1:0]  port;
    logic [INDEX_W-1:0] index;
    flit_t              flit;
  } xbar_flit_t;

  localparam int unsigned XBAR_BITS = $bits(xbar_flit_t);
  localparam int unsigned XBAR_CHECK_W = secded_check_w(XBAR_BITS);

  typedef struct packed {
    logic [XBAR_CHECK_W-1:0] check;
    xbar_flit_t              flit;
  } xbar_word_t;

  // ---------------------------------------------------------------------------
  // Congestion
  // ---------------------------------------------------------------------------

  localparam int unsigned ESTIMATE_W = 6;
  localparam int unsigned COST_W = 8;

  // ---------------------------------------------------------------------------
  // Configuration (voted register file)
  // ---------------------------------------------------------------------------

  localparam int unsigned TIMEOUT_W = 16;

  typedef struct packed {
    logic [NUM_PORTS-1:0]             port_enable;
    logic [NUM_PORTS-1:0]             edge_port;
    logic [NUM_PORTS-1:0][PORT_W-1:0] link_group;
    logic [TIMEOUT_W-1:0]             packet_timeout;
    logic [7:0]                       heartbeat_period;
    logic [TIMEOUT_W-1:0]             escape_wait;
    logic [2:0]                       cost_shift;
    logic [COST_W-1:0]                nonminimal_bias;
    logic [TIMEOUT_W-1:0]             scrub_interval;
    logic [7:0]                       maint_wait;
    logic                             active_epoch;
    logic                             vc0_hold;
  } cfg_t;

  localparam logic [TIMEOUT_W-1:0] DEFAULT_PACKET_TIMEOUT = 16'd2048;
  localparam logic [7:0] DEFAULT_HEARTBEAT_PERIOD = 8'd64;
  localparam logic [TIMEOUT_W-1:0] DEFAULT_ESCAPE_WAIT = 16'd64;
  localparam logic [2:0] DEFAULT_COST_SHIFT = 3'd1;
  localparam logic [COST_W-1:0] DEFAULT_NONMINIMAL_BIAS = 8'd8;
  localparam logic [TIMEOUT_W-1:0] DEFAULT_SCRUB_INTERVAL = 16'd1024;
  localparam logic [7:0] DEFAULT_MAINT_WAIT = 8'd16;

  // ---------------------------------------------------------------------------
  // Events counted by management, one pulse per occurrence
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic crc_error;
    logic replay;
    logic link_death;
    logic retrain;
    logic replay_truncated;
    logic replay_unresolved;
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic protocol_error;
  } link_events_t;

  typedef struct packed {
    logic ecc_corrected;
    logic head_discard;
    logic body_error;
    logic flush;
    logic credit_violation;
    logic protocol_error;
    logic link_close;
    logic truncation;
    logic flit_in;
    logic packet_in;
  } inbuf_events_t;

  typedef struct packed {
    logic drop_range;
    logic drop_invalid;
    logic drop_uncorrectable;
    logic drop_no_port;
    logic stamp;
    logic stamp_epoch;
    logic stamp_vc0;
    logic leave;
    logic leave_epoch;
    logic leave_vc0;
  } route_events_t;

  typedef struct packed {
    logic ecc_corrected;
    logic xbar_error;
    logic error_end_out;
    logic flit_out;
    logic packet_out;
    logic leave;
    logic leave_epoch;
    logic leave_vc0;
  } outq_events_t;

  typedef struct packed {
    logic lookup_corrected;
    logic scrub_corrected;
    logic scrub_uncorrectable;
    logic clone_done;
  } table_events_t;

endpackage
