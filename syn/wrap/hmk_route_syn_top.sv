// =============================================================================
// hmk_route_syn_top.sv
// Flat-port synthesis top for one route unit
// =============================================================================

module hmk_route_syn_top
  import hmk_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic           [  NUM_VCS-1:0]                front_valid,
    input  logic           [  NUM_VCS-1:0]                front_next_valid,
    input  flit_word_t     [  NUM_VCS-1:0]                front_word,
    input  logic           [  NUM_VCS-1:0][  INDEX_W-1:0] front_index,
    input  logic           [  NUM_VCS-1:0]                front_empty,
    input  logic                                          front_pop,
    input  logic           [     VC_W-1:0]                front_pop_vc,
    input  logic           [  NUM_VCS-1:0]                front_granted,
    output logic                                          front_discard,
    output logic           [     VC_W-1:0]                front_discard_vc,
    input  logic           [  NUM_VCS-1:0]                front_abort,
    input  logic                                          arrival_valid,
    input  logic           [     VC_W-1:0]                arrival_vc,
    input  flit_t                                         arrival_flit,
    input  logic                                          arrival_unchecked,
    output logic                                          lookup_req,
    output logic           [   DEST_W-1:0]                lookup_dest,
    output logic                                          lookup_epoch,
    output logic           [     VC_W-1:0]                lookup_vc,
    input  logic                                          lookup_gnt,
    input  logic                                          lookup_rsp_valid,
    input  logic                                          lookup_rsp_cancel,
    input  logic           [     VC_W-1:0]                lookup_rsp_vc,
    input  lookup_status_e                                lookup_rsp_status,
    input  route_entry_t                                  lookup_rsp_entry,
    output logic           [  NUM_VCS-1:0]                route_valid,
    output logic           [  NUM_VCS-1:0][   PORT_W-1:0] route_port,
    output logic           [  NUM_VCS-1:0][  NUM_VCS-1:0] route_vc_mask,
    output rewrite_t       [  NUM_VCS-1:0]                route_rewrite,
    input  logic           [  NUM_VCS-1:0]                route_ack,
    input  logic           [  NUM_VCS-1:0]                timeout_busy,
    input  logic           [  NUM_VCS-1:0]                timeout_forward,
    output logic           [  NUM_VCS-1:0]                timeout_hold,
    output logic                                          timeout_vc0_claim,
    output logic           [   PORT_W-1:0]                timeout_vc0_claim_port,
    input  logic           [  NUM_VCS-1:0]                timeout_truncate,
    input  cfg_t                                          cfg_cfg,
    input  logic           [NUM_PORTS-1:0]                cfg_port_live,
    input  logic           [NUM_PORTS-1:0]                cfg_port_dead,
    input  logic           [NUM_PORTS-1:0]                cfg_vc0_closing,
    input  logic           [NUM_PORTS-1:0]                cfg_vc0_inflow_hold,
    input  logic           [NUM_PORTS-1:0][NUM_PORTS-1:0] order,
    input  logic           [NUM_PORTS-1:0][   COST_W-1:0] cost,
    output route_events_t                                 events,
    output logic                                          upset_corrected
);

  // Port 0 is the management port, which always stamps the active epoch and
  // so drops the edge-port logic. Port 1 has the logic of every link port.
  localparam int unsigned PORT = 1;

  // Members that hmk_route does not read, such as front.index and
  // timeout.truncate, still get input pins, which synthesis leaves unconnected
  hmk_front_if front ();
  hmk_flit_if arrival ();
  hmk_lookup_if lookup ();
  hmk_route_if route ();
  hmk_timeout_if timeout ();
  hmk_cfg_if cfg ();

  // Input buffer side
  assign front.valid            = front_valid;
  assign front.next_valid       = front_next_valid;
  assign front.word             = front_word;
  assign front.index            = front_index;
  assign front.empty            = front_empty;
  assign front.pop              = front_pop;
  assign front.pop_vc           = front_pop_vc;
  assign front.granted          = front_granted;
  assign front.abort            = front_abort;
  assign front_discard          = front.discard;
  assign front_discard_vc       = front.discard_vc;

  // Link receive lookahead
  assign arrival.valid          = arrival_valid;
  assign arrival.vc             = arrival_vc;
  assign arrival.flit           = arrival_flit;
  assign arrival.unchecked      = arrival_unchecked;

  // Route table
  assign lookup_req             = lookup.req;
  assign lookup_dest            = lookup.dest;
  assign lookup_epoch           = lookup.epoch;
  assign lookup_vc              = lookup.vc;
  assign lookup.gnt             = lookup_gnt;
  assign lookup.rsp_valid       = lookup_rsp_valid;
  assign lookup.rsp_cancel      = lookup_rsp_cancel;
  assign lookup.rsp_vc          = lookup_rsp_vc;
  assign lookup.rsp_status      = lookup_rsp_status;
  assign lookup.rsp_entry       = lookup_rsp_entry;

  // Allocators
  assign route_valid            = route.valid;
  assign route_port             = route.port;
  assign route_vc_mask          = route.vc_mask;
  assign route_rewrite          = route.rewrite;
  assign route.ack              = route_ack;

  // Packet timeout
  assign timeout.busy           = timeout_busy;
  assign timeout.forward        = timeout_forward;
  assign timeout_hold           = timeout.hold;
  assign timeout_vc0_claim      = timeout.vc0_claim;
  assign timeout_vc0_claim_port = timeout.vc0_claim_port;
  assign timeout.truncate       = timeout_truncate;

  // Configuration
  assign cfg.cfg                = cfg_cfg;
  assign cfg.port_live          = cfg_port_live;
  assign cfg.port_dead          = cfg_port_dead;
  assign cfg.vc0_closing        = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold    = cfg_vc0_inflow_hold;

  hmk_route #(
      .PORT        (PORT),
      .EARLY_LOOKUP(NUM_PORTS <= GROUP_SIZE)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .front          (front),
      .arrival        (arrival),
      .lookup         (lookup),
      .route          (route),
      .timeout        (timeout),
      .cfg            (cfg),
      .order          (order),
      .cost           (cost),
      .events         (events),
      .upset_corrected(upset_corrected)
  );

endmodule
