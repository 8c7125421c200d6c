// =============================================================================
// hmk_mgmt_syn_top.sv
// Flat-port synthesis top for hmk_mgmt
// =============================================================================

module hmk_mgmt_syn_top
  import hmk_pkg::*;
  import hmk_mgmt_pkg::MGMT_LEAVES;
#(
    localparam int unsigned REPAIR_SOURCES = 2 + 2 * NUM_PORTS
) (
    input  logic                                                 clk,
    input  logic          [   MGMT_LEAVES-1:0]                   rst_n,
    input  logic                                                 apb_rst_n,
    input  logic                                                 psel,
    input  logic                                                 penable,
    input  logic                                                 pwrite,
    input  logic          [              15:0]                   paddr,
    input  logic          [              31:0]                   pwdata,
    output logic          [              31:0]                   prdata,
    output logic                                                 pready,
    output logic                                                 pslverr,
    output logic                                                 irq,
    input  link_events_t  [     NUM_PORTS-1:0]                   link_events,
    input  inbuf_events_t [     NUM_PORTS-1:0]                   inbuf_events,
    input  route_events_t [     NUM_PORTS-1:0]                   route_events,
    input  outq_events_t  [     NUM_PORTS-1:0]                   outq_events,
    input  table_events_t [    NUM_GROUPS-1:0]                   table_events,
    output logic          [    NUM_GROUPS-1:0]                   access_req,
    output logic          [    NUM_GROUPS-1:0][             1:0] access_cmd,
    output logic          [    NUM_GROUPS-1:0][      DEST_W-1:0] access_row,
    output logic          [    NUM_GROUPS-1:0]                   access_epoch,
    output route_entry_t  [    NUM_GROUPS-1:0]                   access_wdata,
    input  logic          [    NUM_GROUPS-1:0]                   access_busy,
    input  logic          [    NUM_GROUPS-1:0]                   access_done,
    input  route_entry_t  [    NUM_GROUPS-1:0]                   access_rdata,
    input  logic          [    NUM_GROUPS-1:0]                   access_rdata_corrected,
    input  logic          [    NUM_GROUPS-1:0]                   access_rdata_uncorrectable,
    input  logic          [    NUM_GROUPS-1:0]                   access_clone_active,
    input  cfg_t                                                 cfg_cfg,
    input  logic          [     NUM_PORTS-1:0]                   cfg_port_live,
    input  logic          [     NUM_PORTS-1:0]                   cfg_port_dead,
    input  logic          [     NUM_PORTS-1:0]                   cfg_vc0_closing,
    input  logic          [     NUM_PORTS-1:0]                   cfg_vc0_inflow_hold,
    output logic                                                 cfg_we,
    output cfg_t                                                 cfg_wmask,
    output cfg_t                                                 cfg_wdata,
    output logic          [     NUM_PORTS-1:0]                   port_restart,
    output logic          [     NUM_PORTS-1:0]                   port_reenable,
    input  logic          [     NUM_PORTS-1:0]                   port_masked,
    input  logic          [     NUM_PORTS-1:0]                   port_dead,
    input  logic          [     NUM_PORTS-1:0]                   port_up,
    input  logic          [     NUM_PORTS-1:0]                   port_restarting,
    input  logic          [     NUM_PORTS-1:0]                   flush_request,
    input  logic          [REPAIR_SOURCES-1:0]                   repaired,
    input  logic          [     NUM_PORTS-1:0][       SEQ_W-1:0] replay_unknown,
    input  logic          [     NUM_PORTS-1:0][       SEQ_W-1:0] rx_expected,
    input  logic          [     NUM_PORTS-1:0]                   rx_kept,
    input  logic          [     NUM_PORTS-1:0][WINDOW_GEN_W-1:0] window_generation,
    output logic          [     NUM_PORTS-1:0]                   port_resolve,
    output logic                                                 resolve_known,
    output logic          [         SEQ_W-1:0]                   resolve_expected,
    output logic          [  WINDOW_GEN_W-1:0]                   resolve_generation,
    output logic                                                 response_valid,
    output logic                                                 response_unchecked,
    output logic          [          VC_W-1:0]                   response_vc,
    output flit_t                                                response_flit,
    input  logic                                                 response_credit_valid,
    input  logic          [          VC_W-1:0]                   response_credit_vc,
    input  logic                                                 request_valid,
    input  logic          [          VC_W-1:0]                   request_vc,
    input  flit_t                                                request_flit,
    input  logic                                                 request_coming,
    output logic                                                 request_ready,
    output logic                                                 request_credit_valid,
    output logic          [          VC_W-1:0]                   request_credit_vc
);

  hmk_table_access_if access[NUM_GROUPS] ();
  hmk_cfg_if cfg ();
  hmk_flit_if response ();
  hmk_credit_if response_credit ();
  hmk_txq_if request ();
  hmk_credit_if request_credit ();

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign access_req[g]                 = access[g].req;
    assign access_cmd[g]                 = access[g].cmd;
    assign access_row[g]                 = access[g].row;
    assign access_epoch[g]               = access[g].epoch;
    assign access_wdata[g]               = access[g].wdata;
    assign access[g].busy                = access_busy[g];
    assign access[g].done                = access_done[g];
    assign access[g].rdata               = access_rdata[g];
    assign access[g].rdata_corrected     = access_rdata_corrected[g];
    assign access[g].rdata_uncorrectable = access_rdata_uncorrectable[g];
    assign access[g].clone_active        = access_clone_active[g];
  end

  assign cfg.cfg               = cfg_cfg;
  assign cfg.port_live         = cfg_port_live;
  assign cfg.port_dead         = cfg_port_dead;
  assign cfg.vc0_closing       = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold   = cfg_vc0_inflow_hold;
  assign response_valid        = response.valid;
  assign response_unchecked    = response.unchecked;
  assign response_vc           = response.vc;
  assign response_flit         = response.flit;
  assign response_credit.valid = response_credit_valid;
  assign response_credit.vc    = response_credit_vc;
  assign request.valid         = request_valid;
  assign request.vc            = request_vc;
  assign request.flit          = request_flit;
  assign request.coming        = request_coming;
  assign request_ready         = request.ready;
  assign request_credit_valid  = request_credit.valid;
  assign request_credit_vc     = request_credit.vc;

  hmk_mgmt #(
      .REPAIR_SOURCES(REPAIR_SOURCES)
  ) u_mgmt (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_rst_n         (apb_rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .link_events       (link_events),
      .inbuf_events      (inbuf_events),
      .route_events      (route_events),
      .outq_events       (outq_events),
      .table_events      (table_events),
      .table_access      (access),
      .cfg               (cfg),
      .cfg_we            (cfg_we),
      .cfg_wmask         (cfg_wmask),
      .cfg_wdata         (cfg_wdata),
      .port_restart      (port_restart),
      .port_reenable     (port_reenable),
      .port_masked       (port_masked),
      .port_dead         (port_dead),
      .port_up           (port_up),
      .port_restarting   (port_restarting),
      .flush_request     (flush_request),
      .repaired          (repaired),
      .replay_unknown    (replay_unknown),
      .rx_expected       (rx_expected),
      .rx_kept           (rx_kept),
      .window_generation (window_generation),
      .port_resolve      (port_resolve),
      .resolve_known     (resolve_known),
      .resolve_expected  (resolve_expected),
      .resolve_generation(resolve_generation),
      .response          (response),
      .response_credit   (response_credit),
      .request           (request),
      .request_credit    (request_credit)
  );

endmodule
