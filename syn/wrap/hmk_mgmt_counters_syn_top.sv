// =============================================================================
// hmk_mgmt_counters_syn_top.sv
// Reduced flat-port synthesis top for hmk_mgmt_counters
// =============================================================================

// The full array of the 8-port build is far past the cell limit of a single
// layout, so it is laid out with one port and one table group. That size
// still holds every kind of counter, the epoch sums and the interrupt causes.
module hmk_mgmt_counters_syn_top
  import hmk_pkg::*;
  import hmk_mgmt_pkg::*;
#(
    localparam int unsigned PORTS  = 1,
    localparam int unsigned GROUPS = 1,
    localparam int unsigned LEAVES = 1 + PORTS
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

  hmk_mgmt_counters #(
      .PORTS          (PORTS),
      .GROUPS         (GROUPS),
      .PORT_WORDS     (PORT_WORDS),
      .TABLE_COUNTERS (TABLE_COUNTERS),
      .GLOBAL_COUNTERS(GLOBAL_COUNTERS),
      .EPOCH_COUNTERS (EPOCH_COUNTERS)
  ) u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_events        (link_events),
      .inbuf_events       (inbuf_events),
      .route_events       (route_events),
      .outq_events        (outq_events),
      .table_events       (table_events),
      .flush_request      (flush_request),
      .vote_corrected     (vote_corrected),
      .inband_served      (inband_served),
      .inband_discarded   (inband_discarded),
      .port_clear         (port_clear),
      .table_clear        (table_clear),
      .global_clear       (global_clear),
      .port_count         (port_count),
      .table_count        (table_count),
      .global_count       (global_count),
      .epoch_count        (epoch_count),
      .cause_link_death   (cause_link_death),
      .cause_flush        (cause_flush),
      .cause_uncorrectable(cause_uncorrectable),
      .cause_truncation   (cause_truncation)
  );

endmodule
