// =============================================================================
// hmk_mgmt.sv
// APB slave, register decode and management engine
// =============================================================================

module hmk_mgmt
  import hmk_pkg::*;
  import hmk_mgmt_pkg::*;
#(
    parameter int unsigned REPAIR_SOURCES = 1
) (
    input  logic                                                    clk,
    input  logic                    [   MGMT_LEAVES-1:0]            rst_n,
    input  logic                                                    apb_rst_n,
    input  logic                                                    psel,
    input  logic                                                    penable,
    input  logic                                                    pwrite,
    input  logic                    [              15:0]            paddr,
    input  logic                    [              31:0]            pwdata,
    output logic                    [              31:0]            prdata,
    output logic                                                    pready,
    output logic                                                    pslverr,
    output logic                                                    irq,
    input  link_events_t            [     NUM_PORTS-1:0]            link_events,
    input  inbuf_events_t           [     NUM_PORTS-1:0]            inbuf_events,
    input  route_events_t           [     NUM_PORTS-1:0]            route_events,
    input  outq_events_t            [     NUM_PORTS-1:0]            outq_events,
    input  table_events_t           [    NUM_GROUPS-1:0]            table_events,
           hmk_table_access_if.mgmt                                 table_access   [NUM_GROUPS],
           hmk_cfg_if.unit                                          cfg,
    output logic                                                    cfg_we,
    output cfg_t                                                    cfg_wmask,
    output cfg_t                                                    cfg_wdata,
    output logic                    [     NUM_PORTS-1:0]            port_restart,
    output logic                    [     NUM_PORTS-1:0]            port_reenable,
    input  logic                    [     NUM_PORTS-1:0]            port_masked,
    input  logic                    [     NUM_PORTS-1:0]            port_dead,
    input  logic                    [     NUM_PORTS-1:0]            port_up,
    input  logic                    [     NUM_PORTS-1:0]            port_restarting,
    input  logic                    [     NUM_PORTS-1:0]            flush_request,
    input  logic                    [REPAIR_SOURCES-1:0]            repaired,
    input  logic                    [     NUM_PORTS-1:0][SEQ_W-1:0] replay_unknown,
    input  logic                    [     NUM_PORTS-1:0][SEQ_W-1:0] rx_expected,
    input  logic                    [     NUM_PORTS-1:0]            rx_kept,
    input  logic                    [     NUM_PORTS-1:0][WINDOW_GEN_W-1:0] window_generation,
    output logic                    [     NUM_PORTS-1:0]            port_resolve,
    output logic                                                    resolve_known,
    output logic                    [         SEQ_W-1:0]            resolve_expected,
    output logic                    [  WINDOW_GEN_W-1:0]            resolve_generation,
           hmk_flit_if.source                                       response,
           hmk_credit_if.sink                                       response_credit,
           hmk_txq_if.sink                                          request,
           hmk_credit_if.source                                     request_credit
);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                                                               engine_mismatch;
  logic                                                               registers_mismatch;
  logic                                                               inband_mismatch;
  logic                                                               table_mismatch;
  logic                                                               upset_corrected;
  logic         [ REPAIR_SOURCES-1:0]                                 repaired_q;

  logic                                                               inband_req;
  logic                                                               inband_write;
  logic         [      ADDRESS_W-1:0]                                 inband_address;
  logic         [         WORD_W-1:0]                                 inband_wdata;
  logic                                                               inband_grant;
  logic                                                               inband_done;
  logic                                                               inband_served;
  logic                                                               inband_discarded;
  logic                                                               inband_busy;

  logic                                                               access_valid;
  logic                                                               access_write;
  decode_t                                                            access;
  logic         [         WORD_W-1:0]                                 wdata;
  logic         [         WORD_W-1:0]                                 access_rdata;
  logic                                                               access_error;
  logic         [         WORD_W-1:0]                                 global_rdata;
  logic         [    READ_GROUPS-1:0][        WORD_W-1:0]             group_rdata;

  logic         [      NUM_PORTS-1:0][    PORT_WORDS-1:0][WORD_W-1:0] port_count;
  logic         [     NUM_GROUPS-1:0][TABLE_COUNTERS-1:0][WORD_W-1:0] table_count;
  logic         [GLOBAL_COUNTERS-1:0][        WORD_W-1:0]             global_count;
  logic         [                1:0][EPOCH_COUNTERS-1:0][WORD_W-1:0] epoch_count;
  logic         [      NUM_PORTS-1:0][    PORT_WORDS-1:0]             port_clear;
  logic         [     NUM_GROUPS-1:0][TABLE_COUNTERS-1:0]             table_clear;
  logic         [GLOBAL_COUNTERS-1:0]                                 global_clear;

  logic                                                               cause_link_death;
  logic                                                               cause_flush;
  logic                                                               cause_uncorrectable;
  logic                                                               cause_truncation;

  logic         [         DEST_W-1:0]                                 table_row;
  logic                                                               table_epoch;
  logic         [                1:0]                                 table_copy;
  route_entry_t                                                       table_entry;
  logic                                                               table_start;
  logic                                                               table_busy;
  logic                                                               table_done;
  logic                                                               table_corrected;
  logic                                                               table_uncorrectable;
  logic                                                               table_rejected;
  logic                                                               table_clone_active;
  logic                                                               table_rdata_load;
  route_entry_t                                                       table_rdata;
  logic                                                               table_finish;
  logic                                                               table_clone_finish;

  // ---------------------------------------------------------------------------
  // APB slave and access pipeline
  // ---------------------------------------------------------------------------

  hmk_mgmt_engine u_engine (
      .clk            (clk),
      .rst_n          (rst_n[LEAF_ENGINE]),
      .apb_rst_n      (apb_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .inband_req     (inband_req),
      .inband_write   (inband_write),
      .inband_address (inband_address),
      .inband_wdata   (inband_wdata),
      .inband_grant   (inband_grant),
      .inband_done    (inband_done),
      .rdata          (access_rdata),
      .error          (access_error),
      .access_valid   (access_valid),
      .access_write   (access_write),
      .access         (access),
      .wdata          (wdata),
      .global_rdata   (global_rdata),
      .group_rdata    (group_rdata),
      .upset_corrected(engine_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Registers and interrupts
  // ---------------------------------------------------------------------------

  hmk_mgmt_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n[LEAF_REGS]),
      .access_valid       (access_valid),
      .access_write       (access_write),
      .access             (access),
      .wdata              (wdata),
      .global_rdata       (global_rdata),
      .group_rdata        (group_rdata),
      .cfg                (cfg),
      .cfg_we             (cfg_we),
      .cfg_wmask          (cfg_wmask),
      .cfg_wdata          (cfg_wdata),
      .port_restart       (port_restart),
      .port_reenable      (port_reenable),
      .port_masked        (port_masked),
      .port_dead          (port_dead),
      .port_up            (port_up),
      .port_restarting    (port_restarting),
      .replay_unknown     (replay_unknown),
      .rx_expected        (rx_expected),
      .rx_kept            (rx_kept),
      .window_generation  (window_generation),
      .port_resolve       (port_resolve),
      .resolve_known      (resolve_known),
      .resolve_expected   (resolve_expected),
      .resolve_generation (resolve_generation),
      .inband_busy        (inband_busy),
      .port_count         (port_count),
      .table_count        (table_count),
      .global_count       (global_count),
      .epoch_count        (epoch_count),
      .port_clear         (port_clear),
      .table_clear        (table_clear),
      .global_clear       (global_clear),
      .table_start        (table_start),
      .table_row          (table_row),
      .table_epoch        (table_epoch),
      .table_copy         (table_copy),
      .table_entry        (table_entry),
      .table_busy         (table_busy),
      .table_done         (table_done),
      .table_corrected    (table_corrected),
      .table_uncorrectable(table_uncorrectable),
      .table_rejected     (table_rejected),
      .table_clone_active (table_clone_active),
      .table_rdata_load   (table_rdata_load),
      .table_rdata        (table_rdata),
      .table_finish       (table_finish),
      .table_clone_finish (table_clone_finish),
      .cause_link_death   (cause_link_death),
      .cause_flush        (cause_flush),
      .cause_uncorrectable(cause_uncorrectable),
      .cause_truncation   (cause_truncation),
      .irq                (irq),
      .upset_corrected    (registers_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Table commands
  // ---------------------------------------------------------------------------

  hmk_mgmt_table u_table (
      .clk            (clk),
      .rst_n          (rst_n[LEAF_TABLE]),
      .access         (table_access),
      .start          (table_start),
      .command        (wdata[1:0]),
      .row            (table_row),
      .epoch          (table_epoch),
      .copy           (table_copy),
      .wdata          (table_entry),
      .busy           (table_busy),
      .done           (table_done),
      .corrected      (table_corrected),
      .uncorrectable  (table_uncorrectable),
      .rejected       (table_rejected),
      .clone_active   (table_clone_active),
      .rdata_load     (table_rdata_load),
      .rdata          (table_rdata),
      .finish         (table_finish),
      .clone_finish   (table_clone_finish),
      .upset_corrected(table_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Repair pulses come from every unit of the router, so they are registered
  // here before they are merged into one count.
  always_ff @(posedge clk) begin
    if (!rst_n[LEAF_COUNTERS]) begin
      repaired_q <= '0;
    end else begin
      repaired_q <= repaired;
    end
  end

  assign upset_corrected = engine_mismatch || registers_mismatch || inband_mismatch
      || table_mismatch;

  hmk_mgmt_counters #(
      .PORT_WORDS     (PORT_WORDS),
      .TABLE_COUNTERS (TABLE_COUNTERS),
      .GLOBAL_COUNTERS(GLOBAL_COUNTERS),
      .EPOCH_COUNTERS (EPOCH_COUNTERS)
  ) u_counters (
      .clk                (clk),
      .rst_n              (rst_n[LEAF_COUNTERS+:COUNTER_LEAVES]),
      .link_events        (link_events),
      .inbuf_events       (inbuf_events),
      .route_events       (route_events),
      .outq_events        (outq_events),
      .table_events       (table_events),
      .flush_request      (flush_request),
      .vote_corrected     ((|repaired_q) || upset_corrected),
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

  // ---------------------------------------------------------------------------
  // In-band requests
  // ---------------------------------------------------------------------------

  hmk_mgmt_inband u_inband (
      .clk            (clk),
      .rst_n          (rst_n[LEAF_INBAND]),
      .request        (request),
      .request_credit (request_credit),
      .response       (response),
      .response_credit(response_credit),
      .access_req     (inband_req),
      .access_write   (inband_write),
      .access_address (inband_address),
      .access_wdata   (inband_wdata),
      .access_grant   (inband_grant),
      .access_done    (inband_done),
      .access_rdata   (access_rdata),
      .access_error   (access_error),
      .served         (inband_served),
      .discarded      (inband_discarded),
      .busy           (inband_busy),
      .upset_corrected(inband_mismatch)
  );

endmodule
