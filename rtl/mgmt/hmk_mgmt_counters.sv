// =============================================================================
// hmk_mgmt_counters.sv
// Error, traffic, table and epoch counters
// =============================================================================

module hmk_mgmt_counters
  import hmk_pkg::*;
#(
    parameter  int unsigned PORTS           = NUM_PORTS,
    parameter  int unsigned GROUPS          = NUM_GROUPS,
    parameter  int unsigned PORT_WORDS      = 32,
    parameter  int unsigned TABLE_COUNTERS  = 4,
    parameter  int unsigned GLOBAL_COUNTERS = 3,
    parameter  int unsigned EPOCH_COUNTERS  = 4,
    localparam int unsigned LEAVES          = 1 + PORTS,
    localparam int unsigned WORD_W          = 32
) (
    input  logic                                                                clk,
    input  logic          [         LEAVES-1:0]                                 rst_n,
    input  link_events_t  [          PORTS-1:0]                                 link_events,
    input  inbuf_events_t [          PORTS-1:0]                                 inbuf_events,
    input  route_events_t [          PORTS-1:0]                                 route_events,
    input  outq_events_t  [          PORTS-1:0]                                 outq_events,
    input  table_events_t [         GROUPS-1:0]                                 table_events,
    input  logic          [          PORTS-1:0]                                 flush_request,
    input  logic                                                                vote_corrected,
    input  logic                                                                inband_served,
    input  logic                                                                inband_discarded,
    input  logic          [          PORTS-1:0][    PORT_WORDS-1:0]             port_clear,
    input  logic          [         GROUPS-1:0][TABLE_COUNTERS-1:0]             table_clear,
    input  logic          [GLOBAL_COUNTERS-1:0]                                 global_clear,
    output logic          [          PORTS-1:0][    PORT_WORDS-1:0][WORD_W-1:0] port_count,
    output logic          [         GROUPS-1:0][TABLE_COUNTERS-1:0][WORD_W-1:0] table_count,
    output logic          [GLOBAL_COUNTERS-1:0][        WORD_W-1:0]             global_count,
    output logic          [                1:0][EPOCH_COUNTERS-1:0][WORD_W-1:0] epoch_count,
    output logic                                                                cause_link_death,
    output logic                                                                cause_flush,
    output logic                                                                cause_uncorrectable,
    output logic                                                                cause_truncation
);

  // Reset leaves
  localparam int unsigned LEAF_SHARED = 0;
  localparam int unsigned LEAF_PORT = 1;

  // Port block word numbers
  localparam int unsigned W_LINK_CRC_ERROR = 2;
  localparam int unsigned W_LINK_REPLAY = 3;
  localparam int unsigned W_LINK_DEATH = 4;
  localparam int unsigned W_LINK_RETRAIN = 5;
  localparam int unsigned W_LINK_REPLAY_TRUNCATED = 6;
  localparam int unsigned W_LINK_ECC_CORRECTED = 7;
  localparam int unsigned W_LINK_ECC_UNCORRECTABLE = 8;
  localparam int unsigned W_LINK_PROTOCOL_ERROR = 9;
  localparam int unsigned W_IN_ECC_CORRECTED = 10;
  localparam int unsigned W_IN_HEAD_DISCARD = 11;
  localparam int unsigned W_IN_BODY_ERROR = 12;
  localparam int unsigned W_IN_FLUSH = 13;
  localparam int unsigned W_IN_CREDIT_VIOLATION = 14;
  localparam int unsigned W_IN_PROTOCOL_ERROR = 15;
  localparam int unsigned W_IN_LINK_CLOSE = 16;
  localparam int unsigned W_IN_TRUNCATION = 17;
  localparam int unsigned W_IN_FLITS = 18;
  localparam int unsigned W_IN_PACKETS = 19;
  localparam int unsigned W_DROP_RANGE = 20;
  localparam int unsigned W_DROP_INVALID = 21;
  localparam int unsigned W_DROP_UNCORRECTABLE = 22;
  localparam int unsigned W_DROP_NO_PORT = 23;
  localparam int unsigned W_OUT_ECC_CORRECTED = 24;
  localparam int unsigned W_OUT_XBAR_ERROR = 25;
  localparam int unsigned W_OUT_ERROR_END = 26;
  localparam int unsigned W_OUT_FLITS = 27;
  localparam int unsigned W_OUT_PACKETS = 28;
  localparam int unsigned W_OUT_LEAVE = 29;
  localparam int unsigned W_LINK_REPLAY_UNRESOLVED = 31;
  localparam int unsigned W_FIRST_COUNTER = W_LINK_CRC_ERROR;
  localparam int unsigned W_LAST_COUNTER = W_OUT_LEAVE;

  // Epoch counter numbers
  localparam int unsigned E_STAMPED_VC0 = 0;
  localparam int unsigned E_STAMPED_ALL = 1;
  localparam int unsigned E_LEFT_VC0 = 2;
  localparam int unsigned E_LEFT_ALL = 3;

  // Up to two events per port reach one epoch counter in a cycle
  localparam int unsigned EPOCH_STEP_W = $clog2(2 * PORTS + 1);

  link_events_t  [          PORTS-1:0]                                       link_q;
  inbuf_events_t [          PORTS-1:0]                                       inbuf_q;
  route_events_t [          PORTS-1:0]                                       route_q;
  outq_events_t  [          PORTS-1:0]                                       outq_q;
  table_events_t [         GROUPS-1:0]                                       table_q;
  logic          [GLOBAL_COUNTERS-1:0]                                       global_event_q;
  logic          [          PORTS-1:0][    PORT_WORDS-1:0]                   port_event;
  logic          [         GROUPS-1:0][TABLE_COUNTERS-1:0]                   table_event;
  logic          [                1:0][EPOCH_COUNTERS-1:0][EPOCH_STEP_W-1:0] epoch_step_d;
  logic          [                1:0][EPOCH_COUNTERS-1:0][EPOCH_STEP_W-1:0] epoch_step_q;
  logic          [                1:0][EPOCH_COUNTERS-1:0]                   epoch_mismatch;
  logic          [          PORTS-1:0][    PORT_WORDS-1:0]                   port_fixed;
  logic          [          PORTS-1:0][    PORT_WORDS-1:0]                   port_broken;
  logic          [         GROUPS-1:0][TABLE_COUNTERS-1:0]                   table_fixed;
  logic          [         GROUPS-1:0][TABLE_COUNTERS-1:0]                   table_broken;
  logic          [GLOBAL_COUNTERS-1:0]                                       global_fixed;
  logic          [GLOBAL_COUNTERS-1:0]                                       global_broken;

  typedef struct packed {
    link_events_t [PORTS-1:0]                         link;
    inbuf_events_t [PORTS-1:0]                        inbuf;
    route_events_t [PORTS-1:0]                        route;
    outq_events_t [PORTS-1:0]                         outq;
    table_events_t [GROUPS-1:0]                       table_events;
    logic [GLOBAL_COUNTERS-1:0]                       global_event;
    logic [1:0][EPOCH_COUNTERS-1:0][EPOCH_STEP_W-1:0] epoch_step;
    logic [PORTS-1:0]                                 flush_level;
    logic [PORTS-1:0]                                 flush_start;
  } event_state_t;

  event_state_t events_q;
  event_state_t events_d;
  logic         events_mismatch;

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------

  // Every pulse is voted, because the epoch sums are taken from the same
  // registers as the statistics.
  assign events_d.link = link_events;
  assign events_d.inbuf = inbuf_events;
  assign events_d.route = route_events;
  assign events_d.outq = outq_events;
  assign events_d.table_events = table_events;
  assign events_d.global_event = {
    inband_discarded,
    inband_served,
    vote_corrected || (|epoch_mismatch) || events_mismatch || (|port_fixed) || (|table_fixed)
        || (|global_fixed)
  };
  assign events_d.epoch_step = epoch_step_d;

  // A flush request stays high until the port restart starts, so only its
  // first cycle is taken. FLUSH follows the flush itself, not IN_FLUSH,
  // because a flush may close packets without discarding any.
  assign events_d.flush_level = flush_request;
  assign events_d.flush_start = flush_request & ~events_q.flush_level;

  hmk_tmr_reg #(
      .WIDTH      ($bits(event_state_t)),
      .RESET_VALUE('0)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n[LEAF_SHARED]),
      .we      (1'b1),
      .d       (events_d),
      .q       (events_q),
      .mismatch(events_mismatch)
  );

  assign link_q         = events_q.link;
  assign inbuf_q        = events_q.inbuf;
  assign route_q        = events_q.route;
  assign outq_q         = events_q.outq;
  assign table_q        = events_q.table_events;
  assign global_event_q = events_q.global_event;
  assign epoch_step_q   = events_q.epoch_step;

  // ---------------------------------------------------------------------------
  // Port counters
  // ---------------------------------------------------------------------------

  always_comb begin
    port_event = '0;
    for (int p = 0; p < PORTS; p++) begin
      port_event[p][W_LINK_CRC_ERROR]         = link_q[p].crc_error;
      port_event[p][W_LINK_REPLAY]            = link_q[p].replay;
      port_event[p][W_LINK_DEATH]             = link_q[p].link_death;
      port_event[p][W_LINK_RETRAIN]           = link_q[p].retrain;
      port_event[p][W_LINK_REPLAY_TRUNCATED]  = link_q[p].replay_truncated;
      port_event[p][W_LINK_ECC_CORRECTED]     = link_q[p].ecc_corrected;
      port_event[p][W_LINK_ECC_UNCORRECTABLE] = link_q[p].ecc_uncorrectable;
      port_event[p][W_LINK_PROTOCOL_ERROR]    = link_q[p].protocol_error;
      port_event[p][W_IN_ECC_CORRECTED]       = inbuf_q[p].ecc_corrected;
      port_event[p][W_IN_HEAD_DISCARD]        = inbuf_q[p].head_discard;
      port_event[p][W_IN_BODY_ERROR]          = inbuf_q[p].body_error;
      port_event[p][W_IN_FLUSH]               = inbuf_q[p].flush;
      port_event[p][W_IN_CREDIT_VIOLATION]    = inbuf_q[p].credit_violation;
      port_event[p][W_IN_PROTOCOL_ERROR]      = inbuf_q[p].protocol_error;
      port_event[p][W_IN_LINK_CLOSE]          = inbuf_q[p].link_close;
      port_event[p][W_IN_TRUNCATION]          = inbuf_q[p].truncation;
      port_event[p][W_IN_FLITS]               = inbuf_q[p].flit_in;
      port_event[p][W_IN_PACKETS]             = inbuf_q[p].packet_in;
      port_event[p][W_DROP_RANGE]             = route_q[p].drop_range;
      port_event[p][W_DROP_INVALID]           = route_q[p].drop_invalid;
      port_event[p][W_DROP_UNCORRECTABLE]     = route_q[p].drop_uncorrectable;
      port_event[p][W_DROP_NO_PORT]           = route_q[p].drop_no_port;
      port_event[p][W_OUT_ECC_CORRECTED]      = outq_q[p].ecc_corrected;
      port_event[p][W_OUT_XBAR_ERROR]         = outq_q[p].xbar_error;
      port_event[p][W_OUT_ERROR_END]          = outq_q[p].error_end_out;
      port_event[p][W_OUT_FLITS]              = outq_q[p].flit_out;
      port_event[p][W_OUT_PACKETS]            = outq_q[p].packet_out;
      port_event[p][W_OUT_LEAVE]              = outq_q[p].leave;
      port_event[p][W_LINK_REPLAY_UNRESOLVED] = link_q[p].replay_unresolved;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar w = 0; w < PORT_WORDS; w++) begin : g_word
      if ((w >= W_FIRST_COUNTER && w <= W_LAST_COUNTER) || w == W_LINK_REPLAY_UNRESOLVED)
      begin : g_counter
        hmk_mgmt_counter u_counter (
            .clk          (clk),
            .rst_n        (rst_n[LEAF_PORT+p]),
            .clear        (port_clear[p][w]),
            .step         (port_event[p][w]),
            .count        (port_count[p][w]),
            .corrected    (port_fixed[p][w]),
            .uncorrectable(port_broken[p][w])
        );
      end else begin : g_none
        assign port_count[p][w]  = '0;
        assign port_fixed[p][w]  = 1'b0;
        assign port_broken[p][w] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table and global counters
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      table_event[g] = {
        table_q[g].clone_done,
        table_q[g].scrub_uncorrectable,
        table_q[g].scrub_corrected,
        table_q[g].lookup_corrected
      };
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_table
    for (genvar k = 0; k < TABLE_COUNTERS; k++) begin : g_counter
      hmk_mgmt_counter u_counter (
          .clk          (clk),
          .rst_n        (rst_n[LEAF_SHARED]),
          .clear        (table_clear[g][k]),
          .step         (table_event[g][k]),
          .count        (table_count[g][k]),
          .corrected    (table_fixed[g][k]),
          .uncorrectable(table_broken[g][k])
      );
    end
  end

  for (genvar k = 0; k < GLOBAL_COUNTERS; k++) begin : g_global
    hmk_mgmt_counter u_counter (
        .clk          (clk),
        .rst_n        (rst_n[LEAF_SHARED]),
        .clear        (global_clear[k]),
        .step         (global_event_q[k]),
        .count        (global_count[k]),
        .corrected    (global_fixed[k]),
        .uncorrectable(global_broken[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Epoch counters
  // ---------------------------------------------------------------------------

  // Sums are registered ahead of the adders to keep the popcount and the
  // 32-bit add in separate cycles
  always_comb begin
    epoch_step_d = '0;
    for (int e = 0; e < 2; e++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (route_q[p].stamp && route_q[p].stamp_epoch == e[0]) begin
          epoch_step_d[e][E_STAMPED_ALL] += 1'b1;
          if (route_q[p].stamp_vc0) epoch_step_d[e][E_STAMPED_VC0] += 1'b1;
        end
        if (route_q[p].leave && route_q[p].leave_epoch == e[0]) begin
          epoch_step_d[e][E_LEFT_ALL] += 1'b1;
          if (route_q[p].leave_vc0) epoch_step_d[e][E_LEFT_VC0] += 1'b1;
        end
        if (outq_q[p].leave && outq_q[p].leave_epoch == e[0]) begin
          epoch_step_d[e][E_LEFT_ALL] += 1'b1;
          if (outq_q[p].leave_vc0) epoch_step_d[e][E_LEFT_VC0] += 1'b1;
        end
      end
    end
  end

  // Voted, unlike the statistics, because the hitless update relies on them
  for (genvar e = 0; e < 2; e++) begin : g_epoch
    for (genvar k = 0; k < EPOCH_COUNTERS; k++) begin : g_counter
      logic [WORD_W-1:0] next;

      assign next = epoch_count[e][k] + WORD_W'(epoch_step_q[e][k]);

      hmk_tmr_reg #(
          .WIDTH      (WORD_W),
          .RESET_VALUE('0)
      ) u_counter (
          .clk     (clk),
          .rst_n   (rst_n[LEAF_SHARED]),
          .we      (1'b1),
          .d       (next),
          .q       (epoch_count[e][k]),
          .mismatch(epoch_mismatch[e][k])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------

  always_comb begin
    cause_link_death    = 1'b0;
    cause_flush         = 1'b0;
    cause_uncorrectable = 1'b0;
    cause_truncation    = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      cause_link_death |= link_q[p].link_death;
      cause_flush |= events_q.flush_start[p];
      cause_uncorrectable |= link_q[p].ecc_uncorrectable | inbuf_q[p].head_discard
          | inbuf_q[p].body_error | outq_q[p].xbar_error | route_q[p].drop_uncorrectable;
      cause_truncation |= inbuf_q[p].truncation | inbuf_q[p].link_close
          | link_q[p].replay_truncated;
    end
    for (int g = 0; g < GROUPS; g++) begin
      cause_uncorrectable |= table_q[g].scrub_uncorrectable;
    end
    cause_uncorrectable |= (|port_broken) || (|table_broken) || (|global_broken);
  end

endmodule
